# Macon-BIST build, lint and regression targets.

BUILD ?= build
PYTHON ?= python3
PYTHON_RUN = $(if $(findstring /,$(PYTHON)),$(abspath $(PYTHON)),$(PYTHON))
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

.PHONY: check lint lint-tb elab test unit budget mutants mutants-equiv synth gate pnr pnr-top golden fault-coverage clean

check: lint lint-tb elab test unit budget formal formal-sim mutants coverage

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
	@SIM_CMD='$(TOP_SIM)' SIM_SEED_FMT='$(call sim_seed_arg,%s)' \
	  scripts/regress.sh $(TEST_LIST) $(KNOWN_FAIL)

# UNIT TESTBENCHES (name:top:build[:plusargs separated by commas])
LBIST_CASES := dv/tests/cases/lbist
UNIT_RUNS := mbist:tb_mbist:0 mbist:tb_mbist:1 bira:tb_bira:0 bira:tb_bira:1 rep:tb_rep:0 rep:tb_rep:1 lbist:tb_lbist:0 lbist:tb_lbist:1 \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16.txt \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16.txt,+table_reads \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/reset_l16.txt \
  lbist:tb_lbist:1:+case=$(LBIST_CASES)/short_small_l32.txt \
  lbist:tb_lbist:0:+case=$(LBIST_CASES)/short_l16_prod_lo3_sa1.txt,+inject_prod_lo3_sa1

unit:
	@mkdir -p $(BUILD)/unit
	@n=0; for run in $(UNIT_RUNS); do \
	  n=$$((n + 1)); \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(BUILD)/unit/$$1.$$n.log; \
	  $(call sim_cmd,-f dv/unit/$$1/files.f,$$2) $(call sim_param_arg,BUILD=$$3) $(call sim_seed_arg,1) \
	    $$(echo "$${4:-}" | tr ',' ' ') > $$log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q -E "^(PASS $$2|$$2: PASS)" $$log; then echo "PASS       $$2 build $$3 $${4:-}"; \
	  else echo "FAIL       $$2 build $$3 $${4:-} (see $$log)"; exit 1; fi; \
	done

# POWER-ON BUDGET
# The large build in the reference configuration: 200-flop chains, the reset
# program, sixteen memories, a 1 MiB image with one wait state. The second run
# repairs and retries every memory, the worst repair flow.
budget:
	@mkdir -p $(BUILD)/budget
	@$(PYTHON) dv/model/crc_cases.py --reference --out $(BUILD)/budget/crc > /dev/null
	@$(TOP_SIM) +define+MB_TB_BUILD=0 +define+MB_TB_CHAIN_LEN=200 \
	  $(call sim_seed_arg,1) +TEST=post_budget +IMG_CASES=$(BUILD)/budget/crc +WATCHDOG=3000000 \
	  > $(BUILD)/budget/run.log 2>&1; status=$$?; \
	  grep '^FIGURE budget' $(BUILD)/budget/run.log; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/budget/run.log; then echo "PASS       post_budget"; \
	  else echo "FAIL       post_budget (see $(BUILD)/budget/run.log)"; exit 1; fi
	@$(TOP_SIM) +define+MB_TB_BUILD=0 +define+MB_TB_CHAIN_LEN=200 \
	  $(call sim_seed_arg,1) +TEST=post_budget_repair +IMG_CASES=$(BUILD)/budget/crc +WATCHDOG=3000000 \
	  > $(BUILD)/budget/repair.log 2>&1; status=$$?; \
	  grep '^FIGURE budget' $(BUILD)/budget/repair.log; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/budget/repair.log; then echo "PASS       post_budget_repair"; \
	  else echo "FAIL       post_budget_repair (see $(BUILD)/budget/repair.log)"; exit 1; fi

# MUTANTS
mutants:
	@SIM_CMD='$(TOP_SIM)' SIM_SEED_FMT='$(call sim_seed_arg,%s)' \
	  UNIT_CMD='$(call sim_cmd,-f dv/unit/{name}/files.f,tb_{name}) $(call sim_param_arg,BUILD={build}) $(call sim_seed_arg,1)' \
	  $(PYTHON) scripts/mutants.py run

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

# Stuck-at and transition coverage of the reference circuit after 4,096 patterns.
fault-coverage:
	TMPDIR=/tmp $(PYTHON) dv/model/fault_coverage.py

clean:
	rm -rf $(BUILD)
