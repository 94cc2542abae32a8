# Macon-BIST build, lint and regression targets.

BUILD ?= build
PYTHON ?= python3
PYTHON_RUN = $(if $(findstring /,$(PYTHON)),$(abspath $(PYTHON)),$(PYTHON))
JOBS ?= $(shell nproc)
RESULTS = $(BUILD)/results
export BUILD

include tools/flow.mk
include tools/layout.mk
include formal/formal.mk
include dv/coverage/coverage.mk

RTL_LIST := rtl/mb_large.f
TB_LIST := dv/tb/tb.f -f dv/checkers/checkers.f
TEST_LIST := dv/tests/list.txt
KNOWN_FAIL := dv/tests/known_fail.txt
BUILDS := 0 1
TOP_SIM = $(call sim_cmd,-f $(RTL_LIST) -f $(TB_LIST),tb_top) +PYTHON=$(PYTHON_RUN)

.PHONY: check check-runs lint lint-tb elab test unit budget mutants mutants-equiv synth gate pnr pnr-top \
  golden fault-coverage run-times list clean

# CHECK
# Every run of the steps below is a target of one parallel make of JOBS jobs,
# the simulator models first and then the runs, longest first by the CPU
# times of RUN_TIMES. Each top-level test runs once, in Verilator with
# coverage, and that run gives its verdict. Tests whose names match
# FOUR_STATE_TESTS (reset, X start and warm reset) also run in the
# four-state simulator. Each step's verdict is printed after all runs, and
# a summary names every failed step and run with the end of its log.
RUN_TIMES := dv/tests/run_times.txt
FOUR_STATE_TESTS := reset|xstart|warm
STATIC := list lint elab lint-tb
STEPS := static models test unit budget formal formal-sim mutants

# RUN LIST
# Read before the rules below, which name the runs in their prerequisites.
# A list that cannot be read leaves no run, and the static check list
# fails with the reason, so make check still ends with its summary.
RUNS_ARGS = --list $(TEST_LIST) --units "$(UNIT_RUNS)" \
  --groups "$(COV_GROUPS)" --builds "$(COV_BUILDS)" --four-state '$(FOUR_STATE_TESTS)' \
  --mutants dv/mutants/table.csv --times $(RUN_TIMES) \
  --others "$(addprefix budget/,$(BUDGET_RUNS)) $(addprefix proof/,$(FORMAL_NAMES)) $(addprefix fsim/,$(FORMAL_SIMS))"

$(BUILD)/runs.mk: FORCE
	@mkdir -p $(@D)
	@$(PYTHON) scripts/runs.py rules --out $@.new $(RUNS_ARGS) \
	  || echo '# No runs: the run list cannot be read' > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

list:
	@mkdir -p $(BUILD)/list
	@$(PYTHON) scripts/runs.py rules --out $(BUILD)/list/runs.mk $(RUNS_ARGS)

# A make called by a run (a static check, the coverage report) reads no
# run list, so that parallel makes never write it at once.
ifeq ($(filter clean,$(MAKECMDGOALS))$(SKIP_RUNS),)
include $(BUILD)/runs.mk
endif

# The runs are a make of their own, whose failure the summary reports.
check: RUN_LABEL = coverage report
check:
	@rm -rf $(RESULTS) $(COV_DIR)/data $(COV_DIR)/log $(COV_DIR)/run
	-@+$(MAKE) --no-print-directory -k -j$(JOBS) -O check-runs
	@$(foreach step,$(STEPS),$(call step_verdict,$(step)) --quiet --record $(RESULTS)/steps/$(step);) \
	  $(PYTHON) scripts/runs.py times --out $(RESULTS)/times.txt $(RESULTS_ALL) > /dev/null; \
	  $(call run_one,report/coverage,$(COV_DIR)/report.log,--passed 'target .* met',$(COV_REPORT_CMD)); \
	  tail -n +2 $(COV_DIR)/report.log; \
	  $(call step_verdict,coverage) --quiet --record $(RESULTS)/steps/coverage > /dev/null; \
	  $(PYTHON) scripts/runs.py report $(addprefix $(RESULTS)/steps/,$(STEPS) coverage)


# $(call step_verdict,STEP): the verdicts of a step's runs, failing on a
# failed run or one without a result
step_verdict = $(PYTHON) scripts/runs.py summary --step $(1) $(RESULTS_$(1))

# $(call run_step,STEP): a step run alone, with its models
define run_step
@rm -f $(RESULTS_$(1))
@+$(MAKE) --no-print-directory -k -j$(JOBS) -O $(RESULTS_$(1)); $(call step_verdict,$(1)) --quiet
endef

