// Simulation model of fakeram7_2048x39

module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input  wire [10:0] addr_in,
    input  wire        we_in,
    input  wire [38:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  rds_sim_sram #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_sram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
