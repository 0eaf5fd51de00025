// Prefilter landing proof

module rds_prefilter_landing_prop (
    input logic           clk,
    input logic [4*3-1:0] run_i,
    input logic [    3:0] bad_i,
    input logic [    3:0] ends_i,
    input logic [    3:0] limit_i
);

  localparam int CAP = 4;
  localparam int GROUP = 4;
  localparam int RUN_W = 3;
  localparam int OFFSET_W = 4;
  localparam int LIMIT_W = 4;
  localparam int COUNT_W = 5;
  localparam int FINAL = GROUP + 2;

  // The group step starts from any state the walk can enter a group in
  logic [2:0] phase = 3'd0;
  always_ff @(posedge clk) begin
    if (phase != 3'(FINAL)) phase <= phase + 3'd1;
  end

  // Runs, bad flags, end conditions and E, free in the first cycle and held
  logic [GROUP*RUN_W-1:0] run_reg;
  logic [GROUP-1:0] bad_reg;
  logic [GROUP-1:0] ends_reg;
  logic [LIMIT_W-1:0] limit_reg;
  always_ff @(posedge clk) begin
    if (phase == 3'd0) begin
      run_reg   <= run_i;
      bad_reg   <= bad_i;
      ends_reg  <= ends_i;
      limit_reg <= limit_i;
    end
  end
  wire [GROUP*RUN_W-1:0] run = (phase == 3'd0) ? run_i : run_reg;
  wire [GROUP-1:0] bad = (phase == 3'd0) ? bad_i : bad_reg;
  wire [GROUP-1:0] ends = (phase == 3'd0) ? ends_i : ends_reg;
  wire [LIMIT_W-1:0] limit = (phase == 3'd0) ? limit_i : limit_reg;

  logic done;
  logic early;
  logic incomplete;
  logic [COUNT_W-1:0] count;
  logic [OFFSET_W-1:0] offset;

  rds_prefilter_landing #(
      .CAP     (CAP),
      .GROUP   (GROUP),
      .RUN_W   (RUN_W),
      .OFFSET_W(OFFSET_W),
      .LIMIT_W (LIMIT_W),
      .COUNT_W (COUNT_W)
  ) dut (
      .clk         (clk),
      .rst_n       (1'b1),
      .clear_i     (1'b0),
      .limit_i     (limit),
      .step_i      (phase == 3'd0),
      .run_i       (run),
      .bad_i       (bad),
      .end_i       (ends),
      .done_o      (done),
      .early_o     (early),
      .incomplete_o(incomplete),
      .count_o     (count),
      .offset_o    (offset)
  );

  always_comb begin
    if (phase == 3'd0) begin
      assume (!done && !early && !incomplete);
      assume (offset < OFFSET_W'(CAP));
      assume (count <= COUNT_W'(limit));
      assume (CAP <= 2 ** RUN_W - 1);
      for (int t = 0; t < GROUP; t++) assume (run[t*RUN_W+:RUN_W] <= RUN_W'(CAP));
    end
  end

  // Reference: one stop a cycle, in the order of the walk's steps
  logic [OFFSET_W-1:0] ref_offset;
  logic [COUNT_W-1:0] ref_count;
  logic ref_done;
  logic ref_early;
  logic ref_incomplete;
  logic ref_finished;
  wire [RUN_W-1:0] ref_run = run[ref_offset[1:0]*RUN_W+:RUN_W];

  always_ff @(posedge clk) begin
    if (phase == 3'd0) begin
      ref_offset <= offset;
      ref_count <= count;
      ref_done <= 1'b0;
      ref_early <= 1'b0;
      ref_incomplete <= 1'b0;
      ref_finished <= 1'b0;
    end else if (phase != 3'(FINAL) && !ref_finished) begin
      if (ref_done) begin
        ref_finished <= 1'b1;
      end else if (ref_offset >= OFFSET_W'(GROUP)) begin
        ref_offset   <= ref_offset - OFFSET_W'(GROUP);
        ref_finished <= 1'b1;
      end else if (bad[ref_offset[1:0]]) begin
        ref_done <= 1'b1;
        ref_incomplete <= 1'b1;
      end else if (ends[ref_offset[1:0]]) begin
        ref_done <= 1'b1;
      end else if (ref_run == RUN_W'(CAP)) begin
        ref_offset <= ref_offset + OFFSET_W'(CAP);
      end else begin
        ref_offset <= ref_offset + OFFSET_W'(ref_run) + 1'b1;
        ref_count  <= ref_count + 1'b1;
        if (ref_count + 1'b1 > COUNT_W'(limit)) begin
          ref_done  <= 1'b1;
          ref_early <= 1'b1;
        end
      end
    end
  end

  // The group step equals the walk stop by stop
  always_comb begin
    if (phase == 3'(FINAL)) begin
      a_finished : assert (ref_finished);
      a_offset : assert (offset == ref_offset);
      a_count : assert (count == ref_count);
      a_done : assert (done == ref_done);
      a_early : assert (early == ref_early);
      a_incomplete : assert (incomplete == ref_incomplete);
    end
  end

  // Outcomes of one step
  always_comb begin
    if (phase == 3'(FINAL)) begin
      c_early : cover (early);
      c_incomplete : cover (incomplete && count != '0);
      c_end : cover (done && !early && !incomplete);
      c_four_stops : cover (!done && count == ref_count && count >= 5'd4);
      c_cap_stop : cover (!done && run[RUN_W-1:0] == RUN_W'(CAP) && offset == 4'd0);
    end
  end

endmodule
