// Feeder residue queues

`include "rds_defs.vh"

module rds_feeder_residues #(
    parameter ID_W = 3,
    parameter IDS  = 8
) (
    input wire clk,
    input wire rst_n,

    // Residues from the streams, with the slot they belong to
    input  wire                  q_sym_valid_i,
    input  wire [`RDS_SYM_W-1:0] q_sym_i,
    input  wire                  q_sym_bad_i,
    input  wire                  q_sym_window_i,
    input  wire                  q_sym_slot_i,
    output wire                  q_room_o,
    input  wire                  t_sym_valid_i,
    input  wire [`RDS_SYM_W-1:0] t_sym_i,
    input  wire                  t_sym_bad_i,
    input  wire                  t_sym_window_i,
    input  wire                  t_sym_slot_i,
    output wire                  t_room_o,

    // Profile rows of the query residues
    input  wire                       rows_ok_i,
    input  wire [  2*`RDS_SET_W-1:0] slot_sets_i,
    output wire                       rd_en_o,
    output wire [    `RDS_SET_W-1:0] rd_set_o,
    output wire [    `RDS_SYM_W-1:0] rd_sym_o,
    input  wire [`RDS_PROF_ROW_W-1:0] rd_row_i,

    // Job numbers of the slots and their events
    input  wire [      2*ID_W-1:0] slot_ids_i,
    input  wire                    id_load_i,
    input  wire [        ID_W-1:0] id_new_i,
    input  wire                    id_start_i,
    input  wire [        ID_W-1:0] id_start_id_i,
    input  wire [         IDS-1:0] id_drop_i,
    input  wire [        ID_W-1:0] head_id_i,
    output wire [`RDS_CAUSE_W-1:0] head_cause_o,

    // Residues to the core
    output wire                       q_valid_o,
    input  wire                       q_ready_i,
    output wire [     `RDS_SYM_W-1:0] q_sym_o,
    output wire [`RDS_PROF_ROW_W-1:0] q_prow_o,
    output wire                       q_bad_o,
    output wire                       t_valid_o,
    input  wire                       t_ready_i,
    output wire [     `RDS_SYM_W-1:0] t_sym_o,
    output wire                       t_bad_o
);

  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = 3;
  localparam [FIFO_COUNT_W-1:0] FIFO_ROOM = FIFO_DEPTH - 1;

  // Each residue carries its job number and whether it is bad, and why
  localparam FLAG_W = ID_W + 2;
  localparam FLAG_BAD = ID_W;
  localparam FLAG_WINDOW = ID_W + 1;
  localparam Q_W = `RDS_PROF_ROW_W + `RDS_SYM_W + FLAG_W;
  localparam T_W = `RDS_SYM_W + FLAG_W;

  // Dispatched jobs by number: started, dropped, and the cause of their
  // first bad residue that the core took
  reg [IDS-1:0] id_started_reg;
  reg [IDS-1:0] id_started_next;
  reg [IDS-1:0] id_cut_reg;
  reg [IDS-1:0] id_cut_next;
  reg [IDS*`RDS_CAUSE_W-1:0] id_cause_reg;
  reg [IDS*`RDS_CAUSE_W-1:0] id_cause_next;

  // Residues whose profile rows are read this cycle
  reg row_pending_reg;
  reg [`RDS_SYM_W-1:0] row_sym_reg;
  reg [FLAG_W-1:0] row_flag_reg;
  reg t_pending_reg;
  reg [`RDS_SYM_W-1:0] t_pend_sym_reg;
  reg [FLAG_W-1:0] t_pend_flag_reg;

  // Queue heads
  wire q_any;
  wire [Q_W-1:0] q_head;
  wire [FIFO_COUNT_W-1:0] q_count;
  wire t_any;
  wire [T_W-1:0] t_head;
  wire [FIFO_COUNT_W-1:0] t_count;
  wire unused_q_full;
  wire unused_t_full;
  wire [FLAG_W-1:0] q_head_flag = q_head[FLAG_W-1:0];
  wire [FLAG_W-1:0] t_head_flag = t_head[FLAG_W-1:0];
  wire [ID_W-1:0] q_head_id = q_head_flag[ID_W-1:0];
  wire [ID_W-1:0] t_head_id = t_head_flag[ID_W-1:0];

  // Drop the residues of a job at once, those of a flushed job included
  wire [IDS-1:0] drop = id_cut_reg | id_drop_i;

  // Offer residues of started jobs only, and never those of a dropped job
  wire q_offer = q_any && id_started_reg[q_head_id] && !id_cut_reg[q_head_id];
  wire t_offer = t_any && id_started_reg[t_head_id] && !id_cut_reg[t_head_id];
  wire q_take = q_offer && q_ready_i;
  wire t_take = t_offer && t_ready_i;
  wire [`RDS_CAUSE_W-1:0] q_cause = q_head_flag[FLAG_WINDOW] ? `RDS_CAUSE_WINDOW : `RDS_CAUSE_AXI_READ;
  wire [`RDS_CAUSE_W-1:0] t_cause = t_head_flag[FLAG_WINDOW] ? `RDS_CAUSE_WINDOW : `RDS_CAUSE_AXI_READ;
  wire q_take_bad = q_take && q_head_flag[FLAG_BAD];
  wire t_take_bad = t_take && t_head_flag[FLAG_BAD];

  always @(*) begin
    id_started_next = id_started_reg;
    id_cut_next = id_cut_reg | id_drop_i;
    id_cause_next = id_cause_reg;

    // Note the start of a job
    if (id_start_i) begin
      id_started_next[id_start_id_i] = 1'b1;
    end

    // Keep the cause of the first bad residue that the core takes
    // Both taken in one cycle are needed on one anti-diagonal, where the lower
    // code, WINDOW, wins.
    if (q_take_bad && id_cause_reg[q_head_id*`RDS_CAUSE_W+:`RDS_CAUSE_W] == `RDS_CAUSE_NONE) begin
      id_cause_next[q_head_id*`RDS_CAUSE_W+:`RDS_CAUSE_W] = q_cause;
    end
    if (t_take_bad && id_cause_reg[t_head_id*`RDS_CAUSE_W+:`RDS_CAUSE_W] == `RDS_CAUSE_NONE &&
        !(q_take_bad && q_head_id == t_head_id && q_cause == `RDS_CAUSE_WINDOW)) begin
      id_cause_next[t_head_id*`RDS_CAUSE_W+:`RDS_CAUSE_W] = t_cause;
    end

    // Clear the number of a new job
    if (id_load_i) begin
      id_started_next[id_new_i] = 1'b0;
      id_cut_next[id_new_i] = 1'b0;
      id_cause_next[id_new_i*`RDS_CAUSE_W+:`RDS_CAUSE_W] = `RDS_CAUSE_NONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      id_started_reg <= {IDS{1'b0}};
      id_cut_reg <= {IDS{1'b0}};
      id_cause_reg <= {(IDS * `RDS_CAUSE_W) {1'b0}};
      row_pending_reg <= 1'b0;
      t_pending_reg <= 1'b0;
    end else begin
      id_started_reg <= id_started_next;
      id_cut_reg <= id_cut_next;
      id_cause_reg <= id_cause_next;
      row_pending_reg <= q_sym_valid_i;
      t_pending_reg <= t_sym_valid_i;
    end
  end

  // Hold each residue for a cycle while its profile row is read
  always @(posedge clk) begin
    if (q_sym_valid_i) begin
      row_sym_reg  <= q_sym_i;
      row_flag_reg <= {q_sym_window_i, q_sym_bad_i, slot_ids_i[q_sym_slot_i*ID_W+:ID_W]};
    end
    if (t_sym_valid_i) begin
      t_pend_sym_reg  <= t_sym_i;
      t_pend_flag_reg <= {t_sym_window_i, t_sym_bad_i, slot_ids_i[t_sym_slot_i*ID_W+:ID_W]};
    end
  end

  // Query residues with their rows
  rds_fifo #(
      .WIDTH (Q_W),
      .DEPTH (FIFO_DEPTH),
      .DROP  (1),
      .MARK_W(ID_W)
  ) u_query (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (row_pending_reg),
      .push_data_i({rd_row_i, row_sym_reg, row_flag_reg}),
      .pop_i      (q_take),
      .valid_o    (q_any),
      .head_o     (q_head),
      .full_o     (unused_q_full),
      .count_o    (q_count),
      .drop_i     (drop)
  );

  // Target residues
  rds_fifo #(
      .WIDTH (T_W),
      .DEPTH (FIFO_DEPTH),
      .DROP  (1),
      .MARK_W(ID_W)
  ) u_target (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (t_pending_reg),
      .push_data_i({t_pend_sym_reg, t_pend_flag_reg}),
      .pop_i      (t_take),
      .valid_o    (t_any),
      .head_o     (t_head),
      .full_o     (unused_t_full),
      .count_o    (t_count),
      .drop_i     (drop)
  );

  // Keep a place for the residue whose row is in flight
  assign q_room_o = (q_count + {2'd0, row_pending_reg}) <= FIFO_ROOM;
  assign t_room_o = (t_count + {2'd0, t_pending_reg}) <= FIFO_ROOM;

  assign rd_en_o = q_sym_valid_i && rows_ok_i;
  assign rd_set_o = slot_sets_i[q_sym_slot_i*`RDS_SET_W+:`RDS_SET_W];
  assign rd_sym_o = q_sym_i;

  assign q_valid_o = q_offer;
  assign q_sym_o = q_head[FLAG_W+:`RDS_SYM_W];
  assign q_prow_o = q_head[FLAG_W+`RDS_SYM_W+:`RDS_PROF_ROW_W];
  assign q_bad_o = q_head_flag[FLAG_BAD];
  assign t_valid_o = t_offer;
  assign t_sym_o = t_head[FLAG_W+:`RDS_SYM_W];
  assign t_bad_o = t_head_flag[FLAG_BAD];

  assign head_cause_o = id_cause_reg[head_id_i*`RDS_CAUSE_W+:`RDS_CAUSE_W];

endmodule
