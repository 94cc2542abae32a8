# BLOCK
# The caller names the block, the whole design (mb_top) or one unit, and the
# netlist that synthesis made of it.
export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= mb_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?=
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc

# CORNERS
export CORNERS = slow fast

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON = 0.15

# TIMING REPAIR
# Hold is repaired to 0.25 ns, because the final extraction takes slack
# off what the repair saw, and the fast corner should end with 0.2 ns or
# more. The large build's memory inputs lose about 0.15 ns there.
export HOLD_SLACK_MARGIN ?= 0.25
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# FILL
# Fill cells only, because the decap cells of the kit break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_checks.tcl
