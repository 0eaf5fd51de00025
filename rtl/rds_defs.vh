// Roadstead-SWA shared definitions

`ifndef RDS_DEFS_VH
`define RDS_DEFS_VH

// Scores and lanes
`define RDS_SCORE_W 32
`define RDS_LANE_W 9
`define RDS_SUM_W 10
`define RDS_SAT_W 10
`define RDS_SAT_MAX 10'd1023
`define RDS_SUB_W 7
`define RDS_GAP_W 6

// Residues and profile rows
`define RDS_SYM_W 5
`define RDS_ALPHA 32
`define RDS_PROF_ROW_W 224

// Coordinates and anti-diagonals
`define RDS_COORD_W 16
`define RDS_DIAG_W 16
`define RDS_DNA_MAX_LEN 32768
`define RDS_PROT_MAX_LEN 8192

// Band and arrays
`define RDS_NUM_ARRAYS 4
`define RDS_ARRAY_PES 64
`define RDS_ARRAY_PES_LOG2 6
`define RDS_MAX_BAND 256
`define RDS_STEER_LAG 12

// Band width code
`define RDS_BAND_64 2'd0
`define RDS_BAND_128 2'd1
`define RDS_BAND_256 2'd2

// Partition bits
`define RDS_PART_W 3
`define RDS_PART_JOIN01 0
`define RDS_PART_JOIN23 1
`define RDS_PART_JOINALL 2

// Alignment mode
`define RDS_MODE_GLOBAL 2'd0
`define RDS_MODE_EXTEND 2'd1
`define RDS_MODE_LOCAL 2'd2

// Alphabet
`define RDS_ALPHA_DNA2 1'b0
`define RDS_ALPHA_PROT5 1'b1

// Band move
`define RDS_MOVE_RIGHT 1'b0
`define RDS_MOVE_DOWN 1'b1

// PE cell kind
`define RDS_CELL_IDLE 2'd0
`define RDS_CELL_NORMAL 2'd1
`define RDS_CELL_BND_ROW 2'd2
`define RDS_CELL_BND_COL 2'd3

// Direction byte
`define RDS_DIR_W 8
`define RDS_DIR_ORIGIN 2:0
`define RDS_DIR_EXT_X1 3
`define RDS_DIR_EXT_Y1 4
`define RDS_DIR_EXT_X2 5
`define RDS_DIR_EXT_Y2 6
`define RDS_ORIGIN_DIAG 3'd0
`define RDS_ORIGIN_E1 3'd1
`define RDS_ORIGIN_F1 3'd2
`define RDS_ORIGIN_E2 3'd3
`define RDS_ORIGIN_F2 3'd4
`define RDS_ORIGIN_ZERO 3'd5

// Traceback store
// A reduced build for layout defines a smaller depth on the command line.
`ifndef RDS_TB_DEPTH_LOG2
`define RDS_TB_DEPTH_LOG2 13
`endif
`define RDS_TB_ADDR_W `RDS_TB_DEPTH_LOG2
`define RDS_TB_DEPTH (1 << `RDS_TB_DEPTH_LOG2)
`define RDS_TB_WIN 32
`define RDS_TB_RD_CREDITS 8

// Operation record
`define RDS_OP_M 4'd0
`define RDS_OP_I 4'd1
`define RDS_OP_D 4'd2
`define RDS_OPREC_OP 3:0
`define RDS_OPREC_LEN 31:4

// Termination reason
`define RDS_TERM_W 2
`define RDS_TERM_END 2'd0
`define RDS_TERM_ZDROP 2'd1
`define RDS_TERM_TRAP 2'd2

// Job bundle, from the group's job slot to the sequencer
`define RDS_JOB_M_LEN 15:0
`define RDS_JOB_N_LEN 31:16
`define RDS_JOB_MODE 33:32
`define RDS_JOB_BAND 35:34
`define RDS_JOB_Q1 41:36
`define RDS_JOB_E1 47:42
`define RDS_JOB_Q2 53:48
`define RDS_JOB_E2 59:54
`define RDS_JOB_ZDROP_EN 60
`define RDS_JOB_ZDROP 76:61
`define RDS_JOB_BONUS 92:77
`define RDS_JOB_TB_EN 93
`define RDS_JOB_TAG 109:94
`define RDS_JOB_W 110

// Result bundle, from the maximum unit of a group leader
`define RDS_RES_SCORE 31:0
`define RDS_RES_END_I 47:32
`define RDS_RES_END_J 63:48
`define RDS_RES_GMAX 95:64
`define RDS_RES_GMAX_I 111:96
`define RDS_RES_GMAX_J 127:112
`define RDS_RES_MQE 159:128
`define RDS_RES_MQE_J 175:160
`define RDS_RES_MQE_OK 176
`define RDS_RES_MTE 208:177
`define RDS_RES_MTE_I 224:209
`define RDS_RES_MTE_OK 225
`define RDS_RES_TERM 227:226
`define RDS_RES_LAST_D 243:228
`define RDS_RES_LAST_D_OK 244
`define RDS_RES_CELLS 276:245
`define RDS_RES_TAG 292:277
`define RDS_RES_DEPTH 293
`define RDS_RES_SCREENED 294
`define RDS_RES_FILTERED 295
`define RDS_RES_INCOMPLETE 296
`define RDS_RES_BOUND 313:297
`define RDS_RES_W 314

