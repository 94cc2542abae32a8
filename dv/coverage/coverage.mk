COV_DIR ?= $(BUILD)/coverage
COV_RTL ?= rtl/mb_large.f
COV_TB ?= dv/tb/tb.f dv/checkers/checkers.f
COV_TESTS ?= dv/tests/list.txt
COV_KNOWN_FAIL ?= dv/tests/known_fail.txt
COV_EXCLUDE ?= dv/coverage/exclusions.txt
COV_TARGET ?= 90
COV_JOBS ?= $(shell nproc)
COV_TOP ?= tb_top
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# The model is compiled without C++ optimization because the test library
# becomes one function of several hundred thousand lines, which takes the
# compiler over twenty minutes to optimize and under five to translate.
COV_VFLAGS := --binary --timing --assert --coverage-line --coverage-user \
  --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --quiet-stats -j $(COV_JOBS) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: coverage

# COVERAGE
# Every distinct build number and set of +define+ arguments of the test
# list gets its own model. Other arguments of a test line go to its run.
coverage:
	@set -u; rm -rf $(COV_DIR)/data $(COV_DIR)/log; \
	mkdir -p $(COV_DIR)/data $(COV_DIR)/log $(COV_DIR)/obj; \
	fail=0; count=0; built=; \
	while read -r name build seed extra; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  count=$$((count + 1)); \
	  defines=""; plusargs=""; \
	  for word in $$extra; do \
	    case "$$word" in +define+*) defines="$$defines $$word" ;; *) plusargs="$$plusargs $$word" ;; esac; \
	  done; \
	  key=b$$build$$(printf '%s' "$$defines" | tr -c 'A-Za-z0-9_=' '_'); \
	  obj=$(COV_DIR)/obj/$$key; \
	  case " $$built " in *" $$key "*) fresh=1 ;; *) fresh=0 ;; esac; \
	  if [ $$fresh -eq 0 ] && { [ ! -x $$obj/Vtb ] || \
	       [ -n "$$(find rtl dv -newer $$obj/Vtb -type f | head -n 1)" ]; }; then \
	    echo "coverage: building model $$key"; \
	    start=$$(date +%s); \
	    $(VERILATOR) $(COV_VFLAGS) --top-module $(COV_TOP) -f $(COV_RTL) \
	      $(foreach list,$(COV_TB),-f $(list)) +define+MB_TB_BUILD=$$build $$defines \
	      -Mdir $$obj -o Vtb > $(COV_DIR)/log/build.$$key.log 2>&1 \
	      || { cat $(COV_DIR)/log/build.$$key.log; echo "coverage: model $$key does not build"; exit 1; }; \
	    echo "coverage: model $$key built in $$(( $$(date +%s) - start ))s"; \
	  fi; \
	  built="$$built $$key"; \
	  tag=$$name.b$$build.s$$seed; \
	  start=$$(date +%s); \
	  $$obj/Vtb +TEST=$$name +SEED=$$seed +PYTHON=$(PYTHON) $$plusargs +verilator+seed+$$seed \
	    +verilator+coverage+file+$(COV_DIR)/data/$$tag.dat > $(COV_DIR)/log/$$tag.log 2>&1; \
	  status=$$?; took=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(COV_DIR)/log/$$tag.log; then \
	    verdict=PASS; \
	  else \
	    rm -f $(COV_DIR)/data/$$tag.dat; \
	    if grep -qx "$$name" $(COV_KNOWN_FAIL) 2>/dev/null; then verdict=KNOWN-FAIL; \
	    else verdict=FAIL; fail=$$((fail + 1)); fi; \
	  fi; \
	  printf '%-10s %-32s build %s seed %-6s %4ss\n' $$verdict $$name $$build $$seed $$took; \
	done < $(COV_TESTS); \
	if [ $$count -eq 0 ]; then echo "coverage: no test was run"; exit 1; fi; \
	if ! ls $(COV_DIR)/data/*.dat > /dev/null 2>&1; then echo "coverage: no test passed"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat || exit 1; \
	$(PYTHON) scripts/coverage.py --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --known $(COV_KNOWN_FAIL) \
	  $(COV_DIR)/merged.dat || fail=$$((fail + 1)); \
	if [ $$fail -ne 0 ]; then echo "coverage: $$fail failures"; exit 1; fi
