SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-print-directory

include tools/tools.mk

BUILD := build
NPROC := $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 1800
MODEL_TIMEOUT ?= 300

# BUILDS
BUILDS := source receiver
source_TOP := sal_source_top
source_LIST := rtl/sal_source.f
receiver_TOP := sal_receiver_top
receiver_LIST := rtl/sal_receiver.f

COMMON_LIST := rtl/common.f
COMMON_ELAB_TOPS := sal_held sal_fifo sal_skid sal_timebase
COMMON_MODULES = $(filter-out %_pkg,$(basename $(notdir $(filter %.sv,$(if $(wildcard $(COMMON_LIST)),$(shell cat $(COMMON_LIST)))))))

# PDK
SRAM_VERILOG = $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_*.v)
require_sram = @test -n "$(SRAM_VERILOG)" \
  || { echo "no SRAM views of ihp-sg13g2 under PDK_ROOT ($(PDK_ROOT)), so this check cannot run"; exit 1; }

# CI STEPS
# A build whose file list is not written yet is left out of ci, never out of lint or elab.
PRESENT_BUILDS = $(foreach build,$(BUILDS),$(if $(wildcard $($(build)_LIST)),$(build)))
CI_TARGETS = lint test coverage-check elab formal mutants

# LINT SETTINGS
VERILATOR ?= verilator
VERILATOR_VERSION := 5.052
SLANG ?= slang
VERILATOR_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS := lint/slang.f
VERILATOR_LINT_FLAGS := --lint-only --quiet-stats -Wall $(VERILATOR_WAIVERS)
SLANG_FLAGS := -Wextra -Werror -f $(SLANG_WAIVERS)

