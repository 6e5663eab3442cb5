#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# pnr.sh  Layout of one synthesized top with laypnr
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
LAYPNR=${LAYPNR:-laypnr}
PNR_CONFIG=${PNR_CONFIG:-syn/config.mk}
PNR_JOBS=${PNR_JOBS:-4}
PNR_TIMEOUT=${PNR_TIMEOUT:-5400}

usage() {
  cat >&2 << 'EOF'
usage: tools/pnr.sh TOP FILELIST OUTDIR

Lays out the netlist build/synth/TOP/TOP.v with OpenROAD-flow-scripts and
laypnr, from floorplan to GDS, and times the routed design at the WC and BC
corners. The netlist is synthesized first when it is missing. Paths count
from the repository root.

Environment: PNR_CONFIG (syn/config.mk), PNR_JOBS (4), PNR_TIMEOUT (5400 s),
PNR_FLOW_ARGS (further VARIABLE=VALUE words for the flow), PNR_RESUME (1 goes
on from the stages of an earlier run in OUTDIR).
Exit status: 0 every target met, 1 a target missed, 2 the layout did not run.
EOF
  exit 2
}

fail() {
  echo "pnr: $*" >&2
  echo "pnr: FAIL (did not run)" >&2
  exit 2
}

[[ $# -eq 3 ]] || usage
top=$1
file_list=$2
out_dir=$3

cd "$ROOT"
command -v "$LAYPNR" > /dev/null || fail "$LAYPNR is not on PATH"
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not hold OpenROAD-flow-scripts"
[[ -f $PNR_CONFIG ]] || fail "no layout settings $PNR_CONFIG"

netlist=build/synth/$top/$top.v
platform_dir=$FLOW_HOME/platforms/asap7
work_home=$ROOT/$out_dir
results_dir=$work_home/results/asap7/$top/base

# ---------------------------------------------------------------------------
# Netlist
# ---------------------------------------------------------------------------
# Synthesis that misses the clock still writes its netlist, and the layout
# is judged on its own figures.
if [[ ! -s $netlist ]]; then
  rc=0
  tools/synth.sh "$top" "$file_list" "build/synth/$top" > /dev/null 2>&1 || rc=$?
  [[ $rc -le 1 && -s $netlist ]] || fail "synthesis of $top left no netlist $netlist"
fi

# ---------------------------------------------------------------------------
# Flow
# ---------------------------------------------------------------------------
# A resumed run keeps the stages that are done. Make is told that the
# netlist is old, because otherwise it redoes every stage.
read -r -a flow_args <<< "${PNR_FLOW_ARGS:-}"
if [[ ${PNR_RESUME:-0} == 1 && -s $results_dir/1_2_yosys.v ]]; then
  flow_args+=(-o "$results_dir/1_2_yosys.v" -o "$results_dir/1_2_yosys.sdc")
else
  rm -rf "$work_home"
fi
mkdir -p "$work_home"

# The flow runs in series. Jobs handed down from a parallel make would race
# its rules for side products of other steps and pass the PNR_JOBS limit.
unset MAKEFLAGS MFLAGS

flow=(make -j1 -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$ROOT/$PNR_CONFIG" "WORK_HOME=$work_home"
  "DESIGN_NAME=$top" "SYNTH_NETLIST_FILES=$ROOT/$netlist" "NUM_CORES=$PNR_JOBS"
  "OPENROAD_EXE=$(command -v "$LAYPNR")" "${flow_args[@]}")

printf '%s\n' "${flow[*]}" > "$work_home/flow.cmd"
start=$SECONDS
flow_rc=0
timeout "$PNR_TIMEOUT" "${flow[@]}" finish >> "$work_home/flow.log" 2>&1 || flow_rc=$?
echo "flow $((SECONDS - start)) s, exit $flow_rc" >> "$work_home/times.txt"
if [[ $flow_rc -ne 0 ]]; then
  grep -E '^\[?(ERROR|Error)|Error [0-9]+' "$work_home/flow.log" | head -10 >&2 || true
  echo "pnr: the flow ended with exit $flow_rc, see $out_dir/flow.log" >&2
fi

# ---------------------------------------------------------------------------
# Sign-off timing per corner
# ---------------------------------------------------------------------------
for corner in WC BC; do
  lib_files=$("${flow[@]}" --no-print-directory "print-${corner}_LIB_FILES" | sed -n "s/^${corner}_LIB_FILES: //p")
  [[ -n $lib_files ]] || fail "the flow gives no ${corner}_LIB_FILES"
  start=$SECONDS
  SIGNOFF_CORNER=$corner SIGNOFF_LIB_FILES=$lib_files RESULTS_DIR=$results_dir \
    PLATFORM_DIR=$platform_dir timeout "$PNR_TIMEOUT" "$LAYPNR" -exit syn/signoff.tcl \
    > "$work_home/signoff_$corner.log" 2>&1 || echo "pnr: sign-off at $corner failed" >&2
  echo "signoff $corner $((SECONDS - start)) s" >> "$work_home/times.txt"
done

# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
rc=0
python3 tools/pnr_report.py --check "$work_home" "$top" > "$work_home/report.txt" || rc=$?
cat "$work_home/report.txt"
cat "$work_home/times.txt"
[[ $flow_rc -eq 0 || $rc -ne 0 ]] || rc=1
exit "$rc"
