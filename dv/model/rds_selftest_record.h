/* Record layer self-test */

#ifndef RDS_SELFTEST_RECORD_H
#define RDS_SELFTEST_RECORD_H

int rds_record_selftest(long *passed, long *failed);

#endif
