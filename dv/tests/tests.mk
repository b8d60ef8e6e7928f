# test programs: make tests, make tests-spike

TESTS_ROOT := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TESTS_CASES := $(TESTS_ROOT)/cases
TESTS_BUILD ?= build/tests
RANDGEN := $(TESTS_ROOT)/../scripts/randgen.py

RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CC := $(RISCV_PREFIX)gcc
RISCV_OBJCOPY := $(RISCV_PREFIX)objcopy
RISCV_OBJDUMP := $(RISCV_PREFIX)objdump
PYTHON ?= python3
DTC ?= dtc

TESTS_ARCH := -march=rv64imafdc_zicsr_zifencei_zba_zbb -mabi=lp64d -mcmodel=medany
TESTS_CFLAGS := $(TESTS_ARCH) -O2 -g -static -nostdlib -nostartfiles \
  -ffreestanding -fno-builtin -fno-common -fno-tree-loop-distribute-patterns \
  -Wall -Wextra -Werror -I$(TESTS_CASES)
TESTS_LDFLAGS := -T $(TESTS_CASES)/link.ld -Wl,--no-warn-rwx-segments
TESTS_COMMON := $(TESTS_CASES)/crt0.S $(TESTS_CASES)/dgf_test.h $(TESTS_CASES)/link.ld
# a program rebuilds when any shared header of its folder changes
TESTS_DIRECTED_HEADERS := $(wildcard $(TESTS_CASES)/directed/*.h)

KERNELS := $(basename $(notdir $(wildcard $(TESTS_CASES)/kernels/*.c)))
DIRECTED := $(basename $(notdir $(wildcard $(TESTS_CASES)/directed/*.S $(TESTS_CASES)/directed/*.c)))
RAND_SEEDS ?= 1 2 3 4 5 6 7 8
RANDOM_TESTS := $(addprefix rand_,$(RAND_SEEDS)) $(addprefix randfp_,$(RAND_SEEDS))
RECOVERY_SEEDS ?= 1 2 3 4
RANDOM_TESTS += $(addprefix randrec_,$(RECOVERY_SEEDS))
RANDSYS := $(TESTS_ROOT)/../scripts/randsys.py
SYSTEM_SEEDS ?= 1 2 3 4 5 6 7 8
RANDOM_TESTS += $(addprefix randsys_,$(SYSTEM_SEEDS))
$(foreach seed,$(SYSTEM_SEEDS),$(eval TB_ARGS_randsys_$(seed) := +irq_lines=7 +irq_gap=3000))
MISALIGNED_SEEDS ?= 1 2
RANDOM_TESTS += $(addprefix randmis_,$(MISALIGNED_SEEDS))

# These need devices or behaviour that Spike lacks (the timer and interrupt
# registers, the ordering device, misaligned accesses done in hardware); the
# reason stands at the top of each test. They run only on the core testbench.
TESTS_CORE_ONLY := misaligned misaligned_io misaligned_perm timer_irq ext_irq \
  wfi_wake amo_sc_irq_sweep lrsc_irq io_order
# Spike has no bus errors, no mbuserr and no interrupt control register, and
# may keep a reservation across a trap.
TESTS_CORE_ONLY += dr8_store_fill_error amo_sc_forward_irq mem_write_errors mbuserr_write_race
TESTS_CORE_ONLY += mbuserr_rmw_race mbuserr_double_race mbuserr_irq_race mbuserr_window_second
# Spike's programmable counters count nothing
TESTS_CORE_ONLY += hpm_events wrong_path_walk_fault tlb_pages tlb_thrash interp calls filter_smc
TESTS_CORE_ONLY += filter_pages filter_fencei_alias filter_mode_switch filter_satp_switch
TESTS_CORE_ONLY += storeset_train
TESTS_CORE_ONLY += vm_data_sv39
TESTS_CORE_ONLY += vm_data_sv48
TESTS_CORE_ONLY += vm_code_sv39
TESTS_CORE_ONLY += vm_code_sv48
TESTS_CORE_ONLY += vm_both_sv39
TESTS_CORE_ONLY += vm_both_sv48
# these also split misaligned stores or lose a reservation to an eviction
TESTS_CORE_ONLY += lsu_set_loop lsu_set_partial lsu_set_squash lsu_set_executed \
  lsu_split_store_violation lsu_atomic_violation lsu_split_store_fault lrsc_evict
TESTS_CORE_ONLY += lsu_split_cross
TESTS_CORE_ONLY += lsu_split_forward
TESTS_CORE_ONLY += lsu_split_load_tlb
TESTS_CORE_ONLY += lsu_split_set
TESTS_CORE_ONLY += lsu_split_rate
# Spike keeps mcountinhibit at zero
TESTS_CORE_ONLY += counters
# Spike's mcycle counts instructions, and its programmable counters count nothing
TESTS_CORE_ONLY += counter_keep
# privileged random programs use the timer and interrupt devices
TESTS_CORE_ONLY += $(addprefix randsys_,$(SYSTEM_SEEDS))
TESTS_CORE_ONLY += lsu_split_perm_s_sv39
TESTS_CORE_ONLY += lsu_split_perm_s_sv48
TESTS_CORE_ONLY += lsu_split_perm_u_sv39
TESTS_CORE_ONLY += lsu_split_perm_u_sv48
TESTS_CORE_ONLY += lsu_split_range
TESTS_CORE_ONLY += $(addprefix randmis_,$(MISALIGNED_SEEDS))
# split accesses across canonical boundaries and pages with D clear
TESTS_CORE_ONLY += lsu_split_canon_s_sv39 lsu_split_canon_s_sv48 \
  lsu_split_canon_u_sv39 lsu_split_canon_u_sv48 lsu_split_dirty
TESTS_CORE_ONLY += lsu_split_buffers lsu_split_pages lsu_split_buffer_flow
# micro-BTB events, loop rates and walk counts
TESTS_CORE_ONLY += ubtb_loop_rate ubtb_loop_counts ubtb_alternating ubtb_disagree ubtb_false_taken ubtb_smc \
  ubtb_wrong_path_fault
# ALU-BR select, timed with mcycle
TESTS_CORE_ONLY += alubr_priority
# a failed fill, which Spike cannot answer
TESTS_CORE_ONLY += dr15_fill_error lsu_fill_error_forward lsu_fill_error_sweep
# atomics to the ordering device, which Spike sees as plain memory
TESTS_CORE_ONLY += io_atomic io_atomic_sv39 io_atomic_sv48
# a fetch bus error, which Spike cannot answer
TESTS_CORE_ONLY += filter_fetch_fault
# the timer spins on atomics until the handler releases them
TESTS_CORE_ONLY += irq_atomic_spin
# drives seip through the interrupt control register
TESTS_CORE_ONLY += seip_rmw
# the timer sweep needs the timer registers and a slow memory range
TESTS_CORE_ONLY += irq_side_effect_sweep
# Spike's timer compare resets to 0, so its mip holds MTIP, which the model's does not
TESTS_CORE_ONLY += irq_after_csr_write
# decode's hand-over, measured with the slot events
TESTS_CORE_ONLY += handover_stall handover_alu
# near and far prefetch events
TESTS_CORE_ONLY += prefetch_mark

TESTS_ALL := $(KERNELS) $(DIRECTED) $(RANDOM_TESTS)
TESTS_SPIKE := $(filter-out $(TESTS_CORE_ONLY),$(TESTS_ALL))

TESTS_OUTPUTS := $(foreach t,$(TESTS_ALL),$(addprefix $(TESTS_BUILD)/$(t),.elf .hex .dump))

.PHONY: tests tests-spike tests-clean FORCE
tests: $(TESTS_OUTPUTS)

$(TESTS_BUILD)/%.elf: $(TESTS_CASES)/kernels/%.c $(TESTS_COMMON) | $(TESTS_BUILD)
	$(RISCV_CC) $(TESTS_CFLAGS) $(TESTS_LDFLAGS) -o $@ $(TESTS_CASES)/crt0.S $<

$(TESTS_BUILD)/%.elf: $(TESTS_CASES)/directed/%.S $(TESTS_COMMON) $(TESTS_DIRECTED_HEADERS) | $(TESTS_BUILD)
	$(RISCV_CC) $(TESTS_CFLAGS) $(TESTS_LDFLAGS) -o $@ $(TESTS_CASES)/crt0.S $<

$(TESTS_BUILD)/%.elf: $(TESTS_CASES)/directed/%.c $(TESTS_COMMON) $(TESTS_DIRECTED_HEADERS) | $(TESTS_BUILD)
	$(RISCV_CC) $(TESTS_CFLAGS) $(TESTS_LDFLAGS) -o $@ $(TESTS_CASES)/crt0.S $<

# programs that only make measure runs, too long for the test suite
$(TESTS_BUILD)/%.elf: $(TESTS_CASES)/measure/%.c $(TESTS_COMMON) | $(TESTS_BUILD)
	$(RISCV_CC) $(TESTS_CFLAGS) $(TESTS_LDFLAGS) -o $@ $(TESTS_CASES)/crt0.S $<

$(TESTS_BUILD)/rand_%.S: $(RANDGEN) | $(TESTS_BUILD)
	$(PYTHON) $(RANDGEN) --seed $* -o $@

$(TESTS_BUILD)/randfp_%.S: $(RANDGEN) | $(TESTS_BUILD)
	$(PYTHON) $(RANDGEN) --seed $* --fp -o $@

# rounds over one body of short data-dependent branches, for recovery from mispredicts
$(TESTS_BUILD)/randrec_%.S: $(RANDGEN) | $(TESTS_BUILD)
	$(PYTHON) $(RANDGEN) --seed $* --recovery 40 --blocks 150 -o $@

# traps, interrupts, CSR, page-table and code changes among the random blocks, in M and S-mode
$(TESTS_BUILD)/randsys_%.S: $(RANDSYS) $(RANDGEN) | $(TESTS_BUILD)
	$(PYTHON) $(RANDSYS) --seed $* -o $@
# misaligned loads and stores, which split across doublewords and lines
$(TESTS_BUILD)/randmis_%.S: $(RANDGEN) | $(TESTS_BUILD)
	$(PYTHON) $(RANDGEN) --seed $* --misaligned -o $@

$(TESTS_BUILD)/rand%.elf: $(TESTS_BUILD)/rand%.S $(TESTS_COMMON)
	$(RISCV_CC) $(TESTS_CFLAGS) $(TESTS_LDFLAGS) -o $@ $(TESTS_CASES)/crt0.S $<

$(TESTS_BUILD)/%.hex: $(TESTS_BUILD)/%.elf
	$(RISCV_OBJCOPY) -O verilog $< $@

$(TESTS_BUILD)/%.dump: $(TESTS_BUILD)/%.elf
	$(RISCV_OBJDUMP) -d -M no-aliases,numeric $< > $@

$(TESTS_BUILD):
	mkdir -p $@

.PRECIOUS: $(TESTS_BUILD)/%.elf $(TESTS_BUILD)/rand_%.S $(TESTS_BUILD)/randfp_%.S \
  $(TESTS_BUILD)/randrec_%.S $(TESTS_BUILD)/randsys_%.S $(TESTS_BUILD)/randmis_%.S

# Spike sees main memory and the device page as plain memory. Its own UART
# would sit on the device page, so it gets a device tree without one. Its exit
# status holds only the low byte of the failure code, so its message is
# checked too.
SPIKE ?= $(shell $(PYTHON) -c "import os, riscv; print(os.path.join(os.path.dirname(riscv.__file__), 'data', 'bin', 'spike'))" 2>/dev/null)
SPIKE_TIMEOUT ?= 60
SPIKE_FLAGS := --isa=rv64imafdc_zicsr_zifencei_zicntr_zba_zbb \
  -m0x80000000:0x10000000,0x10000000:0x2000 \
  --pmpregions=16 --pmpgranularity=4096 --dtb=$(TESTS_BUILD)/spike.dtb

$(TESTS_BUILD)/spike.dtb: $(TESTS_CASES)/spike.dts | $(TESTS_BUILD)
	$(DTC) -q -I dts -O dtb -o $@ $<

$(TESTS_BUILD)/%.spike: $(TESTS_BUILD)/%.elf $(TESTS_BUILD)/spike.dtb FORCE
	@if [ ! -x "$(SPIKE)" ]; then echo "FAIL $*: no Spike binary"; echo fail > $@; exit 0; fi; \
	timeout $(SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_FLAGS) $< > $@.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && ! grep -q FAILED $@.log; then \
	  echo "PASS $*"; echo pass > $@; \
	else \
	  echo "FAIL $* (exit $$status) `grep FAILED $@.log`"; echo fail > $@; \
	fi

tests-spike: $(addprefix $(TESTS_BUILD)/,$(addsuffix .spike,$(TESTS_SPIKE)))
	@passed=`cat $^ | grep -c '^pass$$'`; failed=`cat $^ | grep -vc '^pass$$'`; \
	echo "spike: $$passed passed, $$failed failed"; test $$failed -eq 0

FORCE:

tests-clean:
	rm -rf $(TESTS_BUILD)
