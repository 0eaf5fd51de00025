/* Register header agreement */

#include <stddef.h>
#include <stdio.h>

#include "rds_regs.h"
#include "rds_record_fields.h"
#include "rds_regs_check.h"

#define SAME(expr, value)                                                    \
    do {                                                                     \
        if ((long)(expr) != (long)(value)) {                                 \
            snprintf(message, size, "%s is %ld, model uses %ld", #expr,      \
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
    return 0;
}
