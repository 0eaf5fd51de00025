// PE unit testbench

`include "rds_defs.vh"

module tb_pe;

  import "DPI-C" function int rds_model_cell(
    input  int mode,
    input  int q1,
    input  int e1,
    input  int q2,
    input  int e2,
    input  int s,
    input  int up_ok,
    input  int left_ok,
    input  int diag_ok,
    input  int up_v,
    input  int up_x1,
    input  int up_x2,
    input  int up_u,
    input  int left_u,
    input  int left_y1,
    input  int left_y2,
    input  int left_v,
    input  int diag_sat,
    input  int up_base_sat,
    input  int left_base_sat,
    output int u,
    output int v,
    output int x1,
    output int y1,
    output int x2,
    output int y2,
    output int dir
  );

  localparam int LANE_MIN = -126;
  localparam int LANE_MAX = 189;
  localparam int GAP_MIN = -126;
  localparam int SAT_MAX = 1023;
  localparam int MAX_ERRORS = 10;

  // Named seeds
  localparam int unsigned SEED_WIDE_LANES = 32'h7e1d_0a51;
  localparam int unsigned SEED_NARROW_TIES = 32'h3b94_c2e7;
  localparam int unsigned SEED_SWEEP = 32'h51a6_8f03;
  localparam int unsigned SEED_HOLD_RESET = 32'hc0de_2b19;

  // Generation styles
  localparam int STYLE_WIDE = 0;
  localparam int STYLE_NARROW = 1;

  logic                              clk = 1'b0;
  logic                              rst_n;
  logic        [                1:0] mode_i;
  logic        [     `RDS_GAP_W-1:0] gap_q1_i;
  logic        [     `RDS_GAP_W-1:0] gap_e1_i;
  logic        [     `RDS_GAP_W-1:0] gap_q2_i;
  logic        [     `RDS_GAP_W-1:0] gap_e2_i;
  logic                              advance_i;
  logic        [                1:0] cell_kind_i;
  logic                              up_ok_i;
  logic                              left_ok_i;
  logic                              diag_ok_i;
  logic signed [    `RDS_LANE_W-1:0] bnd_lane_i;
  logic signed [   `RDS_SCORE_W-1:0] bnd_score_i;
  logic                              load_row_i;
  logic        [`RDS_PROF_ROW_W-1:0] prow_i;
  logic                              inject_t_i;
  logic        [     `RDS_SYM_W-1:0] tsym_i;
  logic        [    `RDS_RING_W-1:0] ring_i;
  logic        [    `RDS_RING_W-1:0] ring_o;
  logic signed [   `RDS_SCORE_W-1:0] score_o;
  logic                              score_valid_o;
  logic        [     `RDS_DIR_W-1:0] dir_o;
  logic                              dir_valid_o;

  rds_pe dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode_i       (mode_i),
      .gap_q1_i     (gap_q1_i),
      .gap_e1_i     (gap_e1_i),
      .gap_q2_i     (gap_q2_i),
      .gap_e2_i     (gap_e2_i),
      .advance_i    (advance_i),
      .cell_kind_i  (cell_kind_i),
      .up_ok_i      (up_ok_i),
      .left_ok_i    (left_ok_i),
      .diag_ok_i    (diag_ok_i),
      .bnd_lane_i   (bnd_lane_i),
      .bnd_score_i  (bnd_score_i),
      .load_row_i   (load_row_i),
      .prow_i       (prow_i),
      .inject_t_i   (inject_t_i),
      .tsym_i       (tsym_i),
      .ring_i       (ring_i),
      .ring_o       (ring_o),
      .score_o      (score_o),
      .score_valid_o(score_valid_o),
      .dir_o        (dir_o),
      .dir_valid_o  (dir_valid_o)
  );

  always #5 clk = ~clk;

  // Random numbers
  // A private xorshift generator gives the same stream in every simulator.
  int unsigned rng_state;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  // Expected PE state
  logic [`RDS_PROF_ROW_W-1:0] exp_prow;
  int exp_sym;
  int exp_sub;
  int exp_u;
  int exp_v;
  int exp_x1;
  int exp_x2;
  int exp_y1;
  int exp_y2;
  int exp_kind;
  bit exp_left_ok;
  int exp_bnd_score;
  int exp_abs;
  int exp_sat;
  int exp_base;
  bit exp_score_valid;
  int exp_dir;
  bit exp_dir_valid;

  // Ring inputs as integers
  int ring_v;
  int ring_x1;
  int ring_x2;
  int ring_u;
  int ring_sym;
  int ring_abs;
  int ring_sat;
  int ring_base;
  int ring_sat_now;

  // Tallies
  int errors = 0;
  int cycles = 0;
  int cells_checked = 0;
  int model_cells = 0;
  int odd_mask_cells = 0;
  int holds = 0;
  int origin_count[6];
  int ext_count[4];
  int zero_edge_wins = 0;
  int kind_count[4];
  int mask_count[8];

  // Job parameters of the running segment
  int mode;
  int q1;
  int e1;
  int q2;
  int e2;
  int style;

  function automatic int sat_of(int value);
    if (value < 0) return 0;
    if (value > SAT_MAX) return SAT_MAX;
    return value;
  endfunction

  function automatic int sub_entry(logic [`RDS_PROF_ROW_W-1:0] row, int symbol);
    logic signed [`RDS_SUB_W-1:0] entry;
    entry = row[symbol*`RDS_SUB_W+:`RDS_SUB_W];
    return int'(entry);
  endfunction

  task automatic fail(string what);
    errors++;
    $display("tb_pe: ERROR cycle %0d: %s", cycles, what);
    if (errors >= MAX_ERRORS) begin
      $display("tb_pe: FAIL (%0d errors, stopped)", errors);
      $fatal(1, "tb_pe: too many errors");
    end
  endtask

  // Draw a saturated score that reaches the zero candidate's edges
  function automatic int draw_sat();
    case (pick(
        0, 5
    ))
      0: return pick(0, 8);
      1: return pick(55, 70);
      2: return pick(120, 135);
      3: return pick(245, 262);
      4: return pick(1015, SAT_MAX);
      default: return pick(0, SAT_MAX);
    endcase
  endfunction

  function automatic int draw_lane();
    if (style == STYLE_NARROW) return pick(-4, 4);
    case (pick(
        0, 3
    ))
      0: return pick(-8, 8);
      1: return (pick(0, 1) != 0) ? LANE_MIN : LANE_MAX;
      default: return pick(LANE_MIN, LANE_MAX);
    endcase
  endfunction

  // Draw a gap state of a computed neighbour, in [-(q+e), -e]
  function automatic int draw_gap(int q, int e);
    case (pick(
        0, 3
    ))
      0: return -e;
      1: return -q - e;
      default: return pick(-q - e, -e);
    endcase
  endfunction

  function automatic int draw_sub();
    if (style == STYLE_NARROW) return pick(-4, 4);
    return pick(-64, 63);
  endfunction

  task automatic new_segment();
    mode = pick(0, 2);
    if (style == STYLE_NARROW) begin
      q1 = pick(0, 3);
      e1 = pick(0, 2);
      q2 = pick(0, 5);
      e2 = pick(0, 1);
    end else begin
      q1 = chance(20) ? ((pick(0, 1) != 0) ? 0 : 63) : pick(0, 63);
      e1 = chance(20) ? ((pick(0, 1) != 0) ? 0 : 63) : pick(0, 63);
      q2 = chance(20) ? ((pick(0, 1) != 0) ? 0 : 63) : pick(0, 63);
      e2 = chance(20) ? ((pick(0, 1) != 0) ? 0 : 63) : pick(0, 63);
    end
    mode_i   = mode[1:0];
    gap_q1_i = q1[`RDS_GAP_W-1:0];
    gap_e1_i = e1[`RDS_GAP_W-1:0];
    gap_q2_i = q2[`RDS_GAP_W-1:0];
    gap_e2_i = e2[`RDS_GAP_W-1:0];
  endtask

  function automatic logic [`RDS_PROF_ROW_W-1:0] draw_row();
    logic [`RDS_PROF_ROW_W-1:0] row;
    for (int symbol = 0; symbol < `RDS_ALPHA; symbol++) begin
      int entry = draw_sub();
      row[symbol*`RDS_SUB_W+:`RDS_SUB_W] = entry[`RDS_SUB_W-1:0];
    end
    return row;
  endfunction

  // Keep the up lanes inside the contract of a cell with both sides in band
  function automatic int legal_up_v(int wanted);
    int low = LANE_MIN;
    int high = LANE_MAX;
    if (exp_y1 + exp_u - LANE_MAX > low) low = exp_y1 + exp_u - LANE_MAX;
    if (exp_y2 + exp_u - LANE_MAX > low) low = exp_y2 + exp_u - LANE_MAX;
    if (exp_u + LANE_MAX - ring_x1 < high) high = exp_u + LANE_MAX - ring_x1;
    if (exp_u + LANE_MAX - ring_x2 < high) high = exp_u + LANE_MAX - ring_x2;
    if (wanted < low) return low;
    if (wanted > high) return high;
    return wanted;
  endfunction

  task automatic pack_ring();
    ring_i = '0;
    ring_i[`RDS_RING_V] = ring_v[`RDS_LANE_W-1:0];
    ring_i[`RDS_RING_X1] = ring_x1[`RDS_LANE_W-1:0];
    ring_i[`RDS_RING_X2] = ring_x2[`RDS_LANE_W-1:0];
    ring_i[`RDS_RING_U] = ring_u[`RDS_LANE_W-1:0];
    ring_i[`RDS_RING_SYM] = ring_sym[`RDS_SYM_W-1:0];
    ring_i[`RDS_RING_ABS] = ring_abs;
    ring_i[`RDS_RING_SAT] = ring_sat[`RDS_SAT_W-1:0];
    ring_i[`RDS_RING_BASE] = ring_base[`RDS_SAT_W-1:0];
    ring_i[`RDS_RING_SAT_NOW] = ring_sat_now[`RDS_SAT_W-1:0];
  endtask

  // Draw the control and data of one cycle
  task automatic draw_cycle(int advance_percent);
    int flags;
    advance_i = chance(advance_percent);
    case (pick(
        0, 19
    ))
      0, 1: cell_kind_i = `RDS_CELL_IDLE;
      2: cell_kind_i = `RDS_CELL_BND_ROW;
      3: cell_kind_i = `RDS_CELL_BND_COL;
      default: cell_kind_i = `RDS_CELL_NORMAL;
    endcase
    if (chance(10)) flags = pick(0, 7);
    else begin
      case (pick(
          0, 4
      ))
        0: flags = 3'b111;
        1: flags = 3'b011;
        2: flags = 3'b101;
        3: flags = 3'b100;
        default: flags = 3'b010;
      endcase
    end
    up_ok_i = flags[2];
    left_ok_i = flags[1];
    diag_ok_i = flags[0];
    bnd_lane_i = (mode == `RDS_MODE_LOCAL) ? 9'sd0 : 9'(pick(GAP_MIN, 0));
    bnd_score_i = chance(50) ? pick(-300, 300) : int'(next_random());

    load_row_i = chance(10);
    prow_i = draw_row();
    inject_t_i = chance(30);
    tsym_i = 5'(pick(0, 31));

    ring_x1 = draw_gap(q1, e1);
    ring_x2 = draw_gap(q2, e2);
    ring_u = draw_lane();
    ring_v = draw_lane();
    if (cell_kind_i == `RDS_CELL_NORMAL && up_ok_i && left_ok_i && diag_ok_i)
      ring_v = legal_up_v(ring_v);
    ring_sym = pick(0, 31);
    ring_abs = chance(70) ? pick(-400, 1400) : int'(next_random());
    ring_sat = draw_sat();
    ring_base = draw_sat();
    ring_sat_now = pick(0, SAT_MAX);
    pack_ring();
  endtask

  // Work out and check one clock edge
  task automatic step();
    logic [`RDS_PROF_ROW_W-1:0] row;
    int next_sym;
    int next_abs;
    int u, v, x1, y1, x2, y2, dir;
    int up_eff, left_eff;
    int status;
    bit normal;

    cycles++;
    #1;

    // Absolute score of the last cell
    if (exp_kind == `RDS_CELL_NORMAL) next_abs = exp_left_ok ? exp_abs + exp_v : ring_abs + exp_u;
    else if (exp_kind == `RDS_CELL_BND_ROW || exp_kind == `RDS_CELL_BND_COL)
      next_abs = exp_bnd_score;
    else next_abs = 0;
    if (int'(ring_o[`RDS_RING_SAT_NOW]) != sat_of(next_abs))
      fail($sformatf("ring sat_now %0d, expected %0d", ring_o[`RDS_RING_SAT_NOW], sat_of(next_abs)
           ));

    // Lanes of this cell
    normal = (cell_kind_i == `RDS_CELL_NORMAL);
    up_eff = up_ok_i;
    left_eff = left_ok_i && (diag_ok_i || !up_ok_i);
    u = 0;
    v = 0;
    x1 = 0;
    x2 = 0;
    y1 = 0;
    y2 = 0;
    dir = 0;
    case (cell_kind_i)
      `RDS_CELL_NORMAL: begin
        status = rds_model_cell(
            mode,
            q1,
            e1,
            q2,
            e2,
            exp_sub,
            up_eff,
            left_eff,
            diag_ok_i,
            ring_v,
            ring_x1,
            ring_x2,
            ring_u,
            exp_u,
            exp_y1,
            exp_y2,
            exp_v,
            ring_sat,
            ring_base,
            exp_sat,
            u,
            v,
            x1,
            y1,
            x2,
            y2,
            dir
        );
        if (status != 0) begin
          // Neither neighbour in band: the PE stores the masked form and
          // only a diagonal or zero origin.
          u = 0;
          v = 0;
          x1 = -q1 - e1;
          x2 = -q2 - e2;
          y1 = -q1 - e1;
          y2 = -q2 - e2;
          dir = (diag_ok_i && mode == `RDS_MODE_LOCAL && -ring_sat >= exp_sub) ? `RDS_ORIGIN_ZERO : 0;
        end
        if (advance_i) begin
          if (status == 0 && {up_ok_i, left_ok_i, diag_ok_i} != 3'b110) model_cells++;
          else odd_mask_cells++;
        end
      end
      `RDS_CELL_BND_ROW: begin
        v  = int'(bnd_lane_i);
        x1 = -q1 - e1;
        x2 = -q2 - e2;
      end
      `RDS_CELL_BND_COL: begin
        u  = int'(bnd_lane_i);
        y1 = -q1 - e1;
        y2 = -q2 - e2;
      end
      default: begin
      end
    endcase

    // Profile lookup for the next cell
    row = load_row_i ? prow_i : exp_prow;
    next_sym = inject_t_i ? int'(tsym_i) : ring_sym;

    @(posedge clk);
    #1;

    // Move the expected state
    if (!rst_n) begin
      exp_sym = 0;
      exp_sub = 0;
      exp_u = 0;
      exp_v = 0;
      exp_x1 = 0;
      exp_x2 = 0;
      exp_y1 = 0;
      exp_y2 = 0;
      exp_kind = `RDS_CELL_IDLE;
      exp_left_ok = 0;
      exp_bnd_score = 0;
      exp_abs = 0;
      exp_sat = 0;
      exp_base = 0;
      exp_score_valid = 0;
      exp_dir = 0;
      exp_dir_valid = 0;
    end else if (advance_i) begin
      exp_prow = row;
      exp_sym = next_sym;
      exp_sub = sub_entry(row, next_sym);
      exp_u = u;
      exp_v = v;
      exp_x1 = x1;
      exp_x2 = x2;
      exp_y1 = y1;
      exp_y2 = y2;
      exp_score_valid = (exp_kind == `RDS_CELL_NORMAL);
      exp_kind = int'(cell_kind_i);
      exp_left_ok = (left_eff != 0);
      exp_bnd_score = bnd_score_i;
      exp_abs = next_abs;
      exp_sat = sat_of(next_abs);
      exp_base = ring_sat_now;
      exp_dir = dir;
      exp_dir_valid = normal;
      cells_checked++;
      kind_count[cell_kind_i]++;
      if (normal) begin
        mask_count[{up_ok_i, left_ok_i, diag_ok_i}]++;
        if (dir[2:0] <= 5) origin_count[dir[2:0]]++;
        for (int bit_index = 0; bit_index < 4; bit_index++)
        if (dir[3+bit_index]) ext_count[bit_index]++;
        if (dir[2:0] == `RDS_ORIGIN_ZERO && !diag_ok_i) zero_edge_wins++;
      end
    end else begin
      holds++;
    end

    // Compare
    if (int'(signed'(ring_o[`RDS_RING_V])) != exp_v)
      fail($sformatf("v %0d, expected %0d", signed'(ring_o[`RDS_RING_V]), exp_v));
    if (int'(signed'(ring_o[`RDS_RING_U])) != exp_u)
      fail($sformatf("u %0d, expected %0d", signed'(ring_o[`RDS_RING_U]), exp_u));
    if (int'(signed'(ring_o[`RDS_RING_X1])) != exp_x1)
      fail($sformatf("x1 %0d, expected %0d", signed'(ring_o[`RDS_RING_X1]), exp_x1));
    if (int'(signed'(ring_o[`RDS_RING_X2])) != exp_x2)
      fail($sformatf("x2 %0d, expected %0d", signed'(ring_o[`RDS_RING_X2]), exp_x2));
    if (int'(dut.y1_reg) != exp_y1) fail($sformatf("y1 %0d, expected %0d", dut.y1_reg, exp_y1));
    if (int'(dut.y2_reg) != exp_y2) fail($sformatf("y2 %0d, expected %0d", dut.y2_reg, exp_y2));
    if (int'(ring_o[`RDS_RING_SYM]) != exp_sym)
      fail($sformatf("ring symbol %0d, expected %0d", ring_o[`RDS_RING_SYM], exp_sym));
    if (int'(dut.sub_reg) != exp_sub)
      fail($sformatf("substitution score %0d, expected %0d", dut.sub_reg, exp_sub));
    if (int'(ring_o[`RDS_RING_ABS]) != exp_abs)
      fail($sformatf("ring score %0d, expected %0d", signed'(ring_o[`RDS_RING_ABS]), exp_abs));
    if (int'(ring_o[`RDS_RING_SAT]) != exp_sat)
      fail($sformatf("ring saturated score %0d, expected %0d", ring_o[`RDS_RING_SAT], exp_sat));
    if (int'(ring_o[`RDS_RING_BASE]) != exp_base)
      fail($sformatf("ring base %0d, expected %0d", ring_o[`RDS_RING_BASE], exp_base));
    if (score_o != exp_abs) fail($sformatf("score_o %0d, expected %0d", score_o, exp_abs));
    if (score_valid_o != exp_score_valid)
      fail($sformatf("score_valid_o %0b, expected %0b", score_valid_o, exp_score_valid));
    if (int'(dir_o) != exp_dir)
      fail($sformatf(
           "dir_o %02h, expected %02h (mode %0d flags %b)",
           dir_o,
           exp_dir & 8'hff,
           mode,
           {
             up_ok_i, left_ok_i, diag_ok_i
           }
           ));
    if (dir_valid_o != exp_dir_valid)
      fail($sformatf("dir_valid_o %0b, expected %0b", dir_valid_o, exp_dir_valid));
  endtask

  // Run one random phase
  task automatic run_random(string name, int unsigned seed, int phase_style, int count);
    rng_state = seed;
    style = phase_style;
    $display("tb_pe: phase %s, seed %08h, %0d cycles", name, seed, count);
    new_segment();
    for (int index = 0; index < count; index++) begin
      if (index % 256 == 255) new_segment();
      draw_cycle(90);
      if (index == 0) begin
        advance_i  = 1'b1;
        load_row_i = 1'b1;
      end
      step();
      if (index % 5000 == 4999)
        $display("tb_pe:   %s %0d cycles, %0d errors", name, index + 1, errors);
    end
  endtask

  // Sweep small lanes exhaustively in every mode and mask combination
  task automatic run_sweep();
    int count = 0;
    rng_state = SEED_SWEEP;
    style = STYLE_NARROW;
    $display("tb_pe: phase sweep_small_lanes, seed %08h", SEED_SWEEP);
    q1 = 2;
    e1 = 1;
    q2 = 4;
    e2 = 0;
    gap_q1_i = 6'd2;
    gap_e1_i = 6'd1;
    gap_q2_i = 6'd4;
    gap_e2_i = 6'd0;
    for (mode = 0; mode < 3; mode++) begin
      mode_i = mode[1:0];
      for (int flags = 0; flags < 8; flags++) begin
        for (int sub = -2; sub <= 2; sub++) begin
          for (int v = -2; v <= 2; v++) begin
            for (int x1 = -3; x1 <= -1; x1++) begin
              for (int x2 = -4; x2 <= 0; x2 += 2) begin
                draw_cycle(100);
                cell_kind_i = (count % 17 == 16) ? `RDS_CELL_BND_COL : `RDS_CELL_NORMAL;
                up_ok_i = flags[2];
                left_ok_i = flags[1];
                diag_ok_i = flags[0];
                ring_v = v;
                ring_x1 = x1;
                ring_x2 = x2;
                ring_u = pick(-3, 3);
                ring_sat = pick(0, 4);
                ring_base = pick(0, 6);
                if (up_ok_i && left_ok_i && diag_ok_i) ring_v = legal_up_v(ring_v);
                pack_ring();
                load_row_i = 1'b1;
                prow_i = '0;
                for (int symbol = 0; symbol < `RDS_ALPHA; symbol++)
                prow_i[symbol*`RDS_SUB_W+:`RDS_SUB_W] = 7'(sub);
                step();
                count++;
              end
            end
          end
        end
      end
    end
    $display("tb_pe:   sweep_small_lanes %0d cycles, %0d errors", count, errors);
  endtask

  // Hold and reset in the middle of a run
  task automatic run_hold_reset();
    rng_state = SEED_HOLD_RESET;
    style = STYLE_WIDE;
    $display("tb_pe: phase hold_and_reset, seed %08h", SEED_HOLD_RESET);
    new_segment();
    for (int index = 0; index < 3000; index++) begin
      draw_cycle(40);
      if (index % 500 == 250) rst_n = 1'b0;
      step();
      if (!rst_n) begin
        rst_n = 1'b1;
        draw_cycle(100);
        load_row_i = 1'b1;
        step();
      end
    end
    $display("tb_pe:   hold_and_reset 3000 cycles, %0d errors", errors);
  endtask

  initial begin
    $display("tb_pe: start");
    rst_n = 1'b0;
    rng_state = SEED_WIDE_LANES;
    style = STYLE_WIDE;
    new_segment();
    draw_cycle(100);
    exp_prow = '0;
    step();
    step();
    rst_n = 1'b1;

    run_random("wide_lanes", SEED_WIDE_LANES, STYLE_WIDE, 20000);
    run_random("narrow_ties", SEED_NARROW_TIES, STYLE_NARROW, 20000);
    run_sweep();
    run_hold_reset();

    // Report what was reached
    $display(
        "tb_pe: %0d cycles, %0d cells checked (%0d against the model, %0d odd masks), %0d holds",
        cycles, cells_checked, model_cells, odd_mask_cells, holds);
    $display("tb_pe: kinds idle %0d normal %0d row %0d column %0d", kind_count[0], kind_count[1],
             kind_count[2], kind_count[3]);
    $display("tb_pe: origins diag %0d e1 %0d f1 %0d e2 %0d f2 %0d zero %0d (at an edge %0d)",
             origin_count[0], origin_count[1], origin_count[2], origin_count[3], origin_count[4],
             origin_count[5], zero_edge_wins);
    $display("tb_pe: extends x1 %0d y1 %0d x2 %0d y2 %0d", ext_count[0], ext_count[1],
             ext_count[2], ext_count[3]);
    for (int flags = 0; flags < 8; flags++) begin
      if (mask_count[flags] == 0) fail($sformatf("mask combination %03b never ran", flags));
    end
    for (int code = 0; code < 6; code++) begin
      if (origin_count[code] == 0) fail($sformatf("origin %0d never won", code));
    end
    if (zero_edge_wins == 0) fail("no zero candidate won at an edge");

    if (errors == 0) begin
      $display("tb_pe: PASS");
      $finish;
    end
    $display("tb_pe: FAIL (%0d errors)", errors);
    $fatal(1, "tb_pe: failed");
  end

endmodule
