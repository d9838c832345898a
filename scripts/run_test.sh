#!/usr/bin/env bash
# usage: run_test.sh RESULT LOG "BENCH TEST BUILD SIMULATOR SEED" [--build-status FILE] -- COMMAND..
set -uo pipefail

result=$1
log=$2
run=$3
shift 3
build_status=
if [[ ${1:-} == --build-status ]]; then
  build_status=$2
  shift 2
fi
if [[ ${1:-} != -- ]]; then
  echo "run_test.sh: expected -- before the command" >&2
  exit 2
fi
shift

known_failures=${KNOWN_FAILURES:-dv/known_failures.list}
timeout_seconds=${TEST_TIMEOUT:-900}
error_pattern='ERROR|FAIL|%Error|Assertion failed'
mkdir -p "$(dirname "$result")" "$(dirname "$log")"
rm -f "$result"

# verdict
reason=
if [[ -n $build_status && "$(cat "$build_status" 2>/dev/null)" != 0 ]]; then
  reason="build failed, see $(dirname "$build_status")/build.log"
  : >"$log"
else
  timeout --kill-after=30 "$timeout_seconds" "$@" >"$log" 2>&1
  status=$?
  first_error=$(grep -m 1 -E "$error_pattern" "$log" | cut -c 1-160)
  last_test_line=$(grep -E '^TEST ' "$log" | tail -n 1 | sed -e 's/[[:space:]]*$//')
  if ((status == 124 || status == 137)); then
    reason="timed out after $timeout_seconds s"
  elif ((status != 0)); then
    reason="exit status $status${first_error:+, $first_error}"
  elif [[ -n $first_error ]]; then
    reason="log has $first_error"
  elif [[ $last_test_line != "TEST PASSED" ]]; then
    reason="last test line is '${last_test_line:-none}', not 'TEST PASSED'"
  fi
fi

# known failures match on the first five fields
known_reason=
if [[ -f $known_failures ]]; then
  known_reason=$(awk -v run="$run" '{ sub(/#.*/, "") } NF >= 5 && $1 " " $2 " " $3 " " $4 " " $5 == run {
    $1 = $2 = $3 = $4 = $5 = ""; sub(/^ +/, ""); print (NF ? $0 : "no reason given"); exit }' "$known_failures")
fi

if [[ -z $reason && -z $known_reason ]]; then
  line="PASS $run"
elif [[ -z $reason ]]; then
  line="PASS $run (listed as a known failure, which now passes)"
elif [[ -n $known_reason ]]; then
  line="KNOWN FAILURE $run ($known_reason; $reason)"
elif [[ -s $log ]]; then
  line="FAIL $run ($reason; see $log)"
else
  line="FAIL $run ($reason)"
fi
echo "$line" >"$result"
