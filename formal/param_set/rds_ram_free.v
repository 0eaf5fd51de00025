// Free RAM for proofs

module rds_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  // Read data is any value in any cycle
  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rdata = free_data;

  wire unused_ports = ^{clk, we, waddr, wdata, re, raddr};

endmodule
