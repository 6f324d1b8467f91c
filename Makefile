# ----------------------------------------------------------------------------
# Makefile : checks, tests and synthesis of the block
# ----------------------------------------------------------------------------

include tools/tools.mk

# ============================================================================
# Design
# ============================================================================

BUILD           ?= build
TOP             := hf_bisr
SYNTH_FILES     := rtl/hf_bisr.f
SIM_FILES       := dv/hf_bisr_sim.f
INCLUDE_DIR     := rtl/include
SDC             := syn/hf_bisr.sdc
MACRO_LIST      := syn/macros.txt
MACRO_NAMES     := $(shell sed -e 's/\#.*//' $(MACRO_LIST))
MACRO_MODELS    := $(addprefix dv/macros/,$(addsuffix .sv,$(MACRO_NAMES)))
MACROS_EXPECTED := 56

LINT_WAIVERS    := lint/waivers.vlt
LINT_SLANG_ARGS := lint/slang.f
TEST_TIMEOUT    ?= 1200
COVERAGE_MIN    ?= 90
COV_EXCLUSIONS  := dv/coverage/exclusions.txt
MUTANT_TIMEOUT  ?= 600
PYTHON          ?= python3

# Testbench C++ goes through ccache where it is installed. Mutant builds
# then compile only their design, since the harness sources are the same in
# every copy of the tree and the cache keys on paths below CCACHE_BASEDIR.
OBJCACHE              ?= $(shell command -v ccache 2> /dev/null)
export OBJCACHE
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

.PHONY: all check-tools lint test test-one list-tests coverage elab synth pnr equiv gate mutants model formal clean FORCE

all: lint test elab

check-tools:
	@for command in $(TOOL_COMMANDS); do \
	  command -v $$command > /dev/null || { echo "$$command is not on PATH"; exit 1; }; \
	done

# ============================================================================
# Lint
# ============================================================================

# Both shipped builds: the synthesis build reads the macro models as
# libraries, the simulation build has the behavioral RAM wrapper.
LINT_BUILDS          := synth sim
LINT_FILES_synth     := $(SYNTH_FILES)
LINT_FILES_sim       := $(SIM_FILES)
LINT_LIBRARIES_synth := $(addprefix -v ,$(MACRO_MODELS))
LINT_LIBRARIES_sim   :=

lint: $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build))
	@echo "=== make lint passed"

lint-verilator-%: FORCE
	@echo "lint   verilator $*"
	@$(LINT_VERILATOR) --Mdir $(BUILD)/lint/$* $(LINT_WAIVERS) -I$(INCLUDE_DIR) \
	  --top-module $(TOP) -f $(LINT_FILES_$*) $(LINT_LIBRARIES_$*)

lint-slang-%: FORCE
	@echo "lint   slang $*"
	@$(LINT_SLANG) -f $(LINT_SLANG_ARGS) -I $(INCLUDE_DIR) \
	  --top $(TOP) -f $(LINT_FILES_$*) $(LINT_LIBRARIES_$*)

# ============================================================================
# Testbenches
# ============================================================================

