# Tool commands of the layout and its equivalence check (make pnr).

PNR_EXE = $(shell command -v $(PNR))

# $(call layout_synth_cmd,TOP,BUILD_NUMBER,OUT_DIR,PARAMETERS)
layout_synth_cmd = $(SYN) tools/layout_synth.tcl $(1) $(2) $(3) $(4)
# netlist and proof stages that it leaves in OUT_DIR
layout_synth_netlist = $(1)/$(2).v
layout_synth_stages = $(1)/stages

# $(call layout_cmd,TOP,NETLIST,WORK_DIR,CORES): the stock flow, to the final report
layout_cmd = env -u MAKEFLAGS -u MAKELEVEL make -C $(3) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) DESIGN_NAME=$(1) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(4) WORK_HOME=$(abspath $(3)) finish

# $(call equiv_cmd,TOP,BUILD_NUMBER,NETLIST,STAGES,WORK_DIR,PARAMETERS)
# WORK_DIR/status then holds the exit code, 0 for a proof.
equiv_cmd = tools/layout_equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)