// Anti-diagonal summary, from a group's reduction to its maximum unit
`define RDS_ADS_D 15:0
`define RDS_ADS_ANY 16
`define RDS_ADS_MAX 48:17
`define RDS_ADS_MAX_I 64:49
`define RDS_ADS_MAX_J 80:65
`define RDS_ADS_LROW_OK 81
`define RDS_ADS_LROW 113:82
`define RDS_ADS_LROW_J 129:114
`define RDS_ADS_LCOL_OK 130
`define RDS_ADS_LCOL 162:131
`define RDS_ADS_LCOL_I 178:163
`define RDS_ADS_LAST 179
`define RDS_ADS_CELLS 188:180
`define RDS_ADS_EPOCH 189
`define RDS_ADS_TRAP 190
`define RDS_ADS_W 191

// AXI
`define RDS_AXI_DATA_W 128
`define RDS_AXI_ADDR_W 64
`define RDS_AXI_ID_W 4
`define RDS_AXIL_ADDR_W 16
`define RDS_AXIL_DATA_W 32

// Queues and parameter sets
// A proof of the queue manager defines fewer queues on the command line.
`ifndef RDS_NUM_QUEUES
`define RDS_NUM_QUEUES 16
`define RDS_QUEUE_W 4
`endif
`define RDS_NUM_SETS 8
`define RDS_SET_W 3

// Trap cause
`define RDS_CAUSE_W 4
`define RDS_CAUSE_NONE 4'd0
`define RDS_CAUSE_TB_DEPTH 4'd1
`define RDS_CAUSE_WINDOW 4'd2
`define RDS_CAUSE_DESC 4'd3
`define RDS_CAUSE_SET 4'd4
`define RDS_CAUSE_RESULT_OVF 4'd5
`define RDS_CAUSE_AXI_READ 4'd6
`define RDS_CAUSE_AXI_WRITE 4'd7

// Registers, descriptor and completion record fields follow

// PE ring bundle, from each PE to its successor
`define RDS_RING_V 8:0
`define RDS_RING_X1 17:9
`define RDS_RING_X2 26:18
`define RDS_RING_U 35:27
`define RDS_RING_SYM 40:36
`define RDS_RING_ABS 72:41
`define RDS_RING_SAT 82:73
`define RDS_RING_BASE 92:83
`define RDS_RING_SAT_NOW 102:93
`define RDS_RING_W 103

// Register address map
`define RDS_REG_ID 16'h0000
`define RDS_REG_VERSION 16'h0004
`define RDS_REG_CONFIG 16'h0008
`define RDS_REG_CTRL 16'h0010
`define RDS_REG_STATUS 16'h0014
`define RDS_REG_PARTITION 16'h0020
`define RDS_REG_PART_STATUS 16'h0024
`define RDS_REG_IRQ_STATUS 16'h0040
`define RDS_REG_IRQ_ENABLE 16'h0044
`define RDS_REG_STAT_BUSY 16'h0080
`define RDS_REG_STAT_CELLS 16'h0090
`define RDS_REG_STAT_JOBS 16'h00A0
`define RDS_REG_STAT_PUBLISH_REJECTS 16'h00A4
`define RDS_REG_STAT_IGNORED 16'h00A8
`define RDS_REG_STAT_TRAPS 16'h00AC
`define RDS_REG_STAT_SCREENED 16'h00B0
`define RDS_REG_STAT_FILTERED 16'h00B4
`define RDS_REG_QUEUE 16'h1000
`define RDS_REG_QUEUE_STRIDE 16'h0040
`define RDS_REG_MATRIX 16'h4000
`define RDS_REG_GAPS 16'h4400
`define RDS_REG_PUBLISH 16'h4404
`define RDS_REG_SET_STATUS 16'h4420

// Register identity
`define RDS_ID_VALUE 32'h52445357
`define RDS_VERSION_VALUE 32'h00000100

// Queue register offsets within a queue block
`define RDS_QREG_W 6
`define RDS_QREG_DESC_BASE_LO 6'h00
`define RDS_QREG_DESC_BASE_HI 6'h04
`define RDS_QREG_CPL_BASE_LO 6'h08
`define RDS_QREG_CPL_BASE_HI 6'h0C
`define RDS_QREG_RING_SIZE 6'h10
`define RDS_QREG_DESC_PROD 6'h14
`define RDS_QREG_FETCH 6'h18
`define RDS_QREG_CPL_PROD 6'h1C
`define RDS_QREG_CPL_CONS 6'h20
`define RDS_QREG_CTRL 6'h24
`define RDS_QREG_STATUS 6'h28
`define RDS_QREG_STEER 6'h2C
`define RDS_QREG_COALESCE 6'h30
`define RDS_QREG_TRAP_INFO 6'h34
`define RDS_QREG_TRAP_POS 6'h38
`define RDS_QREG_TRAP_SCORE 6'h3C

