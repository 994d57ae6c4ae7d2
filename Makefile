# Olivenite-MBIST build and test targets

SHELL = /bin/bash
.SHELLFLAGS = -o pipefail -c
.DEFAULT_GOAL = help

# design
TOP = ol_mbist
CONFIGS = 1 16
RTL_F = rtl/ol_mbist.f
LINT_WAIVERS = rtl/ol_lint.vlt
# A build outside the parameter ranges, which elaboration must refuse with this message
REFUSED_PARAMS = -G NUM_MEMS=17
REFUSED_MESSAGE = ol_mbist: NUM_MEMS must be 1 to 16
ELAB_BLACKBOX =
SDC = syn/ol_mbist.sdc

# verification
TB_F = dv/tb/tb.f
UNIT_DIR = dv/unit
CHAIN_F = dv/tb/tb_chain.f
MODEL_C = dv/model/ol_model.c
TEST_LIST = dv/tests/tests.list
# Wall-clock limit of one simulation run in seconds. The sixteen-memory in-field runs take
# several minutes on a loaded or two-core machine.
TEST_TIMEOUT = 900
MURPHI_MODELS = $(wildcard dv/murphi/*.m)
MODEL_TIMEOUT = 300
FORMAL_JOBS = $(wildcard dv/formal/*.sby)
FORMAL_KNOWN = dv/formal/known.list
MUTANT_TABLE = dv/mutants/mutants.tsv
MUTANT_UNITS = dv/mutants/units_enabled
LBIST_MUTANT_UNITS = dv/mutants/lbist_units_enabled
# The rows of the logic BIST are those of its own units and of the clock wrappers.
LBIST_UNITS = ^(ol_lbist|ol_clk_)
MBIST_UNITS = ^(?!ol_lbist|ol_clk_|ol_ls_|ol_lockstep)
COVERAGE_LIST = dv/coverage/coverage.list
COVERAGE_LBIST_LIST = dv/coverage/lbist_coverage.list
# The clock controller's unit testbench holds rst_ni low from time zero, as the top-level
# testbenches do, so it goes in as a further testbench, which starts from zeros.
COVERAGE_LBIST_BENCH = $(UNIT_DIR)/ol_lbist_occ_tb.f
COVERAGE_CONFIG = dv/coverage/ol_coverage.vlt
COVERAGE_EXCLUSIONS = dv/coverage/exclusions.tsv
COVERAGE_TARGET = 90
COVERAGE_TIMEOUT = 600
# soak outside CI: SEEDS seeds per configuration, numbered from SOAK_FIRST
SEEDS = 200
SOAK_FIRST = 1

# synthesis at the slow corner, with the PDK from the environment
PDK_STDCELL = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SYNTH_LIBS = $(PDK_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_LEFS = $(PDK_STDCELL)/lef/sg13g2_tech.lef $(PDK_STDCELL)/lef/sg13g2_stdcell.lef
RESETS = rst_ni mem_rst_ni trst_ni

# open tools
VERILATOR = verilator
VERILATOR_COVERAGE = verilator_coverage
SLANG = slang
PYTHON = python3
SBY = sby
YOSYS = yosys

# layout of two memories in SRAM macros, outside CI
PNR_TOP = ol_mbist_macro
PNR_LIST = syn/ol_mbist_macro.f
PNR_CONFIG = syn/pnr/config.mk
PNR_MACROS = $(shell sed -n 's/^SRAM_MACROS = //p' $(PNR_CONFIG))
PDK_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PNR_SYNTH_LIBS = $(SYNTH_LIBS) $(foreach macro,$(PNR_MACROS),$(PDK_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
PNR_SYNTH_LEFS = $(SYNTH_LEFS) $(foreach macro,$(PNR_MACROS),$(PDK_SRAM)/lef/$(macro).lef)
EQUIV_TIMEOUT = 1800

# the synthesized netlist in the testbench, at the configuration laid out
GATE_CONFIG = 2
GATE_TEST = march_cm_basic
GATE_SEED = 1
GATE_SHELL = syn/ol_mbist_gate.sv
GATE_RESET_TB = syn/ol_mbist_reset_tb.sv
STDCELL_MODELS = $(PDK_STDCELL)/verilog/sg13g2_udp.v $(PDK_STDCELL)/verilog/sg13g2_stdcell.v

# logic BIST, at its defaults and at the two ends of its range
LBIST_TOP = ol_lbist
LBIST_CONFIGS = 64x4 32x1 128x8
LBIST_RTL_F = rtl/ol_lbist.f
LBIST_TB_F = dv/tb/lbist/tb_lbist.f
LBIST_TB_C = $(wildcard dv/tb/lbist/*.c)
LBIST_MODEL_C = dv/model/ol_lbist_model.c
LBIST_TEST_LIST = dv/tests/lbist_tests.list
LBIST_LINT_WAIVERS = $(LINT_WAIVERS) rtl/ol_lbist_lint.vlt
# Builds outside the parameter ranges, which elaboration must refuse with these messages
LBIST_REFUSED_CHAINS = -G CHAINS=48 -G CHANNELS=4
LBIST_REFUSED_CHAINS_MESSAGE = ol_lbist: CHAINS must be 32, 64 or 128
LBIST_REFUSED_CHANNELS = -G CHAINS=64 -G CHANNELS=3
LBIST_REFUSED_CHANNELS_MESSAGE = ol_lbist: CHANNELS must be 1, 2, 4 or 8 and divide CHAINS

# lockstep, at its defaults and at the two ends of its range, named dDELAYwSTATE_WORDScCOMMIT_DEPTH
LOCKSTEP_TOP = ol_lockstep
LOCKSTEP_CONFIGS = d2w64c8 d1w16c4 d4w64c16
# The tests also run at the defaults with one transaction owed per port
LOCKSTEP_TEST_CONFIGS = $(LOCKSTEP_CONFIGS) d2w64c8o1
LOCKSTEP_RTL_F = rtl/ol_lockstep.f
LOCKSTEP_TB_F = dv/tb/lockstep/tb_lockstep.f
LOCKSTEP_MODEL_C = dv/model/ol_ls_model.c dv/model/ol_ls_programs.c
LOCKSTEP_TEST_LIST = dv/tests/lockstep_tests.list
LOCKSTEP_CAMPAIGN_LIST = dv/tests/lockstep_campaign.list
LOCKSTEP_LINT_WAIVERS = $(LINT_WAIVERS) rtl/ol_lockstep_lint.vlt
LOCKSTEP_MUTANT_UNITS = dv/mutants/lockstep_units_enabled
LOCKSTEP_UNITS = ^ol_(ls_|lockstep)
# Builds outside the parameter ranges, which elaboration must refuse with these messages
LOCKSTEP_REFUSED_DELAY = -G DELAY=5
LOCKSTEP_REFUSED_DELAY_MESSAGE = ol_lockstep: DELAY must be 1 to 4
LOCKSTEP_REFUSED_WORDS = -G STATE_WORDS=24
LOCKSTEP_REFUSED_WORDS_MESSAGE = ol_lockstep: STATE_WORDS must be 16, 32 or 64
LOCKSTEP_REFUSED_DEPTH = -G COMMIT_DEPTH=6
LOCKSTEP_REFUSED_DEPTH_MESSAGE = ol_lockstep: COMMIT_DEPTH must be 4, 8 or 16
LOCKSTEP_REFUSED_OUTSTANDING = -G OUTSTANDING=9
LOCKSTEP_REFUSED_OUTSTANDING_MESSAGE = ol_lockstep: OUTSTANDING must be 1 to 8
LOCKSTEP_REFUSED_IRQS = -G IRQS=33
LOCKSTEP_REFUSED_IRQS_MESSAGE = ol_lockstep: IRQS must be 1 to 32
# Parameters of a configuration name
ls_delay = $(shell echo $(1) | sed 's/^d\([0-9]*\)w.*/\1/')
ls_words = $(shell echo $(1) | sed 's/^d[0-9]*w\([0-9]*\)c.*/\1/')
ls_depth = $(shell echo $(1) | sed 's/^d[0-9]*w[0-9]*c\([0-9]*\)$$/\1/')
ls_params = -G DELAY=$(call ls_delay,$(1)) -G STATE_WORDS=$(call ls_words,$(1)) -G COMMIT_DEPTH=$(call ls_depth,$(1))

BUILD = build
SYNTH_OUT = $(BUILD)/synth
PNR_OUT = $(BUILD)/pnr
PNR_RESULTS = $(PNR_OUT)/flow/results/ihp-sg13g2/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_OUT)/flow/reports/ihp-sg13g2/$(PNR_TOP)/base
PNR_LOGS = $(PNR_OUT)/flow/logs/ihp-sg13g2/$(PNR_TOP)/base
JOBS := $(shell nproc)

