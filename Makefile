# File lists (rtl/*.f, tb.f) hold one source or option a line, with paths from the repository root,
# and nest with -f. Every target runs from the root and writes under build/.

SHELL := /bin/bash
NPROC := $(shell nproc)
BUILD := build

include tools/tools.mk
include tools/gls.mk
include syn/synth.mk
include tools/pnr.mk
include layout/units.mk

.PHONY: all lint test elab synth equiv gls pnr model mutants clean FORCE
.SECONDEXPANSION:

all: lint test elab

clean:
	rm -rf $(BUILD)

# lint
#
# Each rtl/dgf_<name>.f is linted with dgf_<name> as its top, in the simulation build and in the
# synthesis build with the macro models. rtl/dgf_common.f is a library with no top of its own.

FILE_LISTS := $(wildcard rtl/*.f)
LIST_NAMES := $(patsubst rtl/%.f,%,$(FILE_LISTS))
LIBRARY_LISTS := dgf_common
MACRO_MODELS := rtl/common/asap7/models.f
LINT_DIR := $(BUILD)/lint

# several tops are expected in a library list
lint_top = $(if $(filter $(1),$(LIBRARY_LISTS)),-Wno-MULTITOP,--top-module $(1))
slang_top = $(if $(filter $(1),$(LIBRARY_LISTS)),,--top $(1))

VERILATOR_LINT := verilator --lint-only -Wall
SLANG_LINT := slang -q -Werror

# a unit alone has interface ports at its top; rtl/lint/*.vlt give the waivers and their reasons
lint_config = $(if $(filter dgf_core,$(1)),rtl/lint/core.vlt,rtl/lint/unit.vlt)
slang_unit = $(if $(filter dgf_core $(LIBRARY_LISTS),$(1)),,--allow-toplevel-iface-ports)

LINT_RUNS := $(foreach name,$(LIST_NAMES),$(addprefix $(LINT_DIR)/$(name).,verilator slang \
  verilator_synth slang_synth))

lint: $(LINT_RUNS)

$(LINT_DIR)/%.verilator: FORCE
	@mkdir -p $(@D)
	$(VERILATOR_LINT) --Mdir $(LINT_DIR)/obj_$* $(call lint_top,$*) $(call lint_config,$*) -f rtl/$*.f

$(LINT_DIR)/%.slang: FORCE
	@mkdir -p $(@D)
	$(SLANG_LINT) $(call slang_top,$*) $(call slang_unit,$*) -f rtl/$*.f

$(LINT_DIR)/%.verilator_synth: FORCE
	@mkdir -p $(@D)
	$(VERILATOR_LINT) --Mdir $(LINT_DIR)/obj_synth_$* $(addprefix -D,$(SYNTH_DEFINES)) \
	  $(call lint_top,$*) $(call lint_config,$*) -f rtl/$*.f -f $(MACRO_MODELS)

$(LINT_DIR)/%.slang_synth: FORCE
	@mkdir -p $(@D)
	$(SLANG_LINT) $(addprefix -D,$(SYNTH_DEFINES)) $(call slang_top,$*) $(call slang_unit,$*) -f rtl/$*.f \
	  -f $(MACRO_MODELS)

# tests
#
# A test is a name in TESTS with its command in TEST_CMD_<name>, and optional prerequisites in
# TEST_DEPS_<name> and a time limit in seconds in TEST_TIMEOUT_<name>. It passes when the command
# exits 0 and its log holds a line that matches TEST_PASS_PATTERN and none that matches
# TEST_FAIL_PATTERN (both extended regular expressions, with _<name> versions for one test).
# $(eval $(call sim_test,name,file list,top,seed,more options)) declares a simulator test.
#
# dv/unit/<name>/tests.mk declares the unit's tests. A unit without one but with dv/unit/<name>/tb.f
# gets the test <name>, which runs the top module tb_<name> with seed 1. The top-level testbench
# and programs come from dv/tb/tb.mk and dv/tests/tests.mk.
#
# dv/known_failures.txt lists the tests that are known to fail, one a line with three fields
# separated by single tabs: the test, an extended regular expression and the reason. A listed test
# still runs. It is reported as KNOWN only when the log reports a failure or the simulator exits
# with its failure status, and every failure line of the log matches the expression. The failure
# lines are those that match the test's fail pattern, the top-level testbench's error lines and
# the simulator's error and build error lines. A time-out, another exit status, a log without
# failure lines or a failure line that does not match is reported as FAIL. For a program on the
# core the expression names the tohost code of the failing check, such as 'tohost 3 \(code 1\)$'
# for CHECK 1, and for a bandwidth bound the figure that the testbench prints. A line in another
# form, or one that names an undeclared test or a test listed before, is reported as FAIL and
# excuses nothing.

TESTS :=
TEST_TIMEOUT := 600
TEST_PASS_PATTERN := ^(TEST PASSED|PASS )
TEST_FAIL_PATTERN := ^(TEST FAILED|FAIL )
TEST_ERROR_PATTERN := ^tb: error|$(SIM_ERROR_PATTERN)|$(SIM_BUILD_ERROR_PATTERN)
TEST_DIR := $(BUILD)/test
KNOWN_FAILURES := dv/known_failures.txt
KNOWN_FAILURE_STATUS := ^(exit status $(SIM_FAIL_STATUS)|the log reports a failure)$$
TEST_SUMMARY := dv/scripts/test_summary.sh

define sim_test
TESTS += $(1)
TEST_CMD_$(1) = $$(call sim_command,$(2),$(3),$(4),$(5))
endef

define default_unit_test
TESTS += $(1)
TEST_CMD_$(1) = $$(call sim_command,dv/unit/$(1)/tb.f,tb_$(1),1)
endef

UNIT_NAMES := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))
include $(wildcard dv/unit/*/tests.mk)
$(foreach unit,$(UNIT_NAMES),$(if $(wildcard dv/unit/$(unit)/tests.mk),,\
  $(if $(wildcard dv/unit/$(unit)/tb.f),$(eval $(call default_unit_test,$(unit))))))

