// Single-port SRAM macro model

module rds_sim_sram #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    output reg  [ WIDTH-1:0] rd_out,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire              we_in,
    input  wire [ WIDTH-1:0] wd_in,
    input  wire              clk,
    input  wire              ce_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer k;

  // Start with every word unknown so that a read before a write shows
  initial begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      mem[k] = {WIDTH{1'bx}};
    end
  end

  // Access one word, leaving read data unknown after a write
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (^{we_in, addr_in} === 1'bx) begin
        $display("%m: unknown write enable or address at %0t", $time);
        for (k = 0; k < DEPTH; k = k + 1) begin
          mem[k] <= {WIDTH{1'bx}};
        end
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      $display("%m: unknown chip enable at %0t", $time);
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
