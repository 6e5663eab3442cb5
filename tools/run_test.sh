#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# run_test.sh  Build and run one test in Poppy or Verilator
# ---------------------------------------------------------------------------

set -euo pipefail

BUILD_DIR=${BUILD_DIR:-build}
[[ $BUILD_DIR == /* ]] || BUILD_DIR=$PWD/$BUILD_DIR
TEST_TIMEOUT=${TEST_TIMEOUT:-600}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-900}
VERILATOR=${VERILATOR:-verilator}
VERILATOR_BUILD_JOBS=${VERILATOR_BUILD_JOBS:-2}
POPPY=${POPPY:-poppy}
PYTHON=${PYTHON:-python3}

VERILATOR_FLAGS=(--binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique
  --top-module tb)
VERILATOR_RUN_FLAGS=(+verilator+rand+reset+2)

# Line, branch and covergroup data of every Verilator run, the testbench and
# macro models left out by tools/coverage.vlt. TB_COVERAGE lets a testbench
# write its data before it stops with $fatal.
COVERAGE=${COVERAGE:-1}
if [[ $COVERAGE == 1 ]]; then
  VERILATOR_FLAGS+=(--coverage-line --coverage-user +define+TB_COVERAGE tools/coverage.vlt)
fi

# Poppy prints ERROR and FATAL, Verilator %Error and %Fatal.
FAIL_PATTERN='TEST FAILED|Error|ERROR|FATAL|Fatal|[Aa]ssertion failed'

die() {
  echo "run_test.sh: $*" >&2
  exit 2
}

# ---------------------------------------------------------------------------
# Test layout
# ---------------------------------------------------------------------------
# Paths are relative to the repository root, the current folder. A unit test
# lives in dv/unit/TEST, and tb.NAME is a top-level test of dv/tb.
describe() {
  local test=$1
  if [[ $test == tb || $test == tb.* ]]; then
    top_name=${test#tb}
    top_name=${top_name#.}
    file_list=dv/tb/files.f
    obj_name=tb
    test_args=("+test=$top_name")
  else
    top_name=
    file_list=dv/unit/$test/files.f
    obj_name=$test
    test_args=()
  fi
  gen_dir=$BUILD_DIR/test/gen/$test
}

# A failing generator fails its test in the summary and leaves the others running.
do_gen() {
  local test=$1
  describe "$test"
  local generator=()
  rm -rf "$gen_dir"
  mkdir -p "$gen_dir"
  if [[ -n $top_name ]]; then
    [[ -f dv/model/gen_case.py ]] && generator=(dv/model/gen_case.py "$top_name")
  elif [[ -f dv/unit/$test/gen.py ]]; then
    generator=("dv/unit/$test/gen.py")
  fi
  if [[ ${#generator[@]} -eq 0 ]]; then
    echo PASS > "$gen_dir/done"
  elif timeout "$TEST_TIMEOUT" "$PYTHON" "${generator[@]}" "$gen_dir" > "$gen_dir/gen.log" 2>&1; then
    echo PASS > "$gen_dir/done"
  else
    echo NOGEN > "$gen_dir/done"
  fi
}

# ---------------------------------------------------------------------------
# Verilator build, one per test (or one for all top-level tests)
# ---------------------------------------------------------------------------
do_build() {
  local sim=$1 test=$2
  describe "$test"
  local obj_dir=$BUILD_DIR/obj/$sim/$obj_name
  mkdir -p "$obj_dir"
  rm -f "$obj_dir/status"
  if [[ ! -f $file_list ]]; then
    echo "no file list $file_list for test $test" > "$obj_dir/build.log"
    echo NOBUILD > "$obj_dir/status"
    return 0
  fi
  case $sim in
    verilator)
      if command -v ccache > /dev/null; then
        export OBJCACHE=ccache
        export CCACHE_DIR=${CCACHE_DIR:-$BUILD_DIR/ccache}
      fi
      if timeout "$BUILD_TIMEOUT" "$VERILATOR" "${VERILATOR_FLAGS[@]}" -j "$VERILATOR_BUILD_JOBS" \
        -Mdir "$obj_dir" -f "$file_list" > "$obj_dir/build.log" 2>&1; then
        echo PASS > "$obj_dir/status"
      else
        echo NOBUILD > "$obj_dir/status"
      fi
      ;;
    poppy)
      echo PASS > "$obj_dir/status"
      ;;
    *) die "unknown simulator $sim" ;;
  esac
}

# ---------------------------------------------------------------------------
# One seed
# ---------------------------------------------------------------------------
do_run() {
  local sim=$1 test=$2 seed=$3
  describe "$test"
  local obj_dir=$BUILD_DIR/obj/$sim/$obj_name
  local run_dir=$BUILD_DIR/test/$sim/$test/$seed
  local log=$run_dir/run.log
  local plusargs=("${test_args[@]}" "+build=$gen_dir" "+run=$run_dir")
  local rc=0 status

  rm -rf "$run_dir"
  mkdir -p "$run_dir"

  if [[ $(cat "$gen_dir/done" 2> /dev/null) != PASS ]]; then
    cp "$gen_dir/gen.log" "$log" 2> /dev/null || echo "no generator output in $gen_dir" > "$log"
    echo FAIL > "$run_dir/status"
    return 0
  fi

  if [[ $(cat "$obj_dir/status" 2> /dev/null) != PASS ]]; then
    cp "$obj_dir/build.log" "$log" 2> /dev/null || echo "no build in $obj_dir" > "$log"
    echo NOBUILD > "$run_dir/status"
    return 0
  fi

  case $sim in
    verilator)
      timeout "$TEST_TIMEOUT" "$obj_dir/Vtb" "${VERILATOR_RUN_FLAGS[@]}" "+verilator+seed+$seed" \
        "+verilator+coverage+file+$run_dir/coverage.dat" "${plusargs[@]}" > "$log" 2>&1 || rc=$?
      ;;
    poppy)
      timeout "$TEST_TIMEOUT" "$POPPY" sim -f "$file_list" --top tb --seed "$seed" \
        --status "$run_dir/poppy.status" "${plusargs[@]}" > "$log" 2>&1 || rc=$?
      if [[ $(head -n 1 "$run_dir/poppy.status" 2> /dev/null) == refused ]]; then
        echo NOBUILD > "$run_dir/status"
        return 0
      fi
      ;;
    *) die "unknown simulator $sim" ;;
  esac

  if [[ $rc -eq 124 ]]; then
    status=TIMEOUT
  elif [[ $rc -eq 0 ]] && grep -q 'TEST PASSED' "$log" && ! grep -Eq "$FAIL_PATTERN" "$log"; then
    status=PASS
  else
    status=FAIL
  fi

  # A generator that leaves a file named check asks for a model check of
  # what the run wrote, and a check that fails or cannot run fails the test.
  if [[ $status == PASS && -n $top_name && -f $gen_dir/check ]]; then
    if ! timeout "$TEST_TIMEOUT" "$PYTHON" dv/model/check_case.py "$top_name" "$gen_dir" \
      "$run_dir" >> "$log" 2>&1; then
      echo "TEST FAILED in the model check" >> "$log"
      status=FAIL
    fi
  fi
  echo "$status" > "$run_dir/status"
}

case ${1:-} in
  gen) do_gen "${2:?test}" ;;
  build) do_build "${2:?simulator}" "${3:?test}" ;;
  run) do_run "${2:?simulator}" "${3:?test}" "${4:?seed}" ;;
  *) die "usage: run_test.sh gen TEST | build SIM TEST | run SIM TEST SEED" ;;
esac