# Refreshes RUN_TIMES from the runs of the last make check.
run-times:
	@$(PYTHON) scripts/runs.py times --out $(RUN_TIMES) $(RESULTS_ALL)

RESULTS_static = $(addprefix $(RESULTS)/static/,$(STATIC))
RESULTS_models = $(addprefix $(RESULTS)/model/,runtime $(COV_MODELS))
RESULTS_coverage = $(RESULTS)/report/coverage
RESULTS_test = $(addprefix $(RESULTS)/,$(RUNS_SIM) $(RUNS_FOUR))
RESULTS_unit = $(addprefix $(RESULTS)/,$(RUNS_UNIT) $(RUNS_UFOUR))
RESULTS_budget = $(addprefix $(RESULTS)/budget/,$(BUDGET_RUNS))
RESULTS_formal = $(addprefix $(RESULTS)/proof/,$(FORMAL_NAMES))
RESULTS_formal-sim = $(addprefix $(RESULTS)/fsim/,$(FORMAL_SIMS))
RESULTS_mutants = $(addprefix $(RESULTS)/,$(RUNS_MUTANT))
RESULTS_ALL = $(foreach step,$(STEPS),$(RESULTS_$(step)))

# After the lists above, as make expands a rule's prerequisites when it
# reads the rule. The models come first, because the compile of the top
# models is the longest chain of the check.
check-runs: $(RESULTS_models) $(RESULTS_static) $(addprefix $(RESULTS)/,$(RUNS_ORDER))

# $(call run_one,ITEM,LOG,ARGUMENTS,COMMAND): one run and its verdict in $(RESULTS)/ITEM
run_one = $(PYTHON) scripts/runs.py one --item $(1) --label '$(RUN_LABEL)' --result $(RESULTS)/$(1) \
  --log $(2) --slots $(BUILD)/slots --jobs $(JOBS) $(3) '$(4)'

# STATIC CHECKS
# In make check each static check is a run of its own, with its log.
$(RESULTS_static): RUN_LABEL = $(notdir $@)
$(RESULTS)/static/%: FORCE
	@$(call run_one,static/$*,$(BUILD)/static/$*.log,,$(MAKE) --no-print-directory SKIP_RUNS=1 $*)

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	@for b in $(BUILDS); do \
	  echo "verilator -Wall, build $$b"; \
	  verilator --lint-only -Wall -Wno-fatal --quiet-stats rtl/lint.vlt -f $(RTL_LIST) -GBUILD=$$b \
	    --top-module mb_top > $(BUILD)/lint/verilator.b$$b.log 2>&1; \
	  if grep -q '%\(Warning\|Error\)' $(BUILD)/lint/verilator.b$$b.log; then \
	    cat $(BUILD)/lint/verilator.b$$b.log; exit 1; fi; \
	  echo "slang, build $$b"; \
	  slang -q -f $(RTL_LIST) -G BUILD=$$b --top mb_top > $(BUILD)/lint/slang.b$$b.log 2>&1 \
	    || { cat $(BUILD)/lint/slang.b$$b.log; exit 1; }; \
	  if grep -q 'warning' $(BUILD)/lint/slang.b$$b.log; then cat $(BUILD)/lint/slang.b$$b.log; exit 1; fi; \
	done
	@echo "register header"
	@$(CC) -std=c99 -Wall -Werror -fsyntax-only sw/check_regs.c

# TESTBENCH LINT
# Verilator -Wall over the whole testbench of each build, with the options of
# the coverage build. The search for duplicate logic stays off, as there:
# with it the lint had not ended after 30 minutes. Waivers are in dv/lint.vlt.
LINT_TB_FLAGS := --lint-only -Wall --timing --assert --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -fno-dedup

lint-tb:
	@mkdir -p $(BUILD)/lint
	@for b in $(BUILDS); do \
	  echo "verilator -Wall, testbench of build $$b"; \
	  $(VERILATOR) $(LINT_TB_FLAGS) rtl/lint.vlt dv/lint.vlt $(call COV_FILES_tb_top,$$b) \
	    --top-module tb_top -Mdir $(BUILD)/lint/tb.b$$b > $(BUILD)/lint/tb.b$$b.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || grep -q '%\(Warning\|Error\)' $(BUILD)/lint/tb.b$$b.log; then \
	    cat $(BUILD)/lint/tb.b$$b.log; exit 1; fi; \
	done

# STRUCTURE
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elaboration check, build $$b"; \
	  $(call elab_cmd,$$b) > $(BUILD)/elab/b$$b.log 2>&1 || { cat $(BUILD)/elab/b$$b.log; exit 1; }; \
	done

