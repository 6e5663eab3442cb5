#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# gates.sh  Top-level tests on a netlist in Poppy
# ---------------------------------------------------------------------------

set -euo pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
BUILD_DIR=${BUILD_DIR:-build}
[[ $BUILD_DIR == /* ]] || BUILD_DIR=$PWD/$BUILD_DIR
POPPY=${POPPY:-poppy}
PYTHON=${PYTHON:-python3}
GATES_NETLIST=${GATES_NETLIST:-$BUILD_DIR/synth/wgx_dsa/wgx_dsa.v}
GATES_TIMEOUT=${GATES_TIMEOUT:-5400}
GATES_THREADS=${GATES_THREADS:-2}
FILE_LIST=dv/gates/files.f

# The pass rule of tools/run_test.sh
FAIL_PATTERN='TEST FAILED|Error|ERROR|FATAL|Fatal|[Aa]ssertion failed'

usage() {
  cat >&2 << 'EOF'
usage: tools/gates.sh TEST...

Runs top-level tests of dv/tb/tests.txt on the netlist GATES_NETLIST
(build/synth/wgx_dsa/wgx_dsa.v) with the ASAP7 cell models, from unknown
values in every register. Each test runs its first seed of tests.txt, and the
testbench, checks and pass rule are those of the RTL runs.

Environment: GATES_NETLIST, GATES_TIMEOUT (5400 s a test), GATES_THREADS (2).
Exit status: 0 every test passed, 1 otherwise.
EOF
  exit 2
}

fail() {
  echo "gates: $*" >&2
  echo "gates: FAIL (did not run)" >&2
  exit 1
}

[[ $# -ge 1 ]] || usage
cd "$ROOT"
command -v "$POPPY" > /dev/null || fail "$POPPY is not on PATH"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
[[ -s $GATES_NETLIST ]] || fail "no netlist $GATES_NETLIST, run make synth first"

cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=()
for model in "$cell_dir"/*RVT*.v "$cell_dir/empty.v"; do
  [[ -f $model ]] || fail "no cell model $model"
  cell_models+=(-v "$model")
done

first_seed() {
  sed -e 's/#.*//' dv/tb/tests.txt | awk -v name="$1" '$1 == name { print (NF > 1 ? $2 : 1); found = 1 }
    END { exit !found }'
}

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
# Timing checks and paths of the cell models are off, and no register is
# given a start value, so every flip-flop and macro word starts unknown.
failed=0
summary=$BUILD_DIR/gates/summary.txt
mkdir -p "$BUILD_DIR/gates"
: > "$summary"

for test in "$@"; do
  seed=$(first_seed "$test") || fail "$test is not listed in dv/tb/tests.txt"
  gen_dir=$BUILD_DIR/test/gen/tb.$test
  run_dir=$BUILD_DIR/gates/$test/$seed
  log=$run_dir/run.log
  rm -rf "$run_dir"
  mkdir -p "$run_dir"

  tools/run_test.sh gen "tb.$test"
  start=$SECONDS
  rc=0
  if [[ $(cat "$gen_dir/done" 2> /dev/null) != PASS ]]; then
    cp "$gen_dir/gen.log" "$log" 2> /dev/null || echo "no generator output in $gen_dir" > "$log"
    status=FAIL
  else
    timeout "$GATES_TIMEOUT" "$POPPY" sim -f "$FILE_LIST" "$GATES_NETLIST" "${cell_models[@]}" \
      -nospecify --threads "$GATES_THREADS" --top tb --seed "$seed" --status "$run_dir/poppy.status" \
      "+test=$test" "+build=$gen_dir" "+run=$run_dir" > "$log" 2>&1 || rc=$?
    if [[ $rc -eq 124 ]]; then
      status=TIMEOUT
    elif [[ $(head -n 1 "$run_dir/poppy.status" 2> /dev/null) == refused ]]; then
      status=NOBUILD
    elif [[ $rc -eq 0 ]] && grep -q 'TEST PASSED' "$log" && ! grep -Eq "$FAIL_PATTERN" "$log"; then
      status=PASS
    else
      status=FAIL
    fi
  fi

  if [[ $status == PASS && -f $gen_dir/check ]]; then
    if ! timeout "$GATES_TIMEOUT" "$PYTHON" dv/model/check_case.py "$test" "$gen_dir" \
      "$run_dir" >> "$log" 2>&1; then
      echo "TEST FAILED in the model check" >> "$log"
      status=FAIL
    fi
  fi

  echo "$status" > "$run_dir/status"
  echo "tb.$test/$seed $status $((SECONDS - start)) s" | tee -a "$summary"
  [[ $status == PASS ]] || failed=1
done

if [[ $failed -ne 0 ]]; then
  echo "gates: FAIL"
  exit 1
fi
echo "gates: PASS"
