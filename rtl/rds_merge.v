// Group reduction merge and summary

`include "rds_defs.vh"
`include "rds_core_defs.vh"

module rds_merge #(
    parameter integer LEADER = 0
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   lead_i,
    input  wire [                            3:0] member_i,
    input  wire [ `RDS_NUM_ARRAYS*`RDS_PRT_W-1:0] part_i,
    input  wire [`RDS_NUM_ARRAYS*`RDS_EDGE_W-1:0] edge_i,
    input  wire [             4*`RDS_COORD_W-1:0] size_store_i,
    output wire                                   steer_valid_o,
    output wire [                            1:0] steer_jid_o,
    output wire [                            3:0] steer_slot_o,
    output wire                                   steer_both_o,
    output wire                                   steer_gt_o,
    output wire                                   steer_lt_o,
    output wire                                   ads_valid_o,
    output wire [                 `RDS_ADS_W-1:0] ads_o
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer SW = `RDS_SCORE_W;
  localparam integer PW = `RDS_POS_W;
  localparam integer XW = `RDS_COORD_W;

  // Unpack the member arrays
  wire [`RDS_PRT_W-1:0] part[0:ARRAYS-1];
  wire [`RDS_EDGE_W-1:0] edges[0:ARRAYS-1];
  wire [ARRAYS-1:0] max_v;
  wire [ARRAYS*SW-1:0] max_s;
  wire [ARRAYS*PW-1:0] max_o;
  genvar u;
  generate
    for (u = 0; u < ARRAYS; u = u + 1) begin : g_unpack
      assign part[u] = part_i[u*`RDS_PRT_W+:`RDS_PRT_W];
      assign edges[u] = edge_i[u*`RDS_EDGE_W+:`RDS_EDGE_W];
      assign max_v[u] = member_i[u] && part[u][`RDS_PRT_MAX_V];
      assign max_s[u*SW+:SW] = part[u][`RDS_PRT_MAX_S];
      assign max_o[u*PW+:PW] = part[u][`RDS_PRT_MAX_O];
    end
  endgenerate

  // Gather counts and single cells
  reg [8:0] count;
  reg lrow_v;
  reg lcol_v;
  reg [SW-1:0] lrow_s;
  reg [SW-1:0] lcol_s;
  reg top_v;
  reg bot_v;
  reg [SW-1:0] top_s;
  reg [SW-1:0] bot_s;
  integer a;
  always @(*) begin
    count  = 9'd0;
    lrow_v = 1'b0;
    lcol_v = 1'b0;
    lrow_s = {SW{1'b0}};
    lcol_s = {SW{1'b0}};
    top_v  = 1'b0;
    bot_v  = 1'b0;
    top_s  = {SW{1'b0}};
    bot_s  = {SW{1'b0}};
    for (a = 0; a < ARRAYS; a = a + 1) begin
      if (member_i[a]) begin
        count = count + {2'b00, part[a][`RDS_PRT_COUNT]};
        if (part[a][`RDS_PRT_LROW_V]) begin
          lrow_v = 1'b1;
          lrow_s = part[a][`RDS_PRT_LROW_S];
        end
        if (part[a][`RDS_PRT_LCOL_V]) begin
          lcol_v = 1'b1;
          lcol_s = part[a][`RDS_PRT_LCOL_S];
        end
        if (edges[a][`RDS_EDGE_TOP_V]) begin
          top_v = 1'b1;
          top_s = edges[a][`RDS_EDGE_TOP_S];
        end
        if (edges[a][`RDS_EDGE_BOT_V]) begin
          bot_v = 1'b1;
          bot_s = edges[a][`RDS_EDGE_BOT_S];
        end
      end
    end
  end

  // Merge the array maxima
  wire merged_v;
  wire [SW-1:0] merged_s;
  wire [PW-1:0] merged_o;
  rds_max4 u_max (
      .valid_i (max_v),
      .score_i (max_s),
      .offset_i(max_o),
      .valid_o (merged_v),
      .score_o (merged_s),
      .offset_o(merged_o)
  );

  wire own_valid = part[LEADER][`RDS_PRT_VALID];
  // The summary carries only the epoch, the low bit of the job number
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`RDS_TAG_W-1:0] own_tag = part[LEADER][`RDS_PRT_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire own_edge_valid = edges[LEADER][`RDS_EDGE_VALID];
  wire [1:0] own_edge_jid = edges[LEADER][`RDS_EDGE_JID];
  wire [3:0] own_edge_slot = edges[LEADER][`RDS_EDGE_SLOT];

  // Steering compare
  reg steer_valid_reg;
  reg [1:0] steer_jid_reg;
  reg [3:0] steer_slot_reg;
  reg steer_both_reg;
  reg steer_gt_reg;
  reg steer_lt_reg;
  always @(posedge clk) begin
    if (!rst_n) steer_valid_reg <= 1'b0;
    else steer_valid_reg <= lead_i && own_edge_valid;
    steer_jid_reg  <= own_edge_jid;
    steer_slot_reg <= own_edge_slot;
    steer_both_reg <= top_v && bot_v;
    steer_gt_reg   <= $signed(top_s) > $signed(bot_s);
    steer_lt_reg   <= $signed(top_s) < $signed(bot_s);
  end

  // Merge stage
  reg e_valid_reg;
  reg e_epoch_reg;
  reg e_last_reg;
  reg e_trap_reg;
  reg [`RDS_DIAG_W-1:0] e_d_reg;
  reg [`RDS_COORD_W-1:0] e_lo_reg;
  reg [8:0] e_count_reg;
  reg [SW-1:0] e_max_s_reg;
  reg [PW-1:0] e_max_o_reg;
  reg e_lrow_v_reg;
  reg e_lcol_v_reg;
  reg [SW-1:0] e_lrow_s_reg;
  reg [SW-1:0] e_lcol_s_reg;
  always @(posedge clk) begin
    if (!rst_n) e_valid_reg <= 1'b0;
    else e_valid_reg <= lead_i && own_valid;
    e_epoch_reg <= own_tag[0];
    e_last_reg <= own_tag[`RDS_TAG_LAST];
    e_trap_reg <= own_tag[`RDS_TAG_TRAP];
    e_d_reg <= own_tag[`RDS_TAG_D];
    e_lo_reg <= own_tag[`RDS_TAG_LO];
    e_count_reg <= merged_v ? count : 9'd0;
    e_max_s_reg <= merged_s;
    e_max_o_reg <= merged_o;
    e_lrow_v_reg <= lrow_v;
    e_lcol_v_reg <= lcol_v;
    e_lrow_s_reg <= lrow_s;
    e_lcol_s_reg <= lcol_s;
  end

  // Lengths of the merged anti-diagonal's job
  wire [2*XW-1:0] size = e_epoch_reg ? size_store_i[2*XW+:2*XW] : size_store_i[0+:2*XW];
  wire [XW-1:0] job_m = size[0+:XW];
  wire [XW-1:0] job_n = size[XW+:XW];
  wire [XW-1:0] e_d = e_d_reg;
  wire [XW-1:0] e_lo = e_lo_reg;
  wire [XW-1:0] e_l = e_d + 16'd2;
  wire [XW-1:0] e_offset = {{(XW - PW) {1'b0}}, e_max_o_reg};

  // Build the summary
  reg ads_valid_reg;
  reg [`RDS_ADS_W-1:0] ads_reg;
  always @(posedge clk) begin
    if (!rst_n) ads_valid_reg <= 1'b0;
    else ads_valid_reg <= e_valid_reg;
    ads_reg[`RDS_ADS_D] <= e_d;
    ads_reg[`RDS_ADS_ANY] <= (e_count_reg != 9'd0);
    ads_reg[`RDS_ADS_MAX] <= e_max_s_reg;
    ads_reg[`RDS_ADS_MAX_I] <= e_lo + e_offset;
    ads_reg[`RDS_ADS_MAX_J] <= e_l - e_lo - e_offset;
    ads_reg[`RDS_ADS_LROW_OK] <= e_lrow_v_reg;
    ads_reg[`RDS_ADS_LROW] <= e_lrow_s_reg;
    ads_reg[`RDS_ADS_LROW_J] <= e_l - job_m;
    ads_reg[`RDS_ADS_LCOL_OK] <= e_lcol_v_reg;
    ads_reg[`RDS_ADS_LCOL] <= e_lcol_s_reg;
    ads_reg[`RDS_ADS_LCOL_I] <= e_l - job_n;
    ads_reg[`RDS_ADS_LAST] <= e_last_reg;
    ads_reg[`RDS_ADS_CELLS] <= e_count_reg;
    ads_reg[`RDS_ADS_EPOCH] <= e_epoch_reg;
    ads_reg[`RDS_ADS_TRAP] <= e_trap_reg;
  end

  assign steer_valid_o = steer_valid_reg;
  assign steer_jid_o = steer_jid_reg;
  assign steer_slot_o = steer_slot_reg;
  assign steer_both_o = steer_both_reg;
  assign steer_gt_o = steer_gt_reg;
  assign steer_lt_o = steer_lt_reg;
  assign ads_valid_o = ads_valid_reg;
  assign ads_o = ads_reg;

endmodule
