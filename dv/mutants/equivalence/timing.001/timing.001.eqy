# Run from the repository root:
#   eqy -f -d build/eqy/timing.001 dv/mutants/equivalence/timing.001/timing.001.eqy

# The mutant changes only the first compare of the level sort, so both sides
# keep just the sixteen level registers as outputs. Every other output is the
# same text in both copies and reads the levels only, and its cone holds the
# Mueller-Muller products, which the SAT strategy cannot close in time.
[gold]
read_slang --ignore-assertions --top wgx_timing_ted rtl/common/wgx_pkg.sv rtl/timing/wgx_timing_ted.sv
prep -top wgx_timing_ted
memory_map
opt_clean
expose w:level_r*
delete -port o:o_mm o:o_noisy o:o_valid
opt_clean -purge

[gate]
! dv/mutants/equivalence/mutate.sh timing.001 build/eqy/gate/timing.001
read_slang --ignore-assertions --top wgx_timing_ted rtl/common/wgx_pkg.sv build/eqy/gate/timing.001/wgx_timing_ted.sv
prep -top wgx_timing_ted
memory_map
opt_clean
expose w:level_r*
delete -port o:o_mm o:o_noisy o:o_valid
opt_clean -purge

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
