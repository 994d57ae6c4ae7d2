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

# unit testbenches and the chain of four instances, each with its own file list and a top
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

# The run record makes a failed SDC command fail the run, where the tool
# alone would only warn.
define run-synthesis
@rm -rf $(SYNTH_OUT) && mkdir -p $(SYNTH_OUT)
$(SYNTH_EXE) --run-record $(SYNTH_OUT)/run.json tools/synth.tcl $(SYNTH_ARGS) \
  > $(SYNTH_OUT)/synth.log 2>&1 || \
  { grep -E '^(ERROR|Warning)' $(SYNTH_OUT)/synth.log; tail -n 5 $(SYNTH_OUT)/synth.log; exit 1; }
@grep -h '^Note: \[FLOW-04[012]\]' $(SYNTH_OUT)/synth.log
@grep -v '^#' $(SYNTH_OUT)/results.rpt
@echo "reports in $(SYNTH_OUT): results.rpt, area.rpt, timing.rpt"
endef

# versions
tool-versions:
	@for tool in $(SIM_EXE) $(SYNTH_EXE) $(ROUTER_EXE) $(EQUIV_EXE); do \
	  printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; \
	done