include tools/tools.mk

# Fault lists that tests write at run time go to the run's own folder under BUILD
RUNNER = $(PYTHON) dv/tests/run.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --configs '$(CONFIGS)' --build '$(SIM_BUILD)' --run '$(SIM_RUN) +scratch={work}' \
  --units $(UNIT_DIR) --bench $(CHAIN_F) --unit-build '$(UNIT_BUILD)' \
  --unit-run '$(UNIT_RUN) +scratch={work}'

LBIST_RUNNER = $(PYTHON) dv/tests/run.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --configs '$(LBIST_CONFIGS)' --build '$(LBIST_SIM_BUILD)' --run '$(LBIST_SIM_RUN)' \
  --units $(UNIT_DIR) --unit-build '$(UNIT_BUILD)' --unit-run '$(UNIT_RUN)'

LOCKSTEP_RUNNER = $(PYTHON) dv/tests/run.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --configs '$(LOCKSTEP_TEST_CONFIGS)' --build '$(LOCKSTEP_SIM_BUILD)' --run '$(LOCKSTEP_SIM_RUN)' \
  --units $(UNIT_DIR) --unit-build '$(UNIT_BUILD)' --unit-run '$(UNIT_RUN)'

LINT_RUNS = $(addprefix lint-,$(CONFIGS))
ELAB_RUNS = $(addprefix elab-,$(CONFIGS))
LBIST_LINT_RUNS = $(addprefix lbist-lint-,$(LBIST_CONFIGS))
LBIST_ELAB_RUNS = $(addprefix lbist-elab-,$(LBIST_CONFIGS))
MODEL_RUNS = $(addprefix model-,$(basename $(notdir $(MURPHI_MODELS))))
LOCKSTEP_LINT_RUNS = $(addprefix lockstep-lint-,$(LOCKSTEP_CONFIGS))
LOCKSTEP_ELAB_RUNS = $(addprefix lockstep-elab-,$(LOCKSTEP_CONFIGS))

