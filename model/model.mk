MURPHI_DIR := model
MURPHI_BUILD := build/model
MURPHI_CFLAGS := -O2 -mcx16
# a model must finish within five minutes; the limit is CPU time, five minutes a thread, so that a
# loaded machine does not stop a run that would finish in time on its own threads
MURPHI_MINUTES := 5
MURPHI_THREAD_COUNT := $(NPROC)

# lsu pipeline sizes checked, as loads-stores-words
MURPHI_LSU_SIZES := 1-2-1 2-1-1

# the message model runs once for cacheable traffic and once, at one line and one of each
# buffer, with the uncached path
MURPHI_MSG_RULES := WAIT_DC_WB WAIT_AXI_WB DROP_FAILED_STORE KEEP_FILL_MSHR WB_REPLACES_BUFFER
MURPHI_MSG_IO_RULES := WAIT_UC_WRITES
MURPHI_LSU_RULES := LQ_ADDR_AT_AG KEEP_LANDED_DATA DRAIN_BYPASS ATOMIC_NO_FORWARD STA_SEARCH
MURPHI_ORDER_RULES := CLEAR_LFST_AT_STA CLEAR_LFST_ON_SQUASH RESTORE_LFST_ON_SQUASH STORE_SET_ORDER \
	STA_SEARCH
# the split model runs once for data and once for progress, and each rule is removed in the run
# that depends on it
MURPHI_SPLIT_DATA_RULES := SPLIT_SEARCH_BOTH SPLIT_WAKE_AT_LO SPLIT_KEEP_UNTIL_HI_LANDS \
	SPLIT_LOAD_READ_AT_LO SPLIT_KEEP_HI_FAULT
MURPHI_SPLIT_PROGRESS_RULES := SPLIT_KEEP_HALF_RESULT DTLB_KEEP_OLDEST
# two split loads (mix 1, progress) and two split stores (mix 2, data and progress)
MURPHI_SPLIT_LOADS_RULES := SPLIT_BUFFER_FOR_OLDEST
MURPHI_SPLIT_STORES_RULES := PAGE_REGISTER_FOR_FRONTIER

MURPHI_RUNS := $(MURPHI_BUILD)/mem_msg.pass $(MURPHI_BUILD)/mem_msg_io.pass \
	$(MURPHI_BUILD)/lsu_order.pass \
	$(MURPHI_BUILD)/lsu_split_data.pass $(MURPHI_BUILD)/lsu_split_progress.pass \
	$(MURPHI_BUILD)/lsu_split_loads.pass $(MURPHI_BUILD)/lsu_split_stores_data.pass \
	$(MURPHI_BUILD)/lsu_split_stores_progress.pass \
	$(foreach size,$(MURPHI_LSU_SIZES),$(MURPHI_BUILD)/lsu_pipe_$(size).pass)

MURPHI_VARIANTS := $(foreach rule,$(MURPHI_MSG_RULES),$(MURPHI_BUILD)/mem_msg_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_MSG_IO_RULES),$(MURPHI_BUILD)/mem_msg_io_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_LSU_RULES),$(MURPHI_BUILD)/lsu_pipe_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_ORDER_RULES),$(MURPHI_BUILD)/lsu_order_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_SPLIT_DATA_RULES),$(MURPHI_BUILD)/lsu_split_data_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_SPLIT_PROGRESS_RULES),$(MURPHI_BUILD)/lsu_split_progress_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_SPLIT_LOADS_RULES),$(MURPHI_BUILD)/lsu_split_loads_no_$(rule).fail) \
	$(foreach rule,$(MURPHI_SPLIT_STORES_RULES),$(MURPHI_BUILD)/lsu_split_stores_data_no_$(rule).fail)

.PHONY: model-variants

MODEL_TARGETS += $(MURPHI_RUNS)

model-variants: $(MURPHI_VARIANTS)

$(MURPHI_BUILD):
	mkdir -p $@

# sized copies of the lsu model
$(MURPHI_BUILD)/lsu_pipe_%.m: $(MURPHI_DIR)/dgf_lsu_pipe.m | $(MURPHI_BUILD)
	sed -e 's/^  LQ_SIZE: [0-9]*;/  LQ_SIZE: $(word 1,$(subst -, ,$*));/' \
	    -e 's/^  SQ_SIZE: [0-9]*;/  SQ_SIZE: $(word 2,$(subst -, ,$*));/' \
	    -e 's/^  WORDS: [0-9]*;/  WORDS: $(word 3,$(subst -, ,$*));/' $< > $@

$(MURPHI_BUILD)/mem_msg.m: $(MURPHI_DIR)/dgf_mem_msg.m | $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/mem_msg_io.m: $(MURPHI_DIR)/dgf_mem_msg.m | $(MURPHI_BUILD)
	sed -e 's/^  UNCACHED: [a-z]*;/  UNCACHED: true;/' -e 's/^  LINES: [0-9]*;/  LINES: 1;/' \
	    -e 's/^  DC_MSHRS: [0-9]*;/  DC_MSHRS: 1;/' -e 's/^  L2_MSHRS: [0-9]*;/  L2_MSHRS: 1;/' \
	    -e 's/^  L2_WBS: [0-9]*;/  L2_WBS: 1;/' $< > $@
	grep -q '^  UNCACHED: true;' $@