-include dv/tests/tests.mk
-include dv/model/model.mk
-include dv/tb/tb.mk

DUPLICATE_TESTS := $(shell echo $(TESTS) | tr ' ' '\n' | sort | uniq -d)
ifneq ($(DUPLICATE_TESTS),)
$(error tests declared twice: $(DUPLICATE_TESTS))
endif

DECLARED_TESTS := $(TESTS)

# make test TEST_FILTER='name ..' runs only these
ifneq ($(TEST_FILTER),)
TESTS := $(filter $(TEST_FILTER),$(TESTS))
endif

test:
	@rm -rf $(TEST_DIR) && mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix $(TEST_DIR)/,$(addsuffix .status,$(TESTS))) \
	  > $(TEST_DIR)/make.log 2>&1 || true
	@$(test_summary)

# the status file is written by every run that starts, so a missing one means a prerequisite failed
$(TEST_DIR)/%.status: FORCE $$(TEST_DEPS_$$*)
	$(file >$(TEST_DIR)/$*.sh,$(TEST_CMD_$*))
	@rc=0; timeout $(or $(TEST_TIMEOUT_$*),$(TEST_TIMEOUT)) bash $(TEST_DIR)/$*.sh \
	  > $(TEST_DIR)/$*.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "time-out after $(or $(TEST_TIMEOUT_$*),$(TEST_TIMEOUT)) s" > $@; \
	elif [ $$rc -ne 0 ]; then echo "exit status $$rc" > $@; \
	elif grep -q -E '$(or $(TEST_FAIL_PATTERN_$*),$(TEST_FAIL_PATTERN))' $(TEST_DIR)/$*.log; then \
	  echo "the log reports a failure" > $@; \
	elif ! grep -q -E '$(or $(TEST_PASS_PATTERN_$*),$(TEST_PASS_PATTERN))' $(TEST_DIR)/$*.log; then \
	  echo "no pass line in the log" > $@; \
	else echo pass > $@; fi; \
	grep -E '$(or $(TEST_FAIL_PATTERN_$*),$(TEST_FAIL_PATTERN))|$(TEST_ERROR_PATTERN)' \
	  $(TEST_DIR)/$*.log > $(TEST_DIR)/$*.failures || true

test_summary = bash $(TEST_SUMMARY) $(TEST_DIR) $(KNOWN_FAILURES) '$(KNOWN_FAILURE_STATUS)' \
  '$(DECLARED_TESTS)' $(TESTS)

# elaboration check
#
# The whole core once rtl/dgf_core.f exists, else every unit list. The library list has no top, so
# each wrapper is elaborated alone, the RAMs at sizes that take flops and macros.

ELAB_DIR := $(BUILD)/elab
ELAB_MODELS := $(shell cat $(MACRO_MODELS))

