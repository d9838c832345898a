#!/usr/bin/env bash
# usage: coverage_report.sh DIR BAR KNOWN_MISSES RTL_LIST.. -- RESULT..
set -uo pipefail

dir=$1
bar=$2
known_misses=$3
shift 3
rtl_lists=()
while (($# > 0)) && [[ $1 != -- ]]; do
  rtl_lists+=("$1")
  shift
done
shift
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
report=$dir/report.txt
mkdir -p "$dir"
rm -f "$report" "$dir/merged.dat" "$dir/merged.info"

# runs and their data files
failed=0
data_files=()
for result in "$@"; do
  line=$(cat "$result" 2>/dev/null)
  case $line in
  PASS* | KNOWN\ FAILURE*) ;;
  *)
    echo "FAIL coverage run: ${line:-no result in $result}"
    failed=1
    ;;
  esac
  data=$(dirname "$result")/coverage.dat
  if [[ -s $data ]]; then
    data_files+=("$data")
  elif [[ $line == KNOWN\ FAILURE* ]]; then
    # a run that stops on its error limit writes no data, and a listed one may do so
    echo "coverage: no data file from the known failure in $result"
  elif [[ $result != */invalid/* ]]; then
    echo "FAIL coverage run: no data file $data"
    failed=1
  fi
done
if ((${#data_files[@]} == 0)); then
  echo "FAIL coverage: no data files"
  exit 1
fi

# every exclusion must still sit on the if line or the function that its reason names
if [[ -n ${COVERAGE_EXCLUSIONS:-} ]]; then
  while read -r file first last; do
    if [[ -z $last ]]; then
      if ! sed -n "${first}p" "$file" 2>/dev/null | grep -q '^ *if ('; then
        echo "FAIL coverage exclusion: line $first of $file is not an if line"
        failed=1
      fi
    elif ! sed -n "${first}p" "$file" 2>/dev/null | grep -q '^ *function ' ||
      ! sed -n "${last}p" "$file" 2>/dev/null | grep -q '^ *endfunction'; then
      echo "FAIL coverage exclusion: lines $first-$last of $file are not one function"
      failed=1
    elif sed -n "$((first + 1)),$((last - 1))p" "$file" | grep -q '^ *\(end\)\?function'; then
      echo "FAIL coverage exclusion: lines $first-$last of $file hold more than one function"
      failed=1
    fi
  done < <(sed -n -e 's/^coverage_off -file "\*\([^"]*\)" -lines \([0-9]*\)\(-\([0-9]*\)\)\{0,1\}$/\1 \2 \4/p' \
    "$COVERAGE_EXCLUSIONS")
fi

# merge
if ! "$verilator_coverage" --write "$dir/merged.dat" "${data_files[@]}" >"$dir/merge.log" 2>&1 ||
  ! "$verilator_coverage" --write-info "$dir/merged.info" "$dir/merged.dat" >>"$dir/merge.log" 2>&1; then
  echo "FAIL coverage merge (see $dir/merge.log)"
  exit 1
fi

# files of a list, and of the lists that it names with -f
list_files() {
  local entry
  while read -r entry; do
    if [[ $entry == "-f "* ]]; then
      list_files "${entry#-f }"
    else
      echo "$entry"
    fi
  done < <(awk '{ sub(/\/\/.*/, "") } $1 == "-f" && NF >= 2 { print "-f " $2; next }
    $1 ~ /\.sv$/ { print $1 }' "$1")
}

# one line a list and file, for the totals of each list
members=$(for list in "${rtl_lists[@]}"; do
  list_files "$list" | sed -e "s|^|$list |"
done | sort -u)

