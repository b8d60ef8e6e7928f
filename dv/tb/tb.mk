# top-level testbench
#
#   make tb-sim TB_ELF=build/tests/sieve.elf [TB_SEED=n] [TB_ARGS='+backpressure=30']
#   make tb-verilate                            build the testbench under Verilator
#   make tb-vl-run TB_ELF=...                   run one program on that build
#   make tb-cov-build, make tb-cov-run TB_ELF=...  the same with coverage
#
# The simulator's own command line comes from the tools make include, which
# defines sim_run (file lists, DPI library, top, seed, arguments).

TB_ROOT := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

ifndef MODEL_LIB
include $(TB_ROOT)/../model/model.mk
endif

TB_BUILD ?= build/tb
TB_RTL_F ?= rtl/dgf_core.f
TB_F := $(TB_ROOT)/tb.f
TB_SV := $(shell cat $(TB_F))
TB_C := $(TB_ROOT)/dgf_tb_mem.c
TB_CC ?= gcc
TB_CFLAGS ?= -O2 -Wall -Werror -fPIC
TB_DPI_LIB := $(TB_BUILD)/libdgf_tb_dpi.so
TB_SEED ?= 1
TB_ELF ?=
TB_HEX ?=
TB_ARGS ?=
TB_NAME = $(basename $(notdir $(TB_ELF)))
TB_LOG = $(TB_BUILD)/$(TB_NAME).$(TB_SEED)
TB_PLUSARGS = +elf=$(TB_ELF) $(if $(TB_HEX),+hex=$(TB_HEX)) $(TB_ARGS)
TB_RTL_SV = $(filter %.sv %.v,$(shell cat $(TB_RTL_F) 2>/dev/null))

VERILATOR ?= verilator
TB_VL_FLAGS := --binary --timing --assert -Wno-fatal --top-module tb --build-jobs 0 -LDFLAGS -lm
TB_VL_BIN := $(TB_BUILD)/vl/Vtb
TB_COV_BIN := $(TB_BUILD)/vlcov/Vtb

# the run's verdict is its last PASS or FAIL line and the exit status
TB_VERDICT = status=$$?; grep -E '^(PASS|FAIL|perf|bandwidth|tb:)' $(1); \
  grep -q '^PASS ' $(1) && test $$status -eq 0

.PHONY: tb-sim tb-verilate tb-vl-run tb-cov-build tb-cov-run tb-check-elf measure

tb-check-elf:
	@test -n "$(TB_ELF)" || { echo "FAIL tb: TB_ELF is not set"; exit 1; }
	@test -f "$(TB_ELF)" || { echo "FAIL tb: $(TB_ELF) does not exist"; exit 1; }

# bus model and reference model, built with the model's own flags
$(TB_DPI_LIB): $(TB_C) $(MODEL_OBJECTS)
	@mkdir -p $(@D)
	$(TB_CC) $(TB_CFLAGS) -shared -o $@ $(TB_C) $(MODEL_OBJECTS) -lm

tb-sim: $(TB_DPI_LIB) tb-check-elf
	$(if $(sim_run),,$(error sim_run is not defined: include the tools make include))
	$(call sim_run,$(TB_RTL_F) $(TB_F),$(call sim_dpi_lib,$(TB_DPI_LIB)),tb,$(TB_SEED),$(TB_PLUSARGS)) \
	  > $(TB_LOG).log 2>&1; $(call TB_VERDICT,$(TB_LOG).log)

$(TB_VL_BIN): $(TB_SV) $(TB_C) $(MODEL_LIB) $(TB_F) $(TB_RTL_F) $(TB_RTL_SV)
	@mkdir -p $(TB_BUILD)/vl
	$(VERILATOR) $(TB_VL_FLAGS) -Mdir $(TB_BUILD)/vl -o Vtb \
	  -f $(TB_RTL_F) -f $(TB_F) $(TB_C) $(abspath $(MODEL_LIB))