# TEST SETTINGS
TEST_DIR := $(BUILD)/test
TEST_LISTS = $(sort $(wildcard dv/unit/*/tests.list)) $(wildcard dv/tests/tests.list)
TEST_RULES := $(TEST_DIR)/tests.mk
BENCH_DIR := $(TEST_DIR)/bench
BUILD_TIMEOUT ?= 3600
SIMULATORS := verilator simulator
VERILATOR_BUILD_JOBS ?= $(NPROC)
# Every Verilator bench counts line and branch coverage of the RTL, so that
# make coverage reads the runs of make test and builds nothing of its own.
VERILATOR_COVERAGE := lint/coverage.vlt
# Loops around the benches' inlined tasks are left rolled. Unrolled, the
# tracker bench became 150 MB of C++ whose compiler took 6.4 GB per file, and
# two such benches built at once ran a 24 GB machine out of memory. The C++
# of a unit bench is compiled without optimization.
VERILATOR_TEST_FLAGS = --binary --timing --assert -Wall --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --build-jobs $(VERILATOR_BUILD_JOBS) $(VERILATOR_WAIVERS) --unroll-stmts 100 \
  --coverage-line --coverage-user $(VERILATOR_COVERAGE) \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The top-level bench holds 21 identical receivers, so the receiver is a
# hierarchical block (lint/hierarchical.vlt), verilated and compiled once. Its
# C++ is optimized for the long runs. Without optimization its build took 3
# CPU-minutes less and top_repair_loss ran 6.5 times as long.
VERILATOR_BENCH_FLAGS_dv-tests-sal_tests.sal_tb_top := --hierarchical lint/hierarchical.vlt \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
# The environment's tasks are calls to the software model's class, which
# Verilator compiles once, so the bench builds in about 7 CPU-minutes. A bench
# named in VERILATOR_SKIPPED runs in the simulator only.
VERILATOR_SKIPPED ?=
# The two repair-latency measurements run in the simulator only. In Verilator
# they took 13 and 14 CPU-minutes against 8 and 9 in the simulator, and the
# coverage of the other Verilator runs stays the same without them.
VERILATOR_SKIPPED_TESTS ?= top_repair top_repair_full top_late_random
VERILATOR_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)
# Only a seed given to make reaches the testbench, so that each test keeps its own default.
# TEST_PLUSARGS go to every test run.
TEST_SEED_ARGS = $(if $(filter command line environment,$(origin SEED)),+SEED=$(SEED)) $(TEST_PLUSARGS)

.PHONY: ci lint lint-common elab elab-common test test-run test-summary test-lint test-lint-run model versions clean check-verilator FORCE

ci:
	@failed=""; \
	for step in $(CI_TARGETS); do \
	  echo "=== $$step"; \
	  $(MAKE) $$step || failed="$$failed $$step"; \
	done; \
	for build in $(filter-out $(PRESENT_BUILDS),$(BUILDS)); do \
	  echo "ci: $$build build has no file list yet, so its lint and elab were left out"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: FAIL in$$failed"; else echo "ci: PASS"; fi; \
	cat $(TEST_DIR)/summary.txt 2>/dev/null || echo "0 passed, 0 failed"; \
	[ -z "$$failed" ]

# LINT
check-verilator:
	@$(VERILATOR) --version | grep -q '^Verilator $(VERILATOR_VERSION) ' \
	  || { echo "Verilator $(VERILATOR_VERSION) is required, found: $$($(VERILATOR) --version)"; exit 1; }

require_list = @test -f $(1) || { echo "$(1) does not exist yet, so this check cannot run"; exit 1; }

lint: lint-common $(addprefix lint-,$(BUILDS))

lint-common: check-verilator
	$(call require_list,$(COMMON_LIST))
	@for top in $(COMMON_MODULES); do \
	  echo "verilator lint $$top"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $$top -f $(COMMON_LIST); \
	done
	$(SLANG) $(SLANG_FLAGS) -f $(COMMON_LIST) $(addprefix --top ,$(COMMON_MODULES))

define lint_build
lint-$(1): check-verilator
	$$(call require_list,$($(1)_LIST))
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $($(1)_TOP) -f $($(1)_LIST)
	$(SLANG) $(SLANG_FLAGS) -f $($(1)_LIST) --top $($(1)_TOP)
.PHONY: lint-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call lint_build,$(build))))

# SYNTHESIS LINT
elab: elab-common $(addprefix elab-,$(BUILDS))

elab-common:
	$(call require_list,$(COMMON_LIST))
	$(call require_sram)
	@for top in $(COMMON_ELAB_TOPS); do \
	  echo "synthesis lint $$top"; \
	  $(call synth_lint,$$top,$(COMMON_LIST)); \
	done

define elab_build
elab-$(1):
	$$(call require_list,$($(1)_LIST))
	$$(call require_sram)
	$(call synth_lint,$($(1)_TOP),$($(1)_LIST))
.PHONY: elab-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call elab_build,$(build))))

# TESTS
# A first make turns the test lists into rules. A second make builds each
# Verilator bench once, builds first, and runs every test of the bench from
# that build. Tests of the same file list and top share a bench.
test: check-verilator
	@rm -rf $(TEST_DIR)/summary.txt $(TEST_RULES)
	@mkdir -p $(TEST_DIR)
	@scripts/tests rules $(TEST_LISTS) >$(TEST_RULES).new
	@mv $(TEST_RULES).new $(TEST_RULES)
	@$(MAKE) -j$(NPROC) test-run
	@$(MAKE) test-summary

ifneq ($(filter test-run test-summary test-lint-run coverage-report coverage-check,$(MAKECMDGOALS)),)
include $(TEST_RULES)
endif

TEST_SELECTED = $(if $(TESTS),$(filter $(TESTS),$(TEST_NAMES)),$(TEST_NAMES))
BENCH_SELECTED = $(sort $(foreach test,$(TEST_SELECTED),$(TEST_BENCH_$(test))))
VERILATOR_CANDIDATES = $(filter-out $(VERILATOR_SKIPPED_TESTS),$(TEST_SELECTED))
VERILATOR_BENCHES = $(filter-out $(VERILATOR_SKIPPED),$(sort $(foreach test,$(VERILATOR_CANDIDATES),$(TEST_BENCH_$(test)))))
VERILATOR_TESTS = $(foreach test,$(VERILATOR_CANDIDATES),$(if $(filter $(TEST_BENCH_$(test)),$(VERILATOR_BENCHES)),$(test)))
BENCH_RESULTS = $(if $(filter verilator,$(SIMULATORS)),$(foreach bench,$(VERILATOR_BENCHES),$(BENCH_DIR)/verilator/$(bench)/result))
TEST_RESULTS = $(if $(filter verilator,$(SIMULATORS)),$(foreach test,$(VERILATOR_TESTS),$(TEST_DIR)/verilator/$(test)/result)) \
  $(if $(filter simulator,$(SIMULATORS)),$(foreach test,$(TEST_SELECTED),$(TEST_DIR)/simulator/$(test)/result))

test-run: $(BENCH_RESULTS) $(TEST_RESULTS)
	@:

# Verilator lint of the benches of the selected tests, which the mutant runs use as their build check
test-lint: check-verilator
	@mkdir -p $(TEST_DIR)
	@scripts/tests rules $(TEST_LISTS) >$(TEST_RULES).new
	@mv $(TEST_RULES).new $(TEST_RULES)
	@$(MAKE) test-lint-run

test-lint-run:
	@for test in $(filter-out $(TEST_NAMES),$(TESTS)); do echo "no test named $$test"; exit 1; done
	@$(foreach bench,$(BENCH_SELECTED),$(VERILATOR) --lint-only $(filter-out --binary --build-jobs $(VERILATOR_BUILD_JOBS),\
	  $(VERILATOR_TEST_FLAGS)) --top-module $(BENCH_TOP_$(bench)) -f $(BENCH_LIST_$(bench)) &&) true

test-summary:
	@for test in $(filter-out $(TEST_NAMES),$(TESTS)); do echo "FAIL  no test named $$test in $(TEST_LISTS)"; done
	@$(if $(filter verilator,$(SIMULATORS)),$(if $(filter-out $(VERILATOR_TESTS),$(TEST_SELECTED)),\
	  echo "NOT RUN in Verilator (see README): $(filter-out $(VERILATOR_TESTS),$(TEST_SELECTED))";))true
	@scripts/tests summary $(TEST_DIR)/summary.txt $(TEST_RESULTS)
	@test -z "$(filter-out $(TEST_NAMES),$(TESTS))"

# $(call verilator_build,BENCH,DIR) and $(call verilator_run,BENCH,TEST,DIR)
verilator_build = $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(VERILATOR_BENCH_FLAGS_$(1)) -Mdir $(2)/obj -o sim \
  --top-module $(BENCH_TOP_$(1)) -f $(BENCH_LIST_$(1))
verilator_run = $(BENCH_DIR)/verilator/$(1)/obj/sim $(VERILATOR_RUN_FLAGS) \
  +verilator+coverage+file+$(3)/coverage.dat $(TEST_ARGS_$(2)) $(TEST_SEED_ARGS) +PCAP=$(3)/capture.pcap

# The simulator compiles at every run and may keep its work in the bench's
# cache. A top-level test is compiled with only the receivers it asks for.
# $(call simulator_test,BENCH,TEST,DIR)
simulator_test = $(call simulator_run,$(BENCH_LIST_$(1)),$(BENCH_TOP_$(1)),$(SEED),$(BENCH_DIR)/simulator/$(1)/cache,\
  $(TEST_SIZE_$(2)) $(TEST_ARGS_$(2)) $(TEST_SEED_ARGS) +PCAP=$(3)/capture.pcap)

define bench_rules
$(BENCH_DIR)/verilator/$(1)/result: FORCE
	@scripts/tests build $$(@D) $(BUILD_TIMEOUT) '$$(call verilator_build,$(1),$$(@D))'
endef
$(foreach bench,$(BENCH_SELECTED),$(eval $(call bench_rules,$(bench))))

define test_rules
$(TEST_DIR)/verilator/$(1)/result: $(BENCH_DIR)/verilator/$(2)/result FORCE
	@scripts/tests run $$(@D) $(TEST_TIMEOUT) '$$(call verilator_run,$(2),$(1),$$(@D))' $(BENCH_DIR)/verilator/$(2)
$(TEST_DIR)/simulator/$(1)/result: FORCE
	@scripts/tests run $$(@D) $(TEST_TIMEOUT) '$$(call simulator_test,$(2),$(1),$$(@D))'
endef
$(foreach test,$(TEST_SELECTED),$(eval $(call test_rules,$(test),$(TEST_BENCH_$(test)))))

# COVERAGE
# make coverage runs every test in Verilator and reports the line and branch
# coverage of the RTL. The report reads the runs already in TEST_DIR, so make ci
# checks it after make test without building again. Rows of the waiver list name
# a source line and the reason it can never run.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_WAIVERS := dv/coverage_waivers.list
COVERAGE_TARGET := 90
coverage_report = @test -f $(TEST_RULES) || { echo "no test results in $(TEST_DIR), run make test first"; exit 1; }; \
  scripts/tests coverage $(COVERAGE_DIR)/coverage.dat $(foreach test,$(VERILATOR_TESTS),$(TEST_DIR)/verilator/$(test)) \
  && python3 scripts/coverage_report.py --data $(COVERAGE_DIR)/coverage.dat --info $(COVERAGE_DIR)/coverage.info \
  --waivers $(COVERAGE_WAIVERS) --misses $(COVERAGE_DIR)/misses.txt --target $(COVERAGE_TARGET) \
  --lists $(foreach build,$(PRESENT_BUILDS),$($(build)_LIST)) $(1) \
  | tee $(COVERAGE_DIR)/report.txt

.PHONY: coverage coverage-report coverage-check

coverage:
	@status=0; $(MAKE) test SIMULATORS=verilator || status=1; \
	$(MAKE) coverage-report || status=1; \
	exit $$status

coverage-report:
	$(call coverage_report)

# Fails when the RTL's line or branch coverage is under COVERAGE_TARGET percent
coverage-check:
	$(call coverage_report,--enforce)

# PROTOCOL MODELS
MODELS := $(wildcard model/*.m)

model:
	@test -n "$(MODELS)" || { echo "no models found in model/"; exit 1; }
	@passed=0; failed=0; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  dir=$(BUILD)/model/$$name; \
	  mkdir -p $$dir; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) rumur --threads $(NPROC) $$model --output $$dir/$$name.c >$$dir/log 2>&1 \
	    && timeout $(MODEL_TIMEOUT) gcc -O2 -mcx16 -o $$dir/$$name $$dir/$$name.c -lpthread >>$$dir/log 2>&1 \
	    && timeout $(MODEL_TIMEOUT) $$dir/$$name >>$$dir/log 2>&1 </dev/null || status=$$?; \
	  if [ $$status -eq 0 ]; then \
	    passed=$$((passed + 1)); echo "PASS  $$name $$dir/log"; \
	  elif [ $$status -eq 124 ]; then \
	    failed=$$((failed + 1)); echo "FAIL  $$name $$dir/log (time-out after $(MODEL_TIMEOUT) s)"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL  $$name $$dir/log (exit status $$status)"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

versions:
	@$(tool_versions); $(VERILATOR) --version; $(SLANG) --version; rumur --version

clean:
	rm -rf $(BUILD)

FORCE:

# SYNTHESIS
# Both builds are synthesized at the slow corner with syn/sal.sdc.
include syn/macros.mk

SYN_DIR := $(BUILD)/syn
SYN_SDC := syn/sal.sdc
SYN_LIBS = $(SAL_PDK_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SAL_MACRO_SLOW_LIBS)
SYN_LEFS = $(SAL_PDK_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  $(SAL_PDK_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef $(SAL_MACRO_LEFS)
SYN_RC = $(FLOW_HOME)/platforms/ihp-sg13g2/setRC.tcl
SYN_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SYN_LATCH_CELLS := sg13g2_dl[hl]*

require_files = @for file in $(1); do \
  test -f $$file || { echo "$$file does not exist, so synthesis cannot run"; exit 1; }; \
done

.PHONY: synth synth-check

# A build misses the clock when the worst slack of its layout estimate or of
# its netlist as written is negative.
synth_timing = awk '$$1 ~ /^(estimate|netlist)_worst_slack_ns$$/ { seen++; \
  if ($$2 + 0 < 0) { print "FAIL  " FILENAME ": " $$1 " " $$2; missed = 1 } } \
  END { if (seen != 2) { print "FAIL  " FILENAME ": slack lines missing"; missed = 1 } exit missed }' $(1)

synth: $(addprefix synth-,$(BUILDS))
	@status=0; for build in $(BUILDS); do \
	  echo "=== $$build"; cat $(SYN_DIR)/$$build/summary.txt; \
	  $(call synth_timing,$(SYN_DIR)/$$build/summary.txt) || status=1; \
	done; exit $$status

# The timing of the netlists that the layout reads, made again when older than their inputs
synth-check: $(foreach build,$(BUILDS),$(SYN_DIR)/$(build)/$($(build)_TOP).v)
	@status=0; for build in $(BUILDS); do \
	  $(call synth_timing,$(SYN_DIR)/$$build/summary.txt) && echo "PASS  $$build meets the clock in synthesis" || status=1; \
	done; exit $$status

define synth_build
synth-$(1):
	$$(call require_list,$($(1)_LIST))
	$$(call require_files,$$(SYN_LIBS) $$(SYN_LEFS) $$(SYN_RC))
	rm -rf $(SYN_DIR)/$(1)
	$$(call synth_run,$($(1)_TOP),$($(1)_LIST),$(SYN_SDC),$(SYN_DIR)/$(1))
.PHONY: synth-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call synth_build,$(build))))

# A netlist older than its RTL, constraints or script is made again by the
# targets that read it.
netlist_of = $(SYN_DIR)/$(1)/$($(1)_TOP).v

define synth_netlist
$(call netlist_of,$(1)): $($(1)_LIST) $(if $(wildcard $($(1)_LIST)),$(shell cat $($(1)_LIST))) $(SYN_SDC) tools/synth.tcl
	$(MAKE) synth-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call synth_netlist,$(build))))

# LAYOUT
# Each build is placed and routed by the stock flow from its make synth netlist,
# in LAYOUT_DIR/<build>. A new netlist or a changed setting starts the build's
# layout afresh, since the flow cannot see either through the seeded netlist.
LAYOUT_DIR := $(BUILD)/layout
LAYOUT_CONFIG := syn/config.mk
LAYOUT_SETTINGS := $(SYN_SDC) $(LAYOUT_CONFIG) $(wildcard syn/*.tcl) syn/macros.mk
LAYOUT_REPORT := scripts/layout_report.py

layout_results = $(LAYOUT_DIR)/$(1)/results/ihp-sg13g2/sal_$(1)/base
layout_seeds = $(addprefix $(call layout_results,$(1))/,1_2_yosys.v 1_2_yosys.sdc)

.PHONY: layout

layout: $(addprefix layout-,$(BUILDS))

define layout_build
LAYOUT_VARIABLES_$(1) := SAL_BUILD=$(1) SAL_NETLIST=$(abspath $(SYN_DIR)/$(1)/$($(1)_TOP).v)

$(call layout_results,$(1))/1_2_yosys.v: $(SYN_DIR)/$(1)/$($(1)_TOP).v $(LAYOUT_SETTINGS)
	rm -rf $(LAYOUT_DIR)/$(1)
	mkdir -p $$(@D)
	cp $$< $$@
	cp $(SYN_SDC) $$(@D)/1_2_yosys.sdc

layout-$(1): $(call layout_results,$(1))/1_2_yosys.v
	$$(call layout_run,$(LAYOUT_CONFIG),$(LAYOUT_DIR)/$(1),$(NPROC),$(call layout_seeds,$(1)),finish,$$(LAYOUT_VARIABLES_$(1)))
	python3 $(LAYOUT_REPORT) --build $(1) $(LAYOUT_DIR)/$(1)
.PHONY: layout-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call layout_build,$(build))))

# MUTANTS
# dv/mutants.tsv holds every row. The rows of a unit run only when every test of
# its list passed in this build's test results, which are made first if missing.
# Rows 30, 31 and 32 are proved equivalent (scripts/mutants.py prove), so a
# test run could only show them surviving, and they are left out.
MUTANT_UNITS ?= frame dma repair aggr sched regs tracker wheel
MUTANT_IDS ?= 1 2 3 4 5 8 10 15 16 18 19 20 21 22 23 24 25 28 29 33 34 36 39 40 41 42 43

.PHONY: mutants

mutants:
	python3 scripts/mutants.py run --jobs $(NPROC) --build-root $(BUILD) --work $(BUILD)/mutants \
	  --results $(TEST_DIR) --timeout $(TEST_TIMEOUT) $(MUTANT_UNITS) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS))

# FORMAL
# Every SymbiYosys task runs in its own folder, FORMAL_JOBS at a time. A task
# that fails, ends undecided or runs out of time counts as failed.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(NPROC)
# Longest first, so that on two cores the other slot works through the rest
FORMAL_TASKS := aggr-union release-holds aggr-minimum cancel-cover cancel-bmc release-cumack \
  aggr-cover release-cover window-prove
FORMAL_RESULTS = $(addprefix $(FORMAL_DIR)/,$(addsuffix /result,$(FORMAL_TASKS)))

.PHONY: formal formal-run

formal:
	@rm -rf $(FORMAL_RESULTS)
	@$(MAKE) -j$(FORMAL_JOBS) -k formal-run || true
	@passed=0; failed=0; \
	for task in $(FORMAL_TASKS); do \
	  result=$(FORMAL_DIR)/$$task/result; \
	  if [ ! -f $$result ]; then mkdir -p $$(dirname $$result); echo "FAIL  $$task (no result)" >$$result; fi; \
	  cat $$result; \
	  if grep -q '^PASS' $$result; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-run: $(FORMAL_RESULTS)

# The line gives wall-clock seconds and the CPU seconds of the task's tools
$(FORMAL_DIR)/%/result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@task=$*; start=$$(date +%s); status=0; \
	(cd formal && timeout --kill-after=30 $(FORMAL_TIMEOUT) \
	  sby -f -d $(abspath $(FORMAL_DIR))/$$task $${task%%-*}.sby $${task#*-}) >$(FORMAL_DIR)/$$task.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(FORMAL_DIR)/$$task.log | tail -n 1); \
	done_line=$$(grep -o 'DONE (.*)' $(FORMAL_DIR)/$$task.log | tail -n 1 || true); \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then done_line="time-out after $(FORMAL_TIMEOUT) s"; fi; \
	mkdir -p $(FORMAL_DIR)/$$task; \
	printf '%-5s %-15s %4d s %4s s CPU  %s\n' $$verdict $$task $$seconds "$${cpu:--}" "$$done_line" >$@

# GATE-LEVEL SIMULATION
# make gls runs the reset bench on each build's netlist and one top-level test
# on both netlists at once, all from unknown state.
GLS_DIR := $(BUILD)/gls
GLS_TEST ?= top_stream
GLS_TIMEOUT ?= 7200
GLS_RESET_LIST := dv/gls/sal_gls_reset.f
GLS_RESET_TOP := sal_gls_reset_tb
GLS_TEST_LIST := $(GLS_DIR)/sal_tests.f
GLS_NETLISTS = $(foreach build,$(BUILDS),$(call netlist_of,$(build)))
GLS_MODELS = $(SAL_PDK_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(SAL_PDK_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v \
  $(foreach macro,$(SAL_MACROS),$(SAL_SRAM)/verilog/$(macro).v) \
  $(SAL_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v $(SAL_SRAM)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GLS_RESULTS = $(foreach build,$(BUILDS),$(GLS_DIR)/reset/$(build)/result) $(GLS_DIR)/test/$(GLS_TEST)/result

.PHONY: gls gls-run

gls: $(GLS_NETLISTS)
	@for file in $(GLS_MODELS); do \
	  test -f $$file || { echo "$$file does not exist, so gate-level simulation cannot run"; exit 1; }; \
	done
	@rm -rf $(GLS_RESULTS) $(GLS_DIR)/summary.txt
	@mkdir -p $(GLS_DIR)
	@scripts/tests rules dv/tests/tests.list >$(GLS_DIR)/tests.mk
	@$(MAKE) -j$(NPROC) gls-run
	@passed=0; failed=0; \
	for result in $(GLS_RESULTS); do \
	  dir=$$(dirname $$result); \
	  verdict=$$(cat $$result 2>/dev/null || echo "FAIL no result"); \
	  if [ "$$verdict" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	  printf '%-5s %-22s %s\n' "$${verdict%% *}" "$${dir#$(GLS_DIR)/}" "$$(tail -n 1 $$dir/time 2>/dev/null)"; \
	  [ "$$verdict" = PASS ] || echo "      $${verdict#FAIL }, see $$dir/log"; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(GLS_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

ifneq ($(filter gls-run,$(MAKECMDGOALS)),)
include $(GLS_DIR)/tests.mk
endif

GLS_BENCH = $(TEST_BENCH_$(GLS_TEST))

# $(call gls_reset_run,BUILD,DIR) and $(call gls_test_run,DIR)
gls_reset_run = $(call simulator_gls,$(GLS_RESET_LIST),$(call netlist_of,$(1)) $(GLS_MODELS),$(GLS_RESET_TOP),\
  SAL_GLS_TOP=$($(1)_TOP),$(SEED),$(2)/cache,)
gls_test_run = $(call simulator_gls,$(GLS_TEST_LIST),$(GLS_NETLISTS) $(GLS_MODELS),$(BENCH_TOP_$(GLS_BENCH)),\
  SAL_NETLIST,$(SEED),$(1)/cache,$(TEST_SIZE_$(GLS_TEST)) $(TEST_ARGS_$(GLS_TEST)) $(TEST_SEED_ARGS) +PCAP=$(1)/capture.pcap)

gls-run: $(GLS_RESULTS)
	@:

# The bench's own file list, less the RTL and the checkers bound into it. The
# activity package stays, because the idle test imports it.
$(GLS_TEST_LIST): FORCE
	@test -n "$(GLS_BENCH)" || { echo "no test named $(GLS_TEST) in dv/tests/tests.list"; exit 1; }
	@{ echo rtl/common/sal_pkg.sv; \
	  awk '!/^-f rtl\// && (!/^dv\/checkers\// || /\/sal_activity(_pkg\.sv|\.c)$$/)' $(BENCH_LIST_$(GLS_BENCH)); \
	} >$@

define gls_reset
$(GLS_DIR)/reset/$(1)/result: FORCE
	@scripts/tests run $$(@D) $(GLS_TIMEOUT) '$$(call gls_reset_run,$(1),$$(@D))'
endef
$(foreach build,$(BUILDS),$(eval $(call gls_reset,$(build))))

$(GLS_DIR)/test/$(GLS_TEST)/result: $(GLS_TEST_LIST) FORCE
	@scripts/tests run $(@D) $(GLS_TIMEOUT) '$(call gls_test_run,$(@D))'

# EQUIVALENCE
# Each build's netlist from make synth is proved against a reference written
# from its RTL, with the stages of the same synthesis run as hints. The final
# netlist of the layout is proved register by register against the netlist
# the layout started from, which must be the one make synth wrote, so the two
# proofs together take the routed netlist back to the RTL. A proof of the
# routed netlist against the RTL directly had no verdict after 27 minutes.
EQ_DIR := $(BUILD)/eqcheck
EQ_LIBS = $(SYN_LIBS)
layout_base = $(BUILD)/layout/$(1)/results/ihp-sg13g2/sal_$(1)/base
source_ROUTED_NETLIST ?= $(call layout_base,source)/6_final.v
receiver_ROUTED_NETLIST ?= $(call layout_base,receiver)/6_final.v

require_netlist = @for path in $(1); do \
  test -e $$path || { echo "$$path does not exist, run $(2) first"; exit 1; }; \
done

.PHONY: eqcheck eqcheck-selftest eqcheck-selftest-routed

eqcheck:
	@rm -f $(foreach build,$(BUILDS),$(EQ_DIR)/$(build)/synth/result)
	@$(MAKE) -k $(addprefix eqcheck-,$(BUILDS)) || true
	@passed=0; failed=0; \
	for build in $(BUILDS); do \
	  result=$(EQ_DIR)/$$build/synth/result; \
	  if [ -f $$result ]; then line=$$(cat $$result); else line="FAIL  $$build (no result)"; fi; \
	  echo "$$line"; \
	  case $$line in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

define eqcheck_build
eqcheck-$(1):
	$$(call require_netlist,$(SYN_DIR)/$(1)/$($(1)_TOP).v $(SYN_DIR)/$(1)/stages,make synth-$(1))
	rm -rf $(EQ_DIR)/$(1)/ref
	$$(call eqcheck_ref,$($(1)_TOP),$($(1)_LIST),$(EQ_DIR)/$(1)/ref/golden.v,$$(EQ_LIBS))
	@$$(call eqcheck_run,$(EQ_DIR)/$(1)/synth,$($(1)_TOP),$(EQ_DIR)/$(1)/ref/golden.v,\
	  $(SYN_DIR)/$(1)/$($(1)_TOP).v,$(SYN_DIR)/$(1)/stages,$$(EQ_LIBS),$(1))

eqcheck-routed-$(1):
	$$(call require_netlist,$$($(1)_ROUTED_NETLIST),the layout of the $(1) build)
	@cmp -s $(call layout_base,$(1))/1_2_yosys.v $(SYN_DIR)/$(1)/$($(1)_TOP).v \
	  || { echo "FAIL  routed-$(1): the layout did not start from the netlist of the last make synth-$(1)"; exit 1; }
	@$$(call eqcheck_run,$(EQ_DIR)/$(1)/routed,$($(1)_TOP),$(call layout_base,$(1))/1_2_yosys.v,\
	  $$($(1)_ROUTED_NETLIST),,$$(EQ_LIBS),routed-$(1),-netlist)
.PHONY: eqcheck-$(1) eqcheck-routed-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call eqcheck_build,$(build))))

# A copy of the source netlist in which the gate that drives sal_host_irq
# reads rst_n in place of its first input must fail the same proof as not
# equivalent.
EQ_FAULT := $(EQ_DIR)/source/fault.v

eqcheck-selftest:
	$(call require_netlist,$(SYN_DIR)/source/$(source_TOP).v $(SYN_DIR)/source/stages,make synth-source)
	rm -rf $(EQ_DIR)/source/ref
	$(call eqcheck_ref,$(source_TOP),$(source_LIST),$(EQ_DIR)/source/ref/golden.v,$(EQ_LIBS))
	sed '/^    \.Y(sal_host_irq),$$/{n;s/(\([^)]*\))/(rst_n)/}' $(SYN_DIR)/source/$(source_TOP).v >$(EQ_FAULT)
	@test $$(diff $(SYN_DIR)/source/$(source_TOP).v $(EQ_FAULT) | grep -c '^>') -eq 1 \
	  || { echo "the fault did not change exactly one line"; exit 1; }
	@status=0; $(call eqcheck_run,$(EQ_DIR)/source/fault,$(source_TOP),$(EQ_DIR)/source/ref/golden.v,\
	  $(EQ_FAULT),$(SYN_DIR)/source/stages,$(EQ_LIBS),fault-source) || status=$$?; \
	if [ $$status -eq 1 ]; then echo "PASS  the faulted netlist was found not equivalent"; \
	else echo "FAIL  the faulted netlist ended with exit $$status, not 1"; exit 1; fi

# The same for the routed source netlist, whose output buffer of sal_host_irq
# reads rst_n in the faulted copy.
EQ_ROUTED_FAULT := $(EQ_DIR)/source/routed_fault.v

eqcheck-selftest-routed:
	$(call require_netlist,$(source_ROUTED_NETLIST),the layout of the source build)
	@mkdir -p $(dir $(EQ_ROUTED_FAULT))
	awk '{ line[NR] = $$0 } END { for (i = 1; i <= NR; i++) { \
	  if (line[i + 1] ~ /^ *\.X\(sal_host_irq\)\);$$/) sub(/\.A\([^)]*\)/, ".A(rst_n)", line[i]); print line[i] } }' \
	  $(source_ROUTED_NETLIST) >$(EQ_ROUTED_FAULT)
	@test $$(diff $(source_ROUTED_NETLIST) $(EQ_ROUTED_FAULT) | grep -c '^>') -eq 1 \
	  || { echo "the fault did not change exactly one line"; exit 1; }
	@status=0; $(call eqcheck_run,$(EQ_DIR)/source/routed_fault,$(source_TOP),$(call layout_base,source)/1_2_yosys.v,\
	  $(EQ_ROUTED_FAULT),,$(EQ_LIBS),routed-fault-source,-netlist) || status=$$?; \
	if [ $$status -eq 1 ]; then echo "PASS  the faulted routed netlist was found not equivalent"; \
	else echo "FAIL  the faulted routed netlist ended with exit $$status, not 1"; exit 1; fi

# RELEASE FLOW
# make pnr takes both builds through the flow that a release passes: the
# timing of the netlists of make synth, the layout of each build to its
# targets, the proofs of the synthesized and routed netlists, and the
# gate-level runs. Every step runs even after one has failed, and the target
# fails if any did.
PNR_DIR := $(BUILD)/pnr
PNR_STEPS = synth-check $(addprefix layout-,$(BUILDS)) eqcheck $(addprefix eqcheck-routed-,$(BUILDS)) gls

.PHONY: pnr

pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/summary.txt
	@passed=0; failed=0; \
	for step in $(PNR_STEPS); do \
	  echo "=== $$step"; start=$$(date +%s); \
	  if $(MAKE) $$step; then verdict=PASS; passed=$$((passed + 1)); else verdict=FAIL; failed=$$((failed + 1)); fi; \
	  printf '%-5s %-24s %5d s\n' $$verdict $$step $$(( $$(date +%s) - start )) >>$(PNR_DIR)/summary.txt; \
	done; \
	echo "=== pnr"; cat $(PNR_DIR)/summary.txt; \
	echo "$$passed passed, $$failed failed" | tee -a $(PNR_DIR)/summary.txt; \
	[ $$failed -eq 0 ]
