// Register slave and global registers

`include "rds_defs.vh"

module rds_qmgr_regs (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // AXI4-Lite slave
    input  wire [            `RDS_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                             2:0] s_axil_awprot,
    input  wire                                    s_axil_awvalid,
    output wire                                    s_axil_awready,
    input  wire [            `RDS_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                             3:0] s_axil_wstrb,
    input  wire                                    s_axil_wvalid,
    output wire                                    s_axil_wready,
    output wire [                             1:0] s_axil_bresp,
    output wire                                    s_axil_bvalid,
    input  wire                                    s_axil_bready,
    input  wire [            `RDS_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                             2:0] s_axil_arprot,
    input  wire                                    s_axil_arvalid,
    output wire                                    s_axil_arready,
    output wire [            `RDS_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                             1:0] s_axil_rresp,
    output wire                                    s_axil_rvalid,
    input  wire                                    s_axil_rready,
    // Queue registers
    output wire                                    queue_wr_en_o,
    output wire [                `RDS_QUEUE_W-1:0] queue_wr_sel_o,
    output wire [                 `RDS_QREG_W-1:0] queue_wr_offset_o,
    output wire [            `RDS_AXIL_DATA_W-1:0] queue_wr_data_o,
    output wire [                `RDS_QUEUE_W-1:0] queue_rd_sel_o,
    output wire [                 `RDS_QREG_W-1:0] queue_rd_offset_o,
    input  wire [            `RDS_AXIL_DATA_W-1:0] queue_rd_data_i,
    // Profile staging port
    output wire                                    cfg_wr_valid_o,
    input  wire                                    cfg_wr_ready_i,
    output wire [            `RDS_AXIL_ADDR_W-1:0] cfg_addr_o,
    output wire [            `RDS_AXIL_DATA_W-1:0] cfg_wdata_o,
    output wire                                    cfg_rd_valid_o,
    output wire [            `RDS_AXIL_ADDR_W-1:0] cfg_rd_addr_o,
    input  wire                                    cfg_rd_ready_i,
    input  wire [            `RDS_AXIL_DATA_W-1:0] cfg_rdata_i,
    // Events
    input  wire [             `RDS_NUM_QUEUES-1:0] irq_set_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] irq_clear_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] visible_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] visible_screened_i,
    input  wire [             `RDS_NUM_QUEUES-1:0] visible_filtered_i,
    input  wire                                    ignored_i,
    input  wire [             `RDS_NUM_ARRAYS-1:0] busy_cycle_i,
    input  wire [             `RDS_NUM_ARRAYS-1:0] cells_valid_i,
    input  wire [`RDS_NUM_ARRAYS*`RDS_SCORE_W-1:0] cells_i,
    input  wire                                    publish_reject_i,
    input  wire [             `RDS_NUM_ARRAYS-1:0] array_idle_i,
    input  wire                                    flight_idle_i,
    input  wire [            `RDS_AXIL_DATA_W-1:0] stat_traps_i,
    // Partition registers, held by the reconfiguration controller
    output wire                                    part_write_o,
    output wire [                 `RDS_PART_W-1:0] part_code_o,
    output wire                                    rejected_clear_o,
    input  wire [                 `RDS_PART_W-1:0] part_current_i,
    input  wire [                 `RDS_PART_W-1:0] part_requested_i,
    input  wire                                    part_pending_i,
    input  wire                                    part_rejected_i,
    input  wire                                    part_switch_i,
    // Global state
    output wire                                    enable_o,
    output wire                                    irq_o
);

  localparam integer ARRAYS = `RDS_NUM_ARRAYS;
  localparam integer QUEUES = `RDS_NUM_QUEUES;
  localparam integer DATA_W = `RDS_AXIL_DATA_W;
  localparam integer ADDR_W = `RDS_AXIL_ADDR_W;
  localparam integer STAT_W = 32;
  localparam integer IRQ_W = QUEUES + 1;

  // AXI4-Lite state
  reg bvalid_reg;
  reg rvalid_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg [DATA_W-1:0] rdata_next;
  reg profile_read_reg;

  // Global registers
  reg enable_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [STAT_W-1:0] stat_busy_reg[0:ARRAYS-1];
  reg [STAT_W-1:0] stat_cells_reg[0:ARRAYS-1];
  reg [STAT_W-1:0] stat_jobs_reg;
  reg [STAT_W-1:0] stat_rejects_reg;
  reg [STAT_W-1:0] stat_ignored_reg;
  reg [STAT_W-1:0] stat_screened_reg;
  reg [STAT_W-1:0] stat_filtered_reg;

  // Address areas
  wire [ADDR_W-1:0] write_addr = {s_axil_awaddr[ADDR_W-1:2], 2'b00};
  wire [ADDR_W-1:0] read_addr = {s_axil_araddr[ADDR_W-1:2], 2'b00};
  wire write_profile = (write_addr[15:10] == 6'b010000) || (write_addr[15:6] == 10'h110);
  wire read_profile = (read_addr[15:10] == 6'b010000) || (read_addr[15:6] == 10'h110);
  wire write_queue = (write_addr[15:10] == 6'b000100);
  wire read_queue = (read_addr[15:10] == 6'b000100);
  wire write_global = (write_addr[15:8] == 8'h00);
  wire read_global = (read_addr[15:8] == 8'h00);

  // Accept one write and one read at a time
  wire write_offered = rst_n && s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  wire write_accept = write_offered && (!write_profile || cfg_wr_ready_i);
  wire read_offered = rst_n && s_axil_arvalid && !rvalid_reg;
  wire read_accept = read_offered && (!read_profile || cfg_rd_ready_i);

  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  assign s_axil_bvalid = bvalid_reg && rst_n;
  assign s_axil_bresp = `RDS_AXI_RESP_OKAY;
  assign s_axil_arready = read_accept;
  assign s_axil_rvalid = rvalid_reg && rst_n;
  assign s_axil_rresp = `RDS_AXI_RESP_OKAY;
  assign s_axil_rdata = profile_read_reg ? cfg_rdata_i : rdata_reg;

  assign cfg_wr_valid_o = write_offered && write_profile;
  assign cfg_addr_o = write_addr;
  assign cfg_wdata_o = s_axil_wdata;
  assign cfg_rd_valid_o = read_offered && read_profile;
  assign cfg_rd_addr_o = read_addr;

  assign queue_wr_en_o = write_accept && write_queue;
  assign queue_wr_sel_o = write_addr[9:6];
  assign queue_wr_offset_o = write_addr[5:0];
  assign queue_wr_data_o = s_axil_wdata;
  assign queue_rd_sel_o = read_addr[9:6];
  assign queue_rd_offset_o = read_addr[5:0];

  // Global writes
  wire global_write = write_accept && write_global;
  wire [DATA_W-1:0] wdata = s_axil_wdata;
  wire write_ctrl = global_write && (write_addr == `RDS_REG_CTRL);
  wire write_partition = global_write && (write_addr == `RDS_REG_PARTITION);
  wire write_part_status = global_write && (write_addr == `RDS_REG_PART_STATUS);
  wire write_irq_status = global_write && (write_addr == `RDS_REG_IRQ_STATUS);
  wire write_irq_enable = global_write && (write_addr == `RDS_REG_IRQ_ENABLE);

  // Interrupt status
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? wdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_set = {part_switch_i, irq_set_i};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear & ~{1'b0, irq_clear_i}) | irq_set;

  // Count visible records, and those screened or filtered among them
  reg [4:0] visible_count;
  reg [4:0] screened_count;
  reg [4:0] filtered_count;
  integer q;
  always @* begin
    visible_count  = 5'd0;
    screened_count = 5'd0;
    filtered_count = 5'd0;
    for (q = 0; q < QUEUES; q = q + 1) begin
      visible_count  = visible_count + {4'd0, visible_i[q]};
      screened_count = screened_count + {4'd0, visible_screened_i[q]};
      filtered_count = filtered_count + {4'd0, visible_filtered_i[q]};
    end
  end

  integer a;
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg       <= 1'b0;
      rvalid_reg       <= 1'b0;
      profile_read_reg <= 1'b0;
      enable_reg       <= 1'b0;
      irq_status_reg   <= {IRQ_W{1'b0}};
      irq_enable_reg   <= {IRQ_W{1'b0}};
      irq_reg          <= 1'b0;
      stat_jobs_reg    <= {STAT_W{1'b0}};
      stat_rejects_reg <= {STAT_W{1'b0}};
      stat_ignored_reg <= {STAT_W{1'b0}};
      stat_screened_reg <= {STAT_W{1'b0}};
      stat_filtered_reg <= {STAT_W{1'b0}};
      for (a = 0; a < ARRAYS; a = a + 1) begin
        stat_busy_reg[a]  <= {STAT_W{1'b0}};
        stat_cells_reg[a] <= {STAT_W{1'b0}};
      end
    end else begin
      // Response handshakes
      if (write_accept) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
      if (read_accept) begin
        rvalid_reg       <= 1'b1;
        profile_read_reg <= read_profile;
      end else begin
        profile_read_reg <= 1'b0;
        if (s_axil_rready) begin
          rvalid_reg <= 1'b0;
        end
      end

      // Control
      if (write_ctrl) begin
        enable_reg <= wdata[`RDS_CTRL_ENABLE];
      end

      // Interrupts
      irq_status_reg <= irq_status_next;
      if (write_irq_enable) begin
        irq_enable_reg <= wdata[IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);

      // Statistics
      stat_jobs_reg <= stat_jobs_reg + {{(STAT_W - 5) {1'b0}}, visible_count};
      stat_screened_reg <= stat_screened_reg + {{(STAT_W - 5) {1'b0}}, screened_count};
      stat_filtered_reg <= stat_filtered_reg + {{(STAT_W - 5) {1'b0}}, filtered_count};
      if (publish_reject_i) begin
        stat_rejects_reg <= stat_rejects_reg + 1'b1;
      end
      if (ignored_i) begin
        stat_ignored_reg <= stat_ignored_reg + 1'b1;
      end
      for (a = 0; a < ARRAYS; a = a + 1) begin
        if (busy_cycle_i[a]) begin
          stat_busy_reg[a] <= stat_busy_reg[a] + 1'b1;
        end
        if (cells_valid_i[a]) begin
          stat_cells_reg[a] <= stat_cells_reg[a] + cells_i[a*STAT_W+:STAT_W];
        end
      end
    end
  end

  // Read data of the accepted read
  always @* begin
    rdata_next = {DATA_W{1'b0}};
    if (read_queue) begin
      rdata_next = queue_rd_data_i;
    end else if (read_global) begin
      case (read_addr)
        `RDS_REG_ID: rdata_next = `RDS_ID_VALUE;
        `RDS_REG_VERSION: rdata_next = `RDS_VERSION_VALUE;
        `RDS_REG_CONFIG: begin
          rdata_next[`RDS_CONFIG_ARRAYS] = ARRAYS[7:0];
          rdata_next[`RDS_CONFIG_QUEUES] = QUEUES[7:0];
          rdata_next[`RDS_CONFIG_SETS] = `RDS_NUM_SETS;
          rdata_next[`RDS_CONFIG_TB_DEPTH_LOG2] = `RDS_TB_ADDR_W;
        end
        `RDS_REG_CTRL: rdata_next[`RDS_CTRL_ENABLE] = enable_reg;
        `RDS_REG_STATUS: begin
          rdata_next[`RDS_STATUS_IDLE]   = flight_idle_i && !part_pending_i;
          rdata_next[`RDS_STATUS_ACTIVE] = ~array_idle_i;
        end
        `RDS_REG_PARTITION: rdata_next[`RDS_PARTITION_CODE] = part_requested_i;
        `RDS_REG_PART_STATUS: begin
          rdata_next[`RDS_PART_STATUS_CURRENT]  = part_current_i;
          rdata_next[`RDS_PART_STATUS_PENDING]  = part_pending_i;
          rdata_next[`RDS_PART_STATUS_REJECTED] = part_rejected_i;
        end
        `RDS_REG_IRQ_STATUS: rdata_next[IRQ_W-1:0] = irq_status_reg;
        `RDS_REG_IRQ_ENABLE: rdata_next[IRQ_W-1:0] = irq_enable_reg;
        `RDS_REG_STAT_BUSY + 16'd0: rdata_next = stat_busy_reg[0];
        `RDS_REG_STAT_BUSY + 16'd4: rdata_next = stat_busy_reg[1];
        `RDS_REG_STAT_BUSY + 16'd8: rdata_next = stat_busy_reg[2];
        `RDS_REG_STAT_BUSY + 16'd12: rdata_next = stat_busy_reg[3];
        `RDS_REG_STAT_CELLS + 16'd0: rdata_next = stat_cells_reg[0];
        `RDS_REG_STAT_CELLS + 16'd4: rdata_next = stat_cells_reg[1];
        `RDS_REG_STAT_CELLS + 16'd8: rdata_next = stat_cells_reg[2];
        `RDS_REG_STAT_CELLS + 16'd12: rdata_next = stat_cells_reg[3];
        `RDS_REG_STAT_JOBS: rdata_next = stat_jobs_reg;
        `RDS_REG_STAT_PUBLISH_REJECTS: rdata_next = stat_rejects_reg;
        `RDS_REG_STAT_IGNORED: rdata_next = stat_ignored_reg;
        `RDS_REG_STAT_TRAPS: rdata_next = stat_traps_i;
        `RDS_REG_STAT_SCREENED: rdata_next = stat_screened_reg;
        `RDS_REG_STAT_FILTERED: rdata_next = stat_filtered_reg;
        default: ;
      endcase
    end
  end

  // A profile read returns its data one cycle after acceptance, which is the
  // first cycle of the response. Hold it from then on.
  always @(posedge clk) begin
    if (read_accept) begin
      rdata_reg <= rdata_next;
    end else if (profile_read_reg) begin
      rdata_reg <= cfg_rdata_i;
    end
  end

  // Protection, byte strobes and byte offsets carry no meaning here
  wire unused_inputs = ^{
    s_axil_awprot, s_axil_arprot, s_axil_wstrb, s_axil_awaddr[1:0], s_axil_araddr[1:0],
    wdata[DATA_W-1:IRQ_W]
  };

  assign enable_o = enable_reg;
  assign part_write_o = write_partition;
  assign part_code_o = wdata[`RDS_PARTITION_CODE];
  assign rejected_clear_o = write_part_status && wdata[`RDS_PART_STATUS_REJECTED];
  assign irq_o = irq_reg && rst_n;

endmodule
