# formal proofs
#
# Each formal/<block>/<block>.sby holds the proofs of one block as tasks, with paths from the
# repository root. A task passes only when the prover reports PASS: a proof by PDR or
# k-induction, a bounded check of the depth its file gives, or a cover task that reached every
# cover statement. A failure, an undecided proof, a time-out or a task that leaves no status
# fails the target.

BUILD ?= build
NPROC ?= $(shell nproc)
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_FILES := $(sort $(wildcard formal/*/*.sby))
FORMAL_BLOCKS := $(notdir $(basename $(FORMAL_FILES)))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(NPROC) $(addprefix $(FORMAL_DIR)/,$(addsuffix .done,$(FORMAL_BLOCKS))) \
	  > $(FORMAL_DIR)/make.log 2>&1 || true
	@$(formal_summary)

# tasks of one file run in parallel; the done file is written however the run ends
$(FORMAL_DIR)/%.done: FORCE
	@rc=0; timeout $(FORMAL_TIMEOUT) sby -f -j $(NPROC) --prefix $(FORMAL_DIR)/$* formal/$*/$*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1 || rc=$$?; echo $$rc > $@

define formal_summary
passed=0; failed=0; \
[ -n "$(strip $(FORMAL_BLOCKS))" ] || { echo "no proofs declared"; failed=1; }; \
for block in $(FORMAL_BLOCKS); do \
  tasks=$$(sby --dumptasks formal/$$block/$$block.sby 2>/dev/null); \
  [ -n "$$tasks" ] || tasks=none; \
  rc=$$(cat $(FORMAL_DIR)/$$block.done 2>/dev/null || echo "no run"); \
  for task in $$tasks; do \
    if [ "$$task" = none ]; then name=$$block; dir=$(FORMAL_DIR)/$$block; \
    else name=$${block}_$$task; dir=$(FORMAL_DIR)/$$name; fi; \
    status=$$(cat $$dir/status 2>/dev/null | awk '{ print $$1 }'); \
    engine=$$(grep -a -o 'summary: engine_0 ([^)]*)' $$dir/logfile.txt 2>/dev/null | head -1 | sed 's/.*(\(.*\))/\1/'); \
    mode=$$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $$1 == "mode" { print $$2 }' \
      $$dir/config.sby 2>/dev/null); \
    depth=$$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $$1 == "depth" { print $$2 }' \
      $$dir/config.sby 2>/dev/null); \
    seconds=$$(grep -a -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' $$dir/logfile.txt 2>/dev/null | \
      tail -1 | sed 's/.*(\([0-9]*\))/\1/'); \
    case "$$mode" in \
      bmc) kind="BMC depth $$depth steps";; \
      prove) case "$$engine" in \
        *pdr*) kind="unbounded, pdr";; \
        *) kind="unbounded, k-induction of $$depth steps";; \
      esac;; \
      cover) kind="every cover reached within $$depth steps";; \
      *) kind="mode unknown";; \
    esac; \
    if [ "$$status" = PASS ]; then \
      passed=$$((passed + 1)); echo "PASS    $$name: $$kind, $$engine, $${seconds:-?} s"; \
    else \
      failed=$$((failed + 1)); \
      echo "FAIL    $$name: $${status:-no status} (sby exit $$rc), $$kind, $$engine, log $$dir/logfile.txt"; \
    fi; \
  done; \
done; \
echo "$$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

FORCE:
