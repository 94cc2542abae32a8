COV_DIR ?= $(BUILD)/coverage
COV_MODEL_LOG = $(COV_DIR)/model_log
COV_TESTS ?= dv/tests/list.txt
COV_KNOWN_FAIL ?= dv/tests/known_fail.txt
COV_EXCLUDE ?= dv/coverage/exclusions.txt
COV_TARGET ?= 90
COV_BUILDS ?= 0 1
COV_OPT ?= -O1
COV_OPT_SLOW ?= -O0
# The tests and other testbench processes are over four fifths of the C++ of
# a top model and a small share of its run time, so the files that hold
# nothing else are compiled at COV_OPT_SLOW too. Empty compiles them at
# COV_OPT.
COV_PROCESS_SLOW ?= yes
# The logic unit testbench of the large build is 213 MB of C++ and runs for
# seconds. At -O0 its compile took 499 s of CPU instead of 1,463 s, and its
# five runs 160 s instead of 14 s.
COV_OPT_tb_lbist.b0 ?= -O0
COV_RAND_RESET ?= 2
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
COV_LOCK ?=

# One model per testbench and build, shared by all of its runs. COV_GROUPS
# can split the top testbench into groups of tests, each named with the
# dispatch files it takes its tests from (NAME:FILE,FILE), for a machine
# short of memory. One model of the whole library peaks below 1 GB.
COV_GROUPS ?=
COV_GROUP_NAMES := $(foreach g,$(COV_GROUPS),$(firstword $(subst :, ,$(g))))
COV_MODELS := $(if $(COV_GROUP_NAMES),$(foreach g,$(COV_GROUP_NAMES),$(foreach b,$(COV_BUILDS),tb_top-$(g).b$(b))), \
  $(foreach b,$(COV_BUILDS),tb_top.b$(b))) $(foreach b,$(COV_BUILDS),tb_lbist.b$(b) tb_mbist.b$(b) tb_bira.b$(b) tb_rep.b$(b) tb_tap.b$(b))
COV_BINARIES := $(foreach m,$(COV_MODELS),$(COV_DIR)/obj/$(m)/Vtb)
COV_SOURCES := $(shell find rtl dv -type f -name '*.*v*' -o -type f -name '*.f' 2>/dev/null)

COV_FILES_tb_top = -f rtl/mb_large.f -f dv/tb/tb.f -f dv/checkers/checkers.f \
  +define+MB_TB_BUILD=$(1) $(if $(2),+define+MB_TB_GROUP +define+MB_TB_GROUP_$(2))
COV_FILES_tb_lbist = -f dv/unit/lbist/files.f -GBUILD=$(1)
COV_FILES_tb_mbist = -f dv/unit/mbist/files.f -GBUILD=$(1)
COV_FILES_tb_bira = -f dv/unit/bira/files.f -GBUILD=$(1)
COV_FILES_tb_rep = -f dv/unit/rep/files.f -GBUILD=$(1)
COV_FILES_tb_tap = -f dv/unit/tap/files.f -GBUILD=$(1)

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

.PHONY: coverage coverage-report coverage-models FORCE

# COVERAGE
# make check takes the data of the test and unit runs that passed. Alone,
# this target makes those runs first. The report follows even after a
# failed run.
coverage:
	@rm -rf $(COV_DIR)/data $(COV_DIR)/log $(COV_DIR)/run $(RESULTS_test) $(RESULTS_unit)
	@+$(MAKE) --no-print-directory -k -j$(JOBS) -O $(RESULTS_test) $(RESULTS_unit); status=$$?; \
	  $(call step_verdict,test) --quiet || status=1; $(call step_verdict,unit) --quiet || status=1; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

COV_REPORT_CMD = $(PYTHON) scripts/coverage.py report --out $(COV_DIR) --builds "$(COV_BUILDS)" \
  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --merge-tool $(VERILATOR_COVERAGE) --regions 20

coverage-report:
	@$(COV_REPORT_CMD)

coverage-models: $(COV_BINARIES)

# RUNS
# $(call cov_run_cmd,TAG): one run of a model, its data kept under TAG
cov_data = $(COV_DIR)/data/b$(RUN_BUILD)/$(1).dat
cov_run_cmd = $(COV_DIR)/obj/$(RUN_MODEL)/Vtb +TEST=$(RUN_NAME) +SEED=$(RUN_SEED) +PYTHON=$(PYTHON_RUN) \
  +OUTDIR=$(COV_DIR)/run/$(1) +verilator+seed+$(RUN_SEED) +verilator+rand+reset+$(COV_RAND_RESET) \
  $(RUN_EXTRA) +verilator+coverage+file+$(call cov_data,$(1))

# MODELS
$(foreach m,$(COV_MODELS),$(eval COV_TOP_$(m) := $(firstword $(subst -, ,$(basename $(m))))) \
  $(eval COV_GROUP_$(m) := $(word 2,$(subst -, ,$(basename $(m))))))

# A model is verilated again when its sources, its own command line or
# Verilator change, and compiled again when the compiler options change,
# not on every edit of this file.
COV_VERSION := $(shell $(VERILATOR) --version 2>&1)
cov_verilate = $(VERILATOR) $(COV_VFLAGS) --top-module $(COV_TOP_$(1)) \
  $(call COV_FILES_$(COV_TOP_$(1)),$(patsubst .b%,%,$(suffix $(1))),$(COV_GROUP_$(1)))
cov_compile = OPT_FAST=$(or $(COV_OPT_$(1)),$(COV_OPT)) OPT_SLOW=$(COV_OPT_SLOW) OPT_GLOBAL=$(COV_OPT)

