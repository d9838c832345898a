#!/usr/bin/env bash
# usage: scripts/mutants_draw.sh [--follow] SEED [ROWS_PER_CLASS]
# MUTANT_BLOCK=classifier or correlator draws from that block's units into its own table
# --follow moves each row to the one line that still holds its text, and takes out a row
# whose text is on no line or on several; then rows are drawn until each class has its count
set -euo pipefail
cd "$(dirname "$0")/.."

follow=0
if [[ ${1:-} == --follow ]]; then
  follow=1
  shift
fi
seed=${1:?usage: mutants_draw.sh [--follow] SEED [ROWS_PER_CLASS]}
per_class=${2:-15}
block=${MUTANT_BLOCK:-trigger}
case $block in
trigger) table=${MUTANT_TABLE:-dv/mutants.tsv} ;;
classifier) table=${MUTANT_TABLE:-dv/mutants_classifier.tsv} ;;
correlator) table=${MUTANT_TABLE:-dv/mutants_correlator.tsv} ;;
*) echo "mutants_draw.sh: MUTANT_BLOCK is trigger, classifier or correlator" >&2; exit 2 ;;
esac
work=${MUTANT_DIR:-build/mutants}/draw
mkdir -p "$work"

# fixed operators, tried in this order on each drawn line
operators=(
  's/ == / != /' 's/ != / == /' 's/ && / || /' 's/ || / \&\& /' 's/ >= / > /' 's/ > / >= /'
  's/ < / <= /' 's/ + / - /' 's/ - / + /' 's/ & / | /' 's/ | / \& /' 's/ ^ / | /'
  "s/1'b1/1'b0/" "s/1'b0/1'b1/" "s/\([ ({,:=]\)'0/\1'1/" "s/\([ ({,:=]\)'1/\1'0/"
  's/!\([^=]\)/\1/' 's/~//' 's/\[\([A-Za-z_][A-Za-z0-9_]*\)\]/[\1 + 1]/'
  's/^\(if (\)\(.*\)\() begin\)$/\1!(\2)\3/'
  's/^\([A-Za-z_][][A-Za-z0-9_.+*: -]* <= \)\(.*\);$/\1~(\2);/'
  's/^\(\(assign \)\?[A-Za-z_][][A-Za-z0-9_.+*: -]* = \)\(.*\);$/\1~(\3);/'
)

# follow moved lines
if ((follow)); then
  awk -F '\t' -v OFS='\t' '
    /^#/ || NF == 0 { print; next }
    {
      count = found = 0
      while ((getline text < $4) > 0) {
        count++
        if (index(text, $6)) { found++; at = count; if (count == $5) here = 1 }
      }
      close($4)
      if (here) { here = 0; print; next }
      if (found != 1) { print "# row " $1 " left: its line is gone (" $4 ":" $5 ")"; next }
      $5 = at
      print
    }' "$table" >"$work/followed.tsv"
  cp "$work/followed.tsv" "$table"
fi

