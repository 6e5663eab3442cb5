#!/usr/bin/env bash
# ---------------------------------------------------------------------------
# test_summary.sh  Summary of test results against known failures
# ---------------------------------------------------------------------------

set -euo pipefail

BUILD_DIR=${BUILD_DIR:-build}
KNOWN_FAILURES=${KNOWN_FAILURES:-dv/known_failures.txt}

# Known failures, one a line as TEST SIMULATOR REASON, with * for both
declare -A reason_of
if [[ -f $KNOWN_FAILURES ]]; then
  while read -r test sim reason; do
    [[ -z $test || $test == \#* ]] && continue
    reason_of["$test $sim"]=${reason:-no reason given}
  done < "$KNOWN_FAILURES"
fi

failed=0
count=0
printf '\n%-34s %-10s %-6s %s\n' TEST SIMULATOR SEED RESULT
for job in "$@"; do
  IFS=/ read -r sim test seed <<< "$job"
  status_file=$BUILD_DIR/test/$sim/$test/$seed/status
  status=$(cat "$status_file" 2> /dev/null || echo MISSING)
  reason=${reason_of["$test $sim"]:-${reason_of["$test *"]:-}}
  note=
  if [[ -n $reason ]]; then
    # Only a run that ended on a failed check is a known failure. A build
    # error, a time-out or a missing status fails as any other run does.
    if [[ $status == PASS ]]; then
      result=UNEXPECTED-PASS
    elif [[ $status == FAIL ]]; then
      result=KNOWN-FAIL
      note="($status: $reason)"
    else
      result=$status
      failed=$((failed + 1))
      note="see $BUILD_DIR/test/$sim/$test/$seed/run.log"
    fi
  else
    result=$status
    if [[ $status != PASS ]]; then
      failed=$((failed + 1))
      note="see $BUILD_DIR/test/$sim/$test/$seed/run.log"
    fi
  fi
  printf '%-34s %-10s %-6s %s %s\n' "$test" "$sim" "$seed" "$result" "$note"
  count=$((count + 1))
done

echo
if [[ $count -eq 0 ]]; then
  echo "test: FAIL, no test ran"
  exit 1
fi
if [[ $failed -ne 0 ]]; then
  echo "test: FAIL, $failed of $count runs failed"
  exit 1
fi
echo "test: PASS, $count runs"
