# Command lines of the simulator, synthesis, router and equivalence checker

SIM_EXE = poppy
SYNTH_EXE = gatesyn
ROUTER_EXE = laypnr
EQUIV_EXE = eqcheck

# simulator
# Each call compiles and runs. The test runner fills in the words in braces and
# runs SIM_BUILD once per configuration, so a testbench that does not build
# starts no run.
SIM = $(SIM_EXE) sim --timescale 1ns/1ps --top tb -F {rtl} -F $(TB_F) $(MODEL_C) -GNUM_MEMS={config}
SIM_BUILD = $(SIM) --lint-only
SIM_RUN = $(SIM) --seed {seed} -initreg random:{seed} +test={test} +seed={seed}

# unit testbenches and the chain of four instances with a logic BIST, each with its own file list and a top
# module of the same name
UNIT_SIM = $(SIM_EXE) sim --timescale 1ns/1ps --top {config} -F {rtl} -F {list} $(MODEL_C)
UNIT_BUILD = $(UNIT_SIM) --lint-only
UNIT_RUN = $(UNIT_SIM) --seed {seed} -initreg random:{seed} +test={test} +seed={seed}

# synthesis lint
# --portable also refuses loops and second drivers in logic that no output reads.
SYNTH_LINT = $(SYNTH_EXE) lint --top $(TOP) --rules chip --no-latches --portable \
  $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -F $(RTL_F)

# synthesis
comma := ,
empty :=
comma_list = $(subst $(empty) $(empty),$(comma),$(strip $(1)))

SYNTH_ARGS = -top $(TOP) -list $(RTL_F) -sdc $(SDC) -out $(SYNTH_OUT) -threads $(JOBS) \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(RESETS))

# The script fails on a negative slack of report_estimate. FLOW-040 counts long
# wires in full, so its figure can lie below those paths, and a run whose note
# is missing or does not say that the clock is met fails too.
estimate-note-met = grep -q '^Note: \[FLOW-040\] .* is met with [0-9.]* ns to spare' $(1) && \
  ! grep -q '^Note: \[FLOW-040\] .*missed' $(1) || \
  { echo "$(1): FLOW-040 does not say that the clock is met"; exit 1; }

# The run record makes a failed SDC command fail the run, where the tool
# alone would only warn.
define run-synthesis
@rm -rf $(SYNTH_OUT) && mkdir -p $(SYNTH_OUT)
$(SYNTH_EXE) --run-record $(SYNTH_OUT)/run.json tools/synth.tcl $(SYNTH_ARGS) \
  > $(SYNTH_OUT)/synth.log 2>&1 || \
  { grep -E '^(ERROR|Warning)' $(SYNTH_OUT)/synth.log; tail -n 5 $(SYNTH_OUT)/synth.log; exit 1; }
@grep -h '^Note: \[FLOW-04[0126]\]' $(SYNTH_OUT)/synth.log
@grep -v '^#' $(SYNTH_OUT)/results.rpt
@echo "reports in $(SYNTH_OUT): results.rpt, area.rpt, timing.rpt, timing_*_to_*.rpt, estimate.rpt"
@$(call estimate-note-met,$(SYNTH_OUT)/synth.log)
endef

# versions
tool-versions:
	@for tool in $(SIM_EXE) $(SYNTH_EXE) $(ROUTER_EXE) $(EQUIV_EXE); do \
	  printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; \
	done

# layout: synthesis of the layout top, the router under OpenROAD-flow-scripts,
# equivalence of the routed netlist, and the netlist in the simulator
PNR_SYNTH_ARGS = -top $(PNR_TOP) -list $(PNR_LIST) -sdc $(SDC) -out $(PNR_OUT)/synth \
  -threads $(JOBS) -stages $(PNR_OUT)/synth/stages \
  -libs $(call comma_list,$(PNR_SYNTH_LIBS)) -lefs $(call comma_list,$(PNR_SYNTH_LEFS)) \
  -resets $(call comma_list,$(RESETS))

GATE_SYNTH_ARGS = -top $(TOP) -list $(RTL_F) -sdc $(SDC) -out $(PNR_OUT)/gate \
  -threads $(JOBS) -params NUM_MEMS=$(GATE_CONFIG) \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(RESETS))

