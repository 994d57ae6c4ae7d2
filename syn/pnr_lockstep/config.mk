# Layout of ol_lockstep on IHP SG13G2, at its defaults

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = ol_lockstep
export DESIGN_NICKNAME = ol_lockstep
export PLATFORM = ihp-sg13g2

# The netlist comes from synthesis, which runs before the flow and passes its path in.
export SYNTH_NETLIST_FILES ?= $(NETLIST)
export SDC_FILE = $(PNR_DIR)../ol_lockstep.sdc

# corners
export CORNERS = slow fast

# floorplan
# The platform's power ring needs 20 um between the core and the die edge.
export DIE_AREA = 0 0 1000 1000
export CORE_AREA = 20 20 980 980

# placement and timing repair
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# The decap cells break rule M1.b, so only fill cells are used.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# reports
export POST_FINAL_REPORT_TCL = $(PNR_DIR)../pnr/signoff.tcl