$(COV_DIR)/obj/%/command: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' '$(COV_VERSION)' '$(call cov_verilate,$*)' > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

$(COV_DIR)/obj/%/options: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' '$(COV_VERSION)' '$(call cov_compile,$*)' > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

# COV_LOCK can name a lock file that other builds on the same machine take
# for their verilations too.
.PRECIOUS: $(COV_DIR)/obj/%/command $(COV_DIR)/obj/%/options $(COV_DIR)/obj/%/Vtb.mk
cov_time = $(PYTHON) scripts/coverage.py time --out $(COV_MODEL_LOG)/$(1).time

$(COV_DIR)/obj/%/Vtb.mk: $(COV_SOURCES) $(COV_DIR)/obj/%/command
	@mkdir -p $(COV_MODEL_LOG)
	@echo "coverage: verilating $*"
	@$(call cov_time,verilate.$*) $(if $(COV_LOCK),flock $(COV_LOCK)) \
	  $(call cov_verilate,$*) -Mdir $(@D) > $(COV_MODEL_LOG)/verilate.$*.log 2>&1 \
	  || { cat $(COV_MODEL_LOG)/verilate.$*.log; echo "coverage: $* does not verilate"; \
	       $(call cov_failed,$*,verilation of $*,$(COV_MODEL_LOG)/verilate.$*.log); exit 1; }
	@echo "coverage: $* verilated, $$(cat $(COV_MODEL_LOG)/verilate.$*.time)"

# RUNTIME LIBRARY
# Every model takes the same Verilator runtime objects, compiled once here
# from the makefile of the smallest model and copied into each model before
# its compile.
COV_RUNTIME := $(COV_DIR)/obj/runtime
COV_RUNTIME_FROM := $(COV_DIR)/obj/tb_rep.b$(firstword $(COV_BUILDS))

$(COV_RUNTIME)/done: $(COV_RUNTIME)/options $(COV_RUNTIME_FROM)/command | $(COV_RUNTIME_FROM)/Vtb.mk
	@mkdir -p $(COV_MODEL_LOG)
	@rm -f $@ $(@D)/*.o
	@cp $(COV_RUNTIME_FROM)/Vtb.mk $(COV_RUNTIME_FROM)/Vtb_classes.mk $(@D)/
	@$(call cov_time,compile.runtime) $(MAKE) --no-print-directory -C $(@D) -f Vtb.mk -f $(CURDIR)/dv/coverage/runtime.mk \
	  runtime $(call cov_compile,runtime) > $(COV_MODEL_LOG)/compile.runtime.log 2>&1 \
	  || { tail -n 40 $(COV_MODEL_LOG)/compile.runtime.log; echo "coverage: the runtime does not compile"; \
	       $(call cov_failed,runtime,compile of the runtime,$(COV_MODEL_LOG)/compile.runtime.log); exit 1; }
	@touch $@

# COMPILE
# Verilation and the C++ compile are separate steps, so the compile jobs of
# every model share the job slots of make. The __Slow files hold code that
# runs once at the start, so they are compiled at COV_OPT_SLOW, and so are
# the process files when COV_PROCESS_SLOW is set. The copied runtime objects
# are newer than the model's makefile, so its make keeps them.
$(COV_DIR)/obj/%/Vtb: $(COV_DIR)/obj/%/Vtb.mk $(COV_DIR)/obj/%/options $(COV_RUNTIME)/done
	@mkdir -p $(COV_MODEL_LOG)
	@echo "coverage: compiling $*"
	@cp $(COV_RUNTIME)/*.o $(@D)/
	@: > $(COV_MODEL_LOG)/compile.$*.log
	@$(if $(COV_PROCESS_SLOW),$(PYTHON) scripts/coverage.py levels --dir $(@D) --out $(@D)/levels.mk \
	  >> $(COV_MODEL_LOG)/compile.$*.log 2>&1 || { cat $(COV_MODEL_LOG)/compile.$*.log; \
	       $(call cov_failed,$*,compile of $*,$(COV_MODEL_LOG)/compile.$*.log); exit 1; })
	@$(call cov_time,compile.$*) $(MAKE) --no-print-directory -C $(@D) -f Vtb.mk $(if $(COV_PROCESS_SLOW),-f levels.mk) \
	  Vtb $(call cov_compile,$*) >> $(COV_MODEL_LOG)/compile.$*.log 2>&1 \
	  || { tail -n 40 $(COV_MODEL_LOG)/compile.$*.log; echo "coverage: $* does not compile"; \
	       $(call cov_failed,$*,compile of $*,$(COV_MODEL_LOG)/compile.$*.log); exit 1; }
	@echo "coverage: $* compiled, $$(cat $(COV_MODEL_LOG)/compile.$*.time)"

# VERDICTS OF THE MODELS
# A model that fails writes its own verdict, as make then skips the rules
# that need it.
# Under make -n the recipes that call make run, and write no verdict.
DRY_RUN := $(findstring n,$(firstword -$(MAKEFLAGS)))
cov_record = $(PYTHON) scripts/runs.py record --item model/$(1) --label '$(2)' --result $(RESULTS)/model/$(1) \
  --verdict $(3) $(if $(4),--log $(4))
cov_failed = $(if $(DRY_RUN),:,$(call cov_record,$(1),$(2),FAIL,$(3)))
cov_passed = $(call cov_record,$(1),$(2),PASS)

$(RESULTS)/model/runtime: $(COV_RUNTIME)/done
	@$(call cov_passed,runtime,runtime library)

$(RESULTS)/model/%: $(COV_DIR)/obj/%/Vtb
	@$(call cov_passed,$*,model $*)

FORCE:
