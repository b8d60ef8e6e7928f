# reference model: library for the testbench, runner, Spike and SoftFloat checks

MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/refmodel
MODEL_TEST_DIR ?= dv/tests/cases/model
# the model's own programs and every program that Spike can run
REFCHECK_ELFS ?= build/tests/model $(addprefix build/tests/,$(addsuffix .elf,$(TESTS_SPIKE)))
PYTHON ?= python3
RISCV_PREFIX ?= riscv64-unknown-elf-

# x87 extended precision carries the FP routines, so rounding must stay dynamic
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -O2 -Wall -Werror -fPIC -frounding-math -ffp-contract=off

MODEL_LIB_SOURCES := $(addprefix $(MODEL_DIR)/,dgf_ref_api.c dgf_ref_csr.c \
  dgf_ref_exec.c dgf_ref_fp.c dgf_ref_mem.c)
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_OBJECTS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_LIB_SOURCES))
MODEL_LIB := $(MODEL_BUILD)/libdgf_ref.a
MODEL_RUNNER := $(MODEL_BUILD)/dgf_ref_run
MODEL_FP_TEST := $(MODEL_BUILD)/dgf_fp_test
MODEL_SPLIT_TEST := $(MODEL_BUILD)/dgf_split_test

MODEL_TEST_SOURCES := $(wildcard $(MODEL_TEST_DIR)/*.S)
MODEL_TEST_ELFS := $(patsubst $(MODEL_TEST_DIR)/%.S,build/tests/model/%.elf,$(MODEL_TEST_SOURCES))
MODEL_TEST_ARCH := -march=rv64gc_zba_zbb -mabi=lp64d -nostdlib -nostartfiles

.PHONY: refmodel model-tests refcheck fpcheck splitcheck

refmodel: $(MODEL_LIB) $(MODEL_RUNNER) $(MODEL_FP_TEST) $(MODEL_SPLIT_TEST)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_RUNNER): $(MODEL_DIR)/dgf_ref_run.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) -lm -o $@

$(MODEL_FP_TEST): $(MODEL_DIR)/dgf_fp_test.c $(MODEL_BUILD)/dgf_ref_fp.o
	$(MODEL_CC) $(MODEL_CFLAGS) $^ -lm -o $@

$(MODEL_SPLIT_TEST): $(MODEL_DIR)/dgf_split_test.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) -lm -o $@

build/tests/model/%.elf: $(MODEL_TEST_DIR)/%.S $(MODEL_TEST_DIR)/model.ld $(MODEL_TEST_DIR)/model_test.h
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(MODEL_TEST_ARCH) -T $(MODEL_TEST_DIR)/model.ld $< -o $@

model-tests: $(MODEL_TEST_ELFS)

refcheck: $(MODEL_RUNNER) model-tests $(filter %.elf,$(REFCHECK_ELFS))
	$(PYTHON) dv/scripts/refcheck.py --runner $(MODEL_RUNNER) $(REFCHECK_ELFS)

fpcheck: $(MODEL_FP_TEST)
	$(PYTHON) dv/scripts/fpcheck.py $(MODEL_FP_TEST)

# split accesses, which Spike cannot run
splitcheck: $(MODEL_SPLIT_TEST)
	$(MODEL_SPLIT_TEST)

# the model's own checks run with the test suite
TESTS += refcheck fpcheck
TEST_CMD_refcheck = $(MAKE) --no-print-directory refcheck
# every program twice, in Spike and in the model, with the rest of the suite beside it
TEST_TIMEOUT_refcheck := 1200
TEST_CMD_fpcheck = $(MAKE) --no-print-directory fpcheck
TESTS += splitcheck
TEST_CMD_splitcheck = $(MAKE) --no-print-directory splitcheck
TEST_PASS_PATTERN_splitcheck := ^[1-9][0-9]* passed, 0 failed
TEST_PASS_PATTERN_refcheck := ^[1-9][0-9]* passed, 0 failed
TEST_PASS_PATTERN_fpcheck := ^[1-9][0-9]* passed, 0 failed

TESTS += spike-programs
TEST_CMD_spike-programs = $(MAKE) --no-print-directory tests-spike
TEST_PASS_PATTERN_spike-programs := ^spike: [1-9][0-9]* passed, 0 failed