# TESTS
test:
	$(call run_step,test)

$(RESULTS)/sim/%: FORCE
	@mkdir -p $(COV_DIR)/data/b$(RUN_BUILD) $(COV_DIR)/run/$*
	@$(call run_one,sim/$*,$(COV_DIR)/log/$*.log,--passed '^TEST PASSED' --name $(RUN_NAME) --known $(KNOWN_FAIL) \
	  --data $(call cov_data,$*),$(call cov_run_cmd,$*))

$(RESULTS)/four/%: FORCE
	@$(call run_one,four/$*,$(BUILD)/test/$*.log,--passed '^TEST PASSED' --name $(RUN_NAME) --known $(KNOWN_FAIL),\
	  $(TOP_SIM) +define+MB_TB_BUILD=$(RUN_BUILD) $(RUN_EXTRA) $(call sim_seed_arg,$(RUN_SEED)) +SEED=$(RUN_SEED) +TEST=$(RUN_NAME) \
	  +OUTDIR=$(BUILD)/test/run/$*)

# UNIT TESTBENCHES (name:top:build[:plusargs separated by commas])
UNIT_PASSED = ^(PASS $(RUN_NAME)|$(RUN_NAME): PASS)
LBIST_CASES := dv/tests/cases/lbist
UNIT_RUNS := mbist:tb_mbist:0 mbist:tb_mbist:1 bira:tb_bira:0 bira:tb_bira:1 rep:tb_rep:0 rep:tb_rep:1 tap:tb_tap:0 tap:tb_tap:1 lbist:tb_lbist:0 lbist:tb_lbist:1 \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16.txt \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16.txt,+table_reads \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/reset_l16.txt \
  lbist:tb_lbist:1:+case=$(LBIST_CASES)/short_small_l32.txt \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16_prod_lo3_sa1.txt,+inject_prod_lo3_sa1

unit:
	$(call run_step,unit)

$(RESULTS)/unit/%: FORCE
	@mkdir -p $(COV_DIR)/data/b$(RUN_BUILD) $(COV_DIR)/run/$*
	@$(call run_one,unit/$*,$(COV_DIR)/log/$*.log,--passed '$(UNIT_PASSED)' \
	  --name $* --known $(KNOWN_FAIL) --data $(call cov_data,$*),$(call cov_run_cmd,$*))

# The unit runs also go through the four-state simulator, where the
# benches' checks for unknown values can fail.
$(RESULTS)/ufour/%: FORCE
	@$(call run_one,ufour/$*,$(BUILD)/unit/$*.log,--passed '$(UNIT_PASSED)' \
	  --name $* --known $(KNOWN_FAIL),$(call sim_cmd,-f dv/unit/$(RUN_UNIT)/files.f,$(RUN_NAME)) \
	  $(call sim_param_arg,BUILD=$(RUN_BUILD)) $(call sim_seed_arg,1) $(RUN_EXTRA))

# POWER-ON BUDGET
# The large build in the reference configuration: 200-flop chains, the reset
# program, sixteen memories, a 1 MiB image with one wait state. The second run
# repairs and retries every memory, the worst repair flow.
BUDGET_RUNS := post_budget post_budget_repair

budget:
	$(call run_step,budget)

$(BUILD)/budget/crc: dv/model/crc_cases.py
	@rm -rf $@ $@.new && mkdir -p $(@D)
	@$(PYTHON) dv/model/crc_cases.py --reference --out $@.new > /dev/null && mv $@.new $@

$(addprefix $(RESULTS)/budget/,$(BUDGET_RUNS)): RUN_LABEL = $(notdir $@)
$(RESULTS)/budget/%: $(BUILD)/budget/crc FORCE
	@$(call run_one,budget/$*,$(BUILD)/budget/$*.log,--passed '^TEST PASSED' --show '^FIGURE budget',\
	  $(TOP_SIM) +define+MB_TB_BUILD=0 +define+MB_TB_CHAIN_LEN=200 $(call sim_seed_arg,1) +TEST=$* \
	  +IMG_CASES=$(BUILD)/budget/crc +WATCHDOG=3000000 +OUTDIR=$(BUILD)/budget/run/$*)

# MUTANTS
# Each mutant builds and runs its killing test in a copy of rtl/ of its own.
mutants:
	$(call run_step,mutants)