# candidate lines: file, line, class, build, text
awk -v OFS='\t' '
  BEGIN {
    split("wv_ctrl.sv wv_counters.sv wv_reset_sync.sv wv_aligner.sv wv_align_startup.sv wv_tick_vote.sv " \
      "wv_bdt_ctrl.sv wv_pf_ctrl.sv wv_pf_counters.sv", list)
    for (k in list) control_file[list[k]] = 1
    split("valid ready pready pending enable en state count ptr wptr rptr index sending first last done " \
      "commit busy arm push pop load sync fail stretch adopt realign configured epoch lap clear accept copy " \
      "psel penable", list)
    for (k in list) control_word[list[k]] = 1
  }
  FNR == 1 { base = FILENAME; sub(/.*\//, "", base); depth = 0; skip = ""; stripped = -1 }
  {
    code = $0
    sub(/\/\/.*/, "", code)
    gsub(/^[ \t]+|[ \t]+$/, "", code)
    opened = gsub(/(^|[^A-Za-z0-9_])begin([^A-Za-z0-9_]|$)/, "&", code)
    closed = gsub(/(^|[^A-Za-z0-9_])end([^A-Za-z0-9_]|$)/, "&", code)
    if (code ~ /begin : g_no_/) stripped = depth - closed
    depth += opened - closed
    build = stripped >= 0 && depth > stripped ? "stripped" : "default"
    if (depth <= stripped) stripped = -1

    # headers, declarations, connections and structure are not drawn
    if (skip != "") { if (code ~ skip) skip = ""; next }
    if (code ~ /^module /) { skip = "^\\);"; next }
    if (code ~ /^typedef .*{$/) { skip = "^}"; next }
    if (code ~ /^(logic|wire|bit|int|genvar|localparam|parameter|function|import|[A-Za-z_][A-Za-z0-9_]*_[te])[ [;]/) {
      if (code !~ /;$/) skip = ";$"
      next
    }
    if (code == "" || code ~ /^([.`$]|end|always|for \(|if \(!rst_n\))/ || code ~ /begin : g_/) next

    class = base in control_file ? "control" : "datapath"
    rest = tolower(code)
    while (class == "datapath" && match(rest, /[a-z_][a-z0-9_]*/)) {
      count = split(substr(rest, RSTART, RLENGTH), parts, "_")
      for (k = 1; k <= count; k++) if (parts[k] in control_word) class = "control"
      rest = substr(rest, RSTART + RLENGTH)
    }
    print FILENAME, FNR, class, build, code
  }' $(LC_ALL=C ls rtl/*.sv | grep -v -E '_pkg\.sv$|/wv_pf_inverse_table\.sv$' |
  case $block in
  classifier) grep -E '/wv_bdt_' ;;
  correlator) grep -E '/wv_pf_' ;;
  *) grep -v -E '/wv_(bdt|pf)_' ;;
  esac) >"$work/candidates.tsv"

# the row test: the unit bench where there is one, else the top-level test nearest the unit
test_of() {
  case $1 in
  deskew_fifo | lane_rx | align_startup | tick_vote | aligner | link_rx) echo rx random ;;
  coef_bank | solver_column | tower_solver | verdict_hold)
    case $2 in
    *rdata* | *stage_read*) echo solver solver_readback ;;
    *commit* | *pending* | *copy* | *stage* | *epoch*) echo solver solver_commit_run ;;
    *fail* | *verdict*) echo solver solver_verdict ;;
    *) echo solver solver_random ;;
    esac
    ;;
  sorter) echo sorter random ;;
  counters) echo top counter_clear ;;
  spy | ram_sp) echo top spy ;;
  reset_sync) echo top reset_traffic ;;
  ctrl) echo top regs ;;
  bdt_tree_slot | bdt_engine | bdt_score) echo bdt_engine random ;;
  bdt_frame_rx) echo bdt_top errors ;;
  bdt_ctrl) echo bdt_top regs ;;
  bdt_counters) echo bdt_top counters ;;
  bdt_model_store) echo bdt_top commit_boundary ;;
  bdt_*) echo bdt_top random ;;
  pf_assoc | pf_pair_unit | pf_link | pf_pass_core) echo pf_core random ;;
  pf_track_slots) echo pf_top window ;;
  pf_calo_slots) echo pf_top lane_errors ;;
  pf_ctrl) echo pf_top regs ;;
  pf_counters) echo pf_top counters ;;
  pf_*) echo pf_top random ;;
  *) echo top random ;;
  esac
}

# shuf keyed by the seed, so that a draw can be repeated
seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

draw=$(($(grep -c "^# draw " "$table" || true) + 1))
last=$(grep -o -E '^(# row )?[0-9]+' "$table" | grep -o -E '[0-9]+' | sort -n | tail -n 1 || echo 0)
: >"$work/rows.tsv"
for class in control datapath; do
  need=$((per_class - $(awk -F '\t' -v class=$class '!/^#/ && $3 == class' "$table" | wc -l)))
  while ((need > 0)) && IFS=$'\t' read -r file line _ build old; do
    grep -q -P "^[^#].*\t\Q$file\E\t$line\t" "$table" "$work/rows.tsv" && continue
    for operator in "${operators[@]}"; do
      new=$(sed -e "$operator" <<<"$old")
      [[ $new != "$old" ]] || continue

      # the fault must build, on a copy of the RTL
      rm -rf "$work/rtl" && cp -r rtl "$work/rtl"
      sed -i -e "s|^\(-f \)\?rtl/|\1$work/rtl/|" "$work"/rtl/*.f
      LINE=$line OLD=$old NEW=$new awk 'FNR == ENVIRON["LINE"] { at = index($0, ENVIRON["OLD"])
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"])) } 1' \
        "$file" >"$work/$file"
      [[ $block == classifier || $block == correlator ]] && build=$block
      case $build in
      default) top=(--top-module wv_top -GEG_EN=1 -GSPY_EN=1) ;;
      stripped) top=(--top-module wv_top -GEG_EN=0 -GSPY_EN=0) ;;
      classifier) top=(--top-module wv_bdt_top) ;;
      correlator) top=(--top-module wv_pf_top) ;;
      esac
      verilator --lint-only "${top[@]}" lint/verilator.vlt \
        -f "$work/rtl/wv_$build.f" </dev/null >"$work/lint.log" 2>&1 || continue

      unit=${file#rtl/wv_}
      unit=${unit%.sv}
      read -r bench test < <(test_of "$unit" "$old")
      [[ $build == stripped ]] && read -r bench test <<<"top random"
      last=$((last + 1))
      printf '%d\t%s\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\tsim\t1\n' \
        $last "$unit" $class "$file" "$line" "$old" "$new" "$bench" "$test" "$build" >>"$work/rows.tsv"
      need=$((need - 1))
      break
    done
  done < <(awk -F '\t' -v class=$class '$3 == class' "$work/candidates.tsv" |
    shuf --random-source=<(seeded "$seed $class"))
  ((need <= 0)) || { echo "mutants_draw.sh: too few $class lines" >&2; exit 1; }
done

if [[ -s $work/rows.tsv ]]; then
  echo "# draw $draw: seed $seed" >>"$table"
  cat "$work/rows.tsv" >>"$table"
fi
echo "$(wc -l <"$work/rows.tsv") rows drawn into $table"
