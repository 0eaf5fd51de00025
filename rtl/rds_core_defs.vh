// Roadstead-SWA alignment core bundles

`ifndef RDS_CORE_DEFS_VH
`define RDS_CORE_DEFS_VH

// Group position and offset bounds
`define RDS_POS_W 8
`define RDS_BOUND_W 9

// Anti-diagonal tag
`define RDS_TAG_JID 1:0
`define RDS_TAG_LAST 2
`define RDS_TAG_D 18:3
`define RDS_TAG_LO 34:19
`define RDS_TAG_TRAP 35
`define RDS_TAG_SLOT 6:3
`define RDS_TAG_W 36

// Reduction fields of the previous command
`define RDS_RED_REAL 0
`define RDS_RED_TOP 8:1
`define RDS_RED_BOT 16:9
`define RDS_RED_LROW_OK 17
`define RDS_RED_LROW_POS 25:18
`define RDS_RED_LCOL_OK 26
`define RDS_RED_LCOL_POS 34:27
`define RDS_RED_TAG 70:35
`define RDS_RED_W 71

// Group command, sequencer to arrays
`define RDS_CMD_VALID 0
`define RDS_CMD_REAL 1
`define RDS_CMD_D 17:2
`define RDS_CMD_TOP 25:18
`define RDS_CMD_NLO 34:26
`define RDS_CMD_NHE 43:35
`define RDS_CMD_ROW0_OK 44
`define RDS_CMD_COL0_OK 45
`define RDS_CMD_COL0_POS 53:46
`define RDS_CMD_MASK_UP 54
`define RDS_CMD_MASK_LEFT 55
`define RDS_CMD_MASK_DTOP 56
`define RDS_CMD_MASK_DBOT 57
`define RDS_CMD_BND_LANE 66:58
`define RDS_CMD_BND_SCORE 98:67
`define RDS_CMD_MODE 100:99
`define RDS_CMD_Q1 106:101
`define RDS_CMD_E1 112:107
`define RDS_CMD_Q2 118:113
`define RDS_CMD_E2 124:119
`define RDS_CMD_LOAD 125
`define RDS_CMD_LOAD_POS 133:126
`define RDS_CMD_PROW 357:134
`define RDS_CMD_INJ 358
`define RDS_CMD_INJ_POS 366:359
`define RDS_CMD_TSYM 371:367
`define RDS_CMD_RED 442:372
`define RDS_CMD_TBW 443
`define RDS_CMD_TBA (443 + `RDS_TB_ADDR_W):444
`define RDS_CMD_W (444 + `RDS_TB_ADDR_W)

// Array partial reduction
`define RDS_PRT_VALID 0
`define RDS_PRT_TAG 36:1
`define RDS_PRT_COUNT 43:37
`define RDS_PRT_MAX_V 44
`define RDS_PRT_MAX_S 76:45
`define RDS_PRT_MAX_O 84:77
`define RDS_PRT_LROW_V 85
`define RDS_PRT_LROW_S 117:86
`define RDS_PRT_LCOL_V 118
`define RDS_PRT_LCOL_S 150:119
`define RDS_PRT_W 151

// Array edge scores
`define RDS_EDGE_VALID 0
`define RDS_EDGE_JID 2:1
`define RDS_EDGE_SLOT 6:3
`define RDS_EDGE_TOP_V 7
`define RDS_EDGE_TOP_S 39:8
`define RDS_EDGE_BOT_V 40
`define RDS_EDGE_BOT_S 72:41
`define RDS_EDGE_W 73
`endif
