/* Register header agreement */

#include <stddef.h>
#include <stdio.h>

#include "rds_regs.h"
#include "rds_record_fields.h"
#include "rds_regs_check.h"

#define SAME(expr, value)                                                    \
    do {                                                                     \
        if ((long)(expr) != (long)(value)) {                                 \
            snprintf(message, size, "%s is %ld, expected %ld", #expr,        \
                     (long)(expr), (long)(value));                           \
            return -1;                                                       \
        }                                                                    \
    } while (0)

int rds_regs_agree(char *message, size_t size)
{
    /* Descriptor */
    SAME(sizeof(struct rds_desc), 64);
    SAME(offsetof(struct rds_desc, control), DESC_CONTROL);
    SAME(offsetof(struct rds_desc, tag), DESC_TAG);
    SAME(offsetof(struct rds_desc, zdrop), DESC_ZDROP);
    SAME(offsetof(struct rds_desc, end_bonus), DESC_BONUS);
    SAME(offsetof(struct rds_desc, query_base), DESC_QUERY_BASE);
    SAME(offsetof(struct rds_desc, target_base), DESC_TARGET_BASE);
    SAME(offsetof(struct rds_desc, query_window), DESC_QUERY_WINDOW);
    SAME(offsetof(struct rds_desc, target_window), DESC_TARGET_WINDOW);
    SAME(offsetof(struct rds_desc, query_start), DESC_QUERY_START);
    SAME(offsetof(struct rds_desc, target_start), DESC_TARGET_START);
    SAME(offsetof(struct rds_desc, query_len), DESC_QUERY_LEN);
    SAME(offsetof(struct rds_desc, target_len), DESC_TARGET_LEN);
    SAME(offsetof(struct rds_desc, result_base), DESC_RESULT_BASE);
    SAME(offsetof(struct rds_desc, result_size), DESC_RESULT_SIZE);
    SAME(RDS_DESC_MODE_SHIFT, 0);
    SAME(RDS_DESC_TB_SHIFT, 2);
    SAME(RDS_DESC_ALPHA_SHIFT, 3);
    SAME(RDS_DESC_BAND_SHIFT, 4);
    SAME(RDS_DESC_ZDROP_EN_SHIFT, 6);
    SAME(RDS_DESC_SET_SHIFT, 8);

    /* Completion record */
    SAME(sizeof(struct rds_cpl), 64);
    SAME(offsetof(struct rds_cpl, status), CPL_STATUS);
    SAME(offsetof(struct rds_cpl, tag), CPL_TAG);
    SAME(offsetof(struct rds_cpl, last_diag), CPL_LAST_D);
    SAME(offsetof(struct rds_cpl, desc_index), CPL_INDEX);
    SAME(offsetof(struct rds_cpl, seq), CPL_SEQ);
    SAME(offsetof(struct rds_cpl, queue), CPL_QUEUE);
    SAME(offsetof(struct rds_cpl, score), CPL_SCORE);
    SAME(offsetof(struct rds_cpl, end_i), CPL_END_I);
    SAME(offsetof(struct rds_cpl, end_j), CPL_END_J);
    SAME(offsetof(struct rds_cpl, gmax), CPL_GMAX);
    SAME(offsetof(struct rds_cpl, gmax_i), CPL_GMAX_I);
    SAME(offsetof(struct rds_cpl, gmax_j), CPL_GMAX_J);
    SAME(offsetof(struct rds_cpl, mqe), CPL_MQE);
    SAME(offsetof(struct rds_cpl, mqe_j), CPL_MQE_J);
    SAME(offsetof(struct rds_cpl, mte_i), CPL_MTE_I);
    SAME(offsetof(struct rds_cpl, mte), CPL_MTE);
    SAME(offsetof(struct rds_cpl, op_count), CPL_OP_COUNT);
    SAME(offsetof(struct rds_cpl, first_offset), CPL_FIRST);
    SAME(offsetof(struct rds_cpl, cells), CPL_CELLS);
    SAME(offsetof(struct rds_cpl, start_i), CPL_START_I);
    SAME(offsetof(struct rds_cpl, start_j), CPL_START_J);
    SAME(1u << RDS_CPL_TRAPPED_SHIFT, STATUS_TRAPPED);
    SAME(1u << RDS_CPL_ZDROP_SHIFT, STATUS_ZDROP);
    SAME(1u << RDS_CPL_LAST_OK_SHIFT, STATUS_LAST_OK);
    SAME(1u << RDS_CPL_MQE_OK_SHIFT, STATUS_MQE_OK);
    SAME(1u << RDS_CPL_MTE_OK_SHIFT, STATUS_MTE_OK);
    SAME(1u << RDS_CPL_BONUS_SHIFT, STATUS_BONUS);
    SAME(1u << RDS_CPL_TB_SHIFT, STATUS_TB);
    SAME(RDS_CAUSE_TB_DEPTH, 1);
    SAME(RDS_CAUSE_WINDOW, 2);
    SAME(RDS_CAUSE_DESC, 3);
    SAME(RDS_CAUSE_SET, 4);
    SAME(RDS_CAUSE_RESULT_OVF, 5);
    SAME(RDS_CAUSE_AXI_READ, 6);
    SAME(RDS_CAUSE_AXI_WRITE, 7);
    SAME(RDS_CPL_QUEUE_MASK << RDS_CPL_QUEUE_SHIFT, 0xF);

    /* Prefilter fields and counters */
#ifdef RDS_DESC_SCREEN_SHIFT
    SAME(RDS_DESC_SCREEN_SHIFT, 7);
    SAME(RDS_DESC_SCREEN_MASK, 1);
    SAME(RDS_DESC_LIMIT_OFFSET, DESC_LIMIT);
    SAME(RDS_DESC_LIMIT_MASK, 0xFFFF);
    SAME(1u << RDS_CPL_FILTERED_SHIFT, STATUS_FILTERED);
    SAME(RDS_CPL_FILTERED_MASK, 1);
    SAME(1u << RDS_CPL_SCREENED_SHIFT, STATUS_SCREENED);
    SAME(RDS_CPL_SCREENED_MASK, 1);
    SAME(1u << RDS_CPL_INCOMPLETE_SHIFT, STATUS_INCOMPLETE);
    SAME(RDS_CPL_INCOMPLETE_MASK, 1);
    SAME(RDS_CPL_BOUND_OFFSET, CPL_BOUND);
    SAME(RDS_CPL_BOUND_MASK, 0xFFFFFFFFL);
    SAME(RDS_REG_STAT_SCREENED, 0x00B0);
    SAME(RDS_REG_STAT_FILTERED, 0x00B4);
    SAME(1u << RDS_DESC_SCREEN_SHIFT, CONTROL_SCREEN);
#else
    snprintf(message, size, "rds_regs.h has no prefilter fields (RDS_DESC_SCREEN_SHIFT)");
    return -1;
#endif

    /* Global register addresses, as the interface chapter gives them */
    SAME(RDS_REG_ID, 0x0000);
    SAME(RDS_REG_VERSION, 0x0004);
    SAME(RDS_REG_CONFIG, 0x0008);
    SAME(RDS_REG_CTRL, 0x0010);
    SAME(RDS_REG_STATUS, 0x0014);
    SAME(RDS_REG_PARTITION, 0x0020);
    SAME(RDS_REG_PART_STATUS, 0x0024);
    SAME(RDS_REG_IRQ_STATUS, 0x0040);
    SAME(RDS_REG_IRQ_ENABLE, 0x0044);
    SAME(RDS_REG_STAT_BUSY_OF(3), 0x008C);
    SAME(RDS_REG_STAT_CELLS_OF(3), 0x009C);
    SAME(RDS_REG_STAT_JOBS, 0x00A0);
    SAME(RDS_REG_STAT_PUBLISH_REJECTS, 0x00A4);
    SAME(RDS_REG_STAT_IGNORED, 0x00A8);
    SAME(RDS_REG_STAT_TRAPS, 0x00AC);
    SAME(RDS_ID_VALUE, 0x52445357);
    SAME(RDS_VERSION_VALUE, (RDS_VERSION_MAJOR << 8) | RDS_VERSION_MINOR);
    SAME(RDS_VERSION_VALUE, 0x00000100);

    /* Queue registers */
    SAME(RDS_REG_QUEUE_OF(15, RDS_QREG_TRAP_SCORE), 0x13FC);
    SAME(RDS_QREG_DESC_BASE_LO, 0x00);
    SAME(RDS_QREG_DESC_BASE_HI, 0x04);
    SAME(RDS_QREG_CPL_BASE_LO, 0x08);
    SAME(RDS_QREG_CPL_BASE_HI, 0x0C);
    SAME(RDS_QREG_RING_SIZE, 0x10);
    SAME(RDS_QREG_DESC_PROD, 0x14);
    SAME(RDS_QREG_FETCH, 0x18);
    SAME(RDS_QREG_CPL_PROD, 0x1C);
    SAME(RDS_QREG_CPL_CONS, 0x20);
    SAME(RDS_QREG_CTRL, 0x24);
    SAME(RDS_QREG_STATUS, 0x28);
    SAME(RDS_QREG_STEER, 0x2C);
    SAME(RDS_QREG_COALESCE, 0x30);
    SAME(RDS_QREG_TRAP_INFO, 0x34);
    SAME(RDS_QREG_TRAP_POS, 0x38);
    SAME(RDS_QREG_TRAP_SCORE, 0x3C);

    /* Staging and parameter sets */
    SAME(RDS_REG_MATRIX_OF(31, 31), 0x43FC);
    SAME(RDS_REG_MATRIX_OF(1, 5), 0x4024);
    SAME(RDS_REG_GAPS, 0x4400);
    SAME(RDS_REG_PUBLISH, 0x4404);
    SAME(RDS_REG_SET_STATUS_OF(7), 0x443C);
    SAME(RDS_MATRIX_WORDS, 256);

    /* Fields, each as the mask it covers in its register */
    SAME(RDS_PUT(RDS_CONFIG_ARRAYS, ~0u), 0x000000FFL);
    SAME(RDS_PUT(RDS_CONFIG_QUEUES, ~0u), 0x0000FF00L);
    SAME(RDS_PUT(RDS_CONFIG_SETS, ~0u), 0x00FF0000L);
    SAME(RDS_PUT(RDS_CONFIG_TB_DEPTH_LOG2, ~0u), 0xFF000000L);
    SAME(RDS_PUT(RDS_CTRL_ENABLE, ~0u), 0x1);
    SAME(RDS_PUT(RDS_STATUS_IDLE, ~0u) | RDS_PUT(RDS_STATUS_ACTIVE, ~0u), 0xF1);
    SAME(RDS_PUT(RDS_PARTITION_CODE, ~0u), 0x7);
    SAME(RDS_PUT(RDS_PART_STATUS_CURRENT, ~0u), 0x7);
    SAME(RDS_PUT(RDS_PART_STATUS_PENDING, ~0u), 0x100);
    SAME(RDS_PUT(RDS_PART_STATUS_REJECTED, ~0u), 0x200);
    SAME(RDS_PUT(RDS_IRQ_QUEUES, ~0u), 0xFFFF);
    SAME(RDS_PUT(RDS_IRQ_RECONF, ~0u), 0x10000);
    SAME(RDS_PUT(RDS_QBASE_LO, ~0u), 0xFFFFFFC0L);
    SAME(RDS_PUT(RDS_INDEX, ~0u), 0xFFFF);
    SAME(RDS_PUT(RDS_QRING_SIZE_DESC, ~0u) | RDS_PUT(RDS_QRING_SIZE_CPL, ~0u), 0xF0F);
    SAME(RDS_PUT(RDS_FETCH_INDEX, ~0u), 0xFFFF);
    SAME(RDS_PUT(RDS_FETCH_SEQ, ~0u), 0xFFFF0000L);
    SAME(RDS_PUT(RDS_QCTRL_ENABLE, ~0u), 0x1);
    SAME(RDS_PUT(RDS_QCTRL_RESUME, ~0u), 0x2);
    SAME(RDS_PUT(RDS_QCTRL_SKIP, ~0u), 0x4);
    SAME(RDS_PUT(RDS_QCTRL_RESET, ~0u), 0x8);
    SAME(RDS_PUT(RDS_QSTATUS_STATE, ~0u), 0x7);
    SAME(RDS_PUT(RDS_QSTATUS_PARKED, ~0u), 0x10);
    SAME(RDS_PUT(RDS_QSTATUS_PARKED_BAND, ~0u), 0x60);
    SAME(RDS_PUT(RDS_QSTATUS_STEER_PENDING, ~0u), 0x80);
    SAME(RDS_PUT(RDS_QSTATUS_IGNORED, ~0u), 0x100);
    SAME(RDS_PUT(RDS_STEER_HOME, ~0u), 0x3);
    SAME(RDS_PUT(RDS_COALESCE_COUNT, ~0u), 0xFF);
    SAME(RDS_PUT(RDS_COALESCE_TIMER, ~0u), 0xFFFFFF00L);
    SAME(RDS_PUT(RDS_TRAP_INFO_CAUSE, ~0u), 0xF);
    SAME(RDS_PUT(RDS_TRAP_INFO_LAST_OK, ~0u), 0x10);
    SAME(RDS_PUT(RDS_TRAP_INFO_RECORD_FAILED, ~0u), 0x20);
    SAME(RDS_PUT(RDS_TRAP_INFO_INDEX, ~0u), 0xFFFF0000L);
    SAME(RDS_PUT(RDS_TRAP_POS_LAST_D, ~0u), 0xFFFF);
    SAME(RDS_PUT(RDS_TRAP_POS_SEQ, ~0u), 0xFFFF0000L);
    SAME(RDS_PUT(RDS_GAPS_Q1, ~0u) | RDS_PUT(RDS_GAPS_E1, ~0u) | RDS_PUT(RDS_GAPS_Q2, ~0u) |
             RDS_PUT(RDS_GAPS_E2, ~0u),
         0x3F3F3F3FL);
    SAME(RDS_PUT(RDS_PUBLISH_SET, ~0u), 0x7);
    SAME(RDS_PUT(RDS_PUBLISH_REJECTED, ~0u), 0x100);
    SAME(RDS_PUT(RDS_PUBLISH_BUSY, ~0u), 0x200);
    SAME(RDS_PUT(RDS_SET_STATUS_COUNT, ~0u), 0xFF);
    SAME(RDS_PUT(RDS_SET_STATUS_VALID, ~0u), 0x100);
    SAME(RDS_PUT(RDS_SET_STATUS_BUSY, ~0u), 0x200);
    SAME(RDS_MATRIX_ENTRY_MASK, 0x7F);

    /* Codes and reset values */
    SAME(RDS_PART_4X64, 0);
    SAME(RDS_PART_128_64_64, 1);
    SAME(RDS_PART_64_64_128, 2);
    SAME(RDS_PART_2X128, 3);
    SAME(RDS_PART_1X256, 7);
    SAME(RDS_QSTATE_IDLE, 0);
    SAME(RDS_QSTATE_RUNNING, 1);
    SAME(RDS_QSTATE_HALTING, 2);
    SAME(RDS_QSTATE_HALTED, 3);
    SAME(RDS_QSTATE_DRAINING, 4);
    SAME(RDS_STATUS_RESET, 1);
    SAME(RDS_STEER_RESET(6), 2);
    SAME(RDS_COALESCE_RESET, 1);
    return 0;
}
