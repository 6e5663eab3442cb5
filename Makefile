# ---------------------------------------------------------------------------
# Makefile  Lint, test and check targets of wgx_dsa
# ---------------------------------------------------------------------------

include tools/flow.mk

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
JOBS        ?= $(shell nproc)
MAKEFLAGS   += --jobs=$(JOBS) --output-sync=target --no-print-directory

BUILD       ?= build
export BUILD_DIR := $(BUILD)

# ---------------------------------------------------------------------------
# Sources
# ---------------------------------------------------------------------------
TOP          := wgx_dsa
DSA_LIST     := rtl/wgx_dsa.f
UNITS        := $(shell sed -n 's|^-f rtl/\([^/]*\)/.*|\1|p' $(DSA_LIST))
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
MACRO_LIBS   := $(addprefix -v ,$(MACRO_MODELS))
RTL_SOURCES  := $(sort $(shell find rtl -name '*.sv'))
WAIVERS      := $(wildcard rtl/lint_waivers.vlt)

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
# A run is SIMULATOR/TEST/SEED. Top-level tests are named tb.NAME.
SIM        ?= $(SIMULATORS)
UNIT_TESTS := $(sort $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/)))
unit_seeds  = $(or $(shell sed -e 's/\#.*//' dv/unit/$(1)/seeds 2> /dev/null),1)
UNIT_RUNS  := $(foreach test,$(UNIT_TESTS),$(foreach seed,$(call unit_seeds,$(test)),$(test)/$(seed)))
TOP_RUNS   := $(shell test -f dv/tb/tests.txt && \
                sed -e 's/\#.*//' dv/tb/tests.txt | \
                awk 'NF == 1 { print "tb." $$1 "/1" } NF > 1 { for (i = 2; i <= NF; i++) print "tb." $$1 "/" $$i }')

runs_in     = $(foreach sim,$(SIM),$(addprefix $(sim)/,$(1)))
status_of   = $(addprefix $(BUILD)/test/,$(addsuffix /status,$(1)))
run_word    = $(word $(2),$(subst /, ,$(1)))
object_of   = $(if $(filter tb tb.%,$(1)),tb,$(1))

ALL_RUNS   := $(call runs_in,$(UNIT_RUNS) $(TOP_RUNS))

# Long runs are top-level tests kept out of make test, listed in dv/tb/longrun.txt
LONG_RUNS  := $(shell test -f dv/tb/longrun.txt && \
                sed -e 's/\#.*//' dv/tb/longrun.txt | \
                awk 'NF == 1 { print "tb." $$1 "/1" } NF > 1 { for (i = 2; i <= NF; i++) print "tb." $$1 "/" $$i }')

ifdef T
ONE_UNIT_RUNS := $(call runs_in,$(if $(SEED),$(T)/$(SEED),$(filter $(T)/%,$(UNIT_RUNS))))
ONE_TOP_RUNS  := $(call runs_in,$(if $(SEED),tb.$(T)/$(SEED),$(filter tb.$(T)/%,$(TOP_RUNS) $(LONG_RUNS))))
endif

.PHONY: synth all lint lint-verilator lint-slang lint-format format test test-unit test-top elab formal \
        longrun coverage coverage-report model mutants mutant-draw tools-check clean FORCE
.SECONDEXPANSION:

all: lint test elab

# ---------------------------------------------------------------------------
# Lint
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@failed=0; \
	echo "lint: Verilator on $(DSA_LIST)"; \
	$(VERILATOR_LINT) $(WAIVERS) -f $(DSA_LIST) $(MACRO_LIBS) --top-module $(TOP) || failed=1; \
	for unit in $(filter-out top,$(UNITS)); do \
	  echo "lint: Verilator on unit $$unit"; \
	  $(VERILATOR_LINT) -Wno-MULTITOP $(WAIVERS) $$([ $$unit = common ] && echo -f rtl/common/common.f || \
	    echo -f rtl/common/common.f -f rtl/$$unit/$$unit.f) $(MACRO_LIBS) || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint-verilator: FAIL"; exit 1; fi; echo "lint-verilator: PASS"

lint-slang:
	@failed=0; \
	echo "lint: slang on $(DSA_LIST)"; \
	$(SLANG) $(SLANG_FLAGS) -q --top $(TOP) -f $(DSA_LIST) $(MACRO_LIBS) || failed=1; \
	for unit in $(filter-out top,$(UNITS)); do \
	  echo "lint: slang on unit $$unit"; \
	  $(SLANG) $(SLANG_FLAGS) -q $$([ $$unit = common ] && echo -f rtl/common/common.f || \
	    echo -f rtl/common/common.f -f rtl/$$unit/$$unit.f) $(MACRO_LIBS) || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint-slang: FAIL"; exit 1; fi; echo "lint-slang: PASS"

lint-format:
	@failed=0; \
	for file in $(RTL_SOURCES); do \
	  $(FORMAT_CHECK) $$file > /dev/null 2>&1 || { echo "lint-format: $$file needs formatting"; failed=1; }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint-format: FAIL"; exit 1; fi; echo "lint-format: PASS"

format:
	$(FORMAT) $(RTL_SOURCES)

# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------
test: $(call status_of,$(ALL_RUNS))
	@$(if $(TOP_RUNS),,echo "test: no top-level tests exist, dv/tb/tests.txt is absent or empty")
	@tools/test_summary.sh $(ALL_RUNS)

test-unit: $(call status_of,$(ONE_UNIT_RUNS))
	@$(if $(T),,echo "test-unit: give the test as T=NAME"; exit 1)
	@tools/test_summary.sh $(ONE_UNIT_RUNS)

test-top: $(call status_of,$(ONE_TOP_RUNS))
	@$(if $(T),,echo "test-top: give the test as T=NAME"; exit 1)
	@tools/test_summary.sh $(ONE_TOP_RUNS)

$(BUILD)/test/%/status: FORCE \
    $$(BUILD)/obj/$$(call run_word,$$*,1)/$$(call object_of,$$(call run_word,$$*,2))/status \
    $$(BUILD)/test/gen/$$(call run_word,$$*,2)/done
	@$(RUN_TEST) run $(call run_word,$*,1) $(call run_word,$*,2) $(call run_word,$*,3)
	@echo "$* $$(cat $@)"

$(BUILD)/obj/%/status: FORCE
	@$(RUN_TEST) build $(call run_word,$*,1) $(call run_word,$*,2)

$(BUILD)/test/gen/%/done: FORCE
	@$(RUN_TEST) gen $*

# ---------------------------------------------------------------------------
# Long runs
# ---------------------------------------------------------------------------
LONG_TIMEOUT ?= 7200

longrun: export TEST_TIMEOUT = $(LONG_TIMEOUT)
longrun: $(call status_of,$(call runs_in,$(LONG_RUNS)))
	@$(if $(LONG_RUNS),,echo "longrun: FAIL, dv/tb/longrun.txt lists no test"; exit 1)
	@tools/test_summary.sh $(call runs_in,$(LONG_RUNS))

# ---------------------------------------------------------------------------
# Coverage
# ---------------------------------------------------------------------------
# The Verilator runs of the test lists write the data, so coverage shares
# them with test. coverage-report merges what an earlier run left.
COVERAGE_RUNS     := $(addprefix verilator/,$(UNIT_RUNS) $(TOP_RUNS))
COVERAGE_TARGETS  := --line-total 95 --branch-total 90 --unit-min 85

coverage: $(call status_of,$(COVERAGE_RUNS))
	@$(if $(filter 1,$(COVERAGE)),,echo "coverage: FAIL, the runs were built with COVERAGE=$(COVERAGE)"; exit 1)
	@$(COVERAGE_REPORT) --build $(BUILD) $(COVERAGE_TARGETS) $(COVERAGE_RUNS)

coverage-report:
	@$(COVERAGE_REPORT) --build $(BUILD) $(COVERAGE_TARGETS) $(COVERAGE_RUNS)

# ---------------------------------------------------------------------------
# Synthesis lint
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@if $(SYNTH_LINT) --top $(TOP) $(SYNTH_LINT_FLAGS) $(call SYNTH_LINT_OURS,$(MACRO_MODELS)) \
	    -f $(DSA_LIST) > $(BUILD)/elab/lint.log 2>&1; then \
	  echo "elab: PASS"; \
	else \
	  cat $(BUILD)/elab/lint.log; echo "elab: FAIL, see $(BUILD)/elab/lint.log"; exit 1; \
	fi