# the coverage build carries the bound checkers, whose cover properties are counted
TB_COV_RTL_F := rtl/dgf_core.f dv/checkers/dgf_core_chk.f
tb_list_files = $(shell list_files() { while read -r first second; do \
  if [ "$$first" = -f ]; then list_files < "$$second"; else echo "$$first"; fi; done; }; \
  for list in $(1); do list_files < $$list; done)
TB_COV_SV := $(filter %.sv %.svh %.v,$(call tb_list_files,$(TB_COV_RTL_F) $(TB_F)))
TB_COV_FLAGS := --coverage-line --coverage-user

$(TB_COV_BIN): $(TB_COV_SV) $(TB_C) $(MODEL_LIB) $(TB_F) $(TB_COV_RTL_F)
	@mkdir -p $(TB_BUILD)/vlcov
	$(VERILATOR) $(TB_VL_FLAGS) $(TB_COV_FLAGS) -Mdir $(TB_BUILD)/vlcov -o Vtb \
	  $(addprefix -f ,$(TB_COV_RTL_F) $(TB_F)) $(TB_C) $(abspath $(MODEL_LIB))

tb-verilate: $(TB_VL_BIN)

tb-cov-build: $(TB_COV_BIN)

tb-vl-run: $(TB_VL_BIN) tb-check-elf
	$(TB_VL_BIN) +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 $(TB_PLUSARGS) \
	  > $(TB_LOG).vl.log 2>&1; $(call TB_VERDICT,$(TB_LOG).vl.log)

# $(call tb_cov_command,run name,seed,arguments) runs the coverage build once, with its log in
# $(TB_BUILD)/<run>.<seed>.cov.log and its data in $(TB_BUILD)/coverage/<run>.<seed>.dat
tb_cov_command = mkdir -p $(TB_BUILD)/coverage && $(TB_COV_BIN) +verilator+seed+$(2) \
  +verilator+rand+reset+2 +verilator+coverage+file+$(TB_BUILD)/coverage/$(1).$(2).dat $(3) \
  > $(TB_BUILD)/$(1).$(2).cov.log 2>&1

tb-cov-run: $(TB_COV_BIN) tb-check-elf
	$(call tb_cov_command,$(TB_NAME),$(TB_SEED),$(TB_PLUSARGS)); $(call TB_VERDICT,$(TB_LOG).cov.log)

# every program runs on the core as the test core_<name>, with the testbench
# arguments named on the first line of its source, or in TB_ARGS_<name> for a generated one
TB_TEST_RTL := rtl/dgf_core.f dv/checkers/dgf_core_chk.f
tb_source = $(firstword $(wildcard $(TESTS_CASES)/kernels/$(1).c $(TESTS_CASES)/directed/$(1).S \
  $(TESTS_CASES)/directed/$(1).c))
tb_args = $(if $(call tb_source,$(1)),$(shell sed -n '1s/^.*tb-args: //p' $(call tb_source,$(1))))

define core_test
TESTS += core_$(1)
TEST_DEPS_core_$(1) = $(TB_DPI_LIB) $(TESTS_BUILD)/$(1).elf
TEST_CMD_core_$(1) = $$(call sim_run,$(TB_TEST_RTL) $(TB_F),$$(call sim_dpi_lib,$(TB_DPI_LIB)) \
  $(SIM_TEST_FLAGS),tb,1,+elf=$(TESTS_BUILD)/$(1).elf $(call tb_args,$(1)) $$(TB_ARGS_$(1)))
endef

$(foreach t,$(TESTS_ALL),$(eval $(call core_test,$(t))))

# programs run again from the start after a reset asserted while the memory model holds both reads
# and writes, as the test core_reset_<name>
TB_RESET_ARGS := +reset_mid=2000 +reset_mid_cycles=20 +reset_mid_writes=1
TB_RESET_PROGRAMS := mem_axi_wb_refill mem_write_errors