# Every dv/unit/<unit>/unit.mk and dv/tb/top.mk describes one testbench. A
# unit fragment names its variables after the folder in capitals
# (AXI_PORT_TOP); where it uses another prefix, the one new *_TOP variable
# gives it.
upper          = $(shell echo '$(1)' | tr 'a-z-' 'A-Z_')
UNIT_MAKEFILES := $(sort $(wildcard dv/unit/*/unit.mk))
UNIT_NAMES     := $(patsubst dv/unit/%/unit.mk,%,$(UNIT_MAKEFILES))

define read_unit
VARIABLES_BEFORE := $$(.VARIABLES)
include dv/unit/$(1)/unit.mk
NEW_TOPS := $$(filter %_TOP,$$(filter-out $$(VARIABLES_BEFORE) VARIABLES_BEFORE,$$(.VARIABLES)))
PREFIX_$(1) := $$(if $$(filter $(call upper,$(1))_TOP,$$(.VARIABLES)),$(call upper,$(1)),$$(patsubst %_TOP,%,$$(firstword $$(NEW_TOPS))))
endef

$(foreach unit,$(UNIT_NAMES),$(eval $(call read_unit,$(unit))))
-include dv/tb/top.mk

# $(call add_bench,NAME,TOP,FILES,CPP,TESTS,KNOWN_FAIL,KIND)
define add_bench
BENCHES            += $(1)
BENCH_TOP_$(1)     := $(2)
BENCH_FILES_$(1)   := $(3)
BENCH_CPP_$(1)     := $(4)
BENCH_TESTS_$(1)   := $(5)
BENCH_KNOWN_$(1)   := $(6)
BENCH_OPTIONS_$(1) := $(if $(filter sv,$(7)),$(SIM_SV_OPTIONS),$(SIM_CPP_OPTIONS))
endef

$(foreach unit,$(UNIT_NAMES),$(eval $(call add_bench,$(unit),$($(PREFIX_$(unit))_TOP),$($(PREFIX_$(unit))_FILES),$($(PREFIX_$(unit))_CPP),$($(PREFIX_$(unit))_TESTS),$($(PREFIX_$(unit))_KNOWN_FAIL),$(or $($(PREFIX_$(unit))_KIND),cpp))))

ifneq ($(TOP_TB_TOP),)
$(eval $(call add_bench,top,$(TOP_TB_TOP),$(TOP_TB_FILES),$(TOP_TB_CPP),$(TOP_TESTS),$(TOP_KNOWN_FAIL),$(or $(TOP_TB_KIND),cpp)))
endif

# Build: a failed build leaves no stamp, and its tests then report it.
define bench_rules
$(BUILD)/test/$(1)/built: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "build  $(1)"
	@if $(SIM_VERILATE) $$(BENCH_OPTIONS_$(1)) -I$(INCLUDE_DIR) \
	    --top-module $$(BENCH_TOP_$(1)) -f $$(BENCH_FILES_$(1)) $$(BENCH_CPP_$(1)) \
	    $$(call SIM_OUT_OPTIONS,$(BUILD)/test/$(1)/obj) > $$(@D)/build.log 2>&1; then \
	  touch $$@; \
	else \
	  echo "build  $(1) failed, see $$(@D)/build.log"; \
	  tail -n 20 $$(@D)/build.log; \
	fi
endef

$(foreach bench,$(BENCHES),$(eval $(call bench_rules,$(bench))))

# Run: one result line a test (status, bench, test, seed, reason, seconds).
# A test in the known-failure list is reported as such and does not fail the
# target.
#
# A run may take TEST_TIMEOUT seconds of processor time, and four times as
# long on the wall clock, so that a run slowed by a loaded machine is not
# taken for a hang.
run_limited = ulimit -S -t $(1); timeout $$(( 4 * $(1) ))
time_out    = $(if $(filter 124,$(1)),wall-clock time-out after $$(( 4 * $(2) )) s,processor time-out after $(2) s)

test_name  = $(word 1,$(subst :, ,$(1)))
test_seed  = $(or $(word 2,$(subst :, ,$(1))),1)
test_known = $(filter $(1) $(call test_name,$(1)),$(BENCH_KNOWN_$(2)))

define test_rule
$(BUILD)/test/$(1)/$(call test_name,$(2))-$(call test_seed,$(2)).result: $(BUILD)/test/$(1)/built
	@log=$$(basename $$@).log; \
	if [ ! -f $(BUILD)/test/$(1)/built ]; then \
	  rc=2; reason="testbench did not build"; \
	else \
	  start=$$$$(date +%s); \
	  ( $$(call run_limited,$(TEST_TIMEOUT)) $$(call SIM_BINARY,$(BUILD)/test/$(1)/obj) \
	    +test=$(call test_name,$(2)) +seed=$(call test_seed,$(2)) \
	    $$(call sim_seed_args,$(call test_seed,$(2))) ) > $$$$log 2>&1; \
	  rc=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	  reason=$$$$(grep -m1 '^FAIL ' $$$$log | sed 's/^FAIL [^:]*: *//'); \
	  if [ $$$$rc -eq 124 ]; then reason="$$(call time_out,124,$(TEST_TIMEOUT))"; fi; \
	  if [ $$$$rc -eq 152 ]; then reason="$$(call time_out,152,$(TEST_TIMEOUT))"; fi; \
	  if [ $$$$rc -eq 0 ] && ! grep -q '^PASS ' $$$$log; then rc=3; reason="no PASS line"; fi; \
	  if [ $$$$rc -ne 0 ] && [ -z "$$$$reason" ]; then reason="exit code $$$$rc"; fi; \
	fi; \
	if [ $$$$rc -eq 0 ]; then \
	  status=$(if $(call test_known,$(2),$(1)),FIXED,PASS); \
	else \
	  status=$(if $(call test_known,$(2),$(1)),KNOWN,FAIL); \
	fi; \
	printf '%s\t%s\t%s\t%s\t%s\t%s\n' $$$$status $(1) $(call test_name,$(2)) \
	  $(call test_seed,$(2)) "$$$$reason" "$$$${seconds:-0}" > $$@; \
	printf '%-6s %-10s %s seed=%s %s\n' $$$$status $(1) $(call test_name,$(2)) \
	  $(call test_seed,$(2)) "$$$$reason"

TEST_RESULTS += $(BUILD)/test/$(1)/$(call test_name,$(2))-$(call test_seed,$(2)).result
endef

$(foreach bench,$(BENCHES),$(foreach test,$(BENCH_TESTS_$(bench)),$(eval $(call test_rule,$(bench),$(test)))))

# Run order under make -j: the unmutated runs that the mutants wait for,
# then the long runs of dv/tb/schedule.mk, then the top-level bench, so
# that the target does not end on one long test.
-include dv/tb/schedule.mk

ifneq ($(filter mutants,$(MAKECMDGOALS)),)
MUTANT_BASELINE := $(filter $(TEST_RESULTS),$(shell $(PYTHON) dv/mutants/run.py --build $(BUILD) --print-baseline))
endif

# $(call run_order,ALL,FIRST,NEXT): those of ALL in FIRST, then in NEXT,
# then the rest, each once
run_order  = $(call first_once,$(filter $(1),$(2) $(3)) $(1))
first_once = $(if $(1),$(firstword $(1)) $(call first_once,$(filter-out $(firstword $(1)),$(1))))

TEST_FIRST := $(MUTANT_BASELINE) $(patsubst %,$(BUILD)/test/%.result,$(LONG_RUNS))
TEST_ORDER := $(call run_order,$(TEST_RESULTS),$(TEST_FIRST),$(filter $(BUILD)/test/top/%,$(TEST_RESULTS)))

test: $(TEST_ORDER)
	@mkdir -p $(BUILD)/test
	@if [ -z "$(TEST_RESULTS)" ]; then \
	  echo "no testbench found (dv/unit/*/unit.mk, dv/tb/top.mk)"; \
	  echo "0 passed, 1 failed" | tee $(BUILD)/test/summary.txt; exit 1; \
	fi
	@for result in $(TEST_RESULTS); do \
	  log=$${result%.result}.log; \
	  test -f $$log && grep -h '^METRIC ' $$log | sed "s|\$$| ($$(basename $${result%.result}))|"; \
	done > $(BUILD)/test/metrics.txt; \
	cat $(BUILD)/test/metrics.txt
	@cat $(TEST_RESULTS) | awk -F '\t' ' \
	  $$1 == "PASS" || $$1 == "FIXED" { passed++ } \
	  $$1 == "FAIL" { failed++; print "failed: " $$2 " " $$3 " seed=" $$4 ": " $$5 } \
	  $$1 == "KNOWN" { known++; print "known failure: " $$2 " " $$3 " seed=" $$4 ": " $$5 } \
	  $$1 == "FIXED" { print "passes, remove from the known failures: " $$2 " " $$3 } \
	  END { \
	    if (known) print known " known failures"; \
	    printf "%d passed, %d failed\n", passed, failed; \
	    exit (failed > 0) \
	  }' > $(BUILD)/test/summary.txt; \
	status=$$?; cat $(BUILD)/test/summary.txt; exit $$status
	@echo "=== make test passed"

# One test alone, as the mutant runner uses it: make test-one BENCH=b TEST=name:seed
test-one: $(BUILD)/test/$(BENCH)/$(call test_name,$(TEST))-$(call test_seed,$(TEST)).result
	@grep -q '^PASS' $<

# Each testbench and its tests, one line a testbench
list-tests:
	@$(foreach bench,$(BENCHES),echo "$(bench) $(BENCH_TESTS_$(bench))";)

# ============================================================================
# Coverage
# ============================================================================

# The same testbenches under Verilator, since the simulator counts no
# coverage. Line and branch figures cover rtl/ only.
define cov_rules
$(BUILD)/cov/$(1)/built: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@echo "build  $(1) for coverage"
	@if $(COV_VERILATE) $$(BENCH_OPTIONS_$(1)) $(COV_OPTIONS) -I$(INCLUDE_DIR) \
	    --top-module $$(BENCH_TOP_$(1)) -f $$(BENCH_FILES_$(1)) $$(BENCH_CPP_$(1)) \
	    $$(call SIM_OUT_OPTIONS,$(BUILD)/cov/$(1)/obj) > $$(@D)/build.log 2>&1; then \
	  touch $$@; \
	else \
	  echo "build  $(1) for coverage failed, see $$(@D)/build.log"; \
	fi
endef

define cov_run_rule
$(BUILD)/cov/$(1)/$(call test_name,$(2))-$(call test_seed,$(2)).dat: $(BUILD)/cov/$(1)/built
	@test -f $(BUILD)/cov/$(1)/built || { echo "no coverage build of $(1)"; exit 1; }
	@( $$(call run_limited,$(TEST_TIMEOUT)) $$(call SIM_BINARY,$(BUILD)/cov/$(1)/obj) \
	  +test=$(call test_name,$(2)) +seed=$(call test_seed,$(2)) +cover \
	  $$(call sim_seed_args,$(call test_seed,$(2))) $$(call cov_file_args,$$@) ) \
	  > $$(basename $$@).log 2>&1 || echo "coverage run $(1) $(2) failed"

COVERAGE_DATA += $(BUILD)/cov/$(1)/$(call test_name,$(2))-$(call test_seed,$(2)).dat
endef

$(foreach bench,$(BENCHES),$(eval $(call cov_rules,$(bench))))
$(foreach bench,$(BENCHES),$(foreach test,$(BENCH_TESTS_$(bench)),$(eval $(call cov_run_rule,$(bench),$(test)))))

# Three gates, all run before the target fails: lines and branches of rtl/
# with the exclusions of COV_EXCLUSIONS, every cover property of the
# RTL hit in some run, and every cover point of the top-level testbench.
COVERAGE_FIRST := $(patsubst %,$(BUILD)/cov/%.dat,$(LONG_RUNS))
COVERAGE_ORDER := $(call run_order,$(COVERAGE_DATA),$(COVERAGE_FIRST),$(filter $(BUILD)/cov/top/%,$(COVERAGE_DATA)))

coverage: $(COVERAGE_ORDER)
	@$(COV_MERGE) $(BUILD)/cov/coverage.info $(wildcard $(COVERAGE_DATA))
	@status=0; \
	$(PYTHON) dv/coverage/gate.py --info $(BUILD)/cov/coverage.info \
	  --exclusions $(COV_EXCLUSIONS) --minimum $(COVERAGE_MIN) --sources rtl \
	  --data $(COVERAGE_DATA) > $(BUILD)/cov/summary.txt || status=1; \
	cat $(BUILD)/cov/summary.txt; \
	cat $(BUILD)/cov/top/*.log | awk ' \
	  /^COVER / { seen = 1; count[$$2] += $$3 } \
	  END { \
	    if (!seen) { print "no cover points printed by the top-level runs"; exit 1 } \
	    for (name in count) { points++; if (count[name] == 0) { missed++; print "cover point never hit: " name } } \
	    printf "cover points %d, missed %d\n", points, missed; \
	    exit (missed > 0) \
	  }' > $(BUILD)/cov/cover_points.txt || status=1; \
	cat $(BUILD)/cov/cover_points.txt; \
	exit $$status
	@echo "=== make coverage passed"

# ============================================================================
# Structural check
# ============================================================================

elab: FORCE
	@echo "elab   $(TOP)"
	@$(ELAB_CHECK) --top $(TOP) -I $(INCLUDE_DIR) $(call elab_macros,$(MACRO_MODELS)) \
	  -f $(SYNTH_FILES)
	@echo "=== make elab passed"

# ============================================================================
# Synthesis
# ============================================================================

synth: FORCE
	@rm -rf $(BUILD)/synth
	@mkdir -p $(BUILD)/synth
	@echo "synth  $(TOP) at the period of $(SDC)"
	@$(call synth_run,$(TOP),$(SYNTH_FILES),$(SDC),$(MACRO_LIST),$(BUILD)/synth)
	@cat $(BUILD)/synth/summary.txt
	@macros=$$(awk '$$1 == "macros" { print $$2 }' $(BUILD)/synth/summary.txt); \
	if [ "$$macros" != "$(MACROS_EXPECTED)" ]; then \
	  echo "expected $(MACROS_EXPECTED) macros, found $$macros"; exit 1; \
	fi
	@failing=$$(awk '$$1 == "failing" { $$1 = ""; print }' $(BUILD)/synth/summary.txt); \
	if [ "$$failing" != " none" ]; then \
	  echo "setup slack below zero or unknown in:$${failing:- no summary line}"; exit 1; \
	fi

# ============================================================================
# Place and route
# ============================================================================

# The block is past the cell count of one layout, so each unit is laid out
# as its own top from syn/config.mk and the one SDC. UNIT picks one unit.
PNR_UNITS  := hf_bank hf_axi_port hf_diag hf_tmarch hf_scrub hf_regs
PNR_CORES  ?= 4
PNR_DIR     = $(abspath $(BUILD))/pnr
pnr_units   = $(or $(UNIT),$(PNR_UNITS))

# Every net routed, no router DRC violation, no negative setup or hold
# slack at either corner. A missing report fails the unit.
pnr: $(addprefix pnr-,$(pnr_units))
	@$(PNR_TABLE) $(addprefix $(PNR_DIR)/,$(pnr_units)) > $(PNR_DIR)/summary.txt; \
	status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# A failed flow leaves its reports missing, which the table reports.
pnr-%: FORCE
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/synth
	@echo "synth  $* at the period of $(SDC)"
	@$(call synth_run,$*,$(SYNTH_FILES),$(SDC),$(MACRO_LIST),$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/synth/stages) \
	  || echo "synth  $* failed, see $(PNR_DIR)/$*/synth/synth.log"
	@echo "pnr    $* on $(PNR_CORES) cores"
	@start=$$(date +%s); \
	cd $(PNR_DIR)/$* && $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$* \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$*.v NUM_CORES=$(PNR_CORES) \
	  > flow.log 2>&1 || echo "pnr    $* flow failed, see $(PNR_DIR)/$*/flow.log"; \
	echo "pnr    $* took $$(( $$(date +%s) - start )) s" | tee $(PNR_DIR)/$*/time.txt

# ============================================================================
# Equivalence
# ============================================================================

# Each routed unit netlist against its RTL, with the macros as black boxes
# and the inner stages of the unit's synthesis as guides. Runs after pnr.
EQUIV_DIR = $(BUILD)/equiv

equiv: $(addprefix equiv-,$(pnr_units))
	@cat $(foreach unit,$(pnr_units),$(EQUIV_DIR)/$(unit)/result) > $(EQUIV_DIR)/summary.txt 2>&1; \
	cat $(EQUIV_DIR)/summary.txt; \
	test $$(grep -c '^PASS ' $(EQUIV_DIR)/summary.txt) -eq $(words $(pnr_units))

equiv-%: FORCE
	@mkdir -p $(EQUIV_DIR)
	@echo "equiv  $* routed netlist against the RTL"
	@$(EQUIV_RUN) $* $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/synth/stages \
	  $(EQUIV_DIR)/$* $(SYNTH_FILES) $(INCLUDE_DIR) $(MACRO_LIST) dv/macros > /dev/null || true

# ============================================================================
# Gate level
# ============================================================================

# The netlist of make synth with the ASAP7 cell models. The top-level
# harness runs one test of writes, reads and corrected reads on it, with
# macro models that reach the harness array. The reset bench starts every
# register unknown, in four states, with the plain macro models.
GATE_DIR         = $(BUILD)/gate
GATE_NETLIST     = $(BUILD)/synth/$(TOP).v
GATE_CELLS       = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_MACROS      = $(addprefix dv/gate/,$(addsuffix .sv,$(MACRO_NAMES)))
GATE_CPP         = $(TOP_TB_CPP) dv/gate/macro_cells.cpp
GATE_TEST        = corrected_reads:1
GATE_RESET_TB    = dv/gate/hf_bisr_reset_tb.sv

$(GATE_NETLIST):
	@$(MAKE) --no-print-directory synth

gate: gate-test gate-reset
	@cat $(GATE_DIR)/test.result $(GATE_DIR)/reset.result > $(GATE_DIR)/summary.txt 2>&1; \
	cat $(GATE_DIR)/summary.txt; \
	test $$(grep -c '^PASS ' $(GATE_DIR)/summary.txt) -eq 2

gate-test: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@rm -f $(GATE_DIR)/test.result
	@echo "build  top-level harness on the netlist"
	@start=$$(date +%s); \
	if $(SIM_VERILATE) $(SIM_CPP_OPTIONS) $(GATE_SIM_OPTIONS) --top-module $(TOP) \
	    $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) $(GATE_CPP) -CFLAGS -I$(CURDIR)/dv/tb \
	    $(call SIM_OUT_OPTIONS,$(GATE_DIR)/obj) > $(GATE_DIR)/build.log 2>&1; then \
	  echo "build  took $$(( $$(date +%s) - start )) s"; \
	  start=$$(date +%s); \
	  $(call SIM_BINARY,$(GATE_DIR)/obj) +test=$(call test_name,$(GATE_TEST)) \
	    +seed=$(call test_seed,$(GATE_TEST)) $(call sim_seed_args,$(call test_seed,$(GATE_TEST))) \
	    > $(GATE_DIR)/test.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q '^PASS ' $(GATE_DIR)/test.log; then \
	    echo "PASS gate $(GATE_TEST) in $$seconds s" > $(GATE_DIR)/test.result; \
	  else \
	    echo "FAIL gate $(GATE_TEST) after $$seconds s: $$(grep -m1 '^FAIL ' $(GATE_DIR)/test.log || echo exit code $$rc)" \
	      > $(GATE_DIR)/test.result; \
	  fi; \
	else \
	  echo "FAIL gate $(GATE_TEST): harness did not build, see $(GATE_DIR)/build.log" > $(GATE_DIR)/test.result; \
	fi; \
	cat $(GATE_DIR)/test.result

gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@rm -f $(GATE_DIR)/reset.result
	@echo "sim    netlist from unknown registers through reset"
	@start=$$(date +%s); \
	$(GATE_RUN) rtl/pkg/hf_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) $(MACRO_MODELS) $(GATE_RESET_TB) \
	  --top hf_bisr_reset_tb > $(GATE_DIR)/reset.log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q '^PASS ' $(GATE_DIR)/reset.log; then \
	  echo "PASS gate reset_x in $$seconds s" > $(GATE_DIR)/reset.result; \
	else \
	  echo "FAIL gate reset_x after $$seconds s: $$(grep -m1 -E '^FAIL |rror' $(GATE_DIR)/reset.log || echo exit code $$rc)" \
	    > $(GATE_DIR)/reset.result; \
	fi; \
	cat $(GATE_DIR)/reset.result

# ============================================================================
# Mutants
# ============================================================================

# Every row of the table runs. The unmutated runs of the mutants' tests are
# those of make test, built and run once for both targets.
mutants: $(MUTANT_BASELINE) FORCE
	@$(PYTHON) dv/mutants/run.py --build $(BUILD) --timeout $(MUTANT_TIMEOUT) --shared-baseline --whole-table
	@echo "=== make mutants passed"

# ============================================================================
# Protocol models
# ============================================================================

# The model target and its checks live in the model's own make file.
-include dv/model/model.mk

ifeq ($(wildcard dv/model/model.mk),)
model: FORCE
	@echo "dv/model/model.mk is missing"; exit 1
endif

# ============================================================================
# Formal proofs
# ============================================================================

# The proofs and the formal target live in their own make file.
-include dv/formal/formal.mk

ifeq ($(wildcard dv/formal/formal.mk),)
formal: FORCE
	@echo "dv/formal/formal.mk is missing"; exit 1
endif

# ============================================================================
# Housekeeping
# ============================================================================

clean:
	rm -rf $(BUILD)

FORCE:
