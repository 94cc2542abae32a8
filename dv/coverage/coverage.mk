COV_DIR ?= $(BUILD)/coverage
COV_TESTS ?= dv/tests/list.txt
COV_KNOWN_FAIL ?= dv/tests/known_fail.txt
COV_EXCLUDE ?= dv/coverage/exclusions.txt
COV_TARGET ?= 90
COV_JOBS ?= $(shell nproc)
COV_BUILDS ?= 0 1
COV_OPT ?= -O1
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# One model per testbench and build, shared by all of its runs.
COV_MODELS := $(foreach b,$(COV_BUILDS),tb_top.b$(b) tb_lbist.b$(b) tb_mbist.b$(b))
COV_BINARIES := $(foreach m,$(COV_MODELS),$(COV_DIR)/obj/$(m)/Vtb)
COV_SOURCES := $(shell find rtl dv -type f -name '*.*v*' -o -type f -name '*.f' 2>/dev/null)

COV_FILES_tb_top = -f rtl/mb_large.f -f dv/tb/tb.f -f dv/checkers/checkers.f \
  +define+MB_TB_BUILD=$(1)
COV_FILES_tb_lbist = -f dv/unit/lbist/files.f -GBUILD=$(1)
COV_FILES_tb_mbist = -f dv/unit/mbist/files.f -GBUILD=$(1)

# Split output keeps every C++ file small enough to compile in parallel.
# Every test is a function of its own (TB_TEST in tb_tests.svh), so no
# single function dominates the compile.
# The gate stage's search for duplicate logic took 945 s of a 1,139 s
# verilation of the logic tests alone and found nothing, so it is off.
COV_VFLAGS := dv/coverage/coverage.vlt --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -fno-dedup \
  --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --output-split 4000 --output-split-cfuncs 4000 --prefix Vtb -o Vtb

.PHONY: coverage coverage-models

# COVERAGE
# The report follows even after a failed run, over the runs that passed.
coverage:
	@+$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-models
	@$(PYTHON) scripts/coverage.py run --out $(COV_DIR) --jobs $(COV_JOBS) \
	  --list $(COV_TESTS) --known $(COV_KNOWN_FAIL) --builds "$(COV_BUILDS)" \
	  --units "$(UNIT_RUNS)" --python $(PYTHON_RUN); status=$$?; \
	$(PYTHON) scripts/coverage.py report --out $(COV_DIR) --builds "$(COV_BUILDS)" \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --merge-tool $(VERILATOR_COVERAGE) --regions 20 \
	  || status=1; \
	exit $$status

coverage-models: $(COV_BINARIES)

# MODELS
# Verilation and the C++ compile are separate steps, so the compile jobs of
# every model share this make's job slots.
$(COV_DIR)/obj/%/Vtb.mk: $(COV_SOURCES) dv/coverage/coverage.mk
	@mkdir -p $(COV_DIR)/log $(@D)
	@echo "coverage: verilating $*"
	@start=$$(date +%s); \
	$(VERILATOR) $(COV_VFLAGS) --top-module $(basename $*) \
	  $(call COV_FILES_$(basename $*),$(patsubst .b%,%,$(suffix $*))) \
	  -Mdir $(@D) > $(COV_DIR)/log/verilate.$*.log 2>&1 \
	  || { cat $(COV_DIR)/log/verilate.$*.log; echo "coverage: $* does not verilate"; exit 1; }; \
	echo "coverage: $* verilated in $$(( $$(date +%s) - start ))s"

$(COV_DIR)/obj/%/Vtb: $(COV_DIR)/obj/%/Vtb.mk
	@echo "coverage: compiling $*"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk Vtb \
	  OPT_FAST=$(COV_OPT) OPT_SLOW=$(COV_OPT) OPT_GLOBAL=$(COV_OPT) \
	  > $(COV_DIR)/log/compile.$*.log 2>&1 \
	  || { tail -n 40 $(COV_DIR)/log/compile.$*.log; echo "coverage: $* does not compile"; exit 1; }; \
	echo "coverage: $* compiled in $$(( $$(date +%s) - start ))s"
