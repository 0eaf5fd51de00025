// Feeder residue queue checker

`include "rds_defs.vh"

module rds_feeder_residues_chk #(
    parameter ID_W = 3,
    parameter IDS  = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic            id_start_i,
    input logic [ID_W-1:0] id_start_id_i,
    input logic [ IDS-1:0] id_drop_i,
    input logic [ IDS-1:0] id_cut_reg,
    input logic            q_take,
    input logic            t_take,
    input logic [ID_W-1:0] q_head_id,
    input logic [ID_W-1:0] t_head_id
);

  // Number of the job started last
  logic [ID_W-1:0] last_start_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_start_reg <= '0;
    end else if (id_start_i) begin
      last_start_reg <= id_start_id_i;
    end
  end

  wire [IDS-1:0] dropped = id_cut_reg | id_drop_i;

  // Properties also take the sampled rst_n, because disable iff reads the live
  // reset, which is high again at the edge that ends a reset.
  a_q_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && q_take |-> !dropped[q_head_id])
  else $error("rds_feeder_residues: query residue of dropped job %0d taken", q_head_id);

  a_t_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && t_take |-> !dropped[t_head_id])
  else $error("rds_feeder_residues: target residue of dropped job %0d taken", t_head_id);

  // Once the next job starts, the core takes residues of that job only
  a_q_running_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && q_take |-> q_head_id == last_start_reg)
  else
    $error(
        "rds_feeder_residues: query residue of job %0d taken while job %0d runs",
        q_head_id,
        last_start_reg
    );

  a_t_running_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && t_take |-> t_head_id == last_start_reg)
  else
    $error(
        "rds_feeder_residues: target residue of job %0d taken while job %0d runs",
        t_head_id,
        last_start_reg
    );

endmodule

bind rds_feeder_residues rds_feeder_residues_chk #(
    .ID_W(ID_W),
    .IDS (IDS)
) u_rds_feeder_residues_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .id_start_i   (id_start_i),
    .id_start_id_i(id_start_id_i),
    .id_drop_i    (id_drop_i),
    .id_cut_reg   (id_cut_reg),
    .q_take       (q_take),
    .t_take       (t_take),
    .q_head_id    (q_head_id),
    .t_head_id    (t_head_id)
);