.PHONY: help ci lint test mbist-test soak model-selftest elab coverage mutants model formal formal-long synth pnr
.PHONY: check-tools
.PHONY: tool-versions lint-refused
.PHONY: $(LINT_RUNS) $(ELAB_RUNS) $(MODEL_RUNS)
.PHONY: lbist-lint lbist-lint-refused lbist-test lbist-model-selftest lbist-encode lbist-elab
.PHONY: $(LBIST_LINT_RUNS) $(LBIST_ELAB_RUNS)
.PHONY: lockstep-lint lockstep-lint-refused lockstep-test lockstep-model-selftest lockstep-elab
.PHONY: $(LOCKSTEP_LINT_RUNS) $(LOCKSTEP_ELAB_RUNS)

help:
	@echo "make ci        lint, test, elab, formal, mutants and coverage, as CI runs them"
	@echo "make lint      Verilator -Wall and slang on NUM_MEMS = $(CONFIGS), and an illegal build refused,"
	@echo "               then the same for ol_lbist (make lbist-lint) at CHAINSxCHANNELS = $(LBIST_CONFIGS)"
	@echo "               and for ol_lockstep (make lockstep-lint) at $(LOCKSTEP_CONFIGS)"
	@echo "make test      the test lists on the simulator, logs in $(BUILD)/test, $(BUILD)/lbist-test and"
	@echo "               $(BUILD)/lockstep-test"
	@echo "               (make mbist-test and make lbist-test run one block alone, ONLY=NAME one of its tests)"
	@echo "make soak      SEEDS=N seeds of soak per configuration from SOAK_FIRST, logs in $(BUILD)/soak"
	@echo "make elab      synthesis lint: no latch, loop, undriven or multiply driven net, all three blocks"
	@echo "make coverage  line, branch and cover-point coverage of rtl/ in Verilator, report in $(BUILD)/coverage"
	@echo "make mutants   the enabled rows of $(MUTANT_TABLE)"
	@echo "make model     the Murphi models in dv/murphi"
	@echo "make formal    the proofs in dv/formal, logs in $(BUILD)/formal, listed jobs cut at $(FORMAL_KNOWN_LIMIT) s"
	@echo "make formal-long  the same with every job given its job file's limit"
	@echo "make synth     synthesis of the 16-memory build at 64 MHz, reports in $(SYNTH_OUT)"
	@echo "make lbist-synth  synthesis of ol_lbist at 64x4 and 128x8, reports in $(BUILD)/lbist-synth"
	@echo "make lockstep-synth  synthesis of ol_lockstep at $(LOCKSTEP_SYNTH_CONFIGS), reports in $(LOCKSTEP_SYNTH_OUT)"
	@echo "make pnr       layout of $(PNR_TOP) with its pass check, equivalence and netlist tests"
	@echo "               then of $(LBIST_TOP) at its defaults (make lbist-pnr alone), in $(LBIST_PNR_OUT)"
	@echo "               and of $(LOCKSTEP_TOP) at its defaults (make lockstep-pnr alone), in $(LOCKSTEP_PNR_OUT)"
	@echo "make lockstep-lint, lockstep-test (ONLY=NAME one test), lockstep-elab"
	@echo "               ol_lockstep alone at $(LOCKSTEP_CONFIGS)"
	@echo "make lockstep-faults  the transient and permanent fault campaigns, outside CI"
	@echo "make lockstep-soak    SEEDS=N soak seeds per configuration of ol_lockstep, outside CI"
	@echo "make check-tools, make tool-versions"

ci: lint test elab formal mutants coverage

# lint
lint: $(LINT_RUNS) lint-refused lbist-lint lockstep-lint

$(LINT_RUNS): lint-%:
	@echo "lint NUM_MEMS=$*"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GNUM_MEMS=$* $(LINT_WAIVERS) -F $(RTL_F)
	$(SLANG) --quiet -Werror --top $(TOP) -G NUM_MEMS=$* -F $(RTL_F)