# Run in a folder of its own, since the checker refuses inputs in its working
# folder and paths through symbolic links.
define EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_TOP)'
verilog_design2_top: '$(PNR_TOP)'
liberty_files: [$(call comma_list,$(foreach lib,$(PNR_SYNTH_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i', 'tck_i']
control_rule: off
hints: ['in/stages']
budget_wall_s: $(EQUIV_TIMEOUT)
report_json: 'report.json'
log_file: 'equiv.log'
endef
export EQUIV_JOB

define run-pnr-synthesis
@rm -rf $(PNR_OUT)/synth && mkdir -p $(PNR_OUT)/synth
$(SYNTH_EXE) --run-record $(PNR_OUT)/synth/run.json tools/synth.tcl $(PNR_SYNTH_ARGS) \
  > $(PNR_OUT)/synth/synth.log 2>&1 || \
  { grep -E '^(ERROR|Warning)' $(PNR_OUT)/synth/synth.log; tail -n 5 $(PNR_OUT)/synth/synth.log; exit 1; }
@grep -v '^#' $(PNR_OUT)/synth/results.rpt
@$(call estimate-note-met,$(PNR_OUT)/synth/synth.log)
endef

# The flow gets its own make flags, so that settings of this make do not leak into it.
define run-layout
@rm -rf $(PNR_OUT)/flow && mkdir -p $(PNR_OUT)/flow
MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(abspath $(PNR_OUT)/flow) OPENROAD_EXE=$$(command -v $(ROUTER_EXE)) \
  NETLIST=$(abspath $(PNR_OUT)/synth/$(PNR_TOP).v) NUM_CORES=$(JOBS) \
  > $(PNR_OUT)/flow/flow.log 2>&1 || { tail -n 20 $(PNR_OUT)/flow/flow.log; exit 1; }
endef

define run-equivalence
@rm -rf $(PNR_OUT)/equiv && mkdir -p $(PNR_OUT)/equiv/in
$(SYNTH_EXE) ref --top $(PNR_TOP) $(addprefix --lib ,$(PNR_SYNTH_LIBS)) \
  -o $(PNR_OUT)/equiv/in/ref.v --findings $(PNR_OUT)/equiv/findings.txt -F $(PNR_LIST) \
  > $(PNR_OUT)/equiv/ref.log 2>&1 || { tail -n 5 $(PNR_OUT)/equiv/ref.log; exit 1; }
cp $(PNR_RESULTS)/6_final.v $(PNR_OUT)/equiv/in/routed.v
cp -r $(PNR_OUT)/synth/stages $(PNR_OUT)/equiv/in/stages
@echo "$$EQUIV_JOB" > $(PNR_OUT)/equiv/job.yaml
cd $(PNR_OUT)/equiv && $(EQUIV_EXE) --config job.yaml > run.log 2>&1; status=$$?; \
  grep -h 'Verdict:' equiv.log | cut -c 1-160; exit $$status
endef

# The netlist replaces the RTL of ol_mbist behind a shell that takes the
# testbench's parameters. Cells run without their timing blocks.
GATE_SIM = $(SIM_EXE) sim --timescale 1ns/1ps -nospecify -F $(PNR_OUT)/gate/gate.f

define run-gate-test
@rm -rf $(PNR_OUT)/gate && mkdir -p $(PNR_OUT)/gate
$(SYNTH_EXE) --run-record $(PNR_OUT)/gate/run.json tools/synth.tcl $(GATE_SYNTH_ARGS) \
  > $(PNR_OUT)/gate/synth.log 2>&1 || { tail -n 5 $(PNR_OUT)/gate/synth.log; exit 1; }
@$(call estimate-note-met,$(PNR_OUT)/gate/synth.log)
sed 's/^module $(TOP)(/module $(TOP)_gate(/' $(PNR_OUT)/gate/$(TOP).v > $(PNR_OUT)/gate/$(TOP)_gate.v
printf '%s\n' +define+OL_GATE_MEMS=$(GATE_CONFIG) +incdir+$(abspath rtl) $(abspath rtl/ol_pkg.sv) \
  $(abspath $(GATE_SHELL)) $(abspath $(PNR_OUT)/gate/$(TOP)_gate.v) $(STDCELL_MODELS) > $(PNR_OUT)/gate/gate.f
$(GATE_SIM) --top tb -F $(TB_F) $(MODEL_C) -GNUM_MEMS=$(GATE_CONFIG) --seed $(GATE_SEED) \
  -initreg random:$(GATE_SEED) +test=$(GATE_TEST) +seed=$(GATE_SEED) > $(PNR_OUT)/gate/test.log 2>&1; \
  status=$$?; tail -n 3 $(PNR_OUT)/gate/test.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(PNR_OUT)/gate/test.log
$(GATE_SIM) --top $(basename $(notdir $(GATE_RESET_TB))) $(GATE_RESET_TB) \
  > $(PNR_OUT)/gate/reset.log 2>&1; status=$$?; tail -n 3 $(PNR_OUT)/gate/reset.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(PNR_OUT)/gate/reset.log
endef

# logic BIST testbench and synthesis lint
# The clock gate wrapper holds the one intended latch, so synthesis lint takes it as a black box.
LBIST_SIM = $(SIM_EXE) sim --timescale 1ns/1ps --top tb_lbist -F {rtl} -F $(LBIST_TB_F) \
  $(LBIST_MODEL_C) $(LBIST_TB_C) -GCHAINS={chains} -GCHANNELS={channels}
LBIST_SIM_BUILD = $(LBIST_SIM) --lint-only
LBIST_SIM_RUN = $(LBIST_SIM) --seed {seed} -initreg random:{seed} +test={test} +seed={seed}
LBIST_SYNTH_LINT = $(SYNTH_EXE) lint --top $(LBIST_TOP) --rules chip --no-latches --portable \
  --blackbox ol_clk_gate -F $(LBIST_RTL_F)

# logic BIST synthesis, one configuration CHAINSxCHANNELS per call, in its own folder
# The reports are printed before the run's status is passed on, so a missed clock still shows
# its slacks and crossings.
LBIST_SYNTH_ARGS = -top $(LBIST_TOP) -list $(LBIST_SYNTH_F) -sdc $(LBIST_SDC) -threads $(JOBS) \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(LBIST_RESETS))

define run-lbist-synthesis
@rm -rf $(LBIST_SYNTH_OUT)/$(1) && mkdir -p $(LBIST_SYNTH_OUT)/$(1)
@echo "synthesis of $(LBIST_TOP) $(1)"
$(SYNTH_EXE) --run-record $(LBIST_SYNTH_OUT)/$(1)/run.json tools/synth.tcl $(LBIST_SYNTH_ARGS) \
  -out $(LBIST_SYNTH_OUT)/$(1) -params CHAINS=$(word 1,$(subst x, ,$(1))),CHANNELS=$(word 2,$(subst x, ,$(1))) \
  > $(LBIST_SYNTH_OUT)/$(1)/synth.log 2>&1; status=$$?; \
  if [ -f $(LBIST_SYNTH_OUT)/$(1)/results.rpt ]; then \
    grep -h '^Note: \[FLOW-04[0126]\]' $(LBIST_SYNTH_OUT)/$(1)/synth.log; \
    grep -v '^#' $(LBIST_SYNTH_OUT)/$(1)/results.rpt; \
  fi; \
  if [ $$status -ne 0 ]; then \
    grep -E '^(ERROR|Warning: \[SDC)' $(LBIST_SYNTH_OUT)/$(1)/synth.log; tail -n 5 $(LBIST_SYNTH_OUT)/$(1)/synth.log; \
  fi; \
  if [ $$status -eq 0 ]; then $(call estimate-note-met,$(LBIST_SYNTH_OUT)/$(1)/synth.log); fi; \
  exit $$status
endef

# logic BIST layout at the RTL's defaults: synthesis, the router under OpenROAD-flow-scripts,
# equivalence of the routed netlist, and the synthesized netlist in the simulator
LBIST_PNR_SYNTH_ARGS = -top $(LBIST_TOP) -list $(LBIST_SYNTH_F) -sdc $(LBIST_SDC) \
  -out $(LBIST_PNR_OUT)/synth -threads $(JOBS) -stages $(LBIST_PNR_OUT)/synth/stages \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(LBIST_RESETS))

define run-lbist-pnr-synthesis
@rm -rf $(LBIST_PNR_OUT)/synth && mkdir -p $(LBIST_PNR_OUT)/synth
$(SYNTH_EXE) --run-record $(LBIST_PNR_OUT)/synth/run.json tools/synth.tcl $(LBIST_PNR_SYNTH_ARGS) \
  > $(LBIST_PNR_OUT)/synth/synth.log 2>&1 || \
  { grep -E '^(ERROR|Warning)' $(LBIST_PNR_OUT)/synth/synth.log; tail -n 5 $(LBIST_PNR_OUT)/synth/synth.log; exit 1; }
@grep -v '^#' $(LBIST_PNR_OUT)/synth/results.rpt
@$(call estimate-note-met,$(LBIST_PNR_OUT)/synth/synth.log)
endef

define run-lbist-layout
@rm -rf $(LBIST_PNR_OUT)/flow && mkdir -p $(LBIST_PNR_OUT)/flow
MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LBIST_PNR_CONFIG)) \
  WORK_HOME=$(abspath $(LBIST_PNR_OUT)/flow) OPENROAD_EXE=$$(command -v $(ROUTER_EXE)) \
  NETLIST=$(abspath $(LBIST_PNR_OUT)/synth/$(LBIST_TOP).v) NUM_CORES=$(JOBS) \
  > $(LBIST_PNR_OUT)/flow/flow.log 2>&1 || { tail -n 20 $(LBIST_PNR_OUT)/flow/flow.log; exit 1; }
