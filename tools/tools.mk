# Commands of synthesis, place and route, simulation and equivalence

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck

# SYNTHESIS LINT
# The kit's SRAM views (SRAM_VERILOG) declare the macros and are trusted, not judged.
GATESYN_LINT_FLAGS = --rules chip --no-latches $(addprefix --ours ,$(SRAM_VERILOG))

# $(call synth_lint,TOP,FILELIST)
synth_lint = $(GATESYN) lint --top $(1) $(GATESYN_LINT_FLAGS) -f $(2)

# SYNTHESIS
# The script reads the file list, builds one top and writes its reports and
# summary.txt into the output folder, with the tool's own log beside them and
# the inner stages for the equivalence check in stages/.
GATESYN_THREADS ?= $(shell nproc)
GATESYN_EFFORT ?= medium

# $(call synth_run,TOP,FILELIST,SDC,OUTDIR)
synth_run = mkdir -p $(4) && $(GATESYN) tools/synth.tcl -top $(1) -list $(2) -sdc $(3) -out $(4) \
  $(addprefix -lib ,$(SYN_LIBS)) $(addprefix -lef ,$(SYN_LEFS)) -rc $(SYN_RC) \
  $(addprefix -dont_use ,$(SYN_DONT_USE)) -latch '$(SYN_LATCH_CELLS)' \
  -threads $(GATESYN_THREADS) -effort $(GATESYN_EFFORT) -stages $(4)/stages >$(4)/synth.log 2>&1 \
  || { tail -20 $(4)/synth.log; exit 1; }

# SIMULATION
POPPY_SIM_FLAGS := --timescale 1ns/1ps --threads 1

# $(call simulator_run,FILELIST,TOP,SEED,CACHE,PLUSARGS) starts every variable from a random
# two-state value. CACHE is the bench's work folder; a run from a random start state
# does not reuse it, so every run compiles.
simulator_run = $(POPPY) sim $(POPPY_SIM_FLAGS) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) \
  --cache $(4) $(5)

# GATE-LEVEL SIMULATION
# A netlist runs in four states from unknown values. The cells' specify blocks
# are off and the SRAM views take their functional model, so nothing is timed.
POPPY_GLS_FLAGS := --timescale 1ns/1ps --threads 1 -nospecify +define+FUNCTIONAL

# $(call simulator_gls,FILELIST,FILES,TOP,DEFINES,SEED,CACHE,PLUSARGS)
simulator_gls = $(POPPY) sim $(POPPY_GLS_FLAGS) $(addprefix +define+,$(4)) -f $(1) $(2) --top $(3) --seed $(5) \
  --cache $(6) $(7)

# PLACE AND ROUTE
# The stock flow runs laypnr through OPENROAD_EXE, in WORKDIR. The flow's own
# synthesis step is never wanted, since its netlist comes from make synth, so
# the seeded 1_2_yosys.v and 1_2_yosys.sdc are passed as old files (-o) and the
# stages behind them are remade only when they are out of date.
LAYPNR_EXE = $(shell command -v $(LAYPNR))

# $(call layout_run,CONFIG,WORKDIR,CORES,SEEDS,TARGET,VARIABLES)
layout_run = test -n "$(LAYPNR_EXE)" || { echo "$(LAYPNR) is not on PATH, so the layout cannot run"; exit 1; }; \
  mkdir -p $(2) && $(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) NUM_CORES=$(3) OPENROAD_EXE=$(LAYPNR_EXE) \
  $(foreach seed,$(4),-o $(abspath $(seed))) $(6) $(5)

# EQUIVALENCE
# The reference is the RTL written as one flat module of word-level cells. The
# SRAM macros stay library cells in it and in the netlist, so they are compared
# at their pins.
EQCHECK_THREADS ?= 3
EQCHECK_BUDGET ?= 3600

# $(call eqcheck_ref,TOP,FILELIST,OUTFILE,LIBS)
eqcheck_ref = mkdir -p $(dir $(3)) && $(GATESYN) ref --top $(1) $(addprefix --lib ,$(4)) --ignore-assertions \
  --threads $(EQCHECK_THREADS) --findings $(3).findings -o $(3) -f $(2) >$(3).log 2>&1 \
  || { tail -20 $(3).log; exit 1; }

# $(call eqcheck_run,WORKDIR,TOP,GOLDEN,CANDIDATE,HINTS,LIBS,LABEL[,-netlist]) prints one
# PASS or FAIL line and exits with the checker's status. With -netlist the
# golden is a gate netlist, compared register by register.
eqcheck_run = EQCHECK=$(EQCHECK) tools/eqcheck.sh -work $(1) -top $(2) -golden $(3) -candidate $(4) \
  $(if $(5),-hints $(5)) -label $(7) -threads $(EQCHECK_THREADS) -budget $(EQCHECK_BUDGET) $(addprefix -lib ,$(6)) $(8)

# VERSIONS
tool_versions = $(GATESYN) --version; $(LAYPNR) --version; $(POPPY) --version; $(EQCHECK) --version
