# coverage
#
#   make coverage [COV_RUNS='sieve sort.backpressure']
#
# The top-level testbench is built once with Verilator's line and user coverage (tb-cov-build) and
# runs every entry of COV_RUNS. An entry is a program, or program.variant with the variant's
# testbench arguments in COV_ARGS_<variant>. The runs are merged and summed per unit of rtl/, with
# the exclusions in dv/coverage/exclusions.txt and nothing under dv/ counted.
#
# Lines are the source lines of Verilator's line points, which are statement blocks and case items.
# A line is covered when every block on it ran. Branches are Verilator's branch points, the two arms
# of every if (an if without else still has its else arm) and of every ?: operator. Conditions
# inside an expression are not counted. A point is counted once per source location, summed over
# instances and parameter sets. Cover points are the cover properties and covergroup bins of the
# testbench and of the bound checkers.
#
# The target fails when a run fails or a figure cannot be computed. A figure under 90% is reported
# as a missed target and does not fail it.

COV_ROOT := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
COV_DIR ?= $(or $(BUILD),build)/coverage
COV_EXCLUSIONS := $(COV_ROOT)/exclusions.txt
COV_REPORT := $(COV_ROOT)/cov_report.py
COV_TIMEOUT ?= 1800
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# programs that pass on the core, longest first so that the runs end together
COV_KERNELS := stream hash sieve strsearch fsm list crc32 sort matmul dgemm chase nbody saxpy
COV_DIRECTED := dr12_store_load_mix subword dr2_port_pressure branches misaligned div_wb_collision \
  fencei mispredict_latency deep_calls mem_axi_wb_refill dr1_load_miss_late_consumer \
  mem_dc_wb_refill lsu_miss_evicted_before_replay decode_redirect io_order illegal deleg \
  timer_irq rvc_mix access_fault ecall amo_sc_forward_irq amo_sc_forward \
  paging sfence_split noncanonical fusion io_fetch misaligned_perm misaligned_io ext_irq \
  wfi_wake lrsc_irq amo_sc_irq_sweep hpm_events dr8_store_fill_error dr4_drain_sweep \
  wrong_path_walk_fault tlb_pages mem_write_errors \
  rand_1 rand_2 rand_3 rand_4 randfp_1 randfp_2 randfp_3 randfp_4
# instruction and data misses that meet in the L2
COV_DIRECTED += l2_both_caches

# bus stress, a reset while reads are open, a reset while reads and writes are open, and memory
# latency long enough, over a buffer larger than the L2, for ten or more line fills to stay open
COV_ARGS_backpressure := +backpressure=30 +mem_reorder=1
COV_ARGS_reset := +reset_mid=3000 +reset_mid_cycles=20
COV_ARGS_resetwrites := +reset_mid=2000 +reset_mid_cycles=20 +reset_mid_writes=1
COV_ARGS_latency := +mem_latency=40
COV_VARIANTS := sieve.backpressure dr12_store_load_mix.backpressure chase.reset \
  mem_axi_wb_refill.resetwrites stream_large.latency

COV_RUNS ?= $(COV_KERNELS) $(COV_VARIANTS) $(COV_DIRECTED)

# unit testbenches that also run under coverage, each its own build with top tb_<unit> and seed 1
COV_UNITS ?= mmu
COV_UNIT_RUNS = $(addprefix unit_,$(COV_UNITS))
COV_UNIT_BINS = $(addprefix $(COV_DIR)/,$(addsuffix /Vtb,$(COV_UNIT_RUNS)))
COV_ALL_RUNS = $(COV_RUNS) $(COV_UNIT_RUNS)

cov_program = $(firstword $(subst ., ,$(1)))
cov_variant = $(word 2,$(subst ., ,$(1)))
COV_PROGRAMS = $(sort $(foreach run,$(COV_RUNS),$(call cov_program,$(run))))
COV_STATUS = $(addprefix $(COV_DIR)/runs/,$(addsuffix .status,$(COV_RUNS) $(COV_UNIT_RUNS)))
COV_DV_SV = $(filter dv/%,$(TB_COV_SV))
COV_RTL_SV = $(filter rtl/%,$(TB_COV_SV))
COV_UNKNOWN_VARIANTS = $(strip $(foreach run,$(COV_RUNS),$(if $(call cov_variant,$(run)),$(if \
  $(COV_ARGS_$(call cov_variant,$(run))),,$(run)))))

.PHONY: coverage coverage-runs

