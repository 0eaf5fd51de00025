// Systolic PE array

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_array (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [               1:0] band_i,
    input  wire [               1:0] position_i,
    input  wire [    `RDS_CMD_W-1:0] cmd_i,
    input  wire [   `RDS_RING_W-1:0] ring_i,
    output wire [   `RDS_RING_W-1:0] ring_o,
    output wire [   `RDS_EDGE_W-1:0] edge_o,
    output wire [    `RDS_PRT_W-1:0] part_o,
    output wire                      dir_valid_o,
    output wire [   `RDS_DIAG_W-1:0] dir_d_o,
    output wire [             511:0] dir_bytes_o,
    output wire                      dir_we_o,
    output wire [`RDS_TB_ADDR_W-1:0] dir_addr_o
);

  localparam integer PES = `RDS_ARRAY_PES;
  localparam integer PW = `RDS_POS_W;
  localparam integer BW = `RDS_BOUND_W;
  localparam integer SW = `RDS_SCORE_W;
  localparam integer DW = `RDS_DIR_W;
  localparam integer AW = `RDS_TB_ADDR_W;
  localparam integer L1 = PES / 4;
  localparam integer L2 = PES / 16;
  localparam integer GROUPS = 8;
  localparam integer GROUP_PES = PES / GROUPS;
  localparam integer GAP_W = `RDS_GAP_W;
  localparam integer LANE_W = `RDS_LANE_W;
  localparam integer ROW_W = `RDS_PROF_ROW_W;
  localparam integer SYM_W = `RDS_SYM_W;

  // Group geometry
  reg [PW-1:0] pos_mask;
  always @(*) begin
    case (band_i)
      `RDS_BAND_128: pos_mask = 8'h7f;
      `RDS_BAND_256: pos_mask = 8'hff;
      default: pos_mask = 8'h3f;
    endcase
  end

  // Register the broadcast at the array input
  reg cmd_valid_reg;
  reg [`RDS_CMD_W-1:1] cmd_reg;
  always @(posedge clk) begin
    if (!rst_n) cmd_valid_reg <= 1'b0;
    else cmd_valid_reg <= cmd_i[`RDS_CMD_VALID];
    cmd_reg <= cmd_i[`RDS_CMD_W-1:1];
  end

  wire [PW-1:0] cmd_top = cmd_reg[`RDS_CMD_TOP];
  wire [BW-1:0] cmd_nlo = cmd_reg[`RDS_CMD_NLO];
  wire [BW-1:0] cmd_nhe = cmd_reg[`RDS_CMD_NHE];
  wire [PW-1:0] cmd_col0_pos = cmd_reg[`RDS_CMD_COL0_POS];
  wire [PW-1:0] cmd_load_pos = cmd_reg[`RDS_CMD_LOAD_POS];
  wire [PW-1:0] cmd_inj_pos = cmd_reg[`RDS_CMD_INJ_POS];

  // Shared control of the cell stage
  reg b_valid_reg;
  reg b_real_reg;
  reg [`RDS_DIAG_W-1:0] b_d_reg;
  reg [`RDS_RED_W-1:0] b_red_reg;
  reg b_tbw_reg;
  reg [AW-1:0] b_tba_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_real_reg  <= 1'b0;
      b_red_reg   <= {`RDS_RED_W{1'b0}};
      b_tbw_reg   <= 1'b0;
    end else begin
      b_valid_reg <= cmd_valid_reg;
      b_real_reg  <= cmd_valid_reg && cmd_reg[`RDS_CMD_REAL];
      b_red_reg   <= cmd_reg[`RDS_CMD_RED];
      b_tbw_reg   <= cmd_valid_reg && cmd_reg[`RDS_CMD_TBW];
    end
    b_d_reg   <= cmd_reg[`RDS_CMD_D];
    b_tba_reg <= cmd_reg[`RDS_CMD_TBA];
  end

  // Broadcast to the PEs
  // One register drove 128 kept PE inputs through one small inverter, which
  // synthesis did not buffer. Fields with up to two loads in a PE get a copy
  // for each group of eight PEs, and the gaps and boundary lane, with up to 15,
  // a copy in each PE. The copies carry keep, so that synthesis does not join
  // them again.
  wire [GROUPS*2-1:0] mode_copies;
  wire [GROUPS*SW-1:0] bnd_score_copies;
  wire [GROUPS*ROW_W-1:0] prow_copies;
  wire [GROUPS*SYM_W-1:0] tsym_copies;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_copy
      (* keep *) reg [1:0] b_mode_reg;
      (* keep *) reg [SW-1:0] b_bnd_score_reg;
      (* keep *) reg [ROW_W-1:0] b_prow_reg;
      (* keep *) reg [SYM_W-1:0] b_tsym_reg;
      always @(posedge clk) begin
        b_mode_reg <= cmd_reg[`RDS_CMD_MODE];
        b_bnd_score_reg <= cmd_reg[`RDS_CMD_BND_SCORE];
        b_prow_reg <= cmd_reg[`RDS_CMD_PROW];
        b_tsym_reg <= cmd_reg[`RDS_CMD_TSYM];
      end

      assign mode_copies[group*2+:2] = b_mode_reg;
      assign bnd_score_copies[group*SW+:SW] = b_bnd_score_reg;
      assign prow_copies[group*ROW_W+:ROW_W] = b_prow_reg;
      assign tsym_copies[group*SYM_W+:SYM_W] = b_tsym_reg;
    end
  endgenerate

  // Sample stage, one cycle behind the cells
  reg c_valid_reg;
  reg c_real_reg;
  reg [`RDS_DIAG_W-1:0] c_d_reg;
  reg [`RDS_RED_W-1:0] c_red_reg;
  reg c_tbw_reg;
  reg [AW-1:0] c_tba_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      c_real_reg  <= 1'b0;
      c_red_reg   <= {`RDS_RED_W{1'b0}};
      c_tbw_reg   <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
      c_real_reg  <= b_real_reg;
      c_red_reg   <= b_red_reg;
      c_tbw_reg   <= b_tbw_reg && b_real_reg;
    end
    c_d_reg   <= b_d_reg;
    c_tba_reg <= b_tba_reg;
  end

  wire c_sample = c_valid_reg && c_red_reg[`RDS_RED_REAL];
  wire [PW-1:0] c_top = c_red_reg[`RDS_RED_TOP];
  wire [PW-1:0] c_bot = c_red_reg[`RDS_RED_BOT];
  wire c_lrow_ok = c_red_reg[`RDS_RED_LROW_OK];
  wire [PW-1:0] c_lrow_pos = c_red_reg[`RDS_RED_LROW_POS];
  wire c_lcol_ok = c_red_reg[`RDS_RED_LCOL_OK];
  wire [PW-1:0] c_lcol_pos = c_red_reg[`RDS_RED_LCOL_POS];

  // Processing elements
  wire [`RDS_RING_W-1:0] ring[0:PES];
  wire [PES*SW-1:0] pe_score;
  wire [PES-1:0] pe_score_valid;
  wire [PES*DW-1:0] pe_dir;
  wire [PES-1:0] pe_dir_valid;
  wire [PES-1:0] sample_valid;
  wire [PES*PW-1:0] sample_offset;
  wire [PES-1:0] sel_top;
  wire [PES-1:0] sel_bot;
  wire [PES-1:0] sel_lrow;
  wire [PES-1:0] sel_lcol;
  wire [2*PES-1:0] kind_next;
  wire [PES-1:0] up_ok_next;
  wire [PES-1:0] left_ok_next;
  wire [PES-1:0] diag_ok_next;
  wire [PES-1:0] load_next;
  wire [PES-1:0] inject_next;
  wire [PES*4*GAP_W-1:0] gaps_copies;
  wire [PES*LANE_W-1:0] bnd_lane_copies;
  assign ring[0] = ring_i;

  // Register the per-PE controls. The advance bits are one register per PE, so
  // the hold reaches every PE from its own flop in the same cycle.
  reg [  PES-1:0] advance_reg;
  reg [2*PES-1:0] kind_reg;
  reg [  PES-1:0] up_ok_reg;
  reg [  PES-1:0] left_ok_reg;
  reg [  PES-1:0] diag_ok_reg;
  reg [  PES-1:0] load_reg;
  reg [  PES-1:0] inject_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      advance_reg <= {PES{1'b0}};
      kind_reg <= {PES{`RDS_CELL_IDLE}};
      up_ok_reg <= {PES{1'b1}};
      left_ok_reg <= {PES{1'b1}};
      diag_ok_reg <= {PES{1'b1}};
      load_reg <= {PES{1'b0}};
      inject_reg <= {PES{1'b0}};
    end else begin
      advance_reg <= {PES{cmd_valid_reg}};
      kind_reg <= kind_next;
      up_ok_reg <= up_ok_next;
      left_ok_reg <= left_ok_next;
      diag_ok_reg <= diag_ok_next;
      load_reg <= load_next;
      inject_reg <= inject_next;
    end
  end

  genvar k;
  generate
    for (k = 0; k < PES; k = k + 1) begin : g_pe
      localparam [5:0] INDEX = k;
      localparam integer GROUP = k / GROUP_PES;
      wire [PW-1:0] group_pos = {position_i, INDEX} & pos_mask;

      // Decode the cell of the next cycle
      wire [PW-1:0] offset = (group_pos - cmd_top) & pos_mask;
      wire normal = ({1'b0, offset} >= cmd_nlo) && ({1'b0, offset} < cmd_nhe);
      wire bnd_row = cmd_reg[`RDS_CMD_ROW0_OK] && (group_pos == {PW{1'b0}});
      wire bnd_col = cmd_reg[`RDS_CMD_COL0_OK] && (group_pos == cmd_col0_pos);
      wire is_top = (offset == {PW{1'b0}});
      wire is_bot = (offset == pos_mask);
      reg [1:0] kind;
      always @(*) begin
        if (normal) kind = `RDS_CELL_NORMAL;
        else if (bnd_row) kind = `RDS_CELL_BND_ROW;
        else if (bnd_col) kind = `RDS_CELL_BND_COL;
        else kind = `RDS_CELL_IDLE;
      end

      assign kind_next[2*k+:2] = kind;
      assign up_ok_next[k] = !(is_top && cmd_reg[`RDS_CMD_MASK_UP]);
      assign left_ok_next[k] = !(is_bot && cmd_reg[`RDS_CMD_MASK_LEFT]);
      assign diag_ok_next[k] = !((is_top && cmd_reg[`RDS_CMD_MASK_DTOP]) ||
                                 (is_bot && cmd_reg[`RDS_CMD_MASK_DBOT]));
      assign load_next[k] = cmd_reg[`RDS_CMD_LOAD] && (group_pos == cmd_load_pos);
      assign inject_next[k] = cmd_reg[`RDS_CMD_INJ] && (group_pos == cmd_inj_pos);

      // Copy the gaps and boundary lane for this PE
      (* keep *)reg [4*GAP_W-1:0] b_gaps_reg;
      (* keep *)reg [ LANE_W-1:0] b_bnd_lane_reg;
      always @(posedge clk) begin
        b_gaps_reg <= {
          cmd_reg[`RDS_CMD_E2], cmd_reg[`RDS_CMD_Q2], cmd_reg[`RDS_CMD_E1], cmd_reg[`RDS_CMD_Q1]
        };
        b_bnd_lane_reg <= cmd_reg[`RDS_CMD_BND_LANE];
      end

      assign gaps_copies[k*4*GAP_W+:4*GAP_W]   = b_gaps_reg;
      assign bnd_lane_copies[k*LANE_W+:LANE_W] = b_bnd_lane_reg;

      rds_pe u_pe (
          .clk          (clk),
          .rst_n        (rst_n),
          .mode_i       (mode_copies[GROUP*2+:2]),
          .gap_q1_i     (gaps_copies[(4*k+0)*GAP_W+:GAP_W]),
          .gap_e1_i     (gaps_copies[(4*k+1)*GAP_W+:GAP_W]),
          .gap_q2_i     (gaps_copies[(4*k+2)*GAP_W+:GAP_W]),
          .gap_e2_i     (gaps_copies[(4*k+3)*GAP_W+:GAP_W]),
          .advance_i    (advance_reg[k]),
          .cell_kind_i  (kind_reg[2*k+:2]),
          .up_ok_i      (up_ok_reg[k]),
          .left_ok_i    (left_ok_reg[k]),
          .diag_ok_i    (diag_ok_reg[k]),
          .bnd_lane_i   (bnd_lane_copies[k*LANE_W+:LANE_W]),
          .bnd_score_i  (bnd_score_copies[GROUP*SW+:SW]),
          .load_row_i   (load_reg[k]),
          .prow_i       (prow_copies[GROUP*ROW_W+:ROW_W]),
          .inject_t_i   (inject_reg[k]),
          .tsym_i       (tsym_copies[GROUP*SYM_W+:SYM_W]),
          .ring_i       (ring[k]),
          .ring_o       (ring[k+1]),
          .score_o      (pe_score[k*SW+:SW]),
          .score_valid_o(pe_score_valid[k]),
          .dir_o        (pe_dir[k*DW+:DW]),
          .dir_valid_o  (pe_dir_valid[k])
      );

      // Place the sampled score in the band
      assign sample_valid[k] = c_sample && pe_score_valid[k];
      assign sample_offset[k*PW+:PW] = (group_pos - c_top) & pos_mask;
      assign sel_top[k] = (group_pos == c_top);
      assign sel_bot[k] = (group_pos == c_bot);
      assign sel_lrow[k] = c_lrow_ok && (group_pos == c_lrow_pos);
      assign sel_lcol[k] = c_lcol_ok && (group_pos == c_lcol_pos);

      // Direction byte of an in-matrix cell
      assign dir_bytes_o[k*DW+:DW] = pe_dir_valid[k] ? pe_dir[k*DW+:DW] : {DW{1'b0}};
    end
  endgenerate

  assign ring_o = ring[PES];
  assign dir_valid_o = c_valid_reg && c_real_reg;
  assign dir_d_o = c_d_reg;
  assign dir_we_o = c_tbw_reg;
  assign dir_addr_o = c_tba_reg;

  // Pick the edge, last-row and last-column cells
  reg top_v;
  reg bot_v;
  reg lrow_v;
  reg lcol_v;
  reg [SW-1:0] top_s;
  reg [SW-1:0] bot_s;
  reg [SW-1:0] lrow_s;
  reg [SW-1:0] lcol_s;
  integer i;
  always @(*) begin
    top_v  = 1'b0;
    bot_v  = 1'b0;
    lrow_v = 1'b0;
    lcol_v = 1'b0;
    top_s  = {SW{1'b0}};
    bot_s  = {SW{1'b0}};
    lrow_s = {SW{1'b0}};
    lcol_s = {SW{1'b0}};
    for (i = 0; i < PES; i = i + 1) begin
      top_v  = top_v | (sel_top[i] & sample_valid[i]);
      bot_v  = bot_v | (sel_bot[i] & sample_valid[i]);
      lrow_v = lrow_v | (sel_lrow[i] & sample_valid[i]);
      lcol_v = lcol_v | (sel_lcol[i] & sample_valid[i]);
      top_s  = top_s | ({SW{sel_top[i]}} & pe_score[i*SW+:SW]);
      bot_s  = bot_s | ({SW{sel_bot[i]}} & pe_score[i*SW+:SW]);
      lrow_s = lrow_s | ({SW{sel_lrow[i]}} & pe_score[i*SW+:SW]);
      lcol_s = lcol_s | ({SW{sel_lcol[i]}} & pe_score[i*SW+:SW]);
    end
  end

  // Reduce 64 cells to 16
  wire [L1-1:0] l1_v;
  wire [L1*SW-1:0] l1_s;
  wire [L1*PW-1:0] l1_o;
  wire [L1*3-1:0] l1_n;
  genvar g;
  generate
    for (g = 0; g < L1; g = g + 1) begin : g_l1
      rds_max4 u_max (
          .valid_i (sample_valid[4*g+:4]),
          .score_i (pe_score[4*g*SW+:4*SW]),
          .offset_i(sample_offset[4*g*PW+:4*PW]),
          .valid_o (l1_v[g]),
          .score_o (l1_s[g*SW+:SW]),
          .offset_o(l1_o[g*PW+:PW])
      );
      assign l1_n[g*3+:3] = {2'b00, sample_valid[4*g]} + {2'b00, sample_valid[4*g+1]} +
          {2'b00, sample_valid[4*g+2]} + {2'b00, sample_valid[4*g+3]};
    end
  endgenerate

  reg d1_valid_reg;
  reg [`RDS_TAG_W-1:0] d1_tag_reg;
  reg [L1-1:0] d1_v_reg;
  reg [L1*SW-1:0] d1_s_reg;
  reg [L1*PW-1:0] d1_o_reg;
  reg [L1*3-1:0] d1_n_reg;
  reg d1_top_v_reg;
  reg d1_bot_v_reg;
  reg d1_lrow_v_reg;
  reg d1_lcol_v_reg;
  reg [SW-1:0] d1_top_s_reg;
  reg [SW-1:0] d1_bot_s_reg;
  reg [SW-1:0] d1_lrow_s_reg;
  reg [SW-1:0] d1_lcol_s_reg;
  always @(posedge clk) begin
    if (!rst_n) d1_valid_reg <= 1'b0;
    else d1_valid_reg <= c_sample;
    d1_tag_reg <= c_red_reg[`RDS_RED_TAG];
    d1_v_reg <= l1_v;
    d1_s_reg <= l1_s;
    d1_o_reg <= l1_o;
    d1_n_reg <= l1_n;
    d1_top_v_reg <= top_v;
    d1_bot_v_reg <= bot_v;
    d1_lrow_v_reg <= lrow_v;
    d1_lcol_v_reg <= lcol_v;
    d1_top_s_reg <= top_s;
    d1_bot_s_reg <= bot_s;
    d1_lrow_s_reg <= lrow_s;
    d1_lcol_s_reg <= lcol_s;
  end

  // Send the edge scores ahead for steering
  reg [`RDS_EDGE_W-1:0] edge_bundle;
  always @(*) begin
    edge_bundle = {`RDS_EDGE_W{1'b0}};
    edge_bundle[`RDS_EDGE_VALID] = d1_valid_reg;
    edge_bundle[`RDS_EDGE_JID] = d1_tag_reg[`RDS_TAG_JID];
    edge_bundle[`RDS_EDGE_SLOT] = d1_tag_reg[`RDS_TAG_SLOT];
    edge_bundle[`RDS_EDGE_TOP_V] = d1_top_v_reg;
    edge_bundle[`RDS_EDGE_TOP_S] = d1_top_s_reg;
    edge_bundle[`RDS_EDGE_BOT_V] = d1_bot_v_reg;
    edge_bundle[`RDS_EDGE_BOT_S] = d1_bot_s_reg;
  end
  assign edge_o = edge_bundle;

  // Reduce 16 to 4
  wire [L2-1:0] l2_v;
  wire [L2*SW-1:0] l2_s;
  wire [L2*PW-1:0] l2_o;
  wire [L2*5-1:0] l2_n;
  generate
    for (g = 0; g < L2; g = g + 1) begin : g_l2
      rds_max4 u_max (
          .valid_i (d1_v_reg[4*g+:4]),
          .score_i (d1_s_reg[4*g*SW+:4*SW]),
          .offset_i(d1_o_reg[4*g*PW+:4*PW]),
          .valid_o (l2_v[g]),
          .score_o (l2_s[g*SW+:SW]),
          .offset_o(l2_o[g*PW+:PW])
      );
      assign l2_n[g*5+:5] = {2'b00, d1_n_reg[12*g+:3]} + {2'b00, d1_n_reg[12*g+3+:3]} +
          {2'b00, d1_n_reg[12*g+6+:3]} + {2'b00, d1_n_reg[12*g+9+:3]};
    end
  endgenerate

  reg d2_valid_reg;
  reg [`RDS_TAG_W-1:0] d2_tag_reg;
  reg [L2-1:0] d2_v_reg;
  reg [L2*SW-1:0] d2_s_reg;
  reg [L2*PW-1:0] d2_o_reg;
  reg [L2*5-1:0] d2_n_reg;
  reg d2_lrow_v_reg;
  reg d2_lcol_v_reg;
  reg [SW-1:0] d2_lrow_s_reg;
  reg [SW-1:0] d2_lcol_s_reg;
  always @(posedge clk) begin
    if (!rst_n) d2_valid_reg <= 1'b0;
    else d2_valid_reg <= d1_valid_reg;
    d2_tag_reg <= d1_tag_reg;
    d2_v_reg <= l2_v;
    d2_s_reg <= l2_s;
    d2_o_reg <= l2_o;
    d2_n_reg <= l2_n;
    d2_lrow_v_reg <= d1_lrow_v_reg;
    d2_lcol_v_reg <= d1_lcol_v_reg;
    d2_lrow_s_reg <= d1_lrow_s_reg;
    d2_lcol_s_reg <= d1_lcol_s_reg;
  end

  // Reduce 4 to 1
  wire l3_v;
  wire [SW-1:0] l3_s;
  wire [PW-1:0] l3_o;
  wire [6:0] l3_n = {2'b00, d2_n_reg[0+:5]} + {2'b00, d2_n_reg[5+:5]} +
      {2'b00, d2_n_reg[10+:5]} + {2'b00, d2_n_reg[15+:5]};
  rds_max4 u_max3 (
      .valid_i (d2_v_reg),
      .score_i (d2_s_reg),
      .offset_i(d2_o_reg),
      .valid_o (l3_v),
      .score_o (l3_s),
      .offset_o(l3_o)
  );

  reg part_valid_reg;
  reg [`RDS_PRT_W-1:1] part_data;
  reg [`RDS_PRT_W-1:1] part_data_reg;
  always @(*) begin
    part_data = {(`RDS_PRT_W - 1) {1'b0}};
    part_data[`RDS_PRT_TAG] = d2_tag_reg;
    part_data[`RDS_PRT_COUNT] = l3_n;
    part_data[`RDS_PRT_MAX_V] = l3_v;
    part_data[`RDS_PRT_MAX_S] = l3_s;
    part_data[`RDS_PRT_MAX_O] = l3_o;
    part_data[`RDS_PRT_LROW_V] = d2_lrow_v_reg;
    part_data[`RDS_PRT_LROW_S] = d2_lrow_s_reg;
    part_data[`RDS_PRT_LCOL_V] = d2_lcol_v_reg;
    part_data[`RDS_PRT_LCOL_S] = d2_lcol_s_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) part_valid_reg <= 1'b0;
    else part_valid_reg <= d2_valid_reg;
    part_data_reg <= part_data;
  end
  assign part_o = {part_data_reg, part_valid_reg};

endmodule