ifneq ($(wildcard rtl/dgf_core.f),)
ELAB_RUNS := dgf_core
else
ELAB_RUNS := $(filter-out $(LIBRARY_LISTS),$(LIST_NAMES)) \
  common_fifo common_sync common_ram_1p common_ram_1p_macro common_ram_1r1w common_ram_1r1w_macro
endif

ELAB_TOP_common_fifo := dgf_fifo
ELAB_PARAMS_common_fifo := DEPTH=5 WIDTH=16
ELAB_TOP_common_sync := dgf_sync
ELAB_PARAMS_common_sync := WIDTH=3
ELAB_TOP_common_ram_1p := dgf_ram_1p
ELAB_PARAMS_common_ram_1p := DEPTH=64 WIDTH=64
ELAB_TOP_common_ram_1p_macro := dgf_ram_1p
ELAB_PARAMS_common_ram_1p_macro := DEPTH=1000 WIDTH=70
ELAB_TOP_common_ram_1r1w := dgf_ram_1r1w
ELAB_PARAMS_common_ram_1r1w := DEPTH=48 WIDTH=70
ELAB_TOP_common_ram_1r1w_macro := dgf_ram_1r1w
ELAB_PARAMS_common_ram_1r1w_macro := DEPTH=256 WIDTH=100
$(foreach run,$(filter common_%,$(ELAB_RUNS)),$(eval ELAB_LIST_$(run) := rtl/dgf_common.f))

elab: $(addprefix $(ELAB_DIR)/,$(addsuffix .log,$(ELAB_RUNS)))

$(ELAB_DIR)/%.log: FORCE
	@mkdir -p $(@D)
	@echo "elab $*"
	@$(call elab_command,$(or $(ELAB_TOP_$*),$*),$(or $(ELAB_LIST_$*),rtl/$*.f),$(ELAB_PARAMS_$*),\
	  $(ELAB_MODELS)) > $@ 2>&1 || { cat $@; exit 1; }

# synthesis, not run in CI
#
# The core and each unit alone at the slow corner; prints cells without macros, macros and the
# worst setup slack of each, then the ten worst failing path groups of each, and fails if a unit
# is over its cells or under its slack in syn/figures.tsv.

SYNTH_DIR := $(BUILD)/synth
SYNTH_UNITS := $(filter-out $(LIBRARY_LISTS),$(LIST_NAMES))

synth: $(addprefix $(SYNTH_DIR)/,$(addsuffix /synth.log,$(SYNTH_UNITS)))
	@if [ -z "$(strip $(SYNTH_UNITS))" ]; then echo "no unit file lists in rtl/"; exit 1; fi
	@printf '%-16s %10s %8s %14s\n' unit cells macros "worst slack ps"
	@for unit in $(SYNTH_UNITS); do \
	  grep -h '^synthesis result:' $(SYNTH_DIR)/$$unit/synth.log | \
	    awk '{ printf "%-16s %10s %8s %14s\n", $$3, $$5, $$7, $$9 }'; \
	done
	@for unit in $(SYNTH_UNITS); do \
	  if [ -s $(SYNTH_DIR)/$$unit/path_groups.txt ]; then \
	    echo "$$unit: worst failing path groups (endpoint register, worst slack ps, endpoints)"; \
	    cat $(SYNTH_DIR)/$$unit/path_groups.txt; \
	  fi; \
	done
	@python3 syn/check_figures.py syn/figures.tsv $(SYNTH_DIR) $(SYNTH_UNITS)

# units run one after another, each on every core
.NOTPARALLEL: synth
$(SYNTH_DIR)/%/synth.log: FORCE
	@mkdir -p $(@D)
	@echo "synth $*"
	@$(call synth_command,$*,rtl/$*.f,$(@D),$(SYNTH_PARAMS_$*)) > $@ 2>&1 || { tail -20 $@; exit 1; }
	@grep -q '^synthesis result:' $@ || { echo "$@: no result line"; exit 1; }

# equivalence of netlists with the RTL, not run in CI
#
# Each unit of EQ_UNITS is synthesized again with the inner stages that guide the proof, which
# leave the netlist as make synth writes it, and the netlist is proved equal to the unit's RTL.
# EQ_NETLIST_<unit> names another netlist of the unit, such as a routed one, to prove in its place,
# and EQ_STAGES_<unit> the stages of the synthesis that it came from, which then is not run again.
# A block that is not a unit of make synth, or a unit at other sizes, takes EQ_TOP_<name>,
# EQ_LIST_<name> and EQ_PARAMS_<name>. Only a proof passes; a run that ends without an answer fails.