$(RESULTS)/mutant/%: export SIM_CMD = $(TOP_SIM)
$(RESULTS)/mutant/%: export SIM_SEED_FMT = $(call sim_seed_arg,%s)
$(RESULTS)/mutant/%: export UNIT_CMD = $(call sim_cmd,-f dv/unit/{name}/files.f,tb_{name}) \
  $(call sim_param_arg,BUILD={build}) $(call sim_seed_arg,1)
$(RESULTS)/mutant/%: RUN_LABEL = mutant $*
$(RESULTS)/mutant/%: FORCE
	@mkdir -p $(BUILD)/mutants
	@$(call run_one,mutant/$*,$(BUILD)/mutants/$*.log,--show '^$* ',$(PYTHON) scripts/mutants.py run $*)

# Mutants shown equivalent instead of killed: each has its proof in formal/mutants/.
EQUIVALENT_MUTANTS := M21

mutants-equiv:
	@for id in $(EQUIVALENT_MUTANTS); do \
	  $(PYTHON) scripts/mutants.py apply $$id $(BUILD)/eqy/$${id}_$$(basename $$(grep "^$$id," dv/mutants/table.csv | cut -d, -f4)) || exit 1; \
	  rm -rf $(BUILD)/eqy/$$id; \
	  sed 's|build/eqy/|$(BUILD)/eqy/|' formal/mutants/$$id.eqy > $(BUILD)/eqy/$$id.eqy; \
	  eqy -f $(BUILD)/eqy/$$id.eqy -d $(BUILD)/eqy/$$id > $(BUILD)/eqy/$$id.log 2>&1 \
	    && echo "$$id equivalent" || { echo "$$id not proved equivalent, see $(BUILD)/eqy/$$id.log"; exit 1; }; \
	done

# Mutants shown equivalent by a miter from reset: formal/mutants/ID.sby compares
# the unit with its mutated copy, whose modules carry the suffix _mutant, in
# every task of the file. Only a proof that ends in a pass counts.
MITER_MUTANTS := M38 M43

.PHONY: mutants-miter

mutants-miter:
	@set -u; fail=0; \
	for id in $(MITER_MUTANTS); do \
	  sby=formal/mutants/$$id.sby; dir=$(BUILD)/miter/$$id; rm -rf $$dir; mkdir -p $$dir; \
	  units=$$(awk '/^\[files\]/ { on = 1; next } /^\[/ { on = 0 } on && $$1 ~ /^rtl\/units\//' $$sby); \
	  tasks=$$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF' $$sby); \
	  [ -n "$$tasks" ] || { echo "$$id: $$sby names no task"; fail=$$((fail + 1)); continue; }; \
	  $(PYTHON) scripts/mutants.py copy $$id $$dir/mutant $$units || { echo "$$id: no mutated copy"; fail=$$((fail + 1)); continue; }; \
	  for task in $$tasks; do \
	    start=$$(date +%s); \
	    MUTANT_DIR=$$dir/mutant $(SBY) -f $$sby $$task -d $$dir/$$task > $$dir/$$task.log 2>&1; \
	    status=$$?; took=$$(( $$(date +%s) - start )); \
	    if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $$dir/$$task.log; then \
	      printf '%-8s %-4s %-8s %5ss\n' EQUIV $$id $$task $$took; \
	    else \
	      printf '%-8s %-4s %-8s %5ss  exit %s, see %s\n' FAIL $$id $$task $$took $$status $$dir/$$task.log; \
	      fail=$$((fail + 1)); \
	    fi; \
	  done; \
	done; \
	if [ $$fail -ne 0 ]; then echo "mutants-miter: $$fail runs did not pass"; exit 1; fi; \
	echo "mutants-miter: $(words $(MITER_MUTANTS)) mutants proved equivalent"

# SYNTHESIS
# Both builds at the slow corner, each netlist in $(BUILD)/synth/b<build>/mb_top.v.
synth:
	@fail=0; for b in $(BUILDS); do \
	  echo "synthesis, build $$b"; \
	  $(call synth_cmd,$$b,$(BUILD)/synth/b$$b) || fail=1; \
	done; exit $$fail

# GATE LEVEL
# The synthesized netlist of each build runs the tests of GATE_LIST, from an
# unknown start state, without the bound checkers (they look inside the RTL).
GATE_LIST := dv/tests/gate_list.txt

gate:
	@mkdir -p $(BUILD)/gate
	@for b in $(BUILDS); do \
	  netlist=$(BUILD)/synth/b$$b/mb_top.v; \
	  [ -f $$netlist ] || { echo "gate: no netlist $$netlist, run make synth first"; exit 1; }; \
	  awk -v b=$$b '$$1 !~ /^#/ && $$2 == b' $(GATE_LIST) > $(BUILD)/gate/list.b$$b; \
	  BUILD=$(BUILD)/gate SIM_CMD='$(call gate_sim_cmd,'$$netlist') +PYTHON=$(PYTHON_RUN)' \
	    SIM_SEED_FMT='$(call sim_seed_arg,%s)' scripts/regress.sh $(BUILD)/gate/list.b$$b || exit 1; \
	done

