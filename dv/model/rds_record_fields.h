/* Descriptor and completion record fields */

#ifndef RDS_RECORD_FIELDS_H
#define RDS_RECORD_FIELDS_H

/* Descriptor fields */
#define DESC_CONTROL 0
#define DESC_TAG 2
#define DESC_ZDROP 4
#define DESC_BONUS 6
#define DESC_QUERY_BASE 8
#define DESC_TARGET_BASE 16
#define DESC_QUERY_WINDOW 24
#define DESC_TARGET_WINDOW 28
#define DESC_QUERY_START 32
#define DESC_TARGET_START 36
#define DESC_QUERY_LEN 40
#define DESC_TARGET_LEN 42
#define DESC_LIMIT 44
#define DESC_RESULT_BASE 48
#define DESC_RESULT_SIZE 56

/* Completion record fields */
#define CPL_STATUS 0
#define CPL_TAG 2
#define CPL_LAST_D 4
#define CPL_INDEX 6
#define CPL_SEQ 8
#define CPL_QUEUE 10
#define CPL_SCORE 12
#define CPL_END_I 16
#define CPL_END_J 18
#define CPL_GMAX 20
#define CPL_GMAX_I 24
#define CPL_GMAX_J 26
#define CPL_MQE 28
#define CPL_MQE_J 32
#define CPL_MTE_I 34
#define CPL_MTE 36
#define CPL_OP_COUNT 40
#define CPL_FIRST 44
#define CPL_CELLS 48
#define CPL_START_I 52
#define CPL_START_J 54
#define CPL_BOUND 56

#define STATUS_TRAPPED 0x010
#define STATUS_ZDROP 0x020
#define STATUS_LAST_OK 0x040
#define STATUS_MQE_OK 0x080
#define STATUS_MTE_OK 0x100
#define STATUS_BONUS 0x200
#define STATUS_TB 0x400
#define STATUS_FILTERED 0x800
#define STATUS_SCREENED 0x1000
#define STATUS_INCOMPLETE 0x2000

#define CONTROL_SCREEN 0x80

#endif
