# simulator
SIM := poppy
SIM_FLAGS :=
# one thread a run, since the test suite runs one simulation per core
SIM_TEST_FLAGS := --threads 1

# $(call sim_run,file lists,C sources and their options,top,seed,more options)
sim_run = $(SIM) sim $(SIM_FLAGS) $(addprefix -f ,$(1)) $(2) --top $(3) --seed $(4) $(5)

# $(call sim_command,file list,top,seed,more options)
sim_command = $(call sim_run,$(1),,$(2),$(3),$(4))

# $(call sim_random_start,seed,module): the module's instances start from a random state
sim_random_start = --two-state=random:$(1) --two-state-module $(2)

sim_define = +define+$(1)

# $(call sim_dpi_lib,shared library): a DPI-C library loaded at run time
sim_dpi_lib = -sv_lib $(1)
sim_parameter = -G$(1)

# a log line of a source that does not build, as against a check that fails at run time
SIM_BUILD_ERROR_PATTERN := ^[^ ]+:[0-9]+: error:

# a log line of $error, $fatal or a failed assertion, and the exit status of a run that has one
SIM_ERROR_PATTERN := ^(ERROR|FATAL):
SIM_FAIL_STATUS := 1

# elaboration check of synthesis: no latch, loop, undriven or multiply driven net
LINT_SYNTH := gatesyn lint
LINT_SYNTH_FLAGS := --rules chip --no-latches --blackbox dgf_clock_gate

# $(call elab_command,top,file list,parameters,trusted macro models)
elab_command = $(LINT_SYNTH) --top $(1) $(LINT_SYNTH_FLAGS) \
  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix -G ,$(3)) \
  $(addprefix --ours ,$(4)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(2)

# synthesis
SYNTH := gatesyn

# $(call synth_command,top,file list,output folder,parameters)
synth_command = $(SYNTH) tools/synth.tcl $(1) $(2) $(3) $(SYNTH_SDC) "$(SYNTH_LIBS)" \
  "$(SYNTH_DONT_USE)" "$(4)" "$(SYNTH_DEFINES)" $(NPROC)