# EQ_ROUTED=1 proves the routed netlists of make pnr instead, with the tops, file lists and
# parameters of its layout parts, and the stages of its synthesis where it kept them.
EQ_ROUTED ?=
EQ_DIR := $(BUILD)/equiv$(if $(EQ_ROUTED),_routed)
EQ_UNITS ?= $(if $(EQ_ROUTED),$(PNR_UNITS),$(filter-out dgf_core,$(SYNTH_UNITS)))
eq_top = $(or $(EQ_TOP_$(1)),$(if $(EQ_ROUTED),$(PNR_TOP_$(1))),$(1))
eq_list = $(or $(EQ_LIST_$(1)),$(if $(EQ_ROUTED),$(PNR_LIST_$(1))),rtl/$(1).f)
eq_params = $(or $(EQ_PARAMS_$(1)),$(if $(EQ_ROUTED),$(PNR_PARAMS_$(1))),$(SYNTH_PARAMS_$(1)))
eq_netlist = $(or $(EQ_NETLIST_$(1)),$(if $(EQ_ROUTED),$(BUILD)/pnr/$(1)/final.v))
eq_stages = $(or $(EQ_STAGES_$(1)),$(if $(EQ_ROUTED),$(wildcard $(BUILD)/pnr/$(1)/synth/stages)))

equiv: $(addprefix $(EQ_DIR)/,$(addsuffix /result.txt,$(EQ_UNITS)))
	@printf '%-16s %-12s %8s  %s\n' unit netlist seconds result
	@failed=0; for unit in $(EQ_UNITS); do \
	  cat $(EQ_DIR)/$$unit/result.txt; \
	  grep -q ' pass$$' $(EQ_DIR)/$$unit/result.txt || failed=$$((failed + 1)); \
	done; \
	echo "$$failed of $(words $(EQ_UNITS)) units failed"; [ $$failed -eq 0 ]

# the checker refuses inputs in its own folder, so they lie in in/
.NOTPARALLEL: equiv
$(EQ_DIR)/%/result.txt: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)/in
	@echo "equiv $*"
	@kind=$(if $(EQ_NETLIST_$*),given,$(if $(EQ_ROUTED),routed,synthesized)); \
	if $(if $(call eq_stages,$*),! cp -r $(call eq_stages,$*) $(@D)/in/stages,\
	  ! $(call synth_stages_command,$(call eq_top,$*),$(call eq_list,$*),$(@D)/in,$(call eq_params,$*),\
	  $(@D)/in/stages) > $(@D)/synth.log 2>&1); then \
	  verdict="fail: $(if $(call eq_stages,$*),no stages in $(call eq_stages,$*),synthesis did not finish)"; \
	  seconds=0; \
	elif ! $(call equiv_ref_command,$(call eq_top,$*),$(call eq_list,$*),$(@D)/in/ref.v,\
	  $(call eq_params,$*)) > $(@D)/ref.log 2>&1; then \
	  verdict="fail: the reference was not written"; seconds=0; \
	elif ! cp $(or $(call eq_netlist,$*),$(@D)/in/netlist.v) $(@D)/in/candidate.v; then \
	  verdict="fail: no netlist $(call eq_netlist,$*)"; seconds=0; \
	else \
	  $(call equiv_job,$(@D)/job.yaml,$(call eq_top,$*),in/ref.v,in/candidate.v,in/stages); \
	  start=$$(date +%s); \
	  ( $(call equiv_command,$(@D)) ) > $(@D)/run.log 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  verdict=$$($(call equiv_verdict,$$status)); \
	fi; \
	printf '%-16s %-12s %8s  %s\n' $* $$kind $$seconds "$$verdict" > $@

# gate-level test, not run in CI
#
# The whole core's synthesized netlist runs from unknown values beside the RTL core in the
# top-level testbench, on the same inputs. The program and the RTL core are checked as in
# make test, and the netlist's AXI outputs must equal the RTL core's every cycle after reset
# (payloads while their channel is valid), with its valid and ready outputs known from the first
# cycle after reset. The RAM macros run on the models in dv/gls, which corrupt what an edge with
# unknown controls may write and fail the test if that happens after reset.

