// Feeder screening of slot jobs

`include "rds_defs.vh"

module rds_feeder_screen #(
    parameter BEAT_ADDR_W = `RDS_AXI_ADDR_W - 4,
    parameter BEATS_W     = 11
) (
    input wire clk,
    input wire rst_n,

    // Slot set-up at dispatch
    input wire                    load_i,
    input wire                    load_slot_i,
    input wire                    load_screen_i,
    input wire [`RDS_LIMIT_W-1:0] load_limit_i,
    input wire                    load_query_long_i,
    input wire                    load_at_once_i,
    input wire [             1:0] load_band_i,
    input wire                    load_alpha_i,
    input wire [ BEAT_ADDR_W-1:0] q_load_beat_addr_i,
    input wire [     BEATS_W-1:0] q_load_beats_i,
    input wire [             3:0] q_load_lane_i,
    input wire [             1:0] q_load_sub_i,
    input wire [`RDS_COORD_W-1:0] q_load_inwin_i,
    input wire [`RDS_COORD_W-1:0] q_load_len_i,
    input wire [ BEAT_ADDR_W-1:0] t_load_beat_addr_i,
    input wire [     BEATS_W-1:0] t_load_beats_i,
    input wire [             3:0] t_load_lane_i,
    input wire [             1:0] t_load_sub_i,
    input wire [`RDS_COORD_W-1:0] t_load_inwin_i,
    input wire [`RDS_COORD_W-1:0] t_load_len_i,

    // Slot events: the older unstarted slot, drops, and first beats in place
    input wire       older_slot_i,
    input wire [1:0] cut_i,
    input wire [1:0] primed_i,

    // Verdicts of the slots
    output wire [                    1:0] hold_o,
    output wire [                    1:0] screening_o,
    output wire [                    1:0] filter_o,
    output wire [                    1:0] screened_o,
    output wire [                    1:0] incomplete_o,
    output wire [2*`RDS_SCREEN_BOUND_W-1:0] bound_o,

    // Screening reads
    output wire                       req_valid_o,
    input  wire                       req_ready_i,
    output wire [`RDS_AXI_ADDR_W-1:0] req_addr_o,
    output wire [               15:0] req_len_o,
    input  wire                       rsp_valid_i,
    output wire                       rsp_ready_o,
    input  wire [`RDS_AXI_DATA_W-1:0] rsp_data_i,
    input  wire                       rsp_err_i,
    input  wire                       rsp_last_i
);

  localparam SLOTS = 2;
  localparam BOUND_W = `RDS_SCREEN_BOUND_W;
  localparam SETUP_W = BEAT_ADDR_W + BEATS_W + 4 + 2 + 2 * `RDS_COORD_W;

  // Screening state of each slot
  reg [SLOTS-1:0] screen_reg;
  reg [SLOTS-1:0] wait_reg;
  reg [SLOTS-1:0] pass_reg;
  reg [SLOTS-1:0] incomplete_reg;
  reg [SLOTS-1:0] filter_reg;
  reg [SLOTS*BOUND_W-1:0] bound_reg;

  // Job of each slot as the prefilter and the reads see it
  reg [SLOTS*2-1:0] band_reg;
  reg [SLOTS-1:0] alpha_reg;
  reg [SLOTS-1:0] at_once_reg;
  reg [SLOTS*`RDS_LIMIT_W-1:0] limit_reg;
  reg [SLOTS*SETUP_W-1:0] long_reg;
  reg [SLOTS*SETUP_W-1:0] short_reg;

  // Slot that the prefilter screens
  reg active_reg;
  reg active_slot_reg;

  // Prefilter ports
  wire pf_start_ready;
  wire pf_want;
  wire pf_verdict_valid;
  wire pf_verdict_filtered;
  wire pf_verdict_incomplete;
  wire [BOUND_W-1:0] pf_verdict_bound;
  wire [1:0] sym_valid;
  wire [1:0] sym_ready;
  wire [8*`RDS_SYM_W-1:0] sym;
  wire [7:0] sym_bad;
  wire reads_live;

  // Screen the older waiting job first, once the last one has let go
  wire pick_slot = wait_reg[older_slot_i] ? older_slot_i : !older_slot_i;
  wire start_valid = !active_reg && !reads_live && (wait_reg != {SLOTS{1'b0}}) && !cut_i[pick_slot];
  wire start_take = start_valid && pf_start_ready;

  // A drop of the screened job aborts the walk, and its verdict is then lost
  wire abort = active_reg && cut_i[active_slot_reg];
  wire verdict_take = pf_verdict_valid && !abort;

  // Set-up of the picked slot
  wire [SETUP_W-1:0] long_setup = long_reg[pick_slot*SETUP_W+:SETUP_W];
  wire [SETUP_W-1:0] short_setup = short_reg[pick_slot*SETUP_W+:SETUP_W];
  wire [`RDS_COORD_W-1:0] long_len = long_setup[`RDS_COORD_W-1:0];
  wire [`RDS_COORD_W-1:0] short_len = short_setup[`RDS_COORD_W-1:0];

  // Both streams of a slot job in one word, on the axes of the prefilter
  wire [SETUP_W-1:0] q_setup = {
    q_load_beat_addr_i, q_load_beats_i, q_load_lane_i, q_load_sub_i, q_load_inwin_i, q_load_len_i
  };
  wire [SETUP_W-1:0] t_setup = {
    t_load_beat_addr_i, t_load_beats_i, t_load_lane_i, t_load_sub_i, t_load_inwin_i, t_load_len_i
  };

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      screen_reg <= {SLOTS{1'b0}};
      wait_reg <= {SLOTS{1'b0}};
      pass_reg <= {SLOTS{1'b0}};
      incomplete_reg <= {SLOTS{1'b0}};
      filter_reg <= {SLOTS{1'b0}};
      bound_reg <= {(SLOTS * BOUND_W) {1'b0}};
      active_reg <= 1'b0;
      active_slot_reg <= 1'b0;
    end else begin
      filter_reg <= {SLOTS{1'b0}};

      // Forget a dropped job that waits to be screened
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (cut_i[s]) wait_reg[s] <= 1'b0;
      end

      // Start the walk
      if (start_take) begin
        active_reg <= 1'b1;
        active_slot_reg <= pick_slot;
        wait_reg[pick_slot] <= 1'b0;
      end

      // End it on an abort or a verdict
      if (abort) begin
        active_reg <= 1'b0;
      end else if (verdict_take) begin
        active_reg <= 1'b0;
        bound_reg[active_slot_reg*BOUND_W+:BOUND_W] <= pf_verdict_bound;
        incomplete_reg[active_slot_reg] <= pf_verdict_incomplete;
        if (pf_verdict_filtered) filter_reg[active_slot_reg] <= 1'b1;
        else pass_reg[active_slot_reg] <= 1'b1;
      end

      // Take a new job into its slot
      if (load_i) begin
        screen_reg[load_slot_i] <= load_screen_i;
        wait_reg[load_slot_i] <= load_screen_i;
        pass_reg[load_slot_i] <= 1'b0;
        incomplete_reg[load_slot_i] <= 1'b0;
        bound_reg[load_slot_i*BOUND_W+:BOUND_W] <= {BOUND_W{1'b0}};
      end
    end
  end

  // Job payloads need no reset
  always @(posedge clk) begin
    if (load_i) begin
      band_reg[load_slot_i*2+:2] <= load_band_i;
      alpha_reg[load_slot_i] <= load_alpha_i;
      at_once_reg[load_slot_i] <= load_at_once_i;
      limit_reg[load_slot_i*`RDS_LIMIT_W+:`RDS_LIMIT_W] <= load_limit_i;
      long_reg[load_slot_i*SETUP_W+:SETUP_W] <= load_query_long_i ? q_setup : t_setup;
      short_reg[load_slot_i*SETUP_W+:SETUP_W] <= load_query_long_i ? t_setup : q_setup;
    end
  end

  rds_prefilter u_prefilter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start_valid_i       (start_valid),
      .start_ready_o       (pf_start_ready),
      .start_band_i        (band_reg[pick_slot*2+:2]),
      .start_alpha_i       (alpha_reg[pick_slot]),
      .start_long_len_i    (long_len),
      .start_short_len_i   (short_len),
      .start_limit_i       (limit_reg[pick_slot*`RDS_LIMIT_W+:`RDS_LIMIT_W]),
      .abort_i             (abort),
      .long_valid_i        (sym_valid[0]),
      .long_ready_o        (sym_ready[0]),
      .long_sym_i          (sym[0+:4*`RDS_SYM_W]),
      .long_bad_i          (sym_bad[3:0]),
      .short_valid_i       (sym_valid[1]),
      .short_ready_o       (sym_ready[1]),
      .short_sym_i         (sym[4*`RDS_SYM_W+:4*`RDS_SYM_W]),
      .short_bad_i         (sym_bad[7:4]),
      .want_o              (pf_want),
      .verdict_valid_o     (pf_verdict_valid),
      .verdict_ready_i     (!abort),
      .verdict_filtered_o  (pf_verdict_filtered),
      .verdict_incomplete_o(pf_verdict_incomplete),
      .verdict_bound_o     (pf_verdict_bound)
  );

  // Read nothing for a job that its length difference filters
  localparam ADDR_AT = SETUP_W - BEAT_ADDR_W;
  localparam BEATS_AT = ADDR_AT - BEATS_W;
  localparam LANE_AT = BEATS_AT - 4;
  localparam SUB_AT = LANE_AT - 2;
  localparam INWIN_AT = SUB_AT - `RDS_COORD_W;

  rds_feeder_screen_reads #(
      .BEAT_ADDR_W(BEAT_ADDR_W),
      .BEATS_W    (BEATS_W)
  ) u_reads (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_i          (start_take && !at_once_reg[pick_slot]),
      .start_alpha_i    (alpha_reg[pick_slot]),
      .start_beat_addr_i({short_setup[ADDR_AT+:BEAT_ADDR_W], long_setup[ADDR_AT+:BEAT_ADDR_W]}),
      .start_beats_i    ({short_setup[BEATS_AT+:BEATS_W], long_setup[BEATS_AT+:BEATS_W]}),
      .start_lane_i     ({short_setup[LANE_AT+:4], long_setup[LANE_AT+:4]}),
      .start_sub_i      ({short_setup[SUB_AT+:2], long_setup[SUB_AT+:2]}),
      .start_inwin_i    ({short_setup[INWIN_AT+:`RDS_COORD_W], long_setup[INWIN_AT+:`RDS_COORD_W]}),
      .start_len_i      ({short_len, long_len}),
      .stop_i           (abort || verdict_take),
      .want_i           (pf_want),
      .live_o           (reads_live),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_addr_o       (req_addr_o),
      .req_len_o        (req_len_o),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_ready_o      (rsp_ready_o),
      .rsp_data_i       (rsp_data_i),
      .rsp_err_i        (rsp_err_i),
      .rsp_last_i       (rsp_last_i),
      .sym_valid_o      (sym_valid),
      .sym_ready_i      (sym_ready),
      .sym_o            (sym),
      .sym_bad_o        (sym_bad)
  );

  // A screened job may start once it has passed and its first beats are in
  assign hold_o = screen_reg & ~(pass_reg & primed_i);
  assign screening_o = wait_reg | ({active_slot_reg, !active_slot_reg} & {2{active_reg}});
  assign filter_o = filter_reg;
  assign screened_o = screen_reg;
  assign incomplete_o = incomplete_reg;
  assign bound_o = bound_reg;

endmodule