# the coverage build's folder is handed to tb.mk as TB_BUILD
coverage:
	@start=$$SECONDS; \
	$(if $(COV_UNKNOWN_VARIANTS),echo "coverage: FAIL as no COV_ARGS are set for \
	  $(COV_UNKNOWN_VARIANTS)"; exit 1;) \
	rm -rf $(COV_DIR)/runs $(COV_DIR)/coverage $(COV_DIR)/merged.dat $(COV_DIR)/*.cov.log; \
	mkdir -p $(COV_DIR)/runs; \
	echo "coverage: building the testbench and $(words $(COV_PROGRAMS)) programs"; \
	$(MAKE) --no-print-directory -j$(NPROC) TB_BUILD=$(COV_DIR) tb-cov-build $(COV_UNIT_BINS) \
	  $(addprefix $(TESTS_BUILD)/,$(addsuffix .elf,$(COV_PROGRAMS))) > $(COV_DIR)/build.log 2>&1 || \
	  { tail -40 $(COV_DIR)/build.log; \
	    echo "coverage: FAIL, the build failed, log $(COV_DIR)/build.log"; exit 1; }; \
	echo "coverage: $(words $(COV_ALL_RUNS)) runs"; \
	$(MAKE) --no-print-directory -k -j$(NPROC) TB_BUILD=$(COV_DIR) coverage-runs || true; \
	failed=0; \
	for run in $(COV_ALL_RUNS); do \
	  status=$$(cat $(COV_DIR)/runs/$$run.status 2>/dev/null || echo "did not run"); \
	  if [ "$$status" != pass ]; then \
	    echo "FAIL    $$run: $$status, log $(COV_DIR)/$$run.1.cov.log"; failed=$$((failed + 1)); fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAIL, $$failed of $(words $(COV_ALL_RUNS)) runs failed"; \
	  exit 1; fi; \
	data=$$(ls $(COV_DIR)/coverage/*.dat 2>/dev/null | wc -l); \
	if [ $$data -ne $(words $(COV_ALL_RUNS)) ]; then \
	  echo "coverage: FAIL, $$data data files for $(words $(COV_ALL_RUNS)) runs"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/coverage/*.dat \
	  > $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; echo "coverage: FAIL, merge failed"; \
	  exit 1; }; \
	echo "coverage: $(words $(COV_ALL_RUNS)) runs passed and merged"; \
	$(PYTHON) $(COV_REPORT) $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --testbench-sources $(COV_DV_SV) --rtl-sources $(COV_RTL_SV) --missed $(COV_DIR)/missed.txt || \
	  { echo "coverage: FAIL, no figures"; exit 1; }; \
	echo "uncovered lines, arms and cover points: $(COV_DIR)/missed.txt"; \
	echo "coverage took $$((SECONDS - start)) s"

coverage-runs: $(COV_STATUS)

# a run passes when the testbench exits 0 with its PASS line
$(COV_DIR)/runs/%.status: FORCE
	@rc=0; timeout $(COV_TIMEOUT) bash -c '$(call tb_cov_command,$*,1,+elf=$(TESTS_BUILD)/$(call \
	  cov_program,$*).elf $(call tb_args,$(call cov_program,$*)) $(COV_ARGS_$(call cov_variant,$*)))' \
	  || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "time-out after $(COV_TIMEOUT) s" > $@; \
	elif [ $$rc -ne 0 ]; then echo "exit status $$rc" > $@; \
	elif ! grep -q '^PASS ' $(COV_DIR)/$*.1.cov.log; then echo "no pass line in the log" > $@; \
	else echo pass > $@; fi; \
	echo "$* $$(cat $@)"

# a unit testbench's coverage build, rebuilt when its own files or the RTL change
COV_UNIT_FLAGS := --binary --timing --assert -Wno-fatal --build-jobs 0 $(TB_COV_FLAGS)

$(COV_DIR)/unit_%/Vtb: dv/unit/$$*/tb.f $$(wildcard dv/unit/$$*/*.sv) $$(COV_RTL_SV) $$(COV_DV_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_UNIT_FLAGS) --top-module tb_$* -Mdir $(@D) -o Vtb -f dv/unit/$*/tb.f

$(COV_DIR)/runs/unit_%.status: FORCE
	@rc=0; mkdir -p $(COV_DIR)/coverage; timeout $(COV_TIMEOUT) $(COV_DIR)/unit_$*/Vtb +verilator+seed+1 \
	  +verilator+coverage+file+$(COV_DIR)/coverage/unit_$*.1.dat > $(COV_DIR)/unit_$*.1.cov.log 2>&1 \
	  || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "time-out after $(COV_TIMEOUT) s" > $@; \
	elif [ $$rc -ne 0 ]; then echo "exit status $$rc" > $@; \
	elif ! grep -q '^PASS ' $(COV_DIR)/unit_$*.1.cov.log; then echo "no pass line in the log" > $@; \
	else echo pass > $@; fi; \
	echo "unit_$* $$(cat $@)"