# An illegal build must fail to elaborate, with the expected message: top, parameters, file
# list, message and log name
define refused-build
@echo "lint $(1) $(2), to be refused"
@command -v $(SLANG) >/dev/null || { echo "$(SLANG) is not on PATH"; exit 1; }
@mkdir -p $(BUILD)/lint
@if $(SLANG) --quiet --top $(1) $(2) -F $(3) > $(BUILD)/lint/$(5).log 2>&1; then \
  echo "the illegal build elaborated"; exit 1; \
fi
@grep -qF '$(4)' $(BUILD)/lint/$(5).log || \
  { echo "the illegal build was refused without \"$(4)\""; \
    tail -n 5 $(BUILD)/lint/$(5).log; exit 1; }
endef

lint-refused:
	$(call refused-build,$(TOP),$(REFUSED_PARAMS),$(RTL_F),$(REFUSED_MESSAGE),refused)

# simulation
test: mbist-test
	@$(MAKE) --no-print-directory lbist-test
	@$(MAKE) --no-print-directory lockstep-test

mbist-test: model-selftest
	$(RUNNER) --rtl $(RTL_F) --out $(BUILD)/test $(if $(ONLY),--only $(ONLY)) $(TEST_LIST)

# The soak's seeds go through the runner as a list of their own, so a seed passes or fails as
# it does in the test list.
soak:
	@mkdir -p $(BUILD)/soak
	@for config in $(CONFIGS); do \
	  for seed in $$(seq $(SOAK_FIRST) $$(( $(SOAK_FIRST) + $(SEEDS) - 1 ))); do \
	    echo "soak $$config $$seed"; \
	  done; \
	done > $(BUILD)/soak/soak.list
	$(RUNNER) --rtl $(RTL_F) --out $(BUILD)/soak $(BUILD)/soak/soak.list

# The reference model's own checks against hand-worked results
model-selftest:
	@mkdir -p $(BUILD)/model
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/ol_model_test \
	  dv/model/ol_model_test.c $(MODEL_C)
	$(BUILD)/model/ol_model_test dv/tests/cases

# synthesis lint
elab: $(ELAB_RUNS) lbist-elab lockstep-elab

$(ELAB_RUNS): elab-%:
	@echo "elab NUM_MEMS=$*"
	$(SYNTH_LINT) -G NUM_MEMS=$*

# logic BIST: lint, the model's self-test, the test list and synthesis lint
lbist-lint: $(LBIST_LINT_RUNS) lbist-lint-refused

$(LBIST_LINT_RUNS): lbist-lint-%:
	@echo "lint $(LBIST_TOP) $*"
	$(VERILATOR) --lint-only -Wall --top-module $(LBIST_TOP) \
	  -GCHAINS=$(word 1,$(subst x, ,$*)) -GCHANNELS=$(word 2,$(subst x, ,$*)) $(LBIST_LINT_WAIVERS) -F $(LBIST_RTL_F)
	$(SLANG) --quiet -Werror --top $(LBIST_TOP) \
	  -G CHAINS=$(word 1,$(subst x, ,$*)) -G CHANNELS=$(word 2,$(subst x, ,$*)) -F $(LBIST_RTL_F)

lbist-lint-refused:
	$(call refused-build,$(LBIST_TOP),$(LBIST_REFUSED_CHAINS),$(LBIST_RTL_F),$(LBIST_REFUSED_CHAINS_MESSAGE),lbist_chains)
	$(call refused-build,$(LBIST_TOP),$(LBIST_REFUSED_CHANNELS),$(LBIST_RTL_F),$(LBIST_REFUSED_CHANNELS_MESSAGE),lbist_channels)

lbist-model-selftest:
	@mkdir -p $(BUILD)/model
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/ol_lbist_model_test \
	  dv/model/ol_lbist_model_test.c $(LBIST_MODEL_C)
	$(BUILD)/model/ol_lbist_model_test

# The encoding target: 10,000 random cubes at 64 chains and 4 channels, measured by the model's
# encoder and replayed through its datapath
lbist-encode:
	@mkdir -p $(BUILD)/model
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/ol_lbist_encode \
	  dv/model/ol_lbist_encode.c $(LBIST_MODEL_C)
	$(BUILD)/model/ol_lbist_encode

lbist-test: lbist-model-selftest lbist-encode
	$(LBIST_RUNNER) --rtl $(LBIST_RTL_F) --out $(BUILD)/lbist-test $(if $(ONLY),--only $(ONLY)) \
	  $(LBIST_TEST_LIST)

lbist-elab: $(LBIST_ELAB_RUNS)

$(LBIST_ELAB_RUNS): lbist-elab-%:
	@echo "elab $(LBIST_TOP) $*"
	$(LBIST_SYNTH_LINT) -G CHAINS=$(word 1,$(subst x, ,$*)) -G CHANNELS=$(word 2,$(subst x, ,$*))

# lockstep: lint, the model's self-test, the test list and synthesis lint
lockstep-lint: $(LOCKSTEP_LINT_RUNS) lockstep-lint-refused

