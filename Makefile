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
CI_TARGETS = lint test elab mutants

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
TEST_INDEX := $(TEST_DIR)/tests.txt
SIMULATORS := verilator simulator
VERILATOR_TEST_FLAGS := --binary --timing --assert -Wall --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --build-jobs 2 $(VERILATOR_WAIVERS)
VERILATOR_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# $(call verilator_test,FILELIST,TOP,DIR)
verilator_test = $(VERILATOR) $(VERILATOR_TEST_FLAGS) -Mdir $(3)/obj -o sim --top-module $(2) -f $(1) \
  && $(3)/obj/sim $(VERILATOR_RUN_FLAGS)

.PHONY: ci lint lint-common elab elab-common test test-run test-summary model versions clean check-verilator FORCE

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
# Results are collected by a second make, so every test and simulator can run in parallel.
test: check-verilator
	@rm -rf $(TEST_DIR)/summary.txt $(TEST_INDEX)
	@mkdir -p $(TEST_DIR)
	@scripts/tests list $(TEST_LISTS) >$(TEST_INDEX).new
	@mv $(TEST_INDEX).new $(TEST_INDEX)
	@$(MAKE) -j$(NPROC) test-run
	@$(MAKE) test-summary

TEST_ENTRIES := $(if $(wildcard $(TEST_INDEX)),$(shell cat $(TEST_INDEX)))
TEST_ENTRIES := $(if $(TESTS),$(filter $(addsuffix :%,$(TESTS)),$(TEST_ENTRIES)),$(TEST_ENTRIES))
entry_field = $(word $(2),$(subst :, ,$(1)))
TEST_RESULTS := $(foreach entry,$(TEST_ENTRIES),\
  $(foreach sim,$(SIMULATORS),$(TEST_DIR)/$(sim)/$(call entry_field,$(entry),1)/result))

test-run: $(TEST_RESULTS)
	@:

test-summary:
	@scripts/tests summary $(TEST_DIR)/summary.txt $(TEST_RESULTS)

define test_rules
$(TEST_DIR)/verilator/$(1)/result: FORCE
	@scripts/tests run $$(@D) $(TEST_TIMEOUT) '$$(call verilator_test,$(2),$(3),$$(@D))'
$(TEST_DIR)/simulator/$(1)/result: FORCE
	@scripts/tests run $$(@D) $(TEST_TIMEOUT) '$$(call simulator_run,$(2),$(3),$(SEED))'
endef
$(foreach entry,$(TEST_ENTRIES),$(eval $(call test_rules,$(call entry_field,$(entry),1),\
  $(call entry_field,$(entry),2),$(call entry_field,$(entry),3))))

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
	  timeout $(MODEL_TIMEOUT) rumur $$model --output $$dir/$$name.c >$$dir/log 2>&1 \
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

.PHONY: synth

synth: $(addprefix synth-,$(BUILDS))
	@for build in $(BUILDS); do echo "=== $$build"; cat $(SYN_DIR)/$$build/summary.txt; done

define synth_build
synth-$(1):
	$$(call require_list,$($(1)_LIST))
	$$(call require_files,$$(SYN_LIBS) $$(SYN_LEFS) $$(SYN_RC))
	rm -rf $(SYN_DIR)/$(1)
	$$(call synth_run,$($(1)_TOP),$($(1)_LIST),$(SYN_SDC),$(SYN_DIR)/$(1))
.PHONY: synth-$(1)
endef
$(foreach build,$(BUILDS),$(eval $(call synth_build,$(build))))

# MUTANTS
# Each unit's rows run once its own tests pass; dv/mutants.tsv holds every row.
MUTANT_UNITS ?= frame dma

.PHONY: mutants

mutants:
	python3 scripts/mutants.py run --jobs $(NPROC) $(MUTANT_UNITS)

# FORMAL
# Every SymbiYosys task runs in its own folder, two at a time. A task that
# fails, ends undecided or runs out of time counts as failed.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 540
FORMAL_TASKS := window-prove cancel-bmc cancel-cover aggr-minimum aggr-union aggr-cover \
  release-cumack release-holds release-cover
FORMAL_RESULTS = $(addprefix $(FORMAL_DIR)/,$(addsuffix /result,$(FORMAL_TASKS)))

.PHONY: formal formal-run

formal:
	@rm -rf $(FORMAL_RESULTS)
	@$(MAKE) -j2 -k formal-run || true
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

$(FORMAL_DIR)/%/result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@task=$*; start=$$(date +%s); status=0; \
	(cd formal && timeout --kill-after=30 $(FORMAL_TIMEOUT) \
	  sby -f -d ../$(FORMAL_DIR)/$$task $${task%%-*}.sby $${task#*-}) >$(FORMAL_DIR)/$$task.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	done_line=$$(grep -o 'DONE (.*)' $(FORMAL_DIR)/$$task.log | tail -n 1 || true); \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then done_line="time-out after $(FORMAL_TIMEOUT) s"; fi; \
	mkdir -p $(FORMAL_DIR)/$$task; \
	printf '%-5s %-15s %4d s  %s\n' $$verdict $$task $$seconds "$$done_line" >$@