$(MURPHI_BUILD)/lsu_order.m: $(MURPHI_DIR)/dgf_lsu_order.m | $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/lsu_split_data.m: $(MURPHI_DIR)/dgf_lsu_split.m | $(MURPHI_BUILD)
	sed -e 's/^  PROGRESS: [a-z]*;/  PROGRESS: false;/' $< > $@

$(MURPHI_BUILD)/lsu_split_progress.m: $(MURPHI_DIR)/dgf_lsu_split.m | $(MURPHI_BUILD)
	sed -e 's/^  PROGRESS: [a-z]*;/  PROGRESS: true;/' $< > $@

$(MURPHI_BUILD)/lsu_split_loads.m: $(MURPHI_DIR)/dgf_lsu_split.m | $(MURPHI_BUILD)
	sed -e 's/^  PROGRESS: [a-z]*;/  PROGRESS: true;/' -e 's/^  MIX: [0-9]*;/  MIX: 1;/' $< > $@

$(MURPHI_BUILD)/lsu_split_stores_data.m: $(MURPHI_DIR)/dgf_lsu_split.m | $(MURPHI_BUILD)
	sed -e 's/^  PROGRESS: [a-z]*;/  PROGRESS: false;/' -e 's/^  MIX: [0-9]*;/  MIX: 2;/' $< > $@

$(MURPHI_BUILD)/lsu_split_stores_progress.m: $(MURPHI_DIR)/dgf_lsu_split.m | $(MURPHI_BUILD)
	sed -e 's/^  PROGRESS: [a-z]*;/  PROGRESS: true;/' -e 's/^  MIX: [0-9]*;/  MIX: 2;/' $< > $@

# copies with one design rule switched off
$(MURPHI_BUILD)/mem_msg_no_%.m: $(MURPHI_DIR)/dgf_mem_msg.m | $(MURPHI_BUILD)
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/mem_msg_io_no_%.m: $(MURPHI_BUILD)/mem_msg_io.m
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_pipe_no_%.m: $(MURPHI_DIR)/dgf_lsu_pipe.m | $(MURPHI_BUILD)
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_order_no_%.m: $(MURPHI_DIR)/dgf_lsu_order.m | $(MURPHI_BUILD)
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_split_data_no_%.m: $(MURPHI_BUILD)/lsu_split_data.m
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_split_progress_no_%.m: $(MURPHI_BUILD)/lsu_split_progress.m
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_split_loads_no_%.m: $(MURPHI_BUILD)/lsu_split_loads.m
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

$(MURPHI_BUILD)/lsu_split_stores_data_no_%.m: $(MURPHI_BUILD)/lsu_split_stores_data.m
	sed -e 's/^  $*: true;/  $*: false;/' $< > $@
	grep -q '^  $*: false;' $@

# the ordering and split models run on two threads of a shared machine
$(MURPHI_BUILD)/lsu_order%: MURPHI_THREAD_COUNT := 2
$(MURPHI_BUILD)/lsu_split_%: MURPHI_THREAD_COUNT := 2

murphi_cpu_seconds = $$(( $(MURPHI_MINUTES) * 60 * $(MURPHI_THREAD_COUNT) ))

$(MURPHI_BUILD)/%.c: $(MURPHI_BUILD)/%.m
	rumur --quiet --threads $(MURPHI_THREAD_COUNT) --output $@ $<

$(MURPHI_BUILD)/%.bin: $(MURPHI_BUILD)/%.c
	$(CC) $(MURPHI_CFLAGS) -o $@ $< -lpthread

$(MURPHI_BUILD)/%.pass: $(MURPHI_BUILD)/%.bin
	( ulimit -t $(murphi_cpu_seconds); exec ./$< ) > $(MURPHI_BUILD)/$*.log 2>&1 || \
	  { tail -n 40 $(MURPHI_BUILD)/$*.log; echo "model $* failed"; exit 1; }
	grep -q 'No error found' $(MURPHI_BUILD)/$*.log
	grep -E 'states, .* fired' $(MURPHI_BUILD)/$*.log | tee $@

# a variant passes when the checker finds an error, not when it times out
$(MURPHI_BUILD)/%.fail: $(MURPHI_BUILD)/%.bin
	status=0; ( ulimit -t $(murphi_cpu_seconds); exec ./$< ) > $(MURPHI_BUILD)/$*.log 2>&1 || status=$$?; \
	  if [ $$status -ne 1 ]; then echo "variant $* not caught (status $$status)"; exit 1; fi
	sed -n '/error trace for the error/{n;n;p;q}' $(MURPHI_BUILD)/$*.log | tee $@
	test -s $@

.PRECIOUS: $(MURPHI_BUILD)/%.m $(MURPHI_BUILD)/%.c $(MURPHI_BUILD)/%.bin
