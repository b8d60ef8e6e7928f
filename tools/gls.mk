# equivalence checker
EQUIV := eqcheck
EQUIV_REF := gatesyn ref

# wall budget of one proof in seconds; the run is killed a minute after it
EQUIV_WALL_S ?= 1800

# $(call synth_stages_command,top,file list,output folder,parameters,stages folder)
synth_stages_command = $(call synth_command,$(1),$(2),$(3),$(4)) $(5)

# $(call equiv_ref_command,top,file list,reference file,parameters)
equiv_ref_command = $(EQUIV_REF) --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) \
  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix -G ,$(4)) -f $(2) -o $(3) --findings $(3).findings

# An x, undriven net or case pragma in the reference lets synthesis pick any value there, so such
# a reference is compared with its x as don't care; every other one with x free.
# $(call equiv_job,job file,top,reference,netlist,stages folder), paths from the job's folder
define equiv_job
golden_x=free; \
if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(dir $(1))$(3).findings; then golden_x=dont_care; fi; \
{ echo "input_paths:"; \
  echo "  - ['$(3)', '$(3).boxes']"; \
  echo "  - ['$(4)', '$(3).boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: $$golden_x"; \
  echo "coarse_cells: true"; \
  if grep -q -E '^ *input +clk *;' $(dir $(1))$(3); then echo "clock: ['clk']"; fi; \
  echo "hints: ['$(5)']"; \
  echo "threads: $(NPROC)"; \
  echo "budget_wall_s: $(EQUIV_WALL_S)"; \
  echo "log_file: equiv.log"; \
  echo "report_json: report.json"; } > $(1)
endef
comma := ,

# $(call equiv_command,folder): runs the job of the folder there, which must be a real path
equiv_command = cd $$(realpath $(1)) && timeout $$(($(EQUIV_WALL_S) + 60)) $(EQUIV) --config job.yaml

# the checker's exit status as the verdict of the result line
equiv_verdict = case $(1) in 0) echo pass;; 1) echo "fail: not equivalent";; \
  2) echo "fail: no answer";; 3) echo "fail: netlist refused";; \
  4) echo "fail: job, library or reference refused";; 124) echo "fail: killed after the wall budget";; \
  *) echo "fail: the checker could not run (exit $(1))";; esac

# gate-level simulation: cell models without delays or timing checks
GLS_SIM_FLAGS := -nospecify
gls_library = $(addprefix -v ,$(1))