$(LOCKSTEP_LINT_RUNS): lockstep-lint-%:
	@echo "lint $(LOCKSTEP_TOP) $*"
	$(VERILATOR) --lint-only -Wall --top-module $(LOCKSTEP_TOP) $(subst -G ,-G,$(call ls_params,$*)) \
	  $(LOCKSTEP_LINT_WAIVERS) -F $(LOCKSTEP_RTL_F)
	$(SLANG) --quiet -Werror --top $(LOCKSTEP_TOP) $(call ls_params,$*) -F $(LOCKSTEP_RTL_F)

lockstep-lint-refused:
	$(call refused-build,$(LOCKSTEP_TOP),$(LOCKSTEP_REFUSED_DELAY),$(LOCKSTEP_RTL_F),$(LOCKSTEP_REFUSED_DELAY_MESSAGE),lockstep_delay)
	$(call refused-build,$(LOCKSTEP_TOP),$(LOCKSTEP_REFUSED_WORDS),$(LOCKSTEP_RTL_F),$(LOCKSTEP_REFUSED_WORDS_MESSAGE),lockstep_words)
	$(call refused-build,$(LOCKSTEP_TOP),$(LOCKSTEP_REFUSED_DEPTH),$(LOCKSTEP_RTL_F),$(LOCKSTEP_REFUSED_DEPTH_MESSAGE),lockstep_depth)
	$(call refused-build,$(LOCKSTEP_TOP),$(LOCKSTEP_REFUSED_OUTSTANDING),$(LOCKSTEP_RTL_F),$(LOCKSTEP_REFUSED_OUTSTANDING_MESSAGE),lockstep_outstanding)
	$(call refused-build,$(LOCKSTEP_TOP),$(LOCKSTEP_REFUSED_IRQS),$(LOCKSTEP_RTL_F),$(LOCKSTEP_REFUSED_IRQS_MESSAGE),lockstep_irqs)

lockstep-model-selftest:
	@mkdir -p $(BUILD)/model
	$(CC) -std=c99 -O2 -Wall -Wextra -Werror -o $(BUILD)/model/ol_ls_model_test \
	  dv/model/ol_ls_model_test.c $(LOCKSTEP_MODEL_C)
	$(BUILD)/model/ol_ls_model_test

# The fixed subset of the fault campaigns and soak runs after the main list.
lockstep-test: lockstep-model-selftest
	$(LOCKSTEP_RUNNER) --rtl $(LOCKSTEP_RTL_F) --out $(BUILD)/lockstep-test $(if $(ONLY),--only $(ONLY)) \
	  $(LOCKSTEP_TEST_LIST)
	$(if $(ONLY),,$(LOCKSTEP_RUNNER) --rtl $(LOCKSTEP_RTL_F) --out $(BUILD)/lockstep-campaign \
	  $(LOCKSTEP_CAMPAIGN_LIST))

lockstep-elab: $(LOCKSTEP_ELAB_RUNS)

$(LOCKSTEP_ELAB_RUNS): lockstep-elab-%:
	@echo "elab $(LOCKSTEP_TOP) $*"
	$(LOCKSTEP_SYNTH_LINT) $(call ls_params,$*)

# lockstep fault campaigns and soak, outside CI
# Each campaign runs in chunks of one simulation each, and the seed of a chunk picks its faults,
# so fault k is the same in every chunking. The chunk sizes are those of the testbench. The
# figures that every chunk prints are summed at the end, and the target fails when a chunk
# failed or left no figures.
LOCKSTEP_FAULTS_OUT = $(BUILD)/lockstep-faults
LOCKSTEP_TRANSIENT_FAULTS = 5000
LOCKSTEP_TRANSIENT_CHUNK = 50
LOCKSTEP_PERMANENT_FAULTS = 200
LOCKSTEP_PERMANENT_CHUNK = 20
LOCKSTEP_SOAK_OUT = $(BUILD)/lockstep-soak

.PHONY: lockstep-faults lockstep-soak

