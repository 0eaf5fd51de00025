// Simulation model of fakeram7_256x256

module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  rds_sim_sram #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_sram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
