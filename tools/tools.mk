# Commands of synthesis, place and route, simulation and equivalence

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# SYNTHESIS LINT
# The clock gate holds the only latch, so it stays a black box while latches are refused.
# The kit's SRAM views (SRAM_VERILOG) declare the macros and are trusted, not judged.
GATESYN_LINT_FLAGS = --rules chip --no-latches --blackbox sal_clock_gate $(addprefix --ours ,$(SRAM_VERILOG))

# $(call gatesyn_lint,TOP,FILELIST)
gatesyn_lint = $(GATESYN) lint --top $(1) $(GATESYN_LINT_FLAGS) -f $(2)

# SIMULATION
POPPY_SIM_FLAGS := --timescale 1ns/1ps --threads 1

# $(call poppy_sim,FILELIST,TOP,SEED) starts every variable from a random two-state value
poppy_sim = $(POPPY) sim $(POPPY_SIM_FLAGS) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3)

# PLACE AND ROUTE
# The stock flow runs the router through OPENROAD_EXE
LAYPNR_EXE = $(shell command -v $(LAYPNR))

# EQUIVALENCE
# $(call eqcheck_run,JOBFILE)
eqcheck_run = $(EQCHECK) --config $(1)

# VERSIONS
tool_versions = $(GATESYN) --version; $(LAYPNR) --version; $(POPPY) --version; $(EQCHECK) --version
