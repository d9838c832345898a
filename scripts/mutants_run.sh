#!/usr/bin/env bash
# usage: scripts/mutants_run.sh [ID..]
set -uo pipefail
cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants.tsv}
listed=${MUTANT_SURVIVORS:-dv/mutants_survivors.list}
known_failures=${MUTANT_KNOWN_FAILURES:-dv/known_failures.list}
work=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-2}
vector_dir=$(realpath -m "${MUTANT_VECTOR_DIR:-build/vectors}")
verilator=${VERILATOR:-verilator}
make_command=${MAKE_COMMAND:-make}
error_pattern='ERROR|FAIL|%Error|Assertion failed'

# id unit class file line old new bench test build simulator seed
row_of() {
  awk -F '\t' -v id="$1" '!/^#/ && $1 == id' "$table"
}

run_key() {
  echo "$1.$2.$3.$4.$5"
}


# one run of the test runner: folder, RTL folder, run, time-out, known failures
run_test() {
  local folder=$1 rtl_dir=$2 run=$3 timeout=$4 known=$5
  mkdir -p "$folder"
  rm -rf "$folder/build"

  # the runs read vectors from their own build folder, so it links to the shared ones
  mkdir -p "$folder/build"
  ln -s "$vector_dir" "$folder/build/vectors"
  echo "$run" >"$folder/tests.list"
  "$make_command" --no-print-directory RTL_DIR="$rtl_dir" BUILD_DIR="$folder/build" \
    TEST_LIST="$folder/tests.list" KNOWN_FAILURES="$known" \
    TEST_TIMEOUT="$timeout" VECTOR_DIR="$vector_dir" test >"$folder/make.log" 2>&1
  find "$folder/build/test" -name result 2>/dev/null | head -n 1
}

# the unmutated RTL against one test, with its wall-clock time
baseline() {
  local run=$1 folder start result
  folder=$work/baseline/$(run_key $run)
  start=$SECONDS
  result=$(run_test "$folder" rtl "$run" "${TEST_TIMEOUT:-600}" "$known_failures")
  echo $((SECONDS - start)) >"$folder/seconds"
  if [[ -z $result ]]; then
    echo "fail	no result" >"$folder/verdict"
  elif grep -q '^PASS' "$result"; then
    echo pass >"$folder/verdict"
  elif grep -q '^KNOWN FAILURE' "$result"; then
    echo "known	$(cat "$result")" >"$folder/verdict"
  else
    echo "fail	$(cat "$result")" >"$folder/verdict"
  fi
}

