FORMAL_DIR ?= $(BUILD)/formal
SBY ?= sby
FORMAL_RUNS ?= rst_ctrl flt col_log seq_arb:owner seq_arb:release seq_walk:bmc seq_walk:cover bira rep tap

FORMAL_NAMES := $(subst :,_,$(FORMAL_RUNS))
$(foreach run,$(FORMAL_RUNS),$(eval FORMAL_RUN_$(subst :,_,$(run)) := $(subst :, ,$(run))))

FORMAL_PASSED := DONE \(PASS
FORMAL_SHOW := failed (assertion|cover)|Unreached cover|ERROR

.PHONY: formal formal-sim

# PROOFS
# SymbiYosys exits with 0 only on a pass, so a failed, undecided or broken
# proof all count as failures. Every run goes ahead before the verdict.
formal:
	$(call run_step,formal)

$(RESULTS)/proof/%: RUN_LABEL = proof $*
$(RESULTS)/proof/%: FORCE
	@mkdir -p $(FORMAL_DIR)
	@$(call run_one,proof/$*,$(FORMAL_DIR)/$*.log,--passed '$(FORMAL_PASSED)' --show '$(FORMAL_SHOW)',\
	  $(SBY) -f formal/$(word 1,$(FORMAL_RUN_$*)).sby $(word 2,$(FORMAL_RUN_$*)) -d $(FORMAL_DIR)/$*)

# SAME PROPERTIES IN SIMULATION
# Each wrapper also runs as its own testbench with random inputs and checks
# the concurrent form of its properties. Its files are those of its proof.
FORMAL_SIMS ?= rst_ctrl flt col_log seq_arb seq_walk bira rep tap
FORMAL_SIM_SEED ?= 1
formal_files = $(shell awk '/^\[files\]/ { on = 1; next } /^\[/ { on = 0 } on && /\.s?v$$/' formal/$(1).sby)

formal-sim:
	$(call run_step,formal-sim)

$(RESULTS)/fsim/%: RUN_LABEL = $* in simulation
$(RESULTS)/fsim/%: FORCE
	@mkdir -p $(FORMAL_DIR)
	@$(call run_one,fsim/$*,$(FORMAL_DIR)/sim_$*.log,--passed '^TEST PASSED',\
	  $(call sim_cmd,+incdir+rtl/include $(call formal_files,$*),mb_fv_$*) $(call sim_seed_arg,$(FORMAL_SIM_SEED)))

# EQUIVALENCE OF REWRITES
# Each script of formal/equiv proves a unit at EQUIV_HEAD, the last commit of
# the behaviour-neutral rewrites, equal to the same unit at EQUIV_BASE, the
# last commit before them. Both sides are exported from git into gold/ and
# rtl/ of EQUIV_DIR, so the proofs still run after later changes. Only a run
# that ends in a pass counts.
EQUIV_BASE ?= 8b5aef7c1e23014057da9565576194bda6f15cee
EQUIV_HEAD ?= c65f0ae94a0c143363afb9bf13241d7dbc744f2a
EQUIV_DIR ?= $(BUILD)/equiv
EQUIV_RUNS ?= $(basename $(notdir $(wildcard formal/equiv/*.eqy)))
EQUIV_JOBS ?= 4

.PHONY: equiv

equiv:
	@set -u; rm -rf $(EQUIV_DIR); mkdir -p $(EQUIV_DIR)/gold; \
	{ git archive -o $(EQUIV_DIR)/gold.tar $(EQUIV_BASE) rtl && tar -xf $(EQUIV_DIR)/gold.tar -C $(EQUIV_DIR)/gold; } \
	  || { echo "equiv: cannot export rtl/ at $(EQUIV_BASE)"; exit 1; }; \
	{ git archive -o $(EQUIV_DIR)/gate.tar $(EQUIV_HEAD) rtl && tar -xf $(EQUIV_DIR)/gate.tar -C $(EQUIV_DIR); } \
	  || { echo "equiv: cannot export rtl/ at $(EQUIV_HEAD)"; exit 1; }; fail=0; \
	for run in $(EQUIV_RUNS); do \
	  start=$$(date +%s); \
	  ( cd $(EQUIV_DIR) && eqy -j $(EQUIV_JOBS) -f $(CURDIR)/formal/equiv/$$run.eqy -d $$run > $$run.log 2>&1 ); \
	  status=$$?; took=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(EQUIV_DIR)/$$run.log; then \
	    printf '%-8s %-20s %5ss\n' PASS $$run $$took; \
	  else \
	    printf '%-8s %-20s %5ss  exit %s, see %s\n' FAIL $$run $$took $$status $(EQUIV_DIR)/$$run.log; \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "equiv: $$fail of $(words $(EQUIV_RUNS)) proofs did not pass"; exit 1; fi; \
	echo "equiv: $(words $(EQUIV_RUNS)) proofs passed"
