// Simulation model of fakeregfile_64x64

module fakeregfile_64x64 (
    output wire [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire        wclk,
    input  wire        rclk
);

  rds_sim_regfile #(
      .WIDTH (64),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_regfile (
      .rdata_out(rdata_out),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .wen_in   (wen_in),
      .ren_in   (ren_in),
      .wclk     (wclk),
      .rclk     (rclk)
  );

endmodule