lockstep-faults:
	@mkdir -p $(LOCKSTEP_FAULTS_OUT)
	@{ for chunk in $$(seq $$(( $(LOCKSTEP_TRANSIENT_FAULTS) / $(LOCKSTEP_TRANSIENT_CHUNK) ))); do \
	     echo "faults_transient d2w64c8 $$chunk"; \
	   done; \
	   for chunk in $$(seq $$(( $(LOCKSTEP_PERMANENT_FAULTS) / $(LOCKSTEP_PERMANENT_CHUNK) ))); do \
	     echo "faults_permanent d2w64c8 $$chunk"; \
	   done; } > $(LOCKSTEP_FAULTS_OUT)/faults.list
	@rm -f $(LOCKSTEP_FAULTS_OUT)/cd2w64c8/faults_*.log
	@$(LOCKSTEP_RUNNER) --rtl $(LOCKSTEP_RTL_F) --out $(LOCKSTEP_FAULTS_OUT) \
	  $(LOCKSTEP_FAULTS_OUT)/faults.list; status=$$?; \
	cat $(LOCKSTEP_FAULTS_OUT)/cd2w64c8/faults_*.log 2>/dev/null | \
	  awk -v transient=$(LOCKSTEP_TRANSIENT_FAULTS) -v permanent=$(LOCKSTEP_PERMANENT_FAULTS) \
	  '$$1 == "campaign" { for (i = 3; i <= NF; i++) { split($$i, f, "="); n[$$2 "_" f[1]] += f[2] } } \
	   END { \
	     printf "transient faults: %d runs of %d, %d with no rollback, %d with one, %d failed\n", \
	       n["transient_runs"], transient, n["transient_zero"], n["transient_one"], n["transient_failed"]; \
	     printf "  near a device load %d, a fence %d, an interrupt %d, any of them %d (%d aimed at one)\n", \
	       n["transient_near_load"], n["transient_near_fence"], n["transient_near_irq"], \
	       n["transient_near_any"], n["transient_aimed"]; \
	     printf "stuck outputs: %d runs of %d, %d FATAL after RETRY rollbacks, %d never showed, %d failed\n", \
	       n["permanent_runs"], permanent, n["permanent_fatal"], n["permanent_clean"], n["permanent_failed"]; \
	     exit (n["transient_runs"] != transient || n["permanent_runs"] != permanent || \
	           n["transient_failed"] + n["permanent_failed"] > 0) }' \
	  | tee $(LOCKSTEP_FAULTS_OUT)/summary.txt; \
	summary=$${PIPESTATUS[1]}; \
	[ $$status -eq 0 ] && [ $$summary -eq 0 ]

lockstep-soak:
	@mkdir -p $(LOCKSTEP_SOAK_OUT)
	@for config in $(LOCKSTEP_CONFIGS); do \
	  for seed in $$(seq $(SOAK_FIRST) $$(( $(SOAK_FIRST) + $(SEEDS) - 1 ))); do \
	    echo "soak_mix $$config $$seed"; \
	  done; \
	done > $(LOCKSTEP_SOAK_OUT)/soak.list
	$(LOCKSTEP_RUNNER) --rtl $(LOCKSTEP_RTL_F) --out $(LOCKSTEP_SOAK_OUT) $(LOCKSTEP_SOAK_OUT)/soak.list

# coverage
# One Verilator build per configuration serves every test of the list. The testbench keeps its
# tasks out of line with no_inline_task, which Verilator reports as IMPURE because they use
# module variables, so that warning is off. The C++ is split into small files that compile in
# parallel. The code that runs every cycle is compiled with -O1, without which the longest runs
# miss the run limit, and the code that runs once stays at -O0 to keep the build short.
COVERAGE_FLAGS = --binary --timing --assert --coverage-line --coverage-user \
  --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'

coverage:
	@mkdir -p $(BUILD)/coverage
	$(PYTHON) dv/coverage/run.py --rtl $(RTL_F) --tb $(TB_F) --units $(UNIT_DIR) --bench $(CHAIN_F) \
	  --model $(MODEL_C) \
	  --config-file $(COVERAGE_CONFIG) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --known-issues doc/known_issues.rst --target $(COVERAGE_TARGET) --jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) --verilator $(VERILATOR) --flags "$(COVERAGE_FLAGS)" \
	  --out $(BUILD)/coverage $(COVERAGE_LIST) \
	  --suite $(COVERAGE_LBIST_LIST) --rtl $(LBIST_RTL_F) --tb $(LBIST_TB_F) --top tb_lbist \
	  --params CHAINS,CHANNELS --units $(UNIT_DIR) --bench $(COVERAGE_LBIST_BENCH) \
	  --model $(LBIST_MODEL_C) $(addprefix --model ,$(LBIST_TB_C)) \
	  --suite dv/coverage/lockstep_coverage.list --rtl $(LOCKSTEP_RTL_F) --tb $(LOCKSTEP_TB_F) \
	  --top tb_lockstep --params DELAY,STATE_WORDS,COMMIT_DEPTH --units $(UNIT_DIR) \
	  $(addprefix --model ,$(LOCKSTEP_MODEL_C))

# mutants
mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) \
	  --select '$(MBIST_UNITS)' --rtl $(RTL_F) --tests $(TEST_LIST) --out $(BUILD)/mutants \
	  --jobs $(JOBS) -- $(RUNNER)
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units $(LBIST_MUTANT_UNITS) \
	  --select '$(LBIST_UNITS)' --rtl $(LBIST_RTL_F) --tests $(LBIST_TEST_LIST) \
	  --out $(BUILD)/lbist-mutants --jobs $(JOBS) -- $(LBIST_RUNNER)
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units $(LOCKSTEP_MUTANT_UNITS) \
	  --select '$(LOCKSTEP_UNITS)' --rtl $(LOCKSTEP_RTL_F) --tests $(LOCKSTEP_TEST_LIST) \
	  --out $(BUILD)/lockstep-mutants --jobs $(JOBS) -- $(LOCKSTEP_RUNNER)