define core_reset_test
TESTS += core_reset_$(1)
TEST_DEPS_core_reset_$(1) = $(TB_DPI_LIB) $(TESTS_BUILD)/$(1).elf
TEST_CMD_core_reset_$(1) = $$(call sim_run,$(TB_TEST_RTL) $(TB_F),$$(call sim_dpi_lib,$(TB_DPI_LIB)) \
  $(SIM_TEST_FLAGS),tb,1,+elf=$(TESTS_BUILD)/$(1).elf $(call tb_args,$(1)) $(TB_RESET_ARGS))
endef

$(foreach t,$(TB_RESET_PROGRAMS),$(eval $(call core_reset_test,$(t))))

# the requirements' performance figures, from the core's own counters and the monitor
#   make measure    IPC of the integer kernels (warm pass) and their dispatch slots by class,
#                   chase's cycles a load, stream's bytes a cycle at 40 cycles of memory latency,
#                   the same over a buffer larger than the L2, the AXI read and write bytes a
#                   cycle of a copy larger than the L2, the best and average cycles from a
#                   mispredicted branch's F1 to correct-path F1, tlb_pages' L2 TLB hit rate and
#                   walks per thousand instructions, macro-ops a cycle on straight-line ALU code
#                   and on a mix of ALU, load, store and FP code, and the hit rates of the
#                   indirect predictor and the return stack
MEASURE_DIR := build/measure
MEASURE_KERNELS := sort crc32 matmul list strsearch hash sieve fsm
MEASURE_RUNS := $(MEASURE_KERNELS) chase stream mispredict_latency tlb_pages straight_line interp calls \
  stream_large copy_large
MEASURE_RUNS += straddle_loop straight_mix
# each kernel runs once a turn of events (dgf_select_events in dgf_test.h)
MEASURE_TURNS := 1 2 3
MEASURE_TURN_RUNS := $(foreach t,$(MEASURE_TURNS),$(addsuffix .turn$(t),$(MEASURE_KERNELS)))
$(foreach k,$(MEASURE_KERNELS),$(eval MEASURE_ARGS_$(k) := +perf_turn=0))
MEASURE_ARGS_stream := +mem_latency=40
MEASURE_ARGS_stream_large := +mem_latency=40
MEASURE_ARGS_copy_large := +mem_latency=40
# bytes that stream_large reads, and that copy_large copies, in their measured window
MEASURE_LARGE_BYTES := 655360
# dependent loads in chase's warm pass (STEPS in kernels/chase.c) and bytes stream reads
MEASURE_STREAM_BYTES := 262144
MEASURE_CHASE_LOADS := 8192
# rounds of each loop in straddle_loop's warm pass (TRIPS in its source)
MEASURE_STRADDLE_TRIPS := 400
MEASURE_PROBE := dv/checkers/dgf_latency_probe.sv
# a run that has not ended after this many seconds has hung; the longest took 12 minutes on a loaded machine
MEASURE_TIMEOUT := 1200

# written once, since runs in parallel would read it while another one rewrites it
$(MEASURE_DIR)/probe.f:
	@mkdir -p $(@D)
	@printf '%s\n' $(MEASURE_PROBE) > $@

$(MEASURE_DIR)/%.log: $(TB_DPI_LIB) $(TESTS_BUILD)/%.elf $(MEASURE_DIR)/probe.f FORCE
	@status=0; timeout $(MEASURE_TIMEOUT) $(call sim_run,$(TB_TEST_RTL) $(MEASURE_DIR)/probe.f $(TB_F),\
	  $(call sim_dpi_lib,$(TB_DPI_LIB)) $(SIM_TEST_FLAGS),tb,1,+elf=$(TESTS_BUILD)/$*.elf \
	  $(MEASURE_ARGS_$*)) > $@ 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "FAIL $*: time-out after $(MEASURE_TIMEOUT) s, see $@"; exit 1; fi; \
	if [ $$status -ne 0 ]; then echo "FAIL $*: see $@"; exit 1; fi
	@grep -q '^PASS ' $@ || { echo "FAIL $*: see $@"; exit 1; }