endef

# With three clocks listed, control_rule is off as for ol_mbist.
define LBIST_EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(LBIST_TOP)'
verilog_design2_top: '$(LBIST_TOP)'
liberty_files: [$(call comma_list,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i', 'scan_clk_i', 'tck_i']
control_rule: off
hints: ['in/stages']
budget_wall_s: $(EQUIV_TIMEOUT)
report_json: 'report.json'
log_file: 'equiv.log'
endef
export LBIST_EQUIV_JOB

define run-lbist-equivalence
@rm -rf $(LBIST_PNR_OUT)/equiv && mkdir -p $(LBIST_PNR_OUT)/equiv/in
$(SYNTH_EXE) ref --top $(LBIST_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
  -o $(LBIST_PNR_OUT)/equiv/in/ref.v --findings $(LBIST_PNR_OUT)/equiv/findings.txt -F $(LBIST_SYNTH_F) \
  > $(LBIST_PNR_OUT)/equiv/ref.log 2>&1 || { tail -n 5 $(LBIST_PNR_OUT)/equiv/ref.log; exit 1; }
cp $(LBIST_PNR_RESULTS)/6_final.v $(LBIST_PNR_OUT)/equiv/in/routed.v
cp -r $(LBIST_PNR_OUT)/synth/stages $(LBIST_PNR_OUT)/equiv/in/stages
@echo "$$LBIST_EQUIV_JOB" > $(LBIST_PNR_OUT)/equiv/job.yaml
cd $(LBIST_PNR_OUT)/equiv && $(EQUIV_EXE) --config job.yaml > run.log 2>&1; status=$$?; \
  grep -h 'Verdict:' equiv.log | cut -c 1-160; exit $$status
endef

# The layout's own netlist goes into the testbench, renamed ol_lbist_gate behind the shell.
# OL_GATE_CHAINS and OL_GATE_CHANNELS tell the shell and the reset bench its size.
LBIST_GATE_CHAINS = $(word 1,$(subst x, ,$(LBIST_GATE_CONFIG)))
LBIST_GATE_CHANNELS = $(word 2,$(subst x, ,$(LBIST_GATE_CONFIG)))
LBIST_GATE_SIM = $(SIM_EXE) sim --timescale 1ns/1ps -nospecify -F $(LBIST_PNR_OUT)/gate/gate.f

define run-lbist-gate-test
@rm -rf $(LBIST_PNR_OUT)/gate && mkdir -p $(LBIST_PNR_OUT)/gate
sed 's/^module $(LBIST_TOP)(/module $(LBIST_TOP)_gate(/' $(LBIST_PNR_OUT)/synth/$(LBIST_TOP).v \
  > $(LBIST_PNR_OUT)/gate/$(LBIST_TOP)_gate.v
printf '%s\n' +define+OL_GATE_CHAINS=$(LBIST_GATE_CHAINS) +define+OL_GATE_CHANNELS=$(LBIST_GATE_CHANNELS) \
  +incdir+$(abspath rtl) $(abspath rtl/ol_pkg.sv) $(abspath $(LBIST_GATE_SHELL)) \
  $(abspath $(LBIST_PNR_OUT)/gate/$(LBIST_TOP)_gate.v) $(STDCELL_MODELS) > $(LBIST_PNR_OUT)/gate/gate.f
$(LBIST_GATE_SIM) --top tb_lbist -F $(LBIST_TB_F) $(LBIST_MODEL_C) $(LBIST_TB_C) \
  -GCHAINS=$(LBIST_GATE_CHAINS) -GCHANNELS=$(LBIST_GATE_CHANNELS) --seed $(LBIST_GATE_SEED) \
  -initreg random:$(LBIST_GATE_SEED) +test=$(LBIST_GATE_TEST) +seed=$(LBIST_GATE_SEED) \
  > $(LBIST_PNR_OUT)/gate/test.log 2>&1; status=$$?; tail -n 3 $(LBIST_PNR_OUT)/gate/test.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(LBIST_PNR_OUT)/gate/test.log
$(LBIST_GATE_SIM) --top $(basename $(notdir $(LBIST_GATE_RESET_TB))) $(LBIST_GATE_RESET_TB) \
  > $(LBIST_PNR_OUT)/gate/reset.log 2>&1; status=$$?; tail -n 3 $(LBIST_PNR_OUT)/gate/reset.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(LBIST_PNR_OUT)/gate/reset.log
endef

# lockstep testbench and synthesis lint, one configuration dDELAYwSTATE_WORDScCOMMIT_DEPTH per build
LOCKSTEP_SIM = $(SIM_EXE) sim --timescale 1ns/1ps --top tb_lockstep -F {rtl} -F $(LOCKSTEP_TB_F) \
  $(LOCKSTEP_MODEL_C) -GDELAY={delay} -GSTATE_WORDS={words} -GCOMMIT_DEPTH={depth} \
  -GOUTSTANDING={outstanding}
LOCKSTEP_SIM_BUILD = $(LOCKSTEP_SIM) --lint-only
LOCKSTEP_SIM_RUN = $(LOCKSTEP_SIM) --seed {seed} -initreg random:{seed} +test={test} +seed={seed}
LOCKSTEP_SYNTH_LINT = $(SYNTH_EXE) lint --top $(LOCKSTEP_TOP) --rules chip --no-latches --portable \
  -F $(LOCKSTEP_RTL_F)

# lockstep synthesis, one configuration dDELAYwSTATE_WORDScCOMMIT_DEPTH per call, in its own folder
LOCKSTEP_SYNTH_ARGS = -top $(LOCKSTEP_TOP) -list $(LOCKSTEP_RTL_F) -sdc $(LOCKSTEP_SDC) -threads $(JOBS) \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(LOCKSTEP_RESETS))
ls_synth_params = DELAY=$(call ls_delay,$(1)),STATE_WORDS=$(call ls_words,$(1)),COMMIT_DEPTH=$(call ls_depth,$(1))

define run-lockstep-synthesis
@rm -rf $(LOCKSTEP_SYNTH_OUT)/$(1) && mkdir -p $(LOCKSTEP_SYNTH_OUT)/$(1)
@echo "synthesis of $(LOCKSTEP_TOP) $(1)"
$(SYNTH_EXE) --run-record $(LOCKSTEP_SYNTH_OUT)/$(1)/run.json tools/synth.tcl $(LOCKSTEP_SYNTH_ARGS) \
  -out $(LOCKSTEP_SYNTH_OUT)/$(1) -params $(call ls_synth_params,$(1)) \
  > $(LOCKSTEP_SYNTH_OUT)/$(1)/synth.log 2>&1; status=$$?; \
  if [ -f $(LOCKSTEP_SYNTH_OUT)/$(1)/results.rpt ]; then \
    grep -h '^Note: \[FLOW-04[0126]\]' $(LOCKSTEP_SYNTH_OUT)/$(1)/synth.log; \
    grep -v '^#' $(LOCKSTEP_SYNTH_OUT)/$(1)/results.rpt; \
  fi; \
  if [ $$status -ne 0 ]; then \
    grep -E '^(ERROR|Warning: \[SDC)' $(LOCKSTEP_SYNTH_OUT)/$(1)/synth.log; tail -n 5 $(LOCKSTEP_SYNTH_OUT)/$(1)/synth.log; \
  fi; \
  if [ $$status -eq 0 ]; then $(call estimate-note-met,$(LOCKSTEP_SYNTH_OUT)/$(1)/synth.log); fi; \
  exit $$status
endef

# lockstep layout at the RTL's defaults: synthesis, the router under OpenROAD-flow-scripts,
# equivalence of the routed netlist, and the synthesized netlist in the simulator
LOCKSTEP_PNR_SYNTH_ARGS = -top $(LOCKSTEP_TOP) -list $(LOCKSTEP_RTL_F) -sdc $(LOCKSTEP_SDC) \
  -out $(LOCKSTEP_PNR_OUT)/synth -threads $(JOBS) -stages $(LOCKSTEP_PNR_OUT)/synth/stages \
  -libs $(call comma_list,$(SYNTH_LIBS)) -lefs $(call comma_list,$(SYNTH_LEFS)) \
  -resets $(call comma_list,$(LOCKSTEP_RESETS))

define run-lockstep-pnr-synthesis
@rm -rf $(LOCKSTEP_PNR_OUT)/synth && mkdir -p $(LOCKSTEP_PNR_OUT)/synth
$(SYNTH_EXE) --run-record $(LOCKSTEP_PNR_OUT)/synth/run.json tools/synth.tcl $(LOCKSTEP_PNR_SYNTH_ARGS) \
  > $(LOCKSTEP_PNR_OUT)/synth/synth.log 2>&1 || \
  { grep -E '^(ERROR|Warning)' $(LOCKSTEP_PNR_OUT)/synth/synth.log; tail -n 5 $(LOCKSTEP_PNR_OUT)/synth/synth.log; exit 1; }
@grep -v '^#' $(LOCKSTEP_PNR_OUT)/synth/results.rpt
@$(call estimate-note-met,$(LOCKSTEP_PNR_OUT)/synth/synth.log)
endef

define run-lockstep-layout
@rm -rf $(LOCKSTEP_PNR_OUT)/flow && mkdir -p $(LOCKSTEP_PNR_OUT)/flow
MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LOCKSTEP_PNR_CONFIG)) \
  WORK_HOME=$(abspath $(LOCKSTEP_PNR_OUT)/flow) OPENROAD_EXE=$$(command -v $(ROUTER_EXE)) \
  NETLIST=$(abspath $(LOCKSTEP_PNR_OUT)/synth/$(LOCKSTEP_TOP).v) NUM_CORES=$(JOBS) \
  > $(LOCKSTEP_PNR_OUT)/flow/flow.log 2>&1 || { tail -n 20 $(LOCKSTEP_PNR_OUT)/flow/flow.log; exit 1; }
