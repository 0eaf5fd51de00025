/* Prefilter self-test */

#ifndef RDS_SELFTEST_SCREEN_H
#define RDS_SELFTEST_SCREEN_H

int rds_screen_selftest(long *passed, long *failed);

#endif
