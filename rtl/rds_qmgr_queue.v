// Queue state and rings

`include "rds_defs.vh"

module rds_qmgr_queue #(
    parameter integer QUEUE = 0
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  block_enable_i,
    input  wire [               `RDS_PART_W-1:0] part_i,
    input  wire [                           1:0] home_i,
    input  wire [                           1:0] steer_i,
    input  wire                                  steer_pending_i,
    input  wire                                  wr_en_i,
    input  wire [               `RDS_QREG_W-1:0] wr_offset_i,
    input  wire [          `RDS_AXIL_DATA_W-1:0] wr_data_i,
    input  wire [               `RDS_QREG_W-1:0] rd_offset_i,
    output reg  [          `RDS_AXIL_DATA_W-1:0] rd_data_o,
    input  wire                                  pick_i,
    input  wire                                  disp_valid_i,
    input  wire [               `RDS_DISP_W-1:0] disp_status_i,
    input  wire [                `RDS_IDX_W-1:0] disp_index_i,
    input  wire [                `RDS_IDX_W-1:0] disp_seq_i,
    input  wire [                           1:0] disp_band_i,
    input  wire                                  disp_squashed_i,
    input  wire                                  desc_drop_i,
    input  wire                                  start_valid_i,
    input  wire [                `RDS_IDX_W-1:0] start_seq_i,
    input  wire                                  back_i,
    input  wire                                  done_valid_i,
    input  wire [                `RDS_IDX_W-1:0] done_seq_i,
    input  wire                                  done_err_i,
    input  wire                                  done_trap_i,
    input  wire                                  halt_i,
    input  wire [                `RDS_IDX_W-1:0] halt_index_i,
    input  wire [                `RDS_IDX_W-1:0] halt_seq_i,
    input  wire                                  halting_i,
    input  wire                                  halting_pick_i,
    input  wire                                  halting_squash_i,
    input  wire                                  halting_start_i,
    input  wire [           `RDS_NUM_ARRAYS-1:0] halting_feed_i,
    input  wire                                  halted_i,
    input  wire [                `RDS_IDX_W-1:0] halt_squash_seq_i,
    input  wire [          `RDS_AXIL_DATA_W-1:0] trap_info_i,
    input  wire [          `RDS_AXIL_DATA_W-1:0] trap_pos_i,
    input  wire [          `RDS_AXIL_DATA_W-1:0] trap_score_i,
    output wire                                  eligible_o,
    output wire                                  fits_o,
    output wire [                           1:0] leader_o,
    output wire [                `RDS_IDX_W-1:0] fetch_index_o,
    output wire [                `RDS_IDX_W-1:0] fetch_seq_o,
    output wire [              `RDS_QBASE_W-1:0] desc_base_o,
    output wire [                `RDS_IDX_W-1:0] desc_slot_o,
    output wire [              `RDS_QBASE_W-1:0] cpl_base_o,
    output wire [         `RDS_QRING_LOG2_W-1:0] cpl_size_o,
    output wire [                `RDS_IDX_W-1:0] cpl_prod_o,
    output wire                                  squash_o,
    output wire [                `RDS_IDX_W-1:0] squash_seq_o,
    output wire                                  pick_back_o,
    output wire [                `RDS_IDX_W-1:0] pick_back_seq_o,
    output wire [           `RDS_NUM_ARRAYS-1:0] feed_squash_o,
    output wire [`RDS_NUM_ARRAYS*`RDS_IDX_W-1:0] feed_squash_seq_o,
    output wire                                  busy_o,
    output wire                                  record_wait_o,
    output wire                                  release_o,
    output wire                                  visible_o,
    output wire                                  irq_set_o,
    output wire                                  irq_clear_o,
    output wire                                  ignored_o
);

  localparam integer BASE_W = `RDS_QBASE_W;
  localparam integer IDX_W = `RDS_IDX_W;
  localparam integer FLIGHT_W = 5;
  localparam integer FEEDERS = `RDS_NUM_ARRAYS;
  localparam integer LOG2_W = `RDS_QRING_LOG2_W;
  localparam integer COUNT_W = `RDS_COALESCE_COUNT_W;
  localparam integer TIMER_W = `RDS_COALESCE_TIMER_W;
  localparam [1:0] HOME_RESET = QUEUE[1:0];

  // Registers
  reg [BASE_W-1:0] desc_base_reg;
  reg [BASE_W-1:0] desc_base_next;
  reg [BASE_W-1:0] cpl_base_reg;
  reg [BASE_W-1:0] cpl_base_next;
  reg [LOG2_W-1:0] desc_size_reg;
  reg [LOG2_W-1:0] desc_size_next;
  reg [LOG2_W-1:0] cpl_size_reg;
  reg [LOG2_W-1:0] cpl_size_next;
  reg [IDX_W-1:0] desc_prod_reg;
  reg [IDX_W-1:0] desc_prod_next;
  reg [IDX_W-1:0] fetch_index_reg;
  reg [IDX_W-1:0] fetch_index_next;
  reg [IDX_W-1:0] fetch_seq_reg;
  reg [IDX_W-1:0] fetch_seq_next;
  reg [IDX_W-1:0] cpl_prod_reg;
  reg [IDX_W-1:0] cpl_prod_next;
  reg [IDX_W-1:0] cpl_cons_reg;
  reg [IDX_W-1:0] cpl_cons_next;
  reg enable_reg;
  reg enable_next;
  reg [`RDS_QSTATE_W-1:0] state_reg;
  reg [`RDS_QSTATE_W-1:0] state_next;
  reg parked_reg;
  reg parked_next;
  reg [1:0] parked_band_reg;
  reg [1:0] parked_band_next;
  reg ignored_reg;
  reg ignored_next;
  reg [COUNT_W-1:0] coalesce_count_reg;
  reg [COUNT_W-1:0] coalesce_count_next;
  reg [TIMER_W-1:0] coalesce_timer_reg;
  reg [TIMER_W-1:0] coalesce_timer_next;
  reg [COUNT_W-1:0] visible_count_reg;
  reg [COUNT_W-1:0] visible_count_next;
  reg [TIMER_W-1:0] wait_cycles_reg;
  reg [TIMER_W-1:0] wait_cycles_next;
  reg [IDX_W-1:0] back_seq_reg;
  reg [IDX_W-1:0] back_seq_next;
  reg early_valid_reg;
  reg early_valid_next;
  reg [IDX_W-1:0] early_seq_reg;
  reg [IDX_W-1:0] early_seq_next;
  reg [FLIGHT_W-1:0] flight_reg;
  reg [FLIGHT_W-1:0] flight_next;
  reg fits_reg;
  reg fits_next;
  reg [`RDS_PART_W-1:0] part_seen_reg;

  // Next job to start, and a squash-back of the jobs from there on
  reg [IDX_W-1:0] start_seq_reg;
  reg [IDX_W-1:0] start_seq_next;
  reg back_reg;
  reg back_next;
  reg [FLIGHT_W-1:0] back_count_reg;
  reg [FLIGHT_W-1:0] back_count_next;

  reg advance;
  reg ignored_pulse;
  reg reset_cmd;
  reg release_cmd;
  reg coalesce_fire;
  reg back_any;
  (* keep *) reg [FEEDERS-1:0] back_feed_reg;
  (* keep *) reg back_pick_reg;

  // Squash range covers every sequence number from squash_seq onward
  // A halt squashes until the queue is empty, a squash-back until its own
  // jobs have left. Each sequence number is compared with both squash
  // starts, and halting picks the result last, because it arrives late from
  // the trap unit. The pick eligibility, the squash outputs and the verdicts
  // each read a copy of halting of their own, which keeps the load of every
  // copy small. Each feeder reads a squash output of its own, equal to the
  // other, so that no squash net loads more than one of them. The pick unit
  // forms its squash itself, from its own copies of halting and of the
  // squash-back flag.
  wire held = halting_i || halted_i;
  wire squashing = halting_squash_i || back_reg;
  wire [IDX_W-1:0] squash_seq = halting_squash_i ? halt_squash_seq_i : back_seq_reg;
  wire [IDX_W-1:0] done_from_halt = done_seq_i - halt_squash_seq_i;
  wire [IDX_W-1:0] done_from_back = done_seq_i - back_seq_reg;
  wire [IDX_W-1:0] early_from_halt = early_seq_reg - halt_squash_seq_i;
  wire [IDX_W-1:0] early_from_back = early_seq_reg - back_seq_reg;
  wire [IDX_W-1:0] start_from_halt = start_seq_i - halt_squash_seq_i;
  wire [IDX_W-1:0] start_from_back = start_seq_i - back_seq_reg;
  wire done_squashed = halting_start_i ? !done_from_halt[IDX_W-1] :
      back_reg && !done_from_back[IDX_W-1];
  wire early_squashed = halting_start_i ? !early_from_halt[IDX_W-1] :
      back_reg && !early_from_back[IDX_W-1];
  wire start_squashed = halting_start_i ? !start_from_halt[IDX_W-1] :
      back_reg && !start_from_back[IDX_W-1];
  wire disp_parked = disp_valid_i && (disp_status_i == `RDS_DISP_PARKED);
  wire park = disp_parked && !disp_squashed_i;

  // Group leader and band width of a home array
  function [1:0] group_leader;
    input [1:0] home;
    input [`RDS_PART_W-1:0] part;
    begin
      group_leader = home;
      if (part[`RDS_PART_JOINALL] || (!home[1] && part[`RDS_PART_JOIN01])) begin
        group_leader = 2'd0;
      end else if (home[1] && part[`RDS_PART_JOIN23]) begin
        group_leader = 2'd2;
      end
    end
  endfunction

  function [1:0] group_band;
    input upper_pair;
    input [`RDS_PART_W-1:0] part;
    begin
      group_band = `RDS_BAND_64;
      if (part[`RDS_PART_JOINALL]) begin
        group_band = `RDS_BAND_256;
      end else if (upper_pair ? part[`RDS_PART_JOIN23] : part[`RDS_PART_JOIN01]) begin
        group_band = `RDS_BAND_128;
      end
    end
  endfunction

  wire [1:0] home_band = group_band(home_i[1], part_i);

  // Keep the leader in a register, off the pick path
  // It lags a partition change by one cycle, which is harmless because no
  // group picks while the change is pending. It also lags a move of the home
  // array by one cycle, and the queue is not eligible in that cycle.
  reg [1:0] leader_reg;
  reg [1:0] leader_home_reg;

  // Count picks a cycle late, also off the pick path
  reg pick_reg;
  wire empty = (flight_reg == {FLIGHT_W{1'b0}}) && !pick_reg;

  // Count the jobs of a squash-back out
  // The count is compared with the jobs that leave in this cycle rather than
  // their difference with zero, which keeps a subtraction off the answer path.
  wire back_job_done = done_valid_i && done_squashed;
  wire back_job_parked = disp_parked && disp_squashed_i;
  wire [1:0] back_leaving = {1'b0, back_job_done} + {1'b0, desc_drop_i} + {1'b0, back_job_parked};
  wire back_last = (back_count_reg == {{(FLIGHT_W - 2) {1'b0}}, back_leaving});

  // Size a new squash-back from the indices before this cycle's countdown
  // A squash-back starts only while none runs, so the countdown cannot move
  // these indices in that cycle.
  wire fetch_advance = pick_reg && !squashing;
  wire [IDX_W-1:0] fetch_seq_picked = fetch_seq_reg + {{(IDX_W - 1) {1'b0}}, fetch_advance};
  wire start_taken = start_valid_i && !start_squashed;
  wire [IDX_W-1:0] start_seq_plus = start_seq_i + 1'b1;
  wire [IDX_W-1:0] start_seq_started = start_taken ? start_seq_plus : start_seq_reg;
  wire [FLIGHT_W-1:0] fetch_seq_sized = park ? disp_seq_i[FLIGHT_W-1:0] :
      fetch_seq_picked[FLIGHT_W-1:0];
  wire [FLIGHT_W-1:0] back_size = fetch_seq_sized - start_seq_started[FLIGHT_W-1:0];

  // Test for no job, or only the pick of this cycle, to squash back by
  // equality of the indices, so that no carry chain decides the squash-back
  wire [IDX_W-1:0] disp_seq_plus = disp_seq_i + 1'b1;
  wire [IDX_W-1:0] fetch_seq_picked_plus = fetch_seq_picked + 1'b1;
  wire back_none = park ?
      (start_taken ? (disp_seq_i == start_seq_plus) : (disp_seq_i == start_seq_reg)) :
      (start_taken ? (fetch_seq_picked == start_seq_plus) : (fetch_seq_picked == start_seq_reg));
  wire back_pick_only = park ?
      (start_taken ? (disp_seq_plus == start_seq_plus) : (disp_seq_plus == start_seq_reg)) :
      (start_taken ? (fetch_seq_picked_plus == start_seq_plus) :
      (fetch_seq_picked_plus == start_seq_reg));

  // Free completion slot
  // The test is registered and lags a cycle. A stale verdict only delays a
  // pick, except in the cycle after a pick of this queue, which is blocked.
  wire [IDX_W-1:0] cpl_used = fetch_seq_reg - cpl_cons_reg;
  wire [IDX_W-1:0] cpl_room_mask = ({IDX_W{1'b1}} << cpl_size_reg);
  wire cpl_free = ((cpl_used & cpl_room_mask) == {IDX_W{1'b0}});
  reg cpl_free_reg;

  wire queue_ready = (state_reg == `RDS_QSTATE_RUNNING) && !halting_pick_i && !halted_i &&
      !parked_reg && !steer_pending_i && !back_reg && (leader_home_reg == home_i) && !pick_reg;
  assign eligible_o = block_enable_i && queue_ready && (desc_prod_reg != fetch_index_reg) &&
      cpl_free_reg;

  // Control write decode
  wire write_ctrl = wr_en_i && (wr_offset_i == `RDS_QREG_CTRL);
  wire [2:0] commands = {
    wr_data_i[`RDS_QCTRL_RESET], wr_data_i[`RDS_QCTRL_SKIP], wr_data_i[`RDS_QCTRL_RESUME]
  };
  wire several_commands = (commands[0] && commands[1]) || (commands[0] && commands[2]) ||
      (commands[1] && commands[2]);
  wire write_enable = wr_data_i[`RDS_QCTRL_ENABLE];
  wire ring_write = wr_en_i && ((wr_offset_i == `RDS_QREG_DESC_BASE_LO) ||
      (wr_offset_i == `RDS_QREG_DESC_BASE_HI) || (wr_offset_i == `RDS_QREG_CPL_BASE_LO) ||
      (wr_offset_i == `RDS_QREG_CPL_BASE_HI) || (wr_offset_i == `RDS_QREG_RING_SIZE));
  wire queue_idle = (state_reg == `RDS_QSTATE_IDLE) && !held;

  // Queue state as software reads it
  wire [`RDS_QSTATE_W-1:0] state_shown = halted_i ? `RDS_QSTATE_HALTED :
      halting_i ? `RDS_QSTATE_HALTING : state_reg;

  always @* begin
    desc_base_next      = desc_base_reg;
    cpl_base_next       = cpl_base_reg;
    desc_size_next      = desc_size_reg;
    cpl_size_next       = cpl_size_reg;
    desc_prod_next      = desc_prod_reg;
    fetch_index_next    = fetch_index_reg;
    fetch_seq_next      = fetch_seq_reg;
    cpl_prod_next       = cpl_prod_reg;
    cpl_cons_next       = cpl_cons_reg;
    enable_next         = enable_reg;
    state_next          = state_reg;
    parked_next         = parked_reg;
    parked_band_next    = parked_band_reg;
    ignored_next        = ignored_reg;
    coalesce_count_next = coalesce_count_reg;
    coalesce_timer_next = coalesce_timer_reg;
    visible_count_next  = visible_count_reg;
    wait_cycles_next    = wait_cycles_reg;
    back_seq_next       = back_seq_reg;
    early_valid_next    = early_valid_reg;
    early_seq_next      = early_seq_reg;
    flight_next         = flight_reg;
    start_seq_next      = start_seq_reg;
    back_next           = back_reg;
    back_count_next     = back_count_reg;
    fits_next           = fits_reg;
    back_any            = 1'b0;
    advance             = 1'b0;
    ignored_pulse       = 1'b0;
    reset_cmd           = 1'b0;
    release_cmd         = 1'b0;
    coalesce_fire       = 1'b0;

    // Take the pick a cycle late, off the pick path
    // A rollback in the cycle of the pick has put the queue in halting, and
    // the squashed pick must not move the indices again.
    if (fetch_advance) begin
      fetch_index_next = fetch_index_reg + 1'b1;
      fetch_seq_next   = fetch_seq_picked;
    end

    // Count jobs in flight
    flight_next = flight_reg + {{(FLIGHT_W - 1) {1'b0}}, pick_reg} -
        {{(FLIGHT_W - 1) {1'b0}}, done_valid_i} - {{(FLIGHT_W - 1) {1'b0}}, desc_drop_i} -
        {{(FLIGHT_W - 1) {1'b0}}, disp_parked};

    // Follow the starts, so that a squash-back knows where to begin
    // A squashed job that started before its slot saw the squash is ignored.
    if (start_taken) begin
      start_seq_next = start_seq_started;
    end

    // Count the jobs of a squash-back out, then roll back to the first of them
    // In-flight jobs keep the index and sequence number a fixed distance apart,
    // which gives the descriptor index of the first job.
    if (back_reg) begin
      back_count_next = back_count_reg - {{(FLIGHT_W - 2) {1'b0}}, back_leaving};
      if (back_last) begin
        back_next        = 1'b0;
        fetch_index_next = fetch_index_reg - (fetch_seq_reg - back_seq_reg);
        fetch_seq_next   = back_seq_reg;
        start_seq_next   = back_seq_reg;
      end
    end

    // Make an early trap record visible once its turn comes
    if (early_valid_reg && (early_seq_reg == cpl_prod_reg)) begin
      advance          = 1'b1;
      early_valid_next = 1'b0;
    end

    // Park a job whose band width differs from its group
    if (park) begin
      fetch_index_next = disp_index_i;
      fetch_seq_next   = disp_seq_i;
      parked_next      = 1'b1;
      parked_band_next = disp_band_i;
    end

    // Roll back to the job that the trap unit halts on
    // The run state waits in idle until a resume or skip sets it again.
    if (halt_i) begin
      fetch_index_next = halt_index_i;
      fetch_seq_next   = halt_seq_i;
      state_next       = `RDS_QSTATE_IDLE;
    end

    // Apply the completion
    // A failed record drops an early trap record, which is younger.
    if (done_valid_i && !done_squashed) begin
      if (done_err_i) begin
        early_valid_next = 1'b0;
      end else if (done_seq_i == cpl_prod_reg) begin
        advance = 1'b1;
      end else if (done_trap_i) begin
        early_valid_next = 1'b1;
        early_seq_next   = done_seq_i;
      end
    end

    // Drop an early record that a new squash covers
    if (early_valid_reg && early_squashed) begin
      early_valid_next = 1'b0;
    end

    // A halt takes over a squash-back, because it squashes at least as much
    if (halt_i || halting_start_i) begin
      back_next = 1'b0;
    end

    // Squash back the jobs that have not started, for a partition change
    // The picks of this cycle and the last are counted, as the first reaches
    // the indices only at the end of this cycle. The pick of this cycle comes
    // late from the pick unit, so it only selects between sizes formed
    // without it.
    if (back_i && !back_reg && !halt_i && !halting_start_i) begin
      back_any = pick_i ? !back_pick_only : !back_none;
      if (back_any) begin
        back_next       = 1'b1;
        back_count_next = pick_i ? back_size + 1'b1 : back_size;
        back_seq_next   = start_seq_next;
      end
    end

    if (advance) begin
      cpl_prod_next = cpl_prod_reg + 1'b1;
    end

    // Coalesce visible records
    visible_count_next = visible_count_reg + {{(COUNT_W - 1) {1'b0}}, advance};
    if (advance && (visible_count_reg == {COUNT_W{1'b1}})) begin
      visible_count_next = visible_count_reg;
    end
    if ((coalesce_count_reg != {COUNT_W{1'b0}}) && advance &&
        (visible_count_next >= coalesce_count_reg)) begin
      coalesce_fire = 1'b1;
    end
    if ((coalesce_timer_reg != {TIMER_W{1'b0}}) && (visible_count_reg != {COUNT_W{1'b0}}) &&
        ((wait_cycles_reg + 1'b1) >= coalesce_timer_reg)) begin
      coalesce_fire = 1'b1;
    end
    if (visible_count_reg == {COUNT_W{1'b0}}) begin
      wait_cycles_next = {TIMER_W{1'b0}};
    end else if (wait_cycles_reg != {TIMER_W{1'b1}}) begin
      wait_cycles_next = wait_cycles_reg + 1'b1;
    end
    if (coalesce_fire) begin
      visible_count_next = {COUNT_W{1'b0}};
      wait_cycles_next   = {TIMER_W{1'b0}};
    end

    // Nothing waits to start in an empty queue
    if (empty && !back_next) begin
      start_seq_next = fetch_seq_next;
    end

    // Leave draining with the last job
    if ((state_reg == `RDS_QSTATE_DRAINING) && (state_next == `RDS_QSTATE_DRAINING) && empty) begin
      state_next = `RDS_QSTATE_IDLE;
    end

    // Register writes
    if (wr_en_i) begin
      case (wr_offset_i)
        `RDS_QREG_DESC_BASE_LO: begin
          if (queue_idle) desc_base_next[25:0] = wr_data_i[31:6];
        end
        `RDS_QREG_DESC_BASE_HI: begin
          if (queue_idle) desc_base_next[BASE_W-1:26] = wr_data_i;
        end
        `RDS_QREG_CPL_BASE_LO: begin
          if (queue_idle) cpl_base_next[25:0] = wr_data_i[31:6];
        end
        `RDS_QREG_CPL_BASE_HI: begin
          if (queue_idle) cpl_base_next[BASE_W-1:26] = wr_data_i;
        end
        `RDS_QREG_RING_SIZE: begin
          if (queue_idle) begin
            desc_size_next = wr_data_i[`RDS_QRING_SIZE_DESC];
            cpl_size_next  = wr_data_i[`RDS_QRING_SIZE_CPL];
          end
        end
        `RDS_QREG_DESC_PROD: desc_prod_next = wr_data_i[IDX_W-1:0];
        `RDS_QREG_CPL_CONS:  cpl_cons_next = wr_data_i[IDX_W-1:0];
        `RDS_QREG_STATUS: begin
          if (wr_data_i[`RDS_QSTATUS_IGNORED]) ignored_next = 1'b0;
        end
        `RDS_QREG_COALESCE: begin
          coalesce_count_next = wr_data_i[`RDS_COALESCE_COUNT];
          coalesce_timer_next = wr_data_i[`RDS_COALESCE_TIMER];
        end
        default:             ;
      endcase
      if (ring_write && !queue_idle) begin
        ignored_pulse = 1'b1;
      end
    end

    // Queue control and commands
    if (write_ctrl) begin
      enable_next = write_enable;
      if (several_commands) begin
        ignored_pulse = 1'b1;
      end else if (commands[0] || commands[1]) begin
        if (halted_i) begin
          release_cmd = 1'b1;
          state_next  = write_enable ? `RDS_QSTATE_RUNNING : `RDS_QSTATE_IDLE;
          if (commands[1]) begin
            fetch_index_next = fetch_index_reg + 1'b1;
          end
        end else begin
          ignored_pulse = 1'b1;
        end
      end else if (commands[2]) begin
        if (queue_idle || halted_i) begin
          reset_cmd = 1'b1;
        end else begin
          ignored_pulse = 1'b1;
        end
      end
      if (!reset_cmd && !halt_i && !halting_i && (!halted_i || release_cmd)) begin
        if (write_enable && (state_next != `RDS_QSTATE_RUNNING)) begin
          state_next = `RDS_QSTATE_RUNNING;
        end else if (!write_enable && (state_next == `RDS_QSTATE_RUNNING)) begin
          state_next = ((flight_next == {FLIGHT_W{1'b0}}) && !pick_i) ? `RDS_QSTATE_IDLE :
              `RDS_QSTATE_DRAINING;
        end
      end
    end

    // Empty the queue
    if (reset_cmd) begin
      state_next         = `RDS_QSTATE_IDLE;
      enable_next        = 1'b0;
      desc_prod_next     = {IDX_W{1'b0}};
      fetch_index_next   = {IDX_W{1'b0}};
      fetch_seq_next     = {IDX_W{1'b0}};
      cpl_prod_next      = {IDX_W{1'b0}};
      cpl_cons_next      = {IDX_W{1'b0}};
      parked_next        = 1'b0;
      parked_band_next   = 2'd0;
      ignored_next       = 1'b0;
      visible_count_next = {COUNT_W{1'b0}};
      wait_cycles_next   = {TIMER_W{1'b0}};
      early_valid_next   = 1'b0;
    end

    // Unpark once the home group has the parked width
    // The job at the head is then known to fit, which the pick may favour
    // until the queue is picked or the partition changes again.
    if (part_i != part_seen_reg) begin
      fits_next = 1'b0;
    end
    if (parked_reg && (home_band == parked_band_reg)) begin
      parked_next      = 1'b0;
      parked_band_next = 2'd0;
      fits_next        = 1'b1;
    end
    if (pick_i || reset_cmd) begin
      fits_next = 1'b0;
    end

    if (ignored_pulse) begin
      ignored_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_base_reg      <= {BASE_W{1'b0}};
      cpl_base_reg       <= {BASE_W{1'b0}};
      desc_size_reg      <= {LOG2_W{1'b0}};
      cpl_size_reg       <= {LOG2_W{1'b0}};
      desc_prod_reg      <= {IDX_W{1'b0}};
      fetch_index_reg    <= {IDX_W{1'b0}};
      fetch_seq_reg      <= {IDX_W{1'b0}};
      cpl_prod_reg       <= {IDX_W{1'b0}};
      cpl_cons_reg       <= {IDX_W{1'b0}};
      enable_reg         <= 1'b0;
      state_reg          <= `RDS_QSTATE_IDLE;
      parked_reg         <= 1'b0;
      parked_band_reg    <= 2'd0;
      ignored_reg        <= 1'b0;
      coalesce_count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      coalesce_timer_reg <= {TIMER_W{1'b0}};
      visible_count_reg  <= {COUNT_W{1'b0}};
      wait_cycles_reg    <= {TIMER_W{1'b0}};
      back_seq_reg       <= {IDX_W{1'b0}};
      early_valid_reg    <= 1'b0;
      early_seq_reg      <= {IDX_W{1'b0}};
      flight_reg         <= {FLIGHT_W{1'b0}};
      fits_reg           <= 1'b0;
      part_seen_reg      <= `RDS_PART_4X64;
      start_seq_reg      <= {IDX_W{1'b0}};
      back_reg           <= 1'b0;
      back_feed_reg      <= {FEEDERS{1'b0}};
      back_pick_reg      <= 1'b0;
      back_count_reg     <= {FLIGHT_W{1'b0}};
      pick_reg           <= 1'b0;
      cpl_free_reg       <= 1'b0;
      leader_reg         <= HOME_RESET;
      leader_home_reg    <= HOME_RESET;
    end else begin
      desc_base_reg      <= desc_base_next;
      cpl_base_reg       <= cpl_base_next;
      desc_size_reg      <= desc_size_next;
      cpl_size_reg       <= cpl_size_next;
      desc_prod_reg      <= desc_prod_next;
      fetch_index_reg    <= fetch_index_next;
      fetch_seq_reg      <= fetch_seq_next;
      cpl_prod_reg       <= cpl_prod_next;
      cpl_cons_reg       <= cpl_cons_next;
      enable_reg         <= enable_next;
      state_reg          <= state_next;
      parked_reg         <= parked_next;
      parked_band_reg    <= parked_band_next;
      ignored_reg        <= ignored_next;
      coalesce_count_reg <= coalesce_count_next;
      coalesce_timer_reg <= coalesce_timer_next;
      visible_count_reg  <= visible_count_next;
      wait_cycles_reg    <= wait_cycles_next;
      back_seq_reg       <= back_seq_next;
      early_valid_reg    <= early_valid_next;
      early_seq_reg      <= early_seq_next;
      flight_reg         <= flight_next;
      fits_reg           <= fits_next;
      part_seen_reg      <= part_i;
      start_seq_reg      <= start_seq_next;
      back_reg           <= back_next;
      back_feed_reg      <= {FEEDERS{back_next}};
      back_pick_reg      <= back_next;
      back_count_reg     <= back_count_next;
      pick_reg           <= pick_i;
      cpl_free_reg       <= cpl_free;
      leader_reg         <= group_leader(home_i, part_i);
      leader_home_reg    <= home_i;
    end
  end

  // Register read
  always @* begin
    rd_data_o = {`RDS_AXIL_DATA_W{1'b0}};
    case (rd_offset_i)
      `RDS_QREG_DESC_BASE_LO: rd_data_o = {desc_base_reg[25:0], 6'd0};
      `RDS_QREG_DESC_BASE_HI: rd_data_o = desc_base_reg[BASE_W-1:26];
      `RDS_QREG_CPL_BASE_LO:  rd_data_o = {cpl_base_reg[25:0], 6'd0};
      `RDS_QREG_CPL_BASE_HI:  rd_data_o = cpl_base_reg[BASE_W-1:26];
      `RDS_QREG_RING_SIZE: begin
        rd_data_o[`RDS_QRING_SIZE_DESC] = desc_size_reg;
        rd_data_o[`RDS_QRING_SIZE_CPL]  = cpl_size_reg;
      end
      `RDS_QREG_DESC_PROD:    rd_data_o[IDX_W-1:0] = desc_prod_reg;
      `RDS_QREG_FETCH:        rd_data_o = {fetch_seq_reg, fetch_index_reg};
      `RDS_QREG_CPL_PROD:     rd_data_o[IDX_W-1:0] = cpl_prod_reg;
      `RDS_QREG_CPL_CONS:     rd_data_o[IDX_W-1:0] = cpl_cons_reg;
      `RDS_QREG_CTRL:         rd_data_o[`RDS_QCTRL_ENABLE] = enable_reg;
      `RDS_QREG_STATUS: begin
        rd_data_o[`RDS_QSTATUS_STATE]         = state_shown;
        rd_data_o[`RDS_QSTATUS_PARKED]        = parked_reg;
        rd_data_o[`RDS_QSTATUS_PARKED_BAND]   = parked_band_reg;
        rd_data_o[`RDS_QSTATUS_STEER_PENDING] = steer_pending_i;
        rd_data_o[`RDS_QSTATUS_IGNORED]       = ignored_reg;
      end
      `RDS_QREG_STEER:        rd_data_o[`RDS_STEER_HOME] = steer_i;
      `RDS_QREG_COALESCE:     rd_data_o = {coalesce_timer_reg, coalesce_count_reg};
      `RDS_QREG_TRAP_INFO:    rd_data_o = trap_info_i;
      `RDS_QREG_TRAP_POS:     rd_data_o = trap_pos_i;
      `RDS_QREG_TRAP_SCORE:   rd_data_o = trap_score_i;
      default:                ;
    endcase
  end

  // Outputs
  assign fits_o          = fits_reg;
  assign leader_o        = leader_reg;
  assign fetch_index_o   = fetch_index_reg;
  assign fetch_seq_o     = fetch_seq_reg;
  assign desc_base_o     = desc_base_reg;
  assign desc_slot_o     = fetch_index_reg & ~({IDX_W{1'b1}} << desc_size_reg);
  assign cpl_base_o      = cpl_base_reg;
  assign cpl_size_o      = cpl_size_reg;
  assign cpl_prod_o      = cpl_prod_reg;
  assign squash_o        = squashing;
  assign squash_seq_o    = squash_seq;
  assign pick_back_o     = back_pick_reg;
  assign pick_back_seq_o = back_seq_reg;
  assign busy_o          = !empty;
  assign record_wait_o   = early_valid_reg;
  assign release_o       = release_cmd;
  assign visible_o       = advance;
  assign irq_set_o       = coalesce_fire;
  assign irq_clear_o     = reset_cmd;
  assign ignored_o       = ignored_pulse;

  // Give each feeder its squash from its own copies of halting and of the
  // squash-back flag
  genvar f;
  generate
    for (f = 0; f < FEEDERS; f = f + 1) begin : g_feed
      assign feed_squash_o[f] = halting_feed_i[f] || back_feed_reg[f];
      assign feed_squash_seq_o[f*IDX_W+:IDX_W] = halting_feed_i[f] ? halt_squash_seq_i :
          back_seq_reg;
    end
  endgenerate

endmodule
