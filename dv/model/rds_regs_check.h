/* Register header agreement */

#ifndef RDS_REGS_CHECK_H
#define RDS_REGS_CHECK_H

#include <stddef.h>

int rds_regs_agree(char *message, size_t size);

#endif
