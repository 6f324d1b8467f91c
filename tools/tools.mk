# ----------------------------------------------------------------------------
# tools.mk : tool commands and options behind the make targets
# ----------------------------------------------------------------------------

TOOLS_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
NPROC           := $(shell nproc 2>/dev/null || echo 2)

# Commands that the targets need on PATH
TOOL_COMMANDS   = poppy gatesyn verilator slang

# ============================================================================
# Simulation
# ============================================================================

SIM_VERILATE    = poppy verilate
SIM_RUN         = poppy sim
COV_VERILATE    = verilator

# Each testbench build runs its own compile jobs, next to those of make -j.
SIM_BUILD_JOBS ?= 2

SIM_OPTIONS     = --assert -Wno-fatal --build-jobs $(SIM_BUILD_JOBS) \
                  --x-assign unique --x-initial unique
SIM_CPP_OPTIONS = --cc --exe --build $(SIM_OPTIONS)
SIM_SV_OPTIONS  = --binary --timing $(SIM_OPTIONS)
SIM_OUT_OPTIONS = --Mdir $(1) -o simv
SIM_BINARY      = $(1)/simv

# $(call sim_seed_args,SEED): random start state drawn from the test seed
sim_seed_args   = +verilator+rand+reset+2 +verilator+seed+$(1)

# ============================================================================
# Coverage
# ============================================================================

# Line coverage counts both arms of every branch as blocks. The instrumented
# top-level testbench is the longest compile of CI, so its build takes every
# core, and its --build-jobs comes after the one of SIM_OPTIONS.
COV_OPTIONS     = --coverage-line --coverage-user --build-jobs $(NPROC)
COV_MERGE       = verilator_coverage --write-info

# $(call cov_file_args,FILE): where a test run writes its counts
cov_file_args   = +verilator+coverage+file+$(1)

# ============================================================================
# Lint
# ============================================================================

LINT_VERILATOR  = verilator --lint-only -Wall
LINT_SLANG      = slang --quiet

# ============================================================================
# Structural check
# ============================================================================

# Refuses latches, combinational loops and undriven or multiply driven nets.
ELAB_CHECK      = gatesyn lint --rules chip --no-latches

# $(call elab_macros,MODELS): macro models are trusted and stay black boxes
elab_macros     = $(foreach model,$(1),--ours $(model) --blackbox $(basename $(notdir $(model))))

# ============================================================================
# Formal proofs
# ============================================================================

# Yosys reads the design through its built-in slang front end
FORMAL_SBY      = sby

# ============================================================================
# Synthesis
# ============================================================================

SYNTH           = gatesyn $(TOOLS_DIR)/synth.tcl
SYNTH_THREADS  ?= $(NPROC)

# $(call synth_run,TOP,FILES,SDC,MACROS,OUT[,STAGES]): netlist, log and
# summary in OUT, and the inner stages for equivalence in STAGES
define synth_run
$(SYNTH) top=$(1) files=$(2) sdc=$(3) macros=$(4) out=$(5) $(if $(6),stages=$(6)) \
  threads=$(SYNTH_THREADS) > $(5)/synth.log 2>&1; \
status=$$?; \
awk -f $(TOOLS_DIR)/synth_log.awk $(5)/synth.log >> $(5)/summary.txt; \
exit $$status
endef

# ============================================================================
# Place and route
# ============================================================================

# The stock OpenROAD flow, run on the router from the netlist of synthesis.
# Its stages must run one after the other, so the flow takes no jobs of a
# make -j that runs several units.
PNR_EXE         = $(shell command -v laypnr)
PNR_FLOW        = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)

# Reads the reports of each unit's folder and prints the results table
PNR_TABLE       = python3 $(TOOLS_DIR)/pnr_table.py

# ============================================================================
# Equivalence
# ============================================================================

# $(EQUIV_RUN) UNIT NETLIST STAGES OUT FILES INCLUDE MACROS MODELS
EQUIV_RUN       = $(TOOLS_DIR)/equiv.sh

# ============================================================================
# Gate level
# ============================================================================

# The cell models of the PDK draw lint and style warnings by the thousand.
# Their specify blocks are left out, since the netlist runs without delays.
GATE_SIM_OPTIONS = -Wno-lint -Wno-style
GATE_RUN         = $(SIM_RUN) -nospecify
