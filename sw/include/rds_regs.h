/* Roadstead-SWA 1.0 registers and records */

#ifndef RDS_REGS_H
#define RDS_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Global registers */
#define RDS_REG_ID                   0x0000u
#define RDS_REG_VERSION              0x0004u
#define RDS_REG_CONFIG               0x0008u
#define RDS_REG_CTRL                 0x0010u
#define RDS_REG_STATUS               0x0014u
#define RDS_REG_PARTITION            0x0020u
#define RDS_REG_PART_STATUS          0x0024u
#define RDS_REG_IRQ_STATUS           0x0040u
#define RDS_REG_IRQ_ENABLE           0x0044u
#define RDS_REG_STAT_BUSY            0x0080u
#define RDS_REG_STAT_CELLS           0x0090u
#define RDS_REG_STAT_JOBS            0x00A0u
#define RDS_REG_STAT_PUBLISH_REJECTS 0x00A4u
#define RDS_REG_STAT_IGNORED         0x00A8u
#define RDS_REG_STAT_TRAPS           0x00ACu
#define RDS_REG_STAT_SCREENED        0x00B0u
#define RDS_REG_STAT_FILTERED        0x00B4u
#define RDS_REG_QUEUE                0x1000u
#define RDS_REG_QUEUE_STRIDE         0x0040u
#define RDS_REG_MATRIX               0x4000u
#define RDS_REG_GAPS                 0x4400u
#define RDS_REG_PUBLISH              0x4404u
#define RDS_REG_SET_STATUS           0x4420u

#define RDS_REG_STAT_BUSY_OF(a)  (RDS_REG_STAT_BUSY + 4u * (uint32_t)(a))
#define RDS_REG_STAT_CELLS_OF(a) (RDS_REG_STAT_CELLS + 4u * (uint32_t)(a))
#define RDS_REG_SET_STATUS_OF(s) (RDS_REG_SET_STATUS + 4u * (uint32_t)(s))
#define RDS_REG_QUEUE_OF(q, reg) \
  (RDS_REG_QUEUE + RDS_REG_QUEUE_STRIDE * (uint32_t)(q) + (reg))

/* Matrix word of entry (a, b), which sits in byte b % 4 */
#define RDS_REG_MATRIX_OF(a, b) \
  (RDS_REG_MATRIX + 32u * (uint32_t)(a) + 4u * ((uint32_t)(b) >> 2))

#define RDS_ID_VALUE      0x52445357u
/* Release 1.0: major in bits 15:8, minor in bits 7:0 */
#define RDS_VERSION_MAJOR 1u
#define RDS_VERSION_MINOR 0u
#define RDS_VERSION_VALUE 0x00000100u

/* Queue registers, offsets within a queue block */
#define RDS_QREG_DESC_BASE_LO 0x00u
#define RDS_QREG_DESC_BASE_HI 0x04u
#define RDS_QREG_CPL_BASE_LO  0x08u
#define RDS_QREG_CPL_BASE_HI  0x0Cu
#define RDS_QREG_RING_SIZE    0x10u
#define RDS_QREG_DESC_PROD    0x14u
#define RDS_QREG_FETCH        0x18u
#define RDS_QREG_CPL_PROD     0x1Cu
#define RDS_QREG_CPL_CONS     0x20u
#define RDS_QREG_CTRL         0x24u
#define RDS_QREG_STATUS       0x28u
#define RDS_QREG_STEER        0x2Cu
#define RDS_QREG_COALESCE     0x30u
#define RDS_QREG_TRAP_INFO    0x34u
#define RDS_QREG_TRAP_POS     0x38u
#define RDS_QREG_TRAP_SCORE   0x3Cu

/* Sizes */
#define RDS_NUM_ARRAYS    4u
#define RDS_NUM_QUEUES    16u
#define RDS_NUM_SETS      8u
#define RDS_ALPHA         32u
#define RDS_DNA_MAX_LEN   32768u
#define RDS_PROT_MAX_LEN  8192u
/* Full build; a reduced build gives its depth in CONFIG.TB_DEPTH_LOG2 */
#define RDS_TB_DEPTH      8192u
#define RDS_QRING_LOG2_MAX  15u
#define RDS_MATRIX_WORDS  256u

/* Field access, NAME_SHIFT and NAME_MASK (mask before shifting) */
#define RDS_GET(value, name) \
  (((uint32_t)(value) >> name##_SHIFT) & name##_MASK)
#define RDS_PUT(name, field) \
  (((uint32_t)(field) & name##_MASK) << name##_SHIFT)

/* CONFIG */
#define RDS_CONFIG_ARRAYS_SHIFT        0
#define RDS_CONFIG_ARRAYS_MASK         0xFFu
#define RDS_CONFIG_QUEUES_SHIFT        8
#define RDS_CONFIG_QUEUES_MASK         0xFFu
#define RDS_CONFIG_SETS_SHIFT          16
#define RDS_CONFIG_SETS_MASK           0xFFu
#define RDS_CONFIG_TB_DEPTH_LOG2_SHIFT 24
#define RDS_CONFIG_TB_DEPTH_LOG2_MASK  0xFFu

/* CTRL and STATUS */
#define RDS_CTRL_ENABLE_SHIFT   0
#define RDS_CTRL_ENABLE_MASK    0x1u
#define RDS_STATUS_IDLE_SHIFT   0
#define RDS_STATUS_IDLE_MASK    0x1u
#define RDS_STATUS_ACTIVE_SHIFT 4
#define RDS_STATUS_ACTIVE_MASK  0xFu

/* PARTITION and PART_STATUS */
#define RDS_PARTITION_CODE_SHIFT        0
#define RDS_PARTITION_CODE_MASK         0x7u
#define RDS_PART_STATUS_CURRENT_SHIFT   0
#define RDS_PART_STATUS_CURRENT_MASK    0x7u
#define RDS_PART_STATUS_PENDING_SHIFT   8
#define RDS_PART_STATUS_PENDING_MASK    0x1u
#define RDS_PART_STATUS_REJECTED_SHIFT  9
#define RDS_PART_STATUS_REJECTED_MASK   0x1u

#define RDS_PART_4X64      0x0u
#define RDS_PART_128_64_64 0x1u
#define RDS_PART_64_64_128 0x2u
#define RDS_PART_2X128     0x3u
#define RDS_PART_1X256     0x7u

/* IRQ_STATUS and IRQ_ENABLE */
#define RDS_IRQ_QUEUES_SHIFT 0
#define RDS_IRQ_QUEUES_MASK  0xFFFFu
#define RDS_IRQ_RECONF_SHIFT 16
#define RDS_IRQ_RECONF_MASK  0x1u

/* Ring bases, address bits 31:6 in DESC_BASE_LO and CPL_BASE_LO */
#define RDS_QBASE_LO_SHIFT 6
#define RDS_QBASE_LO_MASK  0x3FFFFFFu
#define RDS_RING_ENTRY_BYTES 64u

/* DESC_PROD, CPL_PROD and CPL_CONS */
#define RDS_INDEX_SHIFT 0
#define RDS_INDEX_MASK  0xFFFFu

/* Queue RING_SIZE */
#define RDS_QRING_SIZE_DESC_SHIFT 0
#define RDS_QRING_SIZE_DESC_MASK  0xFu
#define RDS_QRING_SIZE_CPL_SHIFT  8
#define RDS_QRING_SIZE_CPL_MASK   0xFu

/* FETCH */
#define RDS_FETCH_INDEX_SHIFT 0
#define RDS_FETCH_INDEX_MASK  0xFFFFu
#define RDS_FETCH_SEQ_SHIFT   16
#define RDS_FETCH_SEQ_MASK    0xFFFFu

/* Queue CTRL */
#define RDS_QCTRL_ENABLE_SHIFT 0
#define RDS_QCTRL_ENABLE_MASK  0x1u
#define RDS_QCTRL_RESUME_SHIFT 1
#define RDS_QCTRL_RESUME_MASK  0x1u
#define RDS_QCTRL_SKIP_SHIFT   2
#define RDS_QCTRL_SKIP_MASK    0x1u
#define RDS_QCTRL_RESET_SHIFT  3
#define RDS_QCTRL_RESET_MASK   0x1u

/* Queue STATUS */
#define RDS_QSTATUS_STATE_SHIFT         0
#define RDS_QSTATUS_STATE_MASK          0x7u
#define RDS_QSTATUS_PARKED_SHIFT        4
#define RDS_QSTATUS_PARKED_MASK         0x1u
#define RDS_QSTATUS_PARKED_BAND_SHIFT   5
#define RDS_QSTATUS_PARKED_BAND_MASK    0x3u
#define RDS_QSTATUS_STEER_PENDING_SHIFT 7
#define RDS_QSTATUS_STEER_PENDING_MASK  0x1u
#define RDS_QSTATUS_IGNORED_SHIFT       8
#define RDS_QSTATUS_IGNORED_MASK        0x1u

#define RDS_QSTATE_IDLE     0u
#define RDS_QSTATE_RUNNING  1u
#define RDS_QSTATE_HALTING  2u
#define RDS_QSTATE_HALTED   3u
#define RDS_QSTATE_DRAINING 4u

/* STEER and COALESCE */
#define RDS_STEER_HOME_SHIFT     0
#define RDS_STEER_HOME_MASK      0x3u
#define RDS_COALESCE_COUNT_SHIFT 0
#define RDS_COALESCE_COUNT_MASK  0xFFu
#define RDS_COALESCE_TIMER_SHIFT 8
#define RDS_COALESCE_TIMER_MASK  0xFFFFFFu

/* Reset values other than 0 */
#define RDS_STATUS_RESET     0x00000001u
#define RDS_STEER_RESET(q)   ((uint32_t)(q) % RDS_NUM_ARRAYS)
#define RDS_COALESCE_RESET   0x00000001u

/* Trap registers */
#define RDS_TRAP_INFO_CAUSE_SHIFT         0
#define RDS_TRAP_INFO_CAUSE_MASK          0xFu
#define RDS_TRAP_INFO_LAST_OK_SHIFT       4
#define RDS_TRAP_INFO_LAST_OK_MASK        0x1u
#define RDS_TRAP_INFO_RECORD_FAILED_SHIFT 5
#define RDS_TRAP_INFO_RECORD_FAILED_MASK  0x1u
#define RDS_TRAP_INFO_INDEX_SHIFT         16
#define RDS_TRAP_INFO_INDEX_MASK          0xFFFFu
#define RDS_TRAP_POS_LAST_D_SHIFT         0
#define RDS_TRAP_POS_LAST_D_MASK          0xFFFFu
#define RDS_TRAP_POS_SEQ_SHIFT            16
#define RDS_TRAP_POS_SEQ_MASK             0xFFFFu

/* Trap causes */
#define RDS_CAUSE_NONE       0u
#define RDS_CAUSE_TB_DEPTH   1u
#define RDS_CAUSE_WINDOW     2u
#define RDS_CAUSE_DESC       3u
#define RDS_CAUSE_SET        4u
#define RDS_CAUSE_RESULT_OVF 5u
#define RDS_CAUSE_AXI_READ   6u
#define RDS_CAUSE_AXI_WRITE  7u

/* Matrix entry, one a byte; bit 7 reads back as a copy of bit 6 */
#define RDS_MATRIX_ENTRY_MASK 0x7Fu
#define RDS_SUB_MIN           (-64)
#define RDS_SUB_MAX           63
#define RDS_GAP_MAX           63u

/* Profile staging */
#define RDS_GAPS_Q1_SHIFT           0
#define RDS_GAPS_Q1_MASK            0x3Fu
#define RDS_GAPS_E1_SHIFT           8
#define RDS_GAPS_E1_MASK            0x3Fu
#define RDS_GAPS_Q2_SHIFT           16
#define RDS_GAPS_Q2_MASK            0x3Fu
#define RDS_GAPS_E2_SHIFT           24
#define RDS_GAPS_E2_MASK            0x3Fu
#define RDS_PUBLISH_SET_SHIFT       0
#define RDS_PUBLISH_SET_MASK        0x7u
#define RDS_PUBLISH_REJECTED_SHIFT  8
#define RDS_PUBLISH_REJECTED_MASK   0x1u
#define RDS_PUBLISH_BUSY_SHIFT      9
#define RDS_PUBLISH_BUSY_MASK       0x1u
#define RDS_SET_STATUS_COUNT_SHIFT  0
#define RDS_SET_STATUS_COUNT_MASK   0xFFu
#define RDS_SET_STATUS_VALID_SHIFT  8
#define RDS_SET_STATUS_VALID_MASK   0x1u
#define RDS_SET_STATUS_BUSY_SHIFT   9
#define RDS_SET_STATUS_BUSY_MASK    0x1u

/* Descriptor control halfword */
#define RDS_DESC_MODE_SHIFT     0
#define RDS_DESC_MODE_MASK      0x3u
#define RDS_DESC_TB_SHIFT       2
#define RDS_DESC_TB_MASK        0x1u
#define RDS_DESC_ALPHA_SHIFT    3
#define RDS_DESC_ALPHA_MASK     0x1u
#define RDS_DESC_BAND_SHIFT     4
#define RDS_DESC_BAND_MASK      0x3u
#define RDS_DESC_ZDROP_EN_SHIFT 6
#define RDS_DESC_ZDROP_EN_MASK  0x1u
#define RDS_DESC_SCREEN_SHIFT   7
#define RDS_DESC_SCREEN_MASK    0x1u
#define RDS_DESC_SET_SHIFT      8
#define RDS_DESC_SET_MASK       0x7u

/* Screening limit E, the halfword at byte 44 */
#define RDS_DESC_LIMIT_OFFSET 44u
#define RDS_DESC_LIMIT_MASK   0xFFFFu

#define RDS_MODE_GLOBAL 0u
#define RDS_MODE_EXTEND 1u
#define RDS_MODE_LOCAL  2u
#define RDS_ALPHA_DNA2  0u
#define RDS_ALPHA_PROT5 1u
#define RDS_BAND_64     0u
#define RDS_BAND_128    1u
#define RDS_BAND_256    2u

/* Completion status halfword */
#define RDS_CPL_CAUSE_SHIFT   0
#define RDS_CPL_CAUSE_MASK    0xFu
#define RDS_CPL_TRAPPED_SHIFT 4
#define RDS_CPL_TRAPPED_MASK  0x1u
#define RDS_CPL_ZDROP_SHIFT   5
#define RDS_CPL_ZDROP_MASK    0x1u
#define RDS_CPL_LAST_OK_SHIFT 6
#define RDS_CPL_LAST_OK_MASK  0x1u
#define RDS_CPL_MQE_OK_SHIFT  7
#define RDS_CPL_MQE_OK_MASK   0x1u
#define RDS_CPL_MTE_OK_SHIFT  8
#define RDS_CPL_MTE_OK_MASK   0x1u
#define RDS_CPL_BONUS_SHIFT   9
#define RDS_CPL_BONUS_MASK    0x1u
#define RDS_CPL_TB_SHIFT      10
#define RDS_CPL_TB_MASK       0x1u
#define RDS_CPL_FILTERED_SHIFT   11
#define RDS_CPL_FILTERED_MASK    0x1u
#define RDS_CPL_SCREENED_SHIFT   12
#define RDS_CPL_SCREENED_MASK    0x1u
#define RDS_CPL_INCOMPLETE_SHIFT 13
#define RDS_CPL_INCOMPLETE_MASK  0x1u

/* Screening bound B, the word at byte 56 */
#define RDS_CPL_BOUND_OFFSET 56u
#define RDS_CPL_BOUND_MASK   0xFFFFFFFFu

/* Completion queue halfword, bits 15:4 written as 0 */
#define RDS_CPL_QUEUE_SHIFT 0
#define RDS_CPL_QUEUE_MASK  0xFu

/* Operation record */
#define RDS_OPREC_OP_SHIFT  0
#define RDS_OPREC_OP_MASK   0xFu
#define RDS_OPREC_LEN_SHIFT 4
#define RDS_OPREC_LEN_MASK  0xFFFFFFFu
#define RDS_OP_M 0u
#define RDS_OP_I 1u
#define RDS_OP_D 2u

/* Job descriptor, little-endian in memory */
struct rds_desc {
  uint16_t control;
  uint16_t tag;
  uint16_t zdrop;
  uint16_t end_bonus;
  uint64_t query_base;
  uint64_t target_base;
  uint32_t query_window;
  uint32_t target_window;
  uint32_t query_start;
  uint32_t target_start;
  uint16_t query_len;
  uint16_t target_len;
  uint16_t limit;
  uint16_t reserved0;
  uint64_t result_base;
  uint32_t result_size;
  uint32_t reserved1;
};

/* Completion record, little-endian in memory */
struct rds_cpl {
  uint16_t status;
  uint16_t tag;
  uint16_t last_diag;
  uint16_t desc_index;
  uint16_t seq;
  uint16_t queue;
  int32_t score;
  uint16_t end_i;
  uint16_t end_j;
  int32_t gmax;
  uint16_t gmax_i;
  uint16_t gmax_j;
  int32_t mqe;
  uint16_t mqe_j;
  uint16_t mte_i;
  int32_t mte;
  uint32_t op_count;
  uint32_t first_offset;
  uint32_t cells;
  uint16_t start_i;
  uint16_t start_j;
  uint32_t bound;
  uint32_t reserved;
};

#ifdef __cplusplus
#define RDS_STATIC_ASSERT static_assert
#else
#define RDS_STATIC_ASSERT _Static_assert
#endif

RDS_STATIC_ASSERT(sizeof(struct rds_desc) == 64, "descriptor is 64 bytes");
RDS_STATIC_ASSERT(sizeof(struct rds_cpl) == 64, "completion record size");
RDS_STATIC_ASSERT(offsetof(struct rds_desc, result_base) == 48, "result base");
RDS_STATIC_ASSERT(offsetof(struct rds_cpl, cells) == 48, "cells");
RDS_STATIC_ASSERT(offsetof(struct rds_cpl, start_i) == 52, "start cell");
RDS_STATIC_ASSERT(offsetof(struct rds_desc, limit) == RDS_DESC_LIMIT_OFFSET, "limit");
RDS_STATIC_ASSERT(offsetof(struct rds_cpl, bound) == RDS_CPL_BOUND_OFFSET, "bound");

#endif
