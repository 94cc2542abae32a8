# Macon-BIST build, lint and regression targets.

BUILD ?= build
PYTHON ?= python3
export BUILD

include tools/flow.mk

RTL_LIST := rtl/mb_large.f
TB_LIST := dv/tb/tb.f -f dv/checkers/checkers.f
TEST_LIST := dv/tests/list.txt
KNOWN_FAIL := dv/tests/known_fail.txt
BUILDS := 0 1

.PHONY: check lint elab test unit mutants synth golden fault-coverage clean

check: lint elab test unit mutants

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

# STRUCTURE
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elaboration check, build $$b"; \
	  $(call elab_cmd,$$b) > $(BUILD)/elab/b$$b.log 2>&1 || { cat $(BUILD)/elab/b$$b.log; exit 1; }; \
	done

# TESTS
test:
	@SIM_CMD='$(call sim_cmd,-f $(RTL_LIST) -f $(TB_LIST),tb_top)' SIM_SEED_FMT='$(call sim_seed_arg,%s)' \
	  scripts/regress.sh $(TEST_LIST) $(KNOWN_FAIL)

# UNIT TESTBENCHES (name:top:build)
UNIT_RUNS := mbist:tb_mbist:0 mbist:tb_mbist:1

unit:
	@mkdir -p $(BUILD)/unit
	@for run in $(UNIT_RUNS); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(BUILD)/unit/$$1.b$$3.log; \
	  $(call sim_cmd,-f dv/unit/$$1/files.f,$$2) $(call sim_param_arg,BUILD=$$3) $(call sim_seed_arg,1) > $$log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q "^PASS $$2" $$log; then echo "PASS       $$2 build $$3"; \
	  else echo "FAIL       $$2 build $$3 (see $$log)"; exit 1; fi; \
	done

# MUTANTS
mutants:
	@SIM_CMD='$(call sim_cmd,-f $(RTL_LIST) -f $(TB_LIST),tb_top)' SIM_SEED_FMT='$(call sim_seed_arg,%s)' \
	  UNIT_CMD='$(call sim_cmd,-f dv/unit/{name}/files.f,tb_{name}) $(call sim_param_arg,BUILD={build}) $(call sim_seed_arg,1)' \
	  $(PYTHON) scripts/mutants.py run

# SYNTHESIS
synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_cmd,0,$(BUILD)/synth)

clean:
	rm -rf $(BUILD)
