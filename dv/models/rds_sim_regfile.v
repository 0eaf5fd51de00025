// One-read one-write register file macro model

module rds_sim_regfile #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              wen_in,
    input  wire              ren_in,
    input  wire              wclk,
    input  wire              rclk
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer k;

  // Start with every word unknown so that a read before a write shows
  initial begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      mem[k] = {WIDTH{1'bx}};
    end
  end

  // Write the masked bits of one word
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      if (^waddr_in === 1'bx) begin
        $display("%m: unknown write address at %0t", $time);
        for (k = 0; k < DEPTH; k = k + 1) begin
          mem[k] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      $display("%m: unknown write enable at %0t", $time);
    end
  end

  // Read one word, unknown while the same word is written
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (wen_in !== 1'b0 && raddr_in === waddr_in) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      $display("%m: unknown read enable at %0t", $time);
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