# ---------------------------------------------------------------------------
# Formal, model and mutants
# ---------------------------------------------------------------------------
FORMAL_NAMES   := $(foreach dir,$(wildcard dv/formal/*/),$(if $(wildcard $(dir)$(notdir $(dir:/=)).sby),$(notdir $(dir:/=))))
FORMAL_TIMEOUT ?= 1800
FORMAL_FIRST   := dma detector repack checker
formal_tasks    = $(or $(shell awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF && $$1 !~ /^\#/ { print $$1 }' \
                    dv/formal/$(1)/$(1).sby),all)
FORMAL_ORDER   := $(filter $(FORMAL_NAMES),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_NAMES))
FORMAL_RUNS    := $(foreach name,$(FORMAL_ORDER),$(addprefix $(name)/,$(call formal_tasks,$(name))))

formal: $(addprefix $(BUILD)/formal/,$(addsuffix /status,$(FORMAL_RUNS)))
	@$(if $(FORMAL_NAMES),,echo "formal: FAIL, no proof exists under dv/formal"; exit 1)
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  status=$$(cat $(BUILD)/formal/$$run/status); \
	  printf 'formal %-24s %6s s  %s\n' $$run "$$(cat $(BUILD)/formal/$$run/seconds)" "$$status"; \
	  [ "$$status" = PASS ] || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: FAIL"; exit 1; fi; echo "formal: PASS"

# One sby task a target, so that make runs the tasks side by side. Any
# result but a pass, an undecided or timed-out task included, fails.
$(BUILD)/formal/%/status: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@name=$(word 1,$(subst /, ,$*)); task=$(word 2,$(subst /, ,$*)); start=$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) $(SBY) -f -j 1 -d $(@D)/work dv/formal/$$name/$$name.sby \
	     $$([ $$task = all ] || echo $$task) > $(@D)/sby.log 2>&1; \
	then echo PASS > $@; else echo "FAIL, see $(@D)/sby.log" > $@; fi; \
	echo $$(( $$(date +%s) - start )) > $(@D)/seconds

model:
	@if python3 -c 'import pytest' 2> /dev/null; then \
	  python3 -m pytest -q dv/model; \
	elif [ -f dv/model/selftest.py ]; then \
	  python3 dv/model/selftest.py; \
	else \
	  echo "model: FAIL, neither pytest nor dv/model/selftest.py is available"; exit 1; \
	fi

# ---------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------
# Each unit top with its list, then the whole instance. A missed clock fails.
SYNTH_TOPS := wgx_csr:rtl/csr/csr.f wgx_cmd_queue:rtl/csr/csr.f wgx_cmd_ctrl:rtl/csr/csr.f \
              wgx_dma:rtl/dma/dma.f wgx_frontend:rtl/frontend/frontend.f \
              wgx_timing:rtl/timing/timing.f wgx_repack:rtl/repack/repack.f \
              wgx_equalizer:rtl/equalizer/equalizer.f wgx_detector:rtl/detector/detector.f \
              wgx_sync:rtl/checker/checker.f wgx_checker:rtl/checker/checker.f \
              wgx_stats:rtl/stats/stats.f wgx_averager:rtl/averager/averager.f \
              wgx_capture:rtl/capture/capture.f wgx_stream:rtl/stream/stream.f \
              wgx_histo:rtl/histo/histo.f wgx_dsa:$(DSA_LIST)

synth:
	@failed=0; \
	for pair in $(SYNTH_TOPS); do \
	  top=$${pair%%:*}; list=$${pair#*:}; \
	  $(SYNTH) $$top $$list $(BUILD)/synth/$$top > /dev/null 2>&1 || failed=1; \
	  grep -m1 -i "slack" $(BUILD)/synth/$$top/report.txt 2> /dev/null | sed "s/^/$$top: /" || \
	    echo "$$top: no report"; \
	done; \
	if [ $$failed -ne 0 ]; then echo "synth: FAIL"; exit 1; fi; echo "synth: PASS"

mutants:
	@$(MUTANTS) run

mutant-draw:
	@$(MUTANTS) draw $(UNIT) $(N) $(if $(SINCE),--since $(SINCE))

tools-check:
	@missing=0; \
	for tool in $(REQUIRED_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "tools-check: $$tool is not installed"; missing=1; }; \
	done; \
	if [ $$missing -ne 0 ]; then exit 1; fi; echo "tools-check: PASS"

clean:
	rm -rf $(BUILD)

FORCE:

# ---------------------------------------------------------------------------
# Layout, equivalence and gate-level tests
# ---------------------------------------------------------------------------
# PNR_TOP is any top of SYNTH_TOPS, and its file list is taken from there.
PNR_TOP    ?= $(TOP)
PNR_LIST   := $(patsubst $(PNR_TOP):%,%,$(filter $(PNR_TOP):%,$(SYNTH_TOPS)))
PNR_DIR    := $(BUILD)/pnr/$(PNR_TOP)
ROUTED     := $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v
GATE_TESTS ?= measure_basic stream_bits_only scope_near_full np_measure_basic
# EQ_ROUTED=0 proves the synthesized netlist alone, for a top without layout.
EQ_ROUTED  ?= 1

.PHONY: pnr pnr-report eqcheck gates

pnr:
	@$(if $(PNR_LIST),,echo "pnr: $(PNR_TOP) is not a top of SYNTH_TOPS"; exit 1)
	@$(PNR) $(PNR_TOP) $(PNR_LIST) $(PNR_DIR)

pnr-report:
	@$(PNR_REPORT) --check $(PNR_DIR) $(PNR_TOP)

eqcheck:
	@$(if $(PNR_LIST),,echo "eqcheck: $(PNR_TOP) is not a top of SYNTH_TOPS"; exit 1)
	@$(EQUIVALENCE) $(PNR_TOP) $(PNR_LIST) $(BUILD)/eqcheck/$(PNR_TOP) $(if $(filter 1,$(EQ_ROUTED)),$(ROUTED))

gates:
	@$(GATES) $(GATE_TESTS)