# Murphi models
# A model that runs past MODEL_TIMEOUT seconds fails and must be cut down.
model: $(MODEL_RUNS)
	@test -n "$(MURPHI_MODELS)" || { echo "no Murphi model in dv/murphi"; exit 1; }

$(MODEL_RUNS): model-%:
	@command -v rumur >/dev/null || { apt-get update && DEBIAN_FRONTEND=noninteractive apt-get install -y rumur; }
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c $(filter %/$*.m,$(MURPHI_MODELS))
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* | tee $(BUILD)/model/$*.log

# Formal proofs
# Every job runs even when another fails. A job passes only if its log ends in PASS, so an
# error, a time-out or an undecided proof fails the target. A job that FORMAL_KNOWN lists as
# undecided is reported apart with its reason when it ends in a time-out, and fails the target
# on anything else but a pass. An induction job runs two solvers, so half as many jobs as cores
# run at once, and each job file allows 1800 s.
FORMAL_PARALLEL := $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))
# A listed job has already run out of its 1800 s, so make formal stops it after
# FORMAL_KNOWN_LIMIT seconds to keep CI within its time. It still runs, so an elaboration error
# or a counterexample found in that time fails the target. make formal-long gives every job its
# job file's own limit.
FORMAL_KNOWN_LIMIT = 300
FORMAL_LISTED = $(filter $(addprefix dv/formal/,$(addsuffix .sby,$(shell sed -n 's/^\(ol_[a-z_0-9]*\) .*/\1/p' $(FORMAL_KNOWN)))),$(FORMAL_JOBS))

formal:
	@command -v $(SBY) >/dev/null || { echo "$(SBY) is not on PATH"; exit 1; }
	@test -n "$(FORMAL_JOBS)" || { echo "no job in dv/formal"; exit 1; }
	@test -f $(FORMAL_KNOWN) || { echo "$(FORMAL_KNOWN) is missing"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_LISTED) $(filter-out $(FORMAL_LISTED),$(FORMAL_JOBS)) | \
	  xargs -P $(FORMAL_PARALLEL) -I {} $(SHELL) -c \
	  'name=$$(basename {} .sby); start=$$(date +%s); \
	   if [ -n "$(FORMAL_KNOWN_LIMIT)" ] && grep -q "^$$name " $(FORMAL_KNOWN); then \
	     sed "s/^timeout .*/timeout $(FORMAL_KNOWN_LIMIT)/" {} | \
	       $(SBY) -f -d $(BUILD)/formal/$$name > $(BUILD)/formal/$$name.log 2>&1; \
	   else \
	     $(SBY) -f -d $(BUILD)/formal/$$name {} > $(BUILD)/formal/$$name.log 2>&1; \
	   fi; \
	   status=$$(grep -o "DONE ([A-Z]*" $(BUILD)/formal/$$name.log | tail -n 1 | cut -c7-); \
	   printf "%-24s %-8s %4ss\n" $$name "$${status:-ERROR}" $$(( $$(date +%s) - start ))' \
	  | sort | tee $(BUILD)/formal/summary.txt
	@failed=; \
	while read -r job status time; do \
	  reason=$$(sed -n "s/^$$job //p" $(FORMAL_KNOWN)); \
	  if [ "$$status" = PASS ]; then continue; fi; \
	  if [ "$$status" = TIMEOUT ] && [ -n "$$reason" ]; then \
	    echo "known, not decided: $$job after $$time, $$reason"; \
	  else \
	    failed="$$failed $$job"; \
	  fi; \
	done < $(BUILD)/formal/summary.txt; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

formal-long:
	@$(MAKE) --no-print-directory formal FORMAL_KNOWN_LIMIT=

# synthesis
synth:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	$(run-synthesis)

# Logic BIST synthesis at its defaults and at the top of its range, reports in
# $(LBIST_SYNTH_OUT)/CHAINSxCHANNELS
LBIST_SYNTH_CONFIGS = 64x4 128x8
LBIST_SYNTH_F = syn/ol_lbist_synth.f
LBIST_SDC = syn/ol_lbist.sdc
LBIST_RESETS = rst_ni trst_ni
LBIST_SYNTH_OUT = $(BUILD)/lbist-synth
LBIST_SYNTH_RUNS = $(addprefix lbist-synth-,$(LBIST_SYNTH_CONFIGS))

.PHONY: lbist-synth $(LBIST_SYNTH_RUNS)

lbist-synth: $(LBIST_SYNTH_RUNS)

$(LBIST_SYNTH_RUNS): lbist-synth-%:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	$(call run-lbist-synthesis,$*)

# Layout, outside CI
# make pnr lays out ol_mbist_macro, then ol_lbist and ol_lockstep, which make lbist-pnr and
# make lockstep-pnr lay out alone.
pnr:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	$(run-pnr-synthesis)
	$(run-layout)
	$(PYTHON) syn/pnr/check.py syn/pnr/check_settings.json $(PNR_REPORTS) $(PNR_LOGS) \
	  | tee $(PNR_OUT)/check.txt
	$(run-equivalence)
	$(run-gate-test)
	@$(MAKE) --no-print-directory lbist-pnr
	@$(MAKE) --no-print-directory lockstep-pnr

