// Band shape of the masks from the sequencer through the array

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_band_prop #(
    parameter int WIDTH = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid_i,
    input logic [     `RDS_JOB_W-1:0] job_i,
    input logic                       q_valid_i,
    input logic [`RDS_PROF_ROW_W-1:0] q_prow_i,
    input logic                       q_bad_i,
    input logic                       t_valid_i,
    input logic [     `RDS_SYM_W-1:0] t_sym_i,
    input logic                       t_bad_i,
    input logic                       steer_valid_i,
    input logic [                1:0] steer_jid_i,
    input logic [                3:0] steer_slot_i,
    input logic                       steer_both_i,
    input logic                       steer_gt_i,
    input logic                       steer_lt_i,
    input logic                       term_i,
    input logic                       res_wait_i,
    input logic                       res_done_i,
    input logic                       abort_i,
    input logic                       tbj_dir_i,
    input logic                       tbj_block_i,
    input logic                       tbw_hold_i,
    input logic [                7:0] pick
);

  localparam int PES = `RDS_ARRAY_PES;
  localparam int ARRAYS = WIDTH / PES;
  localparam int HALF = WIDTH / 2;
  localparam int LAST = WIDTH - 1;
  localparam int RW = `RDS_RING_W;

  // One group of WIDTH / 64 arrays
  wire [1:0] band = (WIDTH == 256) ? `RDS_BAND_256 : (WIDTH == 128) ? `RDS_BAND_128 : `RDS_BAND_64;

  logic job_ready_o;
  logic q_ready_o;
  logic t_ready_o;
  logic job_start_o;
  logic tbj_start_o;
  logic tbw_req_o;
  logic [`RDS_DIAG_W-1:0] tbw_d_o;
  logic flush_o;
  logic [`RDS_CMD_W-1:0] cmd;
  logic [4*`RDS_COORD_W-1:0] size_store_o;
  logic idle_o;

  rds_seq seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .lead_i       (1'b1),
      .band_i       (band),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .job_i        (job_i),
      .q_valid_i    (q_valid_i),
      .q_ready_o    (q_ready_o),
      .q_prow_i     (q_prow_i),
      .q_bad_i      (q_bad_i),
      .t_valid_i    (t_valid_i),
      .t_ready_o    (t_ready_o),
      .t_sym_i      (t_sym_i),
      .t_bad_i      (t_bad_i),
      .steer_valid_i(steer_valid_i),
      .steer_jid_i  (steer_jid_i),
      .steer_slot_i (steer_slot_i),
      .steer_both_i (steer_both_i),
      .steer_gt_i   (steer_gt_i),
      .steer_lt_i   (steer_lt_i),
      .term_i       (term_i),
      .res_wait_i   (res_wait_i),
      .res_done_i   (res_done_i),
      .abort_i      (abort_i),
      .tbj_dir_i    (tbj_dir_i),
      .tbj_block_i  (tbj_block_i),
      .tbw_hold_i   (tbw_hold_i),
      .job_start_o  (job_start_o),
      .tbj_start_o  (tbj_start_o),
      .tbw_req_o    (tbw_req_o),
      .tbw_d_o      (tbw_d_o),
      .flush_o      (flush_o),
      .cmd_o        (cmd),
      .size_store_o (size_store_o),
      .idle_o       (idle_o)
  );

  // Chain the arrays into one ring, as the chain switch does
  logic [ARRAYS*RW-1:0] rings;
  logic [2*WIDTH-1:0] kinds;
  logic [WIDTH-1:0] up_oks;
  logic [WIDTH-1:0] left_oks;
  logic [WIDTH-1:0] diag_oks;
  logic [WIDTH-1:0] advances;
  logic [ARRAYS-1:0] cmd_valids;

  for (genvar a = 0; a < ARRAYS; a++) begin : g_array
    localparam int PREVIOUS = (a + ARRAYS - 1) % ARRAYS;

    rds_array array (
        .clk        (clk),
        .rst_n      (rst_n),
        .band_i     (band),
        .position_i (2'(a)),
        .cmd_i      (cmd),
        .ring_i     (rings[PREVIOUS*RW+:RW]),
        .ring_o     (rings[a*RW+:RW]),
        .edge_o     (),
        .part_o     (),
        .dir_valid_o(),
        .dir_d_o    (),
        .dir_bytes_o(),
        .dir_we_o   (),
        .dir_addr_o ()
    );

    assign kinds[a*2*PES+:2*PES] = array.kind_reg;
    assign up_oks[a*PES+:PES] = array.up_ok_reg;
    assign left_oks[a*PES+:PES] = array.left_ok_reg;
    assign diag_oks[a*PES+:PES] = array.diag_ok_reg;
    assign advances[a*PES+:PES] = array.advance_reg;
    assign cmd_valids[a] = array.cmd_valid_reg;
  end

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Hold an offered job until it is taken or withdrawn
  logic [`RDS_JOB_W-1:0] job_last;
  logic offer_open;

  always_ff @(posedge clk) begin
    job_last   <= job_i;
    offer_open <= rst_n && job_valid_i && !job_ready_o;
  end

  always_comb begin
    if (started && offer_open && job_valid_i) assume (job_i == job_last);
  end

  // Offer only jobs of this group within the specification's limits
  always_comb begin
    if (job_valid_i) begin
      assume (job_i[`RDS_JOB_BAND] == band);
      assume (job_i[`RDS_JOB_M_LEN] <= `RDS_DNA_MAX_LEN);
      assume (job_i[`RDS_JOB_N_LEN] <= `RDS_DNA_MAX_LEN);
    end
  end

  // Pick one PE and the PE before it on the ring, and hold the choice
  logic [7:0] pick_held;
  logic [7:0] up_pick;

  always_ff @(posedge clk) pick_held <= pick;

  always_comb begin
    assume (int'(pick) < WIDTH);
    if (started) assume (pick == pick_held);
  end

  assign up_pick = 8'((int'(pick) + LAST) % WIDTH);

  wire advance = advances[0];
  wire [1:0] kind = kinds[2*pick+:2];
  wire [1:0] up_kind = kinds[2*up_pick+:2];
  wire up_ok = up_oks[pick];
  wire left_ok = left_oks[pick];
  wire diag_ok = diag_oks[pick];
  wire up_left_ok = left_oks[up_pick];
  wire up_up_ok = up_oks[up_pick];
  wire up_diag_ok = diag_oks[up_pick];

  // Remember both PEs at the advance before, and the one before that
  logic [1:0] kind_last;
  logic [1:0] up_kind_last;
  logic [1:0] up_kind_before;
  logic up_last;
  logic up_left_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_last <= `RDS_CELL_IDLE;
      up_kind_last <= `RDS_CELL_IDLE;
      up_kind_before <= `RDS_CELL_IDLE;
      up_last <= 1'b0;
      up_left_last <= 1'b0;
    end else if (advance) begin
      kind_last <= kind;
      up_kind_last <= up_kind;
      up_kind_before <= up_kind_last;
      up_last <= up_ok;
      up_left_last <= up_left_ok && (up_diag_ok || !up_up_ok);
    end
  end

  wire live = started && rst_n && advance;
  wire normal = (kind == `RDS_CELL_NORMAL);
  wire was_normal = (kind_last == `RDS_CELL_NORMAL);
  wire left_read = left_ok && (diag_ok || !up_ok);
  wire up_was_normal = (up_kind_last == `RDS_CELL_NORMAL);
  wire up_was_row = (up_kind_last == `RDS_CELL_BND_ROW);

  // Take the invariants as proved when showing the rules
  // Task band shows the invariants and task band_rules the rules from them,
  // because one induction over both took 16 minutes.
`ifdef RDS_BAND_RULES
`define RDS_BAND_CHECK assume
`else
`define RDS_BAND_CHECK assert
`endif

  // Band geometry of the running job
  // Anti-diagonal l covers rows lo to lo + WIDTH - 1, and the cell bounds
  // follow from lo, l and the lengths.
  int l;
  int lo;
  int m;
  int n;
  int top_col;
  int last_m;
  int last_n;

  assign l = 32'(seq.l_reg);
  assign lo = 32'(seq.lo_reg);
  assign m = 32'(seq.m_reg);
  assign n = 32'(seq.n_reg);
  assign top_col = 32'(seq.top_col_reg);
  assign last_m = 32'(job_last[`RDS_JOB_M_LEN]);
  assign last_n = 32'(job_last[`RDS_JOB_N_LEN]);

  wire run = (seq.state_reg == 1'b1);

  always_comb begin
    if (started) begin
      a_offer_seen : `RDS_BAND_CHECK (seq.job_seen_reg == offer_open);
      a_init_last_l : `RDS_BAND_CHECK (32'(seq.init_last_l_reg) == last_m + last_n);
      a_init_row_he : `RDS_BAND_CHECK (32'(seq.init_row_he_reg) == last_m + HALF - 1);
      a_init_col_lo : `RDS_BAND_CHECK (32'(seq.init_col_lo_reg) == HALF - 2 - last_n);
    end
    if (started && run) begin
      a_last_l : `RDS_BAND_CHECK (32'(seq.last_l_reg) == m + n && m >= 0 && n >= 0 && m <= `RDS_DNA_MAX_LEN
          && n <= `RDS_DNA_MAX_LEN);
      a_count : `RDS_BAND_CHECK (l >= 0 && l <= m + n + 1 && seq.flush_reg == (l == m + n + 1));
      a_bottom : `RDS_BAND_CHECK (32'(seq.bottom_reg) == lo + LAST);
      a_top_col : `RDS_BAND_CHECK (top_col == l - lo);
      a_row_lo : `RDS_BAND_CHECK (32'(seq.row_lo_reg) == 1 - lo);
      a_row_he : `RDS_BAND_CHECK (32'(seq.row_he_reg) == m + 1 - lo);
      a_col_lo : `RDS_BAND_CHECK (32'(seq.col_lo_reg) == top_col - n);
      a_lo_range : `RDS_BAND_CHECK (lo >= 2 - HALF && top_col >= HALF - 2
          && (lo == 2 - HALF || lo + LAST <= m));
    end
  end

  // Commands in flight
  // Each command is kept with the anti-diagonal, top row, lengths and moves
  // that formed it, beside the two commands issued before it. Stage 0 is the
  // sequencer's command register, stage 1 the array's, stage 2 the PE
  // controls, and stages 3 and 4 the last two commands that advanced.
  localparam logic [1:0] CMD_NONE = 2'd0;
  localparam logic [1:0] CMD_GO = 2'd1;
  localparam logic [1:0] CMD_MARK = 2'd2;

  typedef struct packed {
    logic [1:0] what;
    logic signed [17:0] l;
    logic signed [17:0] lo;
    logic signed [17:0] m;
    logic signed [17:0] n;
    logic mu;
    logic ml;
    logic dt;
    logic db;
  } cmd_t;

  // Geometry that a command implies
  function automatic logic cmd_sane(cmd_t c);
    int cl = c.l;
    int clo = c.lo;
    int cm = c.m;
    int cn = c.n;
    return cl >= 0 && cl <= cm + cn + 1 && clo >= 2 - HALF && cl - clo >= HALF - 2
        && (clo == 2 - HALF || clo + LAST <= cm) && cm >= 0 && cm <= `RDS_DNA_MAX_LEN
        && cn >= 0 && cn <= `RDS_DNA_MAX_LEN && !(c.mu && c.ml)
        && (!c.dt || c.mu) && (!c.db || c.ml);
  endfunction

  // A command and the one issued before it in the same job
  function automatic logic cmd_follows(cmd_t c, cmd_t b);
    int bl = b.l;
    int bm = b.m;
    int bn = b.n;
    if (c.what != CMD_GO) return 1'b1;
    if (c.l == 18'sd0) return !c.mu && !c.ml && !c.dt && !c.db;
    return b.what == CMD_GO && b.l == c.l - 18'sd1 && b.m == c.m && b.n == c.n
        && c.lo == b.lo + 18'(c.ml) && (c.mu || c.ml) == (bl >= 2 && bl < bm + bn)
        && c.dt == (c.mu && b.mu) && c.db == (c.ml && b.ml);
  endfunction

  // Cell of PE p under a command
  function automatic int cell_offset(cmd_t c, int p);
    return (p - int'(c.lo)) & LAST;
  endfunction

  function automatic logic [1:0] cell_kind(cmd_t c, int p);
    int off = cell_offset(c, p);
    int i = int'(c.lo) + off;
    int j = int'(c.l) - i;
    int cl = c.l;
    int clo = c.lo;
    if (c.what != CMD_GO) return `RDS_CELL_IDLE;
    if (i >= 1 && i <= int'(c.m) && j >= 1 && j <= int'(c.n)) return `RDS_CELL_NORMAL;
    if (p == 0 && clo <= 0 && cl <= int'(c.n)) return `RDS_CELL_BND_ROW;
    if (p == (cl & LAST) && cl >= 1 && cl <= int'(c.m) && cl - clo >= 0 && cl <= clo + LAST)
      return `RDS_CELL_BND_COL;
    return `RDS_CELL_IDLE;
  endfunction

  function automatic logic cell_up_ok(cmd_t c, int p);
    return !(cell_offset(c, p) == 0 && c.mu);
  endfunction

  function automatic logic cell_left_ok(cmd_t c, int p);
    return !(cell_offset(c, p) == LAST && c.ml);
  endfunction

  function automatic logic cell_diag_ok(cmd_t c, int p);
    return !((cell_offset(c, p) == 0 && c.dt) || (cell_offset(c, p) == LAST && c.db));
  endfunction

  // Fields of the command register that the array decodes
  function automatic logic [`RDS_BOUND_W-1:0] bound(int value);
    if (value < 0) return '0;
    if (value > 256) return `RDS_BOUND_W'(256);
    return `RDS_BOUND_W'(value);
  endfunction

  function automatic logic cmd_encoded(cmd_t c, logic [`RDS_CMD_W-1:1] data);
    int cl = c.l;
    int clo = c.lo;
    int cm = c.m;
    int cn = c.n;
    logic masks = data[`RDS_CMD_TOP] == 8'(clo & LAST) && data[`RDS_CMD_MASK_UP] == c.mu
        && data[`RDS_CMD_MASK_LEFT] == c.ml && data[`RDS_CMD_MASK_DTOP] == c.dt
        && data[`RDS_CMD_MASK_DBOT] == c.db;
    if (c.what == CMD_MARK)
      return masks && data[`RDS_CMD_NLO] == '0 && data[`RDS_CMD_NHE] == '0
          && !data[`RDS_CMD_ROW0_OK] && !data[`RDS_CMD_COL0_OK];
    if (c.what == CMD_GO)
      return masks
          && data[`RDS_CMD_NLO] == bound((1 - clo > cl - clo - cn) ? 1 - clo : cl - clo - cn)
          && data[`RDS_CMD_NHE] == bound((cm + 1 - clo < cl - clo) ? cm + 1 - clo : cl - clo)
          && data[`RDS_CMD_ROW0_OK] == (clo <= 0 && cl <= cn)
          && data[`RDS_CMD_COL0_OK] == (cl >= 1 && cl <= cm && cl - clo >= 0 && cl <= clo + LAST)
          && data[`RDS_CMD_COL0_POS] == 8'(cl & LAST);
    return 1'b1;
  endfunction

  // Record each command as the sequencer issues it
  cmd_t issued;

  always_comb begin
    issued.what = seq.go ? CMD_GO : CMD_MARK;
    issued.l = seq.l_reg;
    issued.lo = seq.lo_reg;
    issued.m = seq.m_reg;
    issued.n = seq.n_reg;
    issued.mu = seq.move_right_reg;
    issued.ml = seq.move_down_reg;
    issued.dt = seq.move_right_reg && seq.move_right_prev_reg;
    issued.db = seq.move_down_reg && seq.move_down_prev_reg;
  end

  cmd_t c0, p0, pp0, c1, p1, pp1, c2, p2, pp2, c3, c4;
  localparam cmd_t CMD_RESET = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      {c0, p0, pp0, c1, p1, pp1, c2, p2, pp2, c3, c4} <= {11{CMD_RESET}};
    end else begin
      if (seq.go || seq.mark) begin
        c0 <= issued;
        p0 <= c0;
        pp0 <= p0;
      end
      {c1, p1, pp1} <= {c0, p0, pp0};
      {c2, p2, pp2} <= {c1, p1, pp1};
      if (advance) begin
        c3 <= c2;
        c4 <= c3;
      end
    end
  end

  wire fresh0 = seq.cmd_valid_reg;
  wire fresh1 = cmd_valids[0];
  int pick_int;
  int up_int;
  assign pick_int = int'(pick);
  assign up_int = int'(up_pick);

  always_comb begin
    if (started) begin
      // Commands in flight follow one another in issue order
      a_fresh0 : `RDS_BAND_CHECK (!fresh0 || (c0.what != CMD_NONE
          && p0 == (fresh1 ? c1 : advance ? c2 : c3)
          && pp0 == (fresh1 ? p1 : advance ? p2 : c4)));
      a_stale0 : `RDS_BAND_CHECK (fresh0 || (c0 == (fresh1 ? c1 : advance ? c2 : c3)
          && p0 == (fresh1 ? p1 : advance ? p2 : c4)));
      a_fresh1 : `RDS_BAND_CHECK (!fresh1 || (c1.what != CMD_NONE
          && p1 == (advance ? c2 : c3) && pp1 == (advance ? p2 : c4)));
      a_fresh2 : `RDS_BAND_CHECK (!advance || (c2.what != CMD_NONE && p2 == c3 && pp2 == c4));
      a_all_advance : `RDS_BAND_CHECK (advances == '0 || advances == '1);
      a_all_fresh : `RDS_BAND_CHECK (cmd_valids == '0 || cmd_valids == '1);

      // Each command is sane and follows the one before
      a_sane : `RDS_BAND_CHECK ((c0.what != CMD_GO || cmd_sane(c0)) && (p0.what != CMD_GO || cmd_sane(p0))
          && (pp0.what != CMD_GO || cmd_sane(pp0)) && (c1.what != CMD_GO || cmd_sane(c1))
          && (p1.what != CMD_GO || cmd_sane(p1)) && (pp1.what != CMD_GO || cmd_sane(pp1))
          && (c2.what != CMD_GO || cmd_sane(c2)) && (p2.what != CMD_GO || cmd_sane(p2))
          && (pp2.what != CMD_GO || cmd_sane(pp2)) && (c3.what != CMD_GO || cmd_sane(c3))
          && (c4.what != CMD_GO || cmd_sane(c4)));
      a_follows : `RDS_BAND_CHECK (cmd_follows(c0, p0) && cmd_follows(p0, pp0) && cmd_follows(c1, p1)
          && cmd_follows(p1, pp1) && cmd_follows(c2, p2) && cmd_follows(p2, pp2));

      // Command registers hold what the recorded command encodes
      a_encoded0 : `RDS_BAND_CHECK (cmd_encoded(c0, seq.cmd_data_reg));

      // The PE controls decode the command of stage 2
      if (c2.what != CMD_NONE) begin
        a_decoded : `RDS_BAND_CHECK (kind == cell_kind(c2, pick_int) && up_kind == cell_kind(c2, up_int)
            && up_ok == cell_up_ok(c2, pick_int) && left_ok == cell_left_ok(c2, pick_int)
            && diag_ok == cell_diag_ok(c2, pick_int) && up_left_ok == cell_left_ok(c2, up_int)
            && up_up_ok == cell_up_ok(c2, up_int)
            && up_diag_ok == cell_diag_ok(c2, up_int));
      end

      // The remembered controls decode the commands of stages 3 and 4
      if (c3.what == CMD_NONE) begin
        a_last_reset : `RDS_BAND_CHECK (kind_last == `RDS_CELL_IDLE && up_kind_last == `RDS_CELL_IDLE
            && !up_last && !up_left_last);
      end else begin
        a_last : `RDS_BAND_CHECK (kind_last == cell_kind(c3, pick_int)
            && up_kind_last == cell_kind(c3, up_int) && up_last == cell_up_ok(c3, pick_int)
            && up_left_last == (cell_left_ok(c3, up_int)
                && (cell_diag_ok(c3, up_int) || !cell_up_ok(c3, up_int))));
      end
      a_before : `RDS_BAND_CHECK (up_kind_before == cell_kind(c4, up_int));
    end

    // The sequencer runs on from its last command
    if (started && run && l >= 1) begin
      a_state : `RDS_BAND_CHECK (c0.what == CMD_GO && int'(c0.l) == l - 1
          && int'(c0.lo) == lo - int'(seq.move_down_reg) && int'(c0.m) == m && int'(c0.n) == n
          && c0.mu == seq.move_right_prev_reg && c0.ml == seq.move_down_prev_reg
          && (seq.move_right_reg || seq.move_down_reg)
              == (l - 1 >= 2 && l - 1 < m + n)
          && !(seq.move_right_reg && seq.move_down_reg));
    end
    if (started && run && l == 0) begin
      a_state_start : `RDS_BAND_CHECK (!seq.move_right_reg && !seq.move_down_reg
          && !seq.move_right_prev_reg && !seq.move_down_prev_reg);
    end
  end

  // Each array holds the command of stage 1
  for (genvar a = 0; a < ARRAYS; a++) begin : g_encoded
    always_comb begin
      if (started) a_encoded1 : `RDS_BAND_CHECK (cmd_encoded(c1, g_array[a].array.cmd_reg));
    end
  end

`ifdef RDS_BAND_RULES
  // Band shape rules
  always_comb begin
    if (live && normal) begin
      a_up_computed : assert (!up_ok || up_was_normal || up_was_row);
      a_left_own : assert (!left_read || was_normal || kind_last == `RDS_CELL_BND_COL);
      a_diag_one : assert (diag_ok || !(up_ok && left_ok));
      a_row_keeps_up : assert (!(left_ok && (up_ok || diag_ok) && was_normal) || up_last);
      a_new_bottom : assert (!(up_ok && diag_ok && up_was_normal) || up_left_last);
      a_row0_stays : assert (!(up_ok && left_ok && up_was_row && was_normal)
          || up_kind_before == `RDS_CELL_BND_ROW);
      a_column1_above : assert (!(up_ok && left_ok && up_was_normal
          && kind_last == `RDS_CELL_BND_COL) || (up_left_last && up_kind_before == `RDS_CELL_BND_COL));
    end
  end
`endif

`ifdef RDS_BAND_COVER
  // Reach the cells next to the boundary
  // A masked neighbour needs HALF - 1 down moves or more and is not reached
  // here.
  always_comb begin
    if (live && normal) begin
      c_left_column : cover (left_read && kind_last == `RDS_CELL_BND_COL);
      c_up_row : cover (up_ok && up_was_row && was_normal);
      c_column1_above : cover (up_ok && left_ok && up_was_normal && kind_last == `RDS_CELL_BND_COL);
    end
  end
`endif

`ifdef RDS_BAND_SEAM_COVER
  // Reach a computed cell at PE 0 of an array below a computed cell
  // Row 64 is the first computed row that PE 0 of an array holds, so this
  // takes 65 anti-diagonals or more.
  always_comb begin
    if (live && normal) begin
      c_seam : cover (int'(pick) % PES == 0 && up_ok && up_was_normal);
    end
  end
`endif

endmodule