GLS_DIR := $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/dgf_core/netlist.v
GLS_PROGRAM ?= ecall
GLS_SEED ?= 1
GLS_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_MACRO_MODELS := dv/gls/dgf_gls_pkg.sv dv/gls/dgf_asap7_ram_model.sv dv/gls/dgf_asap7_regfile_model.sv \
  $(filter-out %/ICGx1_ASAP7_75t_R.sv %/dgf_asap7_ram_model.sv %/dgf_asap7_regfile_model.sv,$(ELAB_MODELS))
GLS_LOG := $(GLS_DIR)/$(GLS_PROGRAM).$(GLS_SEED).log

# the netlist's top is renamed so that it can run beside the RTL core
$(GLS_DIR)/dgf_core_netlist.v: FORCE
	@test -f $(GLS_NETLIST) || \
	  { echo "FAIL gls: no netlist $(GLS_NETLIST); run make synth SYNTH_UNITS=dgf_core"; exit 1; }
	@mkdir -p $(@D)
	sed 's/^module dgf_core(/module dgf_core_netlist(/' $(GLS_NETLIST) > $@
	@grep -q '^module dgf_core_netlist(' $@ || { echo "FAIL gls: no module dgf_core in $(GLS_NETLIST)"; exit 1; }

$(GLS_DIR)/gls.f: $(GLS_DIR)/dgf_core_netlist.v FORCE
	@printf '%s\n' -f rtl/dgf_core.f -f dv/checkers/dgf_core_chk.f $(GLS_MACRO_MODELS) \
	  $(GLS_DIR)/dgf_core_netlist.v dv/gls/dgf_gls_shadow.sv > $@

gls: $(GLS_DIR)/gls.f $(TB_DPI_LIB) $(TESTS_BUILD)/$(GLS_PROGRAM).elf
	@$(call sim_run,$(GLS_DIR)/gls.f $(TB_F),$(call sim_dpi_lib,$(TB_DPI_LIB)) $(SIM_TEST_FLAGS) \
	  $(GLS_SIM_FLAGS) $(call gls_library,$(GLS_CELL_MODELS)),tb,$(GLS_SEED),\
	  +elf=$(TESTS_BUILD)/$(GLS_PROGRAM).elf $(call tb_args,$(GLS_PROGRAM))) > $(GLS_LOG) 2>&1; \
	status=$$?; grep -E '^(PASS|FAIL|gls:|tb: error)' $(GLS_LOG); \
	test $$status -eq 0 && grep -q '^PASS ' $(GLS_LOG) && \
	  grep -q -E '^gls: [1-9][0-9]* cycles of netlist outputs compared' $(GLS_LOG) || \
	  { echo "FAIL gls: see $(GLS_LOG)"; exit 1; }

# layout, not run in CI
#
# Each unit of PNR_UNITS (layout/units.mk) is synthesized with its layout parameters and taken
# to a routed design by OpenROAD-flow-scripts with layout/config.mk. layout/results.py reads the
# flow's reports into one result line a unit, and the target fails unless every unit is routed
# without DRC violations, meets setup and hold at both corners and has its routed netlist proved
# equal to its RTL, as make equiv EQ_ROUTED=1 proves it. Units run one after another.

PNR_DIR := $(BUILD)/pnr
PNR_THREADS := 4

pnr_top = $(or $(PNR_TOP_$(1)),$(1))
pnr_list = $(or $(PNR_LIST_$(1)),rtl/$(1).f)

pnr:
	@if [ -z "$(FLOW_HOME)" ]; then echo "FLOW_HOME is not set"; exit 1; fi
	@if [ -z "$(strip $(PNR_UNITS))" ]; then echo "no units to lay out"; exit 1; fi
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -k -j1 $(addprefix $(PNR_DIR)/,$(addsuffix /result.txt,$(PNR_UNITS))) \
	  || true
	@printf '%-22s %8s %7s %10s %6s %5s %9s %9s %9s %9s %6s %8s %s\n' unit cells macros "core um2" util% \
	  drc "setup WC" "hold BC" "setup BC" "hold WC" proof "time s" "failed stage"
	@passed=0; failed=0; \
	for unit in $(PNR_UNITS); do \
	  line=$$(grep -h '^pnr result:' $(PNR_DIR)/$$unit/result.txt 2>/dev/null); \
	  if [ -z "$$line" ]; then echo "$$unit: no result"; failed=$$((failed + 1)); continue; fi; \
	  echo "$$line" | awk '{ printf "%-22s %8s %7s %10s %6s %5s %9s %9s %9s %9s %6s %8s %s\n", \
	    $$3, $$5, $$7, $$9, $$11, $$17, $$19, $$21, $$23, $$25, $$27, $$31, $$33 }'; \
	  if echo "$$line" | grep -q ' result pass$$'; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	for unit in $(PNR_UNITS); do grep -h '^pnr problem:' $(PNR_DIR)/$$unit/result.txt 2>/dev/null; done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# the flow runs without this make's flags and command-line variables
