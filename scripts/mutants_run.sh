#!/usr/bin/env bash
# usage: scripts/mutants_run.sh [ID..]
set -uo pipefail
cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants.tsv}
listed=${MUTANT_SURVIVORS:-dv/mutants_survivors.list}
work=$(realpath -m "${MUTANT_DIR:-build/mutants}")
vectors=$(realpath -m "${MUTANT_VECTOR_DIR:-build/vectors}")

# a failed check of the bench or a checker, in either simulator; a compile error is none
failed_check='^(ERROR|FATAL): |%(Error|Fatal): .*Assertion failed|TEST FAILED'

row() { awk -F '\t' -v id="$1" '!/^#/ && $1 == id' "$table"; }

# one run of the test runner on an RTL folder: folder, RTL folder, run, time-out
run_test() {
  rm -rf "$1/build" && mkdir -p "$1/build" && ln -s "$vectors" "$1/build/vectors"
  echo "$3" >"$1/tests.list"
  : >"$1/known_failures.list"
  make --no-print-directory -j 1 RTL_DIR="$2" BUILD_DIR="$1/build" TEST_LIST="$1/tests.list" \
    KNOWN_FAILURES="$1/known_failures.list" TEST_TIMEOUT="$4" test >"$1/make.log" 2>&1
  cat "$1"/build/test/*/*/*/*/result 2>/dev/null
}

# the unchanged RTL against a row test, once for all its rows: seconds, or nothing if it fails
baseline() {
  local folder=$work/baseline/${1// /.}
  mkdir -p "$folder"
  (
    flock 9
    if [[ ! -f $folder/result ]]; then
      start=$SECONDS
      run_test "$folder" rtl "$1" "${TEST_TIMEOUT:-600}" >"$folder/run"
      echo $((SECONDS - start)) >"$folder/seconds"
      mv "$folder/run" "$folder/result"
    fi
  ) 9>"$folder.lock"
  grep -q '^PASS' "$folder/result" && cat "$folder/seconds"
}

# one row on its own copy of the RTL; a kill needs a failed check, so a build error, a crash
# or a wall-clock time-out is never one
mutant() {
  local id=$1 folder=$work/$1 unit class file line old new bench test build simulator seed
  IFS=$'\t' read -r _ unit class file line old new bench test build simulator seed < <(row "$id")
  local run="$bench $test $build $simulator $seed" seconds result top
  rm -rf "$folder" && mkdir -p "$folder"
  verdict() { printf '%s\t%s\n' "$1" "$2" >"$folder/verdict"; }

  if [[ "$(sed -n "${line}p" "$file")" != *"$old"* ]]; then
    verdict "line gone" "$file:$line no longer holds its text"
    return
  fi
  cp -r rtl "$folder/rtl"
  sed -i -e "s|^\(-f \)\?rtl/|\1$folder/rtl/|" "$folder"/rtl/*.f
  LINE=$line OLD=$old NEW=$new awk 'FNR == ENVIRON["LINE"] { at = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"])) } 1' \
    "$file" >"$folder/$file"
  if cmp -s "$file" "$folder/$file"; then
    verdict "no verdict" "the fault left $file as it was"
    return
  fi
  case $build in
  default) top=(--top-module wv_top -GEG_EN=1 -GSPY_EN=1) ;;
  stripped) top=(--top-module wv_top -GEG_EN=0 -GSPY_EN=0) ;;
  correlator) top=(--top-module wv_pf_top) ;;
  *) top=(--top-module wv_bdt_top) ;;
  esac
  if ! verilator --lint-only "${top[@]}" lint/verilator.vlt \
    -f "$folder/rtl/wv_$build.f" >"$folder/lint.log" 2>&1; then
    verdict no-build "see $folder/lint.log"
    return
  fi

  seconds=$(baseline "$run")
  if [[ -z $seconds ]]; then
    verdict "no baseline" "$run fails on the unchanged RTL"
    return
  fi
  result=$(run_test "$folder" "$folder/rtl" "$run" $((60 + 10 * seconds)))
  case $result in
  PASS*) verdict survived "$run passes" ;;
  *"timed out"*) verdict timeout "$result" ;;
  *"build failed"*) verdict no-build "$result" ;;
  FAIL*)
    if grep -q -E "$failed_check" "$folder"/build/test/*/*/*/*/log; then
      verdict killed "$(grep -m 1 -E "$failed_check" "$folder"/build/test/*/*/*/*/log | cut -c 1-120)"
    else
      verdict "no verdict" "$result"
    fi
    ;;
  *) verdict "no verdict" "no result, see $folder/make.log" ;;
  esac
}

if [[ ${1:-} == --row ]]; then
  mutant "$2"
  exit 0
fi

ids=("$@")
((${#ids[@]})) || mapfile -t ids < <(awk -F '\t' '!/^#/ && NF { print $1 }' "$table")
rm -rf "$work/baseline"
mkdir -p "$work"
if ! make --no-print-directory VECTOR_DIR="$vectors" PF_VECTOR_DIR="$vectors" vectors pf_vectors \
  >"$work/vectors.log" 2>&1; then
  echo "FAIL mutants: test vectors (see $work/vectors.log)"
  exit 1
fi
start=$SECONDS
printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-2}" -I {} "$0" --row {}

# survivors: id, then waived and the reason, or equivalent, the module of the proof and the reason;
# the proof of an equivalent row runs again here
failed=0
waived=0
declare -A kind=()
while read -r id how reason; do
  kind[$id]=$how
  [[ $how == waived ]] && waived=$((waived + 1))
  if [[ -z "$(row "$id")" ]]; then
    echo "FAIL mutants: row $id of $listed is not in $table"
    failed=$((failed + 1))
  elif [[ $how != equivalent && $how != waived ]] || [[ -z $reason ]]; then
    echo "FAIL mutants: row $id of $listed needs 'equivalent' or 'waived' and a reason"
    failed=$((failed + 1))
  elif [[ $how == equivalent ]] &&
    ! scripts/mutants_eqy.sh "$id" "${reason%% *}" </dev/null >"$work/eqy-$id.log" 2>&1; then
    echo "FAIL mutants: row $id is listed as equivalent, but its proof did not pass (see $work/eqy-$id.log)"
    failed=$((failed + 1))
  fi
done < <(grep -v -E '^#|^$' "$listed")

declare -A counts=()
for id in "${ids[@]}"; do
  detail=
  IFS=$'\t' read -r verdict detail <"$work/$id/verdict" 2>/dev/null || verdict="no verdict"
  counts[$verdict]=$((${counts[$verdict]:-0} + 1))
  case $verdict,${kind[$id]:-} in
  killed,) ;;
  killed,*) echo "FAIL mutants: row $id is killed, so it must leave $listed" && failed=$((failed + 1)) ;;
  survived,?* | timeout,?*) detail="listed as ${kind[$id]}" ;;
  *) failed=$((failed + 1)) ;;
  esac
  printf '%-4s %-11s %s\n' "$id" "$verdict" "${detail:-}"
done
if ((waived > 2)); then
  echo "FAIL mutants: $waived survivors waived in $listed, at most 2 may be"
  failed=$((failed + 1))
fi

summary="${#ids[@]} rows in $((SECONDS - start)) s, $waived listed as waived and $((${#kind[@]} - waived)) as equivalent:"
for verdict in killed survived timeout no-build "line gone" "no baseline" "no verdict"; do
  ((${counts[$verdict]:-0})) && summary+=" $verdict ${counts[$verdict]},"
done
if ((failed)); then
  echo "FAIL mutants of $table: ${summary%,}"
  exit 1
fi
echo "PASS mutants of $table: ${summary%,}"