// Global register fields
`define RDS_CONFIG_ARRAYS 7:0
`define RDS_CONFIG_QUEUES 15:8
`define RDS_CONFIG_SETS 23:16
`define RDS_CONFIG_TB_DEPTH_LOG2 31:24
`define RDS_CTRL_ENABLE 0
`define RDS_STATUS_IDLE 0
`define RDS_STATUS_ACTIVE 7:4
`define RDS_PARTITION_CODE 2:0
`define RDS_PART_STATUS_CURRENT 2:0
`define RDS_PART_STATUS_PENDING 8
`define RDS_PART_STATUS_REJECTED 9
`define RDS_IRQ_QUEUES 15:0
`define RDS_IRQ_RECONF 16

// Partition codes
`define RDS_PART_4X64 3'b000
`define RDS_PART_128_64_64 3'b001
`define RDS_PART_64_64_128 3'b010
`define RDS_PART_2X128 3'b011
`define RDS_PART_1X256 3'b111

// Ring indices and sequence numbers
`define RDS_IDX_W 16
`define RDS_QRING_LOG2_W 4
`define RDS_QRING_LOG2_MAX 15
`define RDS_QRING_ALIGN 6

// Queue register fields
`define RDS_QRING_SIZE_DESC 3:0
`define RDS_QRING_SIZE_CPL 11:8
`define RDS_FETCH_INDEX 15:0
`define RDS_FETCH_SEQ 31:16
`define RDS_QCTRL_ENABLE 0
`define RDS_QCTRL_RESUME 1
`define RDS_QCTRL_SKIP 2
`define RDS_QCTRL_RESET 3
`define RDS_QSTATUS_STATE 2:0
`define RDS_QSTATUS_PARKED 4
`define RDS_QSTATUS_PARKED_BAND 6:5
`define RDS_QSTATUS_STEER_PENDING 7
`define RDS_QSTATUS_IGNORED 8
`define RDS_STEER_HOME 1:0
`define RDS_COALESCE_COUNT 7:0
`define RDS_COALESCE_TIMER 31:8
`define RDS_COALESCE_COUNT_W 8
`define RDS_COALESCE_TIMER_W 24
`define RDS_TRAP_INFO_CAUSE 3:0
`define RDS_TRAP_INFO_LAST_OK 4
`define RDS_TRAP_INFO_RECORD_FAILED 5
`define RDS_TRAP_INFO_INDEX 31:16
`define RDS_TRAP_POS_LAST_D 15:0
`define RDS_TRAP_POS_SEQ 31:16

// Queue state
`define RDS_QSTATE_W 3
`define RDS_QSTATE_IDLE 3'd0
`define RDS_QSTATE_RUNNING 3'd1
`define RDS_QSTATE_HALTING 3'd2
`define RDS_QSTATE_HALTED 3'd3
`define RDS_QSTATE_DRAINING 3'd4

