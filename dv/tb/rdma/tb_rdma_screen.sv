// Read DMA testbench with screening requesters

`timescale 1ns / 1ps

module tb_rdma_screen;

  tb_rdma #(
      .REQUESTERS  (13),
      .SCREEN_FIRST(9),
      .SCREENERS   (4)
  ) u_tb ();

endmodule
