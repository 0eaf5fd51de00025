# Reference model

CC ?= cc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror -fPIC
BUILD ?= build
CASES ?= ../tests/cases
REGS_INCLUDE ?= ../../sw/include

MODEL_SRCS := rds_cell.c rds_band.c rds_full.c rds_common.c rds_record.c rds_screen.c rds_model_dpi.c
TEST_SRCS := rds_case.c rds_selftest.c rds_selftest_record.c rds_selftest_screen.c rds_regs_check.c
# The unit testbenches compile this file themselves, so it is built here only as a check
REF_SRCS := rds_ref.c
HEADERS := $(wildcard *.h)

MODEL_OBJS := $(MODEL_SRCS:%.c=$(BUILD)/%.o)
TEST_OBJS := $(TEST_SRCS:%.c=$(BUILD)/%.o)
REF_OBJS := $(REF_SRCS:%.c=$(BUILD)/%.o)

.PHONY: all selftest clean

all: $(BUILD)/librds_model.a $(BUILD)/librds_model.so $(BUILD)/rds_selftest $(REF_OBJS)

$(BUILD):
	mkdir -p $(BUILD)

$(BUILD)/%.o: %.c $(HEADERS) | $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/rds_regs_check.o: rds_regs_check.c $(HEADERS) $(REGS_INCLUDE)/rds_regs.h | $(BUILD)
	$(CC) $(CFLAGS) -I$(REGS_INCLUDE) -c $< -o $@

$(BUILD)/librds_model.a: $(MODEL_OBJS)
	$(AR) rcs $@ $^

$(BUILD)/librds_model.so: $(MODEL_OBJS)
	$(CC) -shared -o $@ $^

$(BUILD)/rds_selftest: $(TEST_OBJS) $(BUILD)/librds_model.a
	$(CC) $(CFLAGS) -o $@ $(TEST_OBJS) $(BUILD)/librds_model.a

selftest: $(BUILD)/rds_selftest
	$(BUILD)/rds_selftest $(CASES)

clean:
	rm -rf $(BUILD)