define measure_turn
$(MEASURE_DIR)/%.turn$(1).log: $(TB_DPI_LIB) $(TESTS_BUILD)/%.elf $(MEASURE_DIR)/probe.f FORCE
	@status=0; timeout $(MEASURE_TIMEOUT) $$(call sim_run,$(TB_TEST_RTL) $(MEASURE_DIR)/probe.f $(TB_F),\
	  $$(call sim_dpi_lib,$(TB_DPI_LIB)) $(SIM_TEST_FLAGS),tb,1,+elf=$(TESTS_BUILD)/$$*.elf \
	  +perf_turn=$(1)) > $$@ 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "FAIL $$*.turn$(1): time-out after $(MEASURE_TIMEOUT) s, see $$@"; exit 1; fi; \
	if [ $$$$status -ne 0 ]; then echo "FAIL $$*.turn$(1): see $$@"; exit 1; fi
	@grep -q '^PASS ' $$@ || { echo "FAIL $$*.turn$(1): see $$@"; exit 1; }
endef

$(foreach t,$(MEASURE_TURNS),$(eval $(call measure_turn,$(t))))

# dispatch slots by class in each kernel's window, which fails unless they add up to four a cycle
MEASURE_SLOTS := $(TB_ROOT)/../scripts/slot_breakdown.py

MEASURE_LOGS := $(addprefix $(MEASURE_DIR)/,$(addsuffix .log,$(MEASURE_RUNS) $(MEASURE_TURN_RUNS)))

