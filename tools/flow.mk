# Tool commands of the simulation, synthesis, layout and equivalence steps.

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQV := eqcheck

# SIMULATION
# $(call sim_cmd,FILE_ARGS,TOP): compile and run in one step, four-state.
# One thread a run for the build and the simulation, as make already runs
# one per job slot.
sim_cmd = $(SIM) sim --timescale 1ns/1ps --threads 1 --build-threads 1 --cache $(BUILD)/simcache$${SIM_SLOT:-} $(1) --top $(2)
sim_seed_arg = --seed $(1)
sim_param_arg = -G $(1)
sim_xstart_arg = --two-state=random:$(1) --two-state-module mb_top

# STRUCTURAL CHECK
# $(call elab_cmd,BUILD_NUMBER): no latch, loop, undriven or multiply driven net
elab_cmd = $(SYN) lint --top mb_top --rules chip --no-latches -G BUILD=$(1) -f rtl/mb_large.f

# SYNTHESIS
# $(call synth_cmd,BUILD_NUMBER,OUT_DIR): netlist, reports and log in OUT_DIR.
# Fails on negative setup slack, a missing timing report or a constraint that
# did not apply (SDC warnings).
synth_cmd = ( mkdir -p $(2) && { $(SYN) tools/synth.tcl $(1) $(2) > $(2)/synth.log 2>&1; status=$$?; \
  grep -E '^(cells|registers|area|worst (setup slack|path)|synth:)' $(2)/synth.log; \
  if grep 'Warning: \[SDC-' $(2)/synth.log; then status=1; fi; \
  [ $$status -eq 0 ] || echo "synthesis of build $(1) failed, see $(2)/synth.log"; \
  exit $$status; } )

# GATE-LEVEL SIMULATION
# $(call gate_sim_cmd,NETLIST): the testbench around a synthesized netlist,
# with the kit's cell models, no timing and no bound checkers
GATE_CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
gate_sim_cmd = $(SIM) sim --timescale 1ns/1ps --cache $(BUILD)/simcache$${SIM_SLOT:-} -nospecify +define+MB_TB_GATE \
  -v $(GATE_CELL_MODELS)/sg13g2_stdcell.v -v $(GATE_CELL_MODELS)/sg13g2_udp.v $(1) -f dv/tb/tb.f --top tb_top
