# Layout of ol_mbist_macro on IHP SG13G2, two memories in three SRAM macros

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = ol_mbist_macro
export DESIGN_NICKNAME = ol_mbist_macro
export PLATFORM = ihp-sg13g2

# The netlist comes from synthesis, which runs before the flow and passes its path in.
export SYNTH_NETLIST_FILES ?= $(NETLIST)
export SDC_FILE = $(PNR_DIR)../ol_mbist.sdc

# SRAM macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_256x8_c3_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# corners
export CORNERS = slow fast

# floorplan
# The macros sit in a row along the top edge with their pins facing the logic below.
export DIE_AREA = 0 0 1400 1300
export CORE_AREA = 20 20 1380 1280
export MACRO_PLACEMENT_TCL = $(PNR_DIR)macros.tcl
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)pdn.tcl

# placement and timing repair
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# The decap cells break rule M1.b, so only fill cells are used.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# reports
export POST_FINAL_REPORT_TCL = $(PNR_DIR)signoff.tcl