# Lines come from the lcov records. Branches are the branch points of the data file, each
# counted once over every instance and build, because the lcov records also list the
# line points that share a line as branches.
units=$(awk '{ print $2 }' <<<"$members" | sort -u)
{
  echo "# coverage of ${#data_files[@]} runs, bar ${bar} % of lines and of branches"
  echo "# unit lines branches verdict"
  awk -v bar="$bar" -v units="$units" -v members="$members" -v known_file="$known_misses" '
    BEGIN {
      n = split(units, unit_list, "\n")
      for (i = 1; i <= n; i++) wanted[unit_list[i]] = 1
      m = split(members, member_list, "\n")
      for (i = 1; i <= m; i++) {
        split(member_list[i], pair, " ")
        if (!(pair[1] in list_seen)) { list_seen[pair[1]] = 1; list_order[++lists] = pair[1] }
        in_list[pair[1], pair[2]] = 1
      }
      while ((getline line < known_file) > 0) {
        sub(/#.*/, "", line)
        if (split(line, field, " ") >= 2) known[field[1]] = 1
      }
    }
    FILENAME ~ /\.info$/ && /^SF:/ { file = substr($0, 4) }
    FILENAME ~ /\.info$/ && /^DA:/ && (file in wanted) {
      split(substr($0, 4), da, ",")
      lines[file]++
      if (da[2] > 0) lines_hit[file]++
    }
    FILENAME ~ /\.dat$/ && /^C / {
      record = $0
      sub(/^C \047/, "", record)
      count = record
      sub(/.*\047 /, "", count)
      sub(/\047 [0-9]+$/, "", record)
      delete key
      m = split(record, part, "\001")
      for (i = 2; i <= m; i++) {
        split(part[i], kv, "\002")
        key[kv[1]] = kv[2]
      }
      if (key["t"] == "branch" && (key["f"] in wanted)) {
        point = key["f"] SUBSEP key["l"] SUBSEP key["n"]
        if (!(point in branch_seen)) { branch_seen[point] = 1; branches[key["f"]]++ }
        if (count > 0 && !(point in branch_hit_seen)) { branch_hit_seen[point] = 1; branches_hit[key["f"]]++ }
      }
      if (key["t"] == "user" || key["t"] == "covergroup") {
        name = key["h"]
        if (key["t"] == "user") {
          module_name = key["page"]
          sub(/^v_user\//, "", module_name)
          sub(/__.*/, "", module_name)
          sub(/^.*\.u_cover\./, "", name)
          gsub(/__DOT__/, ".", name)
          name = module_name "." name
        }
        if (!(name in cover)) { cover[name] = 0; cover_order[++covers] = name }
        cover[name] += count
      }
    }
    END {
      status = 0
      for (i = 1; i <= n; i++) {
        unit = unit_list[i]
        lt = lines[unit] + 0; lh = lines_hit[unit] + 0
        bt = branches[unit] + 0; bh = branches_hit[unit] + 0
        all_lines += lt; all_lines_hit += lh; all_branches += bt; all_branches_hit += bh
        if (lt == 0) {
          verdict = "no points"
        } else if (100 * lh >= bar * lt && 100 * bh >= bar * bt) {
          verdict = (unit in known) ? "pass, listed as a known miss" : "pass"
        } else if (unit in known) {
          verdict = "KNOWN MISS"
        } else {
          verdict = "FAIL"
          status = 1
        }
        printf "%-32s %5d/%-5d %5.1f %%  %5d/%-5d %5.1f %%  %s\n", unit, lh, lt, lt ? 100 * lh / lt : 0, \
          bh, bt, bt ? 100 * bh / bt : 0, verdict
      }
      if (all_lines == 0) { print "FAIL no line points"; status = 1 }
      for (j = 1; j <= lists; j++) {
        lt = lh = bt = bh = 0
        for (i = 1; i <= n; i++) {
          unit = unit_list[i]
          if (!((list_order[j], unit) in in_list)) continue
          lt += lines[unit]; lh += lines_hit[unit]; bt += branches[unit]; bh += branches_hit[unit]
        }
        printf "%-32s %5d/%-5d %5.1f %%  %5d/%-5d %5.1f %%\n", "units of " list_order[j], lh, lt, \
          lt ? 100 * lh / lt : 0, bh, bt, bt ? 100 * bh / bt : 0
      }
      printf "%-32s %5d/%-5d %5.1f %%  %5d/%-5d %5.1f %%\n", "all units", all_lines_hit, all_lines, \
        all_lines ? 100 * all_lines_hit / all_lines : 0, all_branches_hit, all_branches, \
        all_branches ? 100 * all_branches_hit / all_branches : 0
      print ""
      print "# cover point hits verdict"
      if (covers == 0) { print "FAIL no cover points"; status = 1 }
      for (i = 1; i <= covers; i++) {
        name = cover_order[i]
        if (cover[name] > 0) verdict = (name in known) ? "hit, listed as a known miss" : "hit"
        else if (name in known) verdict = "KNOWN MISS"
        else { verdict = "FAIL"; status = 1 }
        printf "%-60s %9d  %s\n", name, cover[name], verdict
      }
      exit status
    }' "$dir/merged.info" "$dir/merged.dat"
} >"$report"
status=$?

grep -E '^(all units|units of|FAIL)| FAIL' "$report" | sed -e 's/^/coverage: /'
grep -c 'KNOWN MISS$' "$report" | awk '$1 > 0 { print "coverage: " $1 " known misses" }'
if ((status != 0 || failed != 0)); then
  echo "FAIL coverage (see $report)"
  exit 1
fi
echo "PASS coverage (see $report)"
