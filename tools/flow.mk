# ---------------------------------------------------------------------------
# flow.mk  Tool commands and options of the build flow
# ---------------------------------------------------------------------------

# Simulators
export POPPY     := poppy
export VERILATOR := verilator
SIMULATORS       := poppy verilator
RUN_TEST         := tools/run_test.sh

# Coverage of the Verilator runs: COVERAGE=0 builds without it
export COVERAGE  ?= 1
VERILATOR_COVERAGE := verilator_coverage
COVERAGE_REPORT  := tools/coverage_report.py --merge $(VERILATOR_COVERAGE)

# Lint
# slang calls a width cast useless where it changes nothing for the
# parameters at hand, although other parameters need it, so that check is off.
VERILATOR_LINT   := $(VERILATOR) --lint-only --quiet -Wall
SLANG            := slang
SLANG_FLAGS      := -Wextra -Wno-useless-cast -Werror
FORMAT_CHECK     := verible-verilog-format --verify
FORMAT           := verible-verilog-format --inplace

# Synthesis lint refuses latches, loops, undriven and multiply driven nets.
# The macro models are trusted files, so their bodies are not judged.
SYNTH_LINT       := gatesyn lint
SYNTH_LINT_FLAGS := --rules chip --no-latches
SYNTH_LINT_OURS   = $(foreach model,$(1),--ours $(model))

# Synthesis and timing of one top
SYNTH          := tools/synth.sh

# Layout, sign-off figures, equivalence and gate-level tests
PNR              := tools/pnr.sh
PNR_REPORT       := python3 tools/pnr_report.py
EQUIVALENCE      := tools/eqcheck.sh
GATES            := tools/gates.sh

# Formal
SBY              := sby

# Mutants
MUTANTS          := scripts/mutants.sh

# Commands that lint, test and elab need
REQUIRED_TOOLS   := $(POPPY) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) verible-verilog-format gatesyn python3 timeout shuf