# ol_lbist at its defaults, with the interval table in flops and no macro
LBIST_PNR_CONFIG = syn/pnr_lbist/config.mk
LBIST_PNR_OUT = $(BUILD)/lbist-pnr
LBIST_PNR_RESULTS = $(LBIST_PNR_OUT)/flow/results/ihp-sg13g2/$(LBIST_TOP)/base
LBIST_PNR_REPORTS = $(LBIST_PNR_OUT)/flow/reports/ihp-sg13g2/$(LBIST_TOP)/base
LBIST_PNR_LOGS = $(LBIST_PNR_OUT)/flow/logs/ihp-sg13g2/$(LBIST_TOP)/base
# The netlist test runs the layout's netlist, so this must be CHAINSxCHANNELS of the RTL's defaults.
LBIST_GATE_CONFIG = 64x4
LBIST_GATE_TEST = st_smoke
LBIST_GATE_SEED = 1
LBIST_GATE_SHELL = syn/ol_lbist_gate.sv
LBIST_GATE_RESET_TB = syn/ol_lbist_reset_tb.sv

.PHONY: lbist-pnr

lbist-pnr:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	$(run-lbist-pnr-synthesis)
	$(run-lbist-layout)
	$(PYTHON) syn/pnr/check.py syn/pnr_lbist/check_settings.json $(LBIST_PNR_REPORTS) $(LBIST_PNR_LOGS) \
	  | tee $(LBIST_PNR_OUT)/check.txt
	$(run-lbist-equivalence)
	$(run-lbist-gate-test)

# Lockstep synthesis at its defaults and at the longest delay with the deepest queue, reports in
# $(LOCKSTEP_SYNTH_OUT)/dDELAYwSTATE_WORDScCOMMIT_DEPTH
LOCKSTEP_SYNTH_CONFIGS = d2w64c8 d4w64c16
LOCKSTEP_SDC = syn/ol_lockstep.sdc
LOCKSTEP_RESETS = rst_ni
LOCKSTEP_SYNTH_OUT = $(BUILD)/lockstep-synth
LOCKSTEP_SYNTH_RUNS = $(addprefix lockstep-synth-,$(LOCKSTEP_SYNTH_CONFIGS))

# Lockstep layout of the whole block at its defaults, with no macro
LOCKSTEP_PNR_CONFIG = syn/pnr_lockstep/config.mk
LOCKSTEP_PNR_OUT = $(BUILD)/lockstep-pnr
LOCKSTEP_PNR_RESULTS = $(LOCKSTEP_PNR_OUT)/flow/results/ihp-sg13g2/$(LOCKSTEP_TOP)/base
LOCKSTEP_PNR_REPORTS = $(LOCKSTEP_PNR_OUT)/flow/reports/ihp-sg13g2/$(LOCKSTEP_TOP)/base
LOCKSTEP_PNR_LOGS = $(LOCKSTEP_PNR_OUT)/flow/logs/ihp-sg13g2/$(LOCKSTEP_TOP)/base
# The netlist test runs the layout's netlist, so these must be the RTL's defaults.
LOCKSTEP_GATE_CONFIG = d2w64c8
LOCKSTEP_GATE_OUTSTANDING = 4
LOCKSTEP_GATE_IRQS = 8
# Six faults in the primary's retire records while its stores are held, so six rollbacks
LOCKSTEP_GATE_TEST = fault_held_primary
LOCKSTEP_GATE_SEED = 31
LOCKSTEP_GATE_SHELL = syn/ol_lockstep_gate.sv
LOCKSTEP_GATE_RESET_TB = syn/ol_lockstep_reset_tb.sv

.PHONY: lockstep-synth $(LOCKSTEP_SYNTH_RUNS) lockstep-pnr

lockstep-synth: $(LOCKSTEP_SYNTH_RUNS)

$(LOCKSTEP_SYNTH_RUNS): lockstep-synth-%:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	$(call run-lockstep-synthesis,$*)

lockstep-pnr:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	$(run-lockstep-pnr-synthesis)
	$(run-lockstep-layout)
	$(PYTHON) syn/pnr/check.py syn/pnr_lockstep/check_settings.json $(LOCKSTEP_PNR_REPORTS) \
	  $(LOCKSTEP_PNR_LOGS) | tee $(LOCKSTEP_PNR_OUT)/check.txt
	$(run-lockstep-equivalence)
	$(run-lockstep-gate-test)

# tools that make ci needs
check-tools:
	@missing=; \
	for tool in $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(SIM_EXE) $(SYNTH_EXE) $(SBY) $(YOSYS) eqy \
	  yosys-abc yices-smt2 bitwuzla $(PYTHON) shuf cc c++; do \
	  command -v $$tool >/dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing on PATH:$$missing"; exit 1; fi