# LAYOUT
# Each unit of the large build is laid out and proved alone, at its own
# parameter defaults, to keep this target short. The March engine runs at
# half its memories and groups, and one collar and the failure log also run
# alone. Largest first.
PNR_RUNS := mb_lbist mb_mbist mb_pm mb_sup mb_clk mb_col_log mb_rts mb_crc \
  mb_reg mb_seq mb_col mb_flt
PNR_PARAMS_mb_mbist := NMEM=8 NGRP=2
PNR_BUILD := 0
# At most two runs of four cores each, for a machine shared with others
PNR_JOBS := 2
PNR_CORES := 4

pnr:
	@mkdir -p $(BUILD)/pnr
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_RUNS)); status=$$?; \
	  $(PYTHON) pnr/report.py $(BUILD)/pnr $(PNR_RUNS) || status=1; exit $$status

# WHOLE TOP
# The whole top of each build (pnr-top-b1, pnr-top-b0) from the same config
# and constraints. These runs stay out of make pnr for their run time.
PNR_TOP_BUILDS := 1 0

pnr-top:
	@mkdir -p $(BUILD)/pnr
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-top-b,$(PNR_TOP_BUILDS)); status=$$?; \
	  $(PYTHON) pnr/report.py $(BUILD)/pnr $(foreach b,$(PNR_TOP_BUILDS),top-b$(b):mb_top) || status=1; \
	  exit $$status

# $(call pnr_run,RUN,TOP,BUILD_NUMBER,PARAMETERS): synthesis, layout and
# equivalence of one block in $(BUILD)/pnr/RUN
define pnr_run
@rm -rf $(BUILD)/pnr/$(1) && mkdir -p $(BUILD)/pnr/$(1)/flow
@echo "layout $(1) started"
@start=$$(date +%s); \
  $(call layout_synth_cmd,$(2),$(3),$(BUILD)/pnr/$(1)/synth,$(4)) \
    > $(BUILD)/pnr/$(1)/synth.log 2>&1 || { echo "synthesis of $(1) failed, see $(BUILD)/pnr/$(1)/synth.log"; exit 1; }; \
  synth=$$(date +%s); \
  $(call layout_cmd,$(2),$(call layout_synth_netlist,$(BUILD)/pnr/$(1)/synth,$(2)),$(BUILD)/pnr/$(1)/flow,$(PNR_CORES)) \
    > $(BUILD)/pnr/$(1)/flow.log 2>&1 || { echo "layout of $(1) failed, see $(BUILD)/pnr/$(1)/flow.log"; exit 1; }; \
  layout=$$(date +%s); \
  $(call equiv_cmd,$(2),$(3),$(BUILD)/pnr/$(1)/flow/results/ihp-sg13g2/$(2)/base/6_final.v,$(call layout_synth_stages,$(BUILD)/pnr/$(1)/synth),$(BUILD)/pnr/$(1)/equiv,$(4)); \
  equiv_status=$$?; done=$$(date +%s); \
  printf "synthesis %s\nlayout %s\nequivalence %s\n" $$((synth - start)) $$((layout - synth)) $$((done - layout)) \
    > $(BUILD)/pnr/$(1)/times; \
  echo "layout $(1) finished"; exit $$equiv_status
endef

pnr-top-b%:
	$(call pnr_run,top-b$*,mb_top,$*,)

pnr-%:
	$(call pnr_run,$*,$*,$(PNR_BUILD),$(PNR_PARAMS_$*))

# INDEPENDENT MODEL
# Regenerates the golden include and the logic-test cases from the Python model.
golden:
	$(PYTHON) dv/model/lbist_model.py golden
	$(PYTHON) dv/model/lbist_model.py cases

# GENERATED FILES
# Every generator writes its files again into $(BUILD)/generated, and each must
# match its committed copy. It is a release check and stays out of make check.
.PHONY: generated

generated:
	@$(PYTHON) scripts/check_generated.py --out $(BUILD)/generated --jobs $(JOBS)

# Stuck-at and transition coverage of the reference circuit after 4,096 patterns.
fault-coverage:
	TMPDIR=/tmp $(PYTHON) dv/model/fault_coverage.py

clean:
	rm -rf $(BUILD)