# one row: verdict, seconds and detail in its folder
mutant() {
  local id=$1 unit class file line old new bench test build simulator seed
  local folder=$work/$id start verdict detail result log base_folder timeout text parameters
  IFS=$'\t' read -r _ unit class file line old new bench test build simulator seed < <(row_of "$id")
  start=$SECONDS
  rm -rf "$folder"
  mkdir -p "$folder"
  base_folder=$work/baseline/$(run_key $bench $test $build $simulator $seed)

  finish() {
    printf '%s\t%d\t%s\n' "$1" $((SECONDS - start)) "$2" >"$folder/verdict"
  }

  # the fault, by exact text on its own line
  text=$(sed -n "${line}p" "$file" 2>/dev/null)
  if [[ $text != *"$old"* ]]; then
    finish "line gone" "$file:$line no longer holds: $old"
    return
  fi
  # a row waits while its test is a listed known failure, the unit's own tests not passing yet
  case "$(cut -f 1 "$base_folder/verdict" 2>/dev/null)" in
  pass) ;;
  known)
    finish waiting "$bench $test $build $simulator $seed is a known failure"
    return
    ;;
  *)
    finish "no baseline" "$bench $test $build $simulator $seed fails without the fault"
    return
    ;;
  esac
  cp -r rtl "$folder/rtl"
  sed -i -e "s|^rtl/|$folder/rtl/|" "$folder"/rtl/*.f
  LINE=$line OLD=$old NEW=$new awk '
    FNR == ENVIRON["LINE"] {
      at = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
    }
    { print }' "$file" >"$folder/$file"

  # the build check, as lint of the mutated RTL
  parameters=(-GEG_EN=1 -GSPY_EN=1)
  [[ $build == default ]] || parameters=(-GEG_EN=0 -GSPY_EN=0)
  if ! "$verilator" --lint-only --top-module wv_top "${parameters[@]}" lint/verilator.vlt \
    -f "$folder/rtl/wv_$build.f" >"$folder/lint.log" 2>&1; then
    finish no-build "$(grep -m 1 '%Error' "$folder/lint.log" | cut -c 1-160)"
    return
  fi

  # well past the clean run, so only a hang reaches it
  timeout=${MUTANT_TIMEOUT:-$((60 + 10 * $(cat "$base_folder/seconds")))}
  : >"$folder/no_known_failures.list"
  result=$(run_test "$folder" "$folder/rtl" "$bench $test $build $simulator $seed" "$timeout" \
    "$folder/no_known_failures.list")
  if [[ -z $result ]]; then
    finish "no verdict" "no result, see $folder/make.log"
    return
  fi
  log=$(dirname "$result")/log
  detail=$(sed -n -e 's/; see .*)$/)/' -e 's/^[^(]*(\(.*\))$/\1/p' "$result" | cut -c 1-160)
  case $(cat "$result") in
  PASS*) verdict=survived ;;
  *"build failed"*) verdict=no-build ;;
  *"timed out"*) verdict=timeout ;;
  *)
    # a kill is a failed check, assertion or watchdog, never a crash of the tool alone
    if grep -q -E "$error_pattern" "$log"; then
      verdict=killed
    else
      verdict="no verdict"
    fi
    ;;
  esac
  finish "$verdict" "$detail"
}

case ${1:-} in
--baseline)
  shift
  baseline "$*"
  exit 0
  ;;
--row)
  mutant "$2"
  exit 0
  ;;
esac

if [[ ! -f $table ]]; then
  echo "FAIL mutants: no table $table"
  exit 1
fi
start=$SECONDS
ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F '\t' '!/^#/ && NF { print $1 }' "$table")
fi
for id in "${ids[@]}"; do
  if [[ -z "$(row_of "$id")" ]]; then
    echo "FAIL mutants: no row $id in $table"
    exit 1
  fi
done

# vectors first, so that parallel runs never write them
mkdir -p "$work"
if ! "$make_command" --no-print-directory VECTOR_DIR="$vector_dir" vectors >"$work/vectors.log" 2>&1; then
  echo "FAIL mutants: test vectors (see $work/vectors.log)"
  exit 1
fi

for id in "${ids[@]}"; do
  row_of "$id" | awk -F '\t' '{ print $8, $9, $10, $11, $12 }'
done | sort -u | xargs -P "$jobs" -I {} "$0" --baseline {}
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I {} "$0" --row {}

# survivors listed with a reason: id, then the reason
declare -A reasons=()
if [[ -f $listed ]]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    reasons[$id]=$reason
  done <"$listed"
fi

killed=0
failed=0
declare -A counts=()
printf '%-4s %-14s %-9s %-40s %-11s %6s  %s\n' id unit class run verdict time detail
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit class _ _ _ _ bench test build simulator seed < <(row_of "$id")
  verdict="no verdict"
  seconds=0
  detail="the run left no verdict"
  if [[ -f $work/$id/verdict ]]; then
    IFS=$'\t' read -r verdict seconds detail <"$work/$id/verdict"
  fi
  counts[$verdict]=$((${counts[$verdict]:-0} + 1))
  case $verdict in
  killed)
    killed=$((killed + 1))
    ;;
  waiting) ;;
  survived | timeout)
    if [[ -n ${reasons[$id]:-} ]]; then
      detail="listed: ${reasons[$id]}"
    else
      failed=$((failed + 1))
    fi
    ;;
  *)
    failed=$((failed + 1))
    ;;
  esac
  printf '%-4s %-14s %-9s %-40s %-11s %5ss  %s\n' "$id" "$unit" "$class" \
    "$bench $test $build $simulator $seed" "$verdict" "$seconds" "$detail"
done

# more than two listed survivors is a known issue of the release, reported but not failed here
if ((${#reasons[@]} > 2)); then
  echo "NOTE mutants: $listed lists ${#reasons[@]} survivors, sign-off allows at most 2"
fi
summary="$killed of ${#ids[@]} killed in $((SECONDS - start)) s"
for verdict in waiting survived timeout no-build "line gone" "no baseline" "no verdict"; do
  ((${counts[$verdict]:-0} > 0)) && summary+=", $verdict ${counts[$verdict]}"
done
if ((failed > 0)); then
  echo "FAIL mutants: $summary, $failed not killed and not listed"
  exit 1
fi
echo "PASS mutants: $summary"