# the 42 runs share NPROC cores as in make test; one after another they run for well over an hour
measure:
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(MEASURE_LOGS)
	@for k in $(MEASURE_KERNELS); do \
	  awk -v k=$$k '/^perf 0:/ { c = $$3 } /^perf 1:/ { i = $$3 } \
	    END { if (c == "" || i == "") { print "FAIL " k ": no perf lines"; exit 1 } \
	          printf "ipc %-10s %8d instructions %8d cycles %5.2f\n", k, i, c, i / c }' \
	    $(MEASURE_DIR)/$$k.log || exit 1; \
	done
	@cat $(addprefix $(MEASURE_DIR)/,$(addsuffix .log,$(MEASURE_KERNELS))) | awk \
	  '/^perf 0:/ { c += $$3 } /^perf 1:/ { i += $$3 } \
	   END { printf "ipc over the integer kernels: %.2f (%d instructions in %d cycles; target 1.4)\n", i / c, i, c }'
	@awk -v n=$(MEASURE_CHASE_LOADS) '/^perf 0:/ { c = $$3 } \
	  END { printf "chase: %.2f cycles a dependent load (%d loads in %d cycles; target 4)\n", c / n, n, c }' \
	  $(MEASURE_DIR)/chase.log
	@awk -v n=$(MEASURE_STREAM_BYTES) '/^perf 0:/ { c = $$3 } \
	  END { printf "stream warm pass at 40 cycles of memory latency: %.2f bytes a cycle at the core (%d bytes in %d cycles)\n", n / c, n, c }' \
	  $(MEASURE_DIR)/stream.log
	@grep '^bandwidth' $(MEASURE_DIR)/stream.log | sed 's/^/stream, whole run at the axi port: /'
	@awk -v n=$(MEASURE_LARGE_BYTES) '/^perf 2:/ { c = $$3 } \
	  END { if (c == "") { print "FAIL stream_large: no perf lines"; exit 1 } \
	        printf "stream_large over 640 KiB at 40 cycles of memory latency: %.2f bytes a cycle at the core (%d bytes in %d cycles; at most 8 with one load pipe)\n", n / c, n, c }' \
	  $(MEASURE_DIR)/stream_large.log
	@awk -v n=$(MEASURE_LARGE_BYTES) '/^perf 2:/ { c = $$3 } \
	  /^perf-axi 1:/ { split($$3, r0, "="); split($$4, w0, "=") } \
	  /^perf-axi 2:/ { split($$3, r1, "="); split($$4, w1, "=") } \
	  END { if (c == "" || r1[2] == "") { print "FAIL copy_large: no perf lines"; exit 1 } \
	        printf "copy_large of 640 KiB at 40 cycles of memory latency: axi reads %.2f and writes %.2f bytes a cycle (%d and %d bytes in %d cycles)\n", \
	          (r1[2] - r0[2]) / c, (w1[2] - w0[2]) / c, r1[2] - r0[2], w1[2] - w0[2], c }' \
	  $(MEASURE_DIR)/copy_large.log
	@grep '^mispredict latency' $(MEASURE_DIR)/mispredict_latency.log | sed 's/$$/ (limit 13)/'
	@awk '/^perf 1:/ { i = $$3 } /^perf 2:/ { m = $$3 } /^perf 3:/ { m += $$3 } /^perf 4:/ { l = $$3 } \
	  /^perf 5:/ { w = $$3 } /^perf 6:/ { c = $$3 } \
	  END { if (i == "" || c == "" || m == 0) { print "FAIL tlb_pages: no perf lines"; exit 1 } \
	        printf "tlb_pages: L2 TLB hit rate %.1f%% (%d of %d L1 TLB misses), %.1f walks a thousand instructions (%d walks, %d from the page-walk cache, in %d instructions)\n", \
	          100 * (m - l) / m, m - l, m, 1000 * w / i, w, c, i }' $(MEASURE_DIR)/tlb_pages.log
	@awk '/^perf 0:/ { c = $$3 } /^perf 1:/ { i = $$3 } \
	  END { if (c == "" || i == "") { print "FAIL straight_line: no perf lines"; exit 1 } \
	        printf "straight_line warm pass: %.2f macro-ops a cycle (%d ALU instructions, one macro-op each, in %d cycles; at most 3 with three ALU pipes)\n", i / c, i, c }' \
	  $(MEASURE_DIR)/straight_line.log
	@awk '/^perf 0:/ { c = $$3 } /^perf 1:/ { i = $$3 } \
	  END { if (c == "" || i == "") { print "FAIL straight_mix: no perf lines"; exit 1 } \
	        printf "straight_mix warm pass: %.2f macro-ops a cycle (%d ALU, load, store and FP instructions, one macro-op each, in %d cycles; target 4)\n", i / c, i, c }' \
	  $(MEASURE_DIR)/straight_mix.log
	@awk '/^perf 2:/ { h = $$3 } /^perf 3:/ { n = $$3 } \
	  END { printf "interp warm pass: the indirect predictor gave %d of %d jalr targets that are not returns (%.1f%%)\n", h, n, 100 * h / n }' \
	  $(MEASURE_DIR)/interp.log
	@awk '/^perf 2:/ { h = $$3 } /^perf 3:/ { n = $$3 } \
	  END { printf "calls warm pass: the return stack gave %d of %d return targets (%.1f%%)\n", h, n, 100 * h / n }' \
	  $(MEASURE_DIR)/calls.log
	@awk -v n=$(MEASURE_STRADDLE_TRIPS) '/^perf 0:/ { a = $$3 } /^perf 2:/ { b = $$3 } \
	  END { if (a == "" || b == "") { print "FAIL straddle_loop: no perf lines"; exit 1 } \
	        printf "straddle_loop warm pass: %.2f cycles a round of a loop whose taken branch straddles two fetch blocks, %.2f with the branch inside one (%d rounds; target 2)\n", a / n, b / n, n }' \
	  $(MEASURE_DIR)/straddle_loop.log
	@$(PYTHON) $(MEASURE_SLOTS) $(MEASURE_DIR) $(MEASURE_KERNELS)