endef

# One clock, so the control rule stays on and also looks for glitches on the clock and resets.
define LOCKSTEP_EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(LOCKSTEP_TOP)'
verilog_design2_top: '$(LOCKSTEP_TOP)'
liberty_files: [$(call comma_list,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $(EQUIV_TIMEOUT)
report_json: 'report.json'
log_file: 'equiv.log'
endef
export LOCKSTEP_EQUIV_JOB

define run-lockstep-equivalence
@rm -rf $(LOCKSTEP_PNR_OUT)/equiv && mkdir -p $(LOCKSTEP_PNR_OUT)/equiv/in
$(SYNTH_EXE) ref --top $(LOCKSTEP_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
  -o $(LOCKSTEP_PNR_OUT)/equiv/in/ref.v --findings $(LOCKSTEP_PNR_OUT)/equiv/findings.txt -F $(LOCKSTEP_RTL_F) \
  > $(LOCKSTEP_PNR_OUT)/equiv/ref.log 2>&1 || { tail -n 5 $(LOCKSTEP_PNR_OUT)/equiv/ref.log; exit 1; }
cp $(LOCKSTEP_PNR_RESULTS)/6_final.v $(LOCKSTEP_PNR_OUT)/equiv/in/routed.v
cp -r $(LOCKSTEP_PNR_OUT)/synth/stages $(LOCKSTEP_PNR_OUT)/equiv/in/stages
@echo "$$LOCKSTEP_EQUIV_JOB" > $(LOCKSTEP_PNR_OUT)/equiv/job.yaml
cd $(LOCKSTEP_PNR_OUT)/equiv && $(EQUIV_EXE) --config job.yaml > run.log 2>&1; status=$$?; \
  grep -h 'Verdict:' equiv.log | cut -c 1-160; exit $$status
endef

# The layout's own netlist goes into the testbench, renamed ol_lockstep_gate behind the shell.
# The OL_GATE_ defines tell the shell and the reset bench the netlist's parameters.
LOCKSTEP_GATE_DEFINES = +define+OL_GATE_DELAY=$(call ls_delay,$(LOCKSTEP_GATE_CONFIG)) \
  +define+OL_GATE_STATE_WORDS=$(call ls_words,$(LOCKSTEP_GATE_CONFIG)) \
  +define+OL_GATE_COMMIT_DEPTH=$(call ls_depth,$(LOCKSTEP_GATE_CONFIG)) \
  +define+OL_GATE_OUTSTANDING=$(LOCKSTEP_GATE_OUTSTANDING) +define+OL_GATE_IRQS=$(LOCKSTEP_GATE_IRQS)
LOCKSTEP_GATE_SIM = $(SIM_EXE) sim --timescale 1ns/1ps -nospecify -F $(LOCKSTEP_PNR_OUT)/gate/gate.f

define run-lockstep-gate-test
@rm -rf $(LOCKSTEP_PNR_OUT)/gate && mkdir -p $(LOCKSTEP_PNR_OUT)/gate
sed 's/^module $(LOCKSTEP_TOP)(/module $(LOCKSTEP_TOP)_gate(/' $(LOCKSTEP_PNR_OUT)/synth/$(LOCKSTEP_TOP).v \
  > $(LOCKSTEP_PNR_OUT)/gate/$(LOCKSTEP_TOP)_gate.v
printf '%s\n' $(LOCKSTEP_GATE_DEFINES) +incdir+$(abspath rtl) $(abspath rtl/ol_ls_pkg.sv) \
  $(abspath $(LOCKSTEP_GATE_SHELL)) $(abspath $(LOCKSTEP_PNR_OUT)/gate/$(LOCKSTEP_TOP)_gate.v) $(STDCELL_MODELS) \
  > $(LOCKSTEP_PNR_OUT)/gate/gate.f
$(LOCKSTEP_GATE_SIM) --top tb_lockstep -F $(LOCKSTEP_TB_F) $(LOCKSTEP_MODEL_C) \
  $(subst -G ,-G,$(call ls_params,$(LOCKSTEP_GATE_CONFIG))) --seed $(LOCKSTEP_GATE_SEED) \
  -initreg random:$(LOCKSTEP_GATE_SEED) +test=$(LOCKSTEP_GATE_TEST) +seed=$(LOCKSTEP_GATE_SEED) \
  > $(LOCKSTEP_PNR_OUT)/gate/test.log 2>&1; status=$$?; tail -n 3 $(LOCKSTEP_PNR_OUT)/gate/test.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(LOCKSTEP_PNR_OUT)/gate/test.log
$(LOCKSTEP_GATE_SIM) --top $(basename $(notdir $(LOCKSTEP_GATE_RESET_TB))) $(LOCKSTEP_GATE_RESET_TB) \
  > $(LOCKSTEP_PNR_OUT)/gate/reset.log 2>&1; status=$$?; tail -n 3 $(LOCKSTEP_PNR_OUT)/gate/reset.log; \
  [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(LOCKSTEP_PNR_OUT)/gate/reset.log
endef