// Profile staging fields
`define RDS_MATRIX_WORDS 256
`define RDS_MATRIX_ENTRY_STRIDE 8
`define RDS_GAPS_Q1 5:0
`define RDS_GAPS_E1 13:8
`define RDS_GAPS_Q2 21:16
`define RDS_GAPS_E2 29:24
`define RDS_PUBLISH_SET 2:0
`define RDS_PUBLISH_REJECTED 8
`define RDS_PUBLISH_BUSY 9
`define RDS_SET_COUNT_W 8
`define RDS_SET_STATUS_COUNT 7:0
`define RDS_SET_STATUS_VALID 8
`define RDS_SET_STATUS_BUSY 9

// Descriptor, 64 bytes, byte 0 in bits 7:0
`define RDS_DESC_W 512
`define RDS_DESC_MODE 1:0
`define RDS_DESC_TB 2
`define RDS_DESC_ALPHA 3
`define RDS_DESC_BAND 5:4
`define RDS_DESC_ZDROP_EN 6
`define RDS_DESC_SCREEN 7
`define RDS_DESC_SET 10:8
`define RDS_DESC_TAG 31:16
`define RDS_DESC_ZDROP 47:32
`define RDS_DESC_BONUS 63:48
`define RDS_DESC_QUERY_BASE 127:64
`define RDS_DESC_TARGET_BASE 191:128
`define RDS_DESC_QUERY_WINDOW 223:192
`define RDS_DESC_TARGET_WINDOW 255:224
`define RDS_DESC_QUERY_START 287:256
`define RDS_DESC_TARGET_START 319:288
`define RDS_DESC_QUERY_LEN 335:320
`define RDS_DESC_TARGET_LEN 351:336
`define RDS_DESC_LIMIT 367:352
`define RDS_DESC_RESULT_BASE 447:384
`define RDS_DESC_RESULT_SIZE 479:448

// Completion record, 64 bytes, byte 0 in bits 7:0
`define RDS_CPL_W 512
`define RDS_CPL_CAUSE 3:0
`define RDS_CPL_TRAPPED 4
`define RDS_CPL_ZDROP 5
`define RDS_CPL_LAST_OK 6
`define RDS_CPL_MQE_OK 7
`define RDS_CPL_MTE_OK 8
`define RDS_CPL_BONUS 9
`define RDS_CPL_TB 10
`define RDS_CPL_FILTERED 11
`define RDS_CPL_SCREENED 12
`define RDS_CPL_INCOMPLETE 13
`define RDS_CPL_TAG 31:16
`define RDS_CPL_LAST_D 47:32
`define RDS_CPL_INDEX 63:48
`define RDS_CPL_SEQ 79:64
`define RDS_CPL_QUEUE 83:80
`define RDS_CPL_SCORE 127:96
`define RDS_CPL_END_I 143:128
`define RDS_CPL_END_J 159:144
`define RDS_CPL_GMAX 191:160
`define RDS_CPL_GMAX_I 207:192
`define RDS_CPL_GMAX_J 223:208
`define RDS_CPL_MQE 255:224
`define RDS_CPL_MQE_J 271:256
`define RDS_CPL_MTE_I 287:272
`define RDS_CPL_MTE 319:288
`define RDS_CPL_OP_COUNT 351:320
`define RDS_CPL_FIRST 383:352
`define RDS_CPL_CELLS 415:384
`define RDS_CPL_START_I 431:416
`define RDS_CPL_START_J 447:432
`define RDS_CPL_BOUND 479:448

// Prefilter limit and bound
`define RDS_LIMIT_W 16
`define RDS_SCREEN_BOUND_W 17

// Operation record run length
`define RDS_OPREC_LEN_W 28

// AXI fixed attributes
`define RDS_AXI_SIZE_16B 3'b100
`define RDS_AXI_BURST_INCR 2'b01
`define RDS_AXI_CACHE 4'b0011
`define RDS_AXI_PROT 3'b000
`define RDS_AXI_WRITE_ID 4'd0
`define RDS_AXI_MAX_BEATS 16
`define RDS_AXI_MAX_READS 16
`define RDS_AXI_MAX_WRITES 8
`define RDS_AXI_RESP_OKAY 2'b00
`define RDS_AXI_RESP_EXOKAY 2'b01
`define RDS_AXI_RESP_SLVERR 2'b10
`define RDS_AXI_RESP_DECERR 2'b11

// Job context
// CAUSE is set at the pick for a descriptor that came back with a read error,
// and later by whichever unit traps the job. HELD is set once the job has
// acquired its parameter set, so the completion knows whether to release it.
`define RDS_CTX_QUEUE 3:0
`define RDS_CTX_SEQ 19:4
`define RDS_CTX_DIDX 35:20
`define RDS_CTX_SET 38:36
`define RDS_CTX_TB_EN 39
`define RDS_CTX_RBUF_ADDR 103:40
`define RDS_CTX_RBUF_SIZE 135:104
`define RDS_CTX_TAG 151:136
`define RDS_CTX_CAUSE 155:152
`define RDS_CTX_HELD 156
`define RDS_CTX_RAN 157
`define RDS_CTX_MODE 159:158
`define RDS_CTX_W 160

// Dispatch answer
`define RDS_DISP_W 2
`define RDS_DISP_DISPATCHED 2'd0
`define RDS_DISP_TRAP 2'd1
`define RDS_DISP_PARKED 2'd2

// Ring base address bits 63:6
`define RDS_QBASE_W 58

// Descriptor fetch
`define RDS_DESC_BYTES 16'd64
`define RDS_DESC_BEATS 4

`endif
