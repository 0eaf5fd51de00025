// Lane width edge tests

  import "DPI-C" function int rds_dpi_core_h(
    input int i,
    input int j
  );

  localparam int LANE_LOW = -126;
  localparam int LANE_HIGH = 189;
  localparam int GAP_LOW = -126;
  localparam int GAP_HIGH = 0;
  localparam longint NO_SCORE = -(longint'(1) << 40);
  localparam int PROFILE_ROWS = 8;

  // Extremes of the lanes and edge conditions over the band of one job
  class lane_reach;
    longint lane_high = NO_SCORE;
    longint lane_low = -NO_SCORE;
    longint gap_high = NO_SCORE;
    longint gap_low = -NO_SCORE;
    longint column_edge[2] = '{NO_SCORE, NO_SCORE};
    longint row_edge[2] = '{NO_SCORE, NO_SCORE};
    longint inner_cross = NO_SCORE;
    int column_cells = 0;
    int row_cells = 0;
    longint column_profile[2][PROFILE_ROWS];

    function void merge(lane_reach other);
      if (other.lane_high > lane_high) lane_high = other.lane_high;
      if (other.lane_low < lane_low) lane_low = other.lane_low;
      if (other.gap_high > gap_high) gap_high = other.gap_high;
      if (other.gap_low < gap_low) gap_low = other.gap_low;
      for (int k = 0; k < 2; k++) begin
        if (other.column_edge[k] > column_edge[k]) column_edge[k] = other.column_edge[k];
        if (other.row_edge[k] > row_edge[k]) row_edge[k] = other.row_edge[k];
      end
      if (other.inner_cross > inner_cross) inner_cross = other.inner_cross;
    endfunction
  endclass

  function automatic longint larger(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint smaller(longint a, longint b);
    return a < b ? a : b;
  endfunction

  // Follow the recurrence over the band of the model's last job
  // The model gives H of every in-band cell. E and F are rebuilt from it, with
  // minus infinity outside the band, and the edge conditions are taken only at
  // cells whose three neighbours are in band, as the PE checker takes them.
  function automatic lane_reach measure_lanes(tb_case item, int m, int n);
    lane_reach reach = new();
    int stride = n + 1;
    int cells = (m + 1) * stride;
    longint open_cost[2] = '{longint'(item.q1), longint'(item.q2)};
    longint extend_cost[2] = '{longint'(item.e1), longint'(item.e2)};
    longint h[];
    longint e_state[];
    longint f_state[];
    h = new[cells];
    e_state = new[2 * cells];
    f_state = new[2 * cells];
    for (int k = 0; k < 2; k++)
    for (int r = 0; r < PROFILE_ROWS; r++) reach.column_profile[k][r] = NO_SCORE;

    // Read the scores of the band
    for (int i = 0; i <= m; i++)
    for (int j = 0; j <= n; j++) begin
      int score = rds_dpi_core_h(i, j);
      h[i*stride+j] = (score == 32'sh8000_0000) ? NO_SCORE : longint'(score);
    end

    for (int i = 0; i <= m; i++)
    for (int j = 0; j <= n; j++) begin
      int here = i * stride + j;
      bit full;

      // Rebuild the gap states
      for (int k = 0; k < 2; k++) begin
        int at = k * cells + here;
        longint first = open_cost[k] + extend_cost[k];
        e_state[at] = NO_SCORE;
        f_state[at] = NO_SCORE;
        if (h[here] == NO_SCORE) continue;
        if (j == 0 && i > 0 && item.mode != 2)
          e_state[at] = -(open_cost[k] + i * extend_cost[k]);
        else if (i > 0 && j > 0 && h[here-stride] != NO_SCORE)
          e_state[at] = larger(h[here-stride] - first, e_state[at-stride] - extend_cost[k]);
        if (i == 0 && j > 0 && item.mode != 2)
          f_state[at] = -(open_cost[k] + j * extend_cost[k]);
        else if (i > 0 && j > 0 && h[here-1] != NO_SCORE)
          f_state[at] = larger(h[here-1] - first, f_state[at-1] - extend_cost[k]);
      end
      if (i == 0 || j == 0 || h[here] == NO_SCORE) continue;

      // Lanes toward in-band neighbours
      if (h[here-stride] != NO_SCORE) begin
        reach.lane_high = larger(reach.lane_high, h[here] - h[here-stride]);
        reach.lane_low = smaller(reach.lane_low, h[here] - h[here-stride]);
      end
      if (h[here-1] != NO_SCORE) begin
        reach.lane_high = larger(reach.lane_high, h[here] - h[here-1]);
        reach.lane_low = smaller(reach.lane_low, h[here] - h[here-1]);
      end

      // Gap states, x = E(i+1,j) - H(i,j) and y = F(i,j+1) - H(i,j)
      for (int k = 0; k < 2; k++) begin
        int at = k * cells + here;
        longint first = open_cost[k] + extend_cost[k];
        longint x = larger(-first, e_state[at] - h[here] - extend_cost[k]);
        longint y = larger(-first, f_state[at] - h[here] - extend_cost[k]);
        reach.gap_high = larger(reach.gap_high, larger(x, y));
        reach.gap_low = smaller(reach.gap_low, smaller(x, y));
      end

      // Edge and inner cross-lane conditions
      full = h[here-stride] != NO_SCORE && h[here-1] != NO_SCORE &&
          h[here-stride-1] != NO_SCORE;
      if (!full) continue;
      if (j == 1) reach.column_cells++;
      if (i == 1) reach.row_cells++;
      for (int k = 0; k < 2; k++) begin
        longint column_cross = e_state[k*cells+here] - h[here-1];
        longint row_cross = f_state[k*cells+here] - h[here-stride];
        if (j == 1) begin
          reach.column_edge[k] = larger(reach.column_edge[k], column_cross);
          if (i <= PROFILE_ROWS) reach.column_profile[k][i-1] = column_cross;
        end else begin
          reach.inner_cross = larger(reach.inner_cross, column_cross);
        end
        if (i == 1) reach.row_edge[k] = larger(reach.row_edge[k], row_cross);
        else reach.inner_cross = larger(reach.inner_cross, row_cross);
      end
    end
    return reach;
  endfunction

  // Values that the specification bounds
  function automatic void check_lane_limits(tb_case item, lane_reach reach);
    if (reach.lane_high > LANE_HIGH || reach.lane_low < LANE_LOW)
      record_error($sformatf("case %s: model lanes %0d to %0d, outside %0d to %0d", item.name,
                             reach.lane_low, reach.lane_high, LANE_LOW, LANE_HIGH));
    if (reach.gap_high > GAP_HIGH || reach.gap_low < GAP_LOW)
      record_error($sformatf("case %s: model gap states %0d to %0d, outside %0d to %0d", item.name,
                             reach.gap_low, reach.gap_high, GAP_LOW, GAP_HIGH));
    for (int k = 0; k < 2; k++)
    if (reach.column_edge[k] > LANE_HIGH || reach.row_edge[k] > LANE_HIGH)
      record_error($sformatf("case %s: model edge condition of piece %0d reaches %0d and %0d",
                             item.name, k + 1, reach.column_edge[k], reach.row_edge[k]));
    if (reach.inner_cross > LANE_HIGH)
      record_error($sformatf("case %s: model cross-lane condition reaches %0d", item.name,
                             reach.inner_cross));
  endfunction

  // The case must reach what its file says, or it misses the edge it was made for
  function automatic void check_lane_expectations(tb_case item, job_item job, lane_reach reach);
    tb_case others = new();
    others.name = item.name;
    others.file = item.file;
    foreach (item.expect_keys[k]) begin
      string key = item.expect_keys[k];
      longint expected = number_of(item.expect_values[k]);
      longint seen;
      case (key)
        "expect_lane_high": seen = reach.lane_high;
        "expect_lane_low": seen = reach.lane_low;
        "expect_gap_high": seen = reach.gap_high;
        "expect_gap_low": seen = reach.gap_low;
        "expect_column_edge1": seen = reach.column_edge[0];
        "expect_column_edge2": seen = reach.column_edge[1];
        "expect_row_edge1": seen = reach.row_edge[0];
        "expect_row_edge2": seen = reach.row_edge[1];
        "expect_column_cells": seen = reach.column_cells;
        "expect_row_cells": seen = reach.row_cells;
        default: begin
          others.expect_keys.push_back(key);
          others.expect_values.push_back(item.expect_values[k]);
          continue;
        end
      endcase
      if (expected != seen)
        record_error($sformatf("case %s: model reaches %0d for %s, the case file %0d", item.name,
                               seen, key, expected));
    end
    check_case_expectations(others, job);
  endfunction

  function automatic string profile_text(lane_reach reach, int piece);
    string text = "";
    for (int r = 1; r < PROFILE_ROWS; r++)
    if (reach.column_profile[piece][r] != NO_SCORE)
      text = {text, $sformatf(" %0d", reach.column_profile[piece][r])};
    return text;
  endfunction

  // Jobs made to reach the lane limits and the edge cross-lane conditions
  task automatic test_lane_edges();
    string names[12] = '{
        "top_lane_steps_global_64",
        "top_lane_column_cross_extension_64",
        "top_lane_row_cross_global_64",
        "top_lane_equal_extend_extension_64",
        "top_lane_column_cross_global_128",
        "top_lane_row_steep_extension_128",
        "top_lane_gap_flat_global_128",
        "top_lane_steps_protein_extension_128",
        "top_lane_steps_local_256",
        "top_lane_column_cross_local_256",
        "top_lane_column_steep_extension_256",
        "top_lane_row_cross_global_256"
    };
    int widths[3] = '{64, 128, 256};
    logic [2:0] codes[3] = '{`RDS_PART_4X64, `RDS_PART_2X128, `RDS_PART_1X256};
    string folder = case_folder();
    tb_case cases[$];
    lane_reach overall = new();
    int set = 0;
    int queue_id = 0;
    foreach (names[k]) begin
      tb_case item = read_case({folder, "/", names[k], ".txt"});
      if (item != null) cases.push_back(item);
    end
    if (cases.size() != $size(names)) report.fail("lane edge cases missing");
    sw.bring_up();
    sw.queue_setup(0, 4, 4, 0);
    sw.queue_setup(1, 4, 4, 2);
    sw.start_pollers();

    foreach (widths[w]) begin
      set_partition(codes[w]);
      foreach (cases[k]) begin
        tb_case item = cases[k];
        param_set contents = new();
        lane_reach reach;
        job_item job;
        if (item.width != widths[w]) continue;

        // Publish the case's scoring to the next set
        contents.simple(item.match, item.mismatch, item.q1, item.e1, item.q2, item.e2);
        sw.stage(contents);
        sw.publish(set);

        // Submit, then measure the band of the job that the model just ran
        job = sw.make_job(queue_id, item.name, item.mode, item.alphabet, set, item.query,
                          item.target);
        job.band = band_code(item.width);
        job.zdrop_en = item.zdrop_en;
        job.zdrop = item.zdrop;
        job.bonus = item.bonus;
        if (item.traceback) sw.add_traceback(job);
        sw.submit(job);
        reach = measure_lanes(item, job.m, job.n);
        check_lane_limits(item, reach);
        check_lane_expectations(item, job, reach);
        overall.merge(reach);
        $display("tb_top: case %s on queue %0d: SCORE %0d, LAST_D %0d, %0d records", item.name,
                 queue_id, cpl_field(job.expect_record, CPL_SCORE),
                 cpl_field(job.expect_record, CPL_LAST_D), job.expect_ops.size());
        $display("tb_top:   lanes %0d to %0d, gap states %0d to %0d, inner cross-lane %0d",
                 reach.lane_low, reach.lane_high, reach.gap_low, reach.gap_high,
                 reach.inner_cross);
        $display("tb_top:   column 1 edge %0d and %0d over %0d cells", reach.column_edge[0],
                 reach.column_edge[1], reach.column_cells);
        $display("tb_top:   row 1 edge %0d and %0d over %0d cells", reach.row_edge[0],
                 reach.row_edge[1], reach.row_cells);
        $display("tb_top:   column 1 edge of rows 2 to %0d, piece 1:%s, piece 2:%s", PROFILE_ROWS,
                 profile_text(reach, 0), profile_text(reach, 1));
        set = (set + 1) % SETS;
        queue_id = 1 - queue_id;
      end
      sw.drain($sformatf("band %0d", widths[w]));
    end

    sw.stop_pollers();
    check_statistics_extra("lane edges", 0);
    traceback_summary("lane edges");
    $display("tb_top: lane edges over %0d jobs: lanes %0d to %0d, gap states %0d to %0d",
             cases.size(), overall.lane_low, overall.lane_high, overall.gap_low, overall.gap_high);
    $display("tb_top: lane edges: column 1 edge %0d and %0d, row 1 edge %0d and %0d, inner %0d",
             overall.column_edge[0], overall.column_edge[1], overall.row_edge[0],
             overall.row_edge[1], overall.inner_cross);
  endtask