$(PNR_DIR)/%/result.txt: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)/synth
	@echo "pnr $*"
	@start=$$(date +%s); synth=0; flow=1; \
	$(call synth_command,$(call pnr_top,$*),$(call pnr_list,$*),$(@D)/synth,$(PNR_PARAMS_$*)) \
	  > $(@D)/synth/synth.log 2>&1 || synth=$$?; \
	if [ $$synth -eq 0 ]; then \
	  MAKEFLAGS= MAKEOVERRIDES= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/layout/config.mk \
	    PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) PNR_NETLIST=$(abspath $(@D)/synth/netlist.v) \
	    WORK_HOME=$(abspath $(@D)) NUM_CORES=$(PNR_THREADS) $(pnr_flow_tools) finish \
	    > $(@D)/flow.log 2>&1 && flow=0; \
	  for kind in v sdc def; do \
	    if [ -f $(@D)/results/asap7/$*/base/6_final.$$kind ]; then \
	      cp $(@D)/results/asap7/$*/base/6_final.$$kind $(@D)/final.$$kind; fi; \
	  done; \
	fi; \
	if [ $$flow -eq 0 ]; then \
	  $(MAKE) --no-print-directory EQ_ROUTED=1 EQ_DIR=$(@D)/equiv $(@D)/equiv/$*/result.txt \
	    > $(@D)/equiv.log 2>&1; \
	fi; \
	python3 layout/results.py $(@D) $* --synth-status $$synth --flow-status $$flow \
	  --proof $(@D)/equiv/$*/result.txt --runtime $$(($$(date +%s) - start)) > $@; status=$$?; \
	cat $@; exit $$status

# protocol models
#
# model/model.mk adds its targets to MODEL_TARGETS.

MODEL_TARGETS :=
-include model/model.mk
include formal/formal.mk
include dv/coverage/coverage.mk

model: $(MODEL_TARGETS)
	@if [ -z "$(strip $(MODEL_TARGETS))" ]; then echo "no protocol models declared"; exit 1; fi

# make print-NAME shows a variable to scripts
print-%: FORCE
	@echo '$($*)'

FORCE:

# deliberate test bugs
#
# Every row of dv/mutants/table.tsv is applied to a copy of the tree and run against its catching
# test. A survivor fails the target unless dv/mutants/waivers.txt gives its reason.

MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_WAIVERS := dv/mutants/waivers.txt
MUTANT_DIR := $(BUILD)/mutants
MUTANT_IDS = $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ { print $$1 }' $(MUTANT_TABLE))

mutants:
	@mkdir -p $(MUTANT_DIR) && rm -f $(MUTANT_DIR)/*.result
	@printf '%s\n' $(MUTANT_IDS) | xargs -P $(NPROC) -I{} sh -c \
	  'dv/scripts/mutants/run.sh {} > $(MUTANT_DIR)/{}.result 2>&1; echo "exit $$?" >> $(MUTANT_DIR)/{}.result'
	@killed=0; waived=0; failed=0; \
	for id in $(MUTANT_IDS); do \
	  line=$$(grep '^mutant ' $(MUTANT_DIR)/$$id.result | tail -1); \
	  if grep -q '^exit 0$$' $(MUTANT_DIR)/$$id.result; then killed=$$((killed + 1)); echo "$$line"; \
	  elif grep -q -E "^$$id " $(MUTANT_WAIVERS) && echo "$$line" | grep -q ': survived$$'; then \
	    waived=$$((waived + 1)); echo "$$line (waived)"; \
	  else failed=$$((failed + 1)); echo "FAIL $${line:-mutant $$id: no result}"; fi; \
	done; \
	echo "$$killed killed, $$waived waived"; \
	if [ $$waived -gt 2 ]; then echo "FAIL $$waived survivors waived, the limit is two"; failed=$$((failed + 1)); fi; \
	echo "$$killed passed, $$failed failed"; [ $$failed -eq 0 ]
