#!/usr/bin/env bash
# usage: scripts/mutants_draw.sh [--seed N] [--per-class N] [--follow]
# appends drawn rows to the mutant table; --follow first moves each row whose text has moved
# to its new line and drops each row whose text is gone
set -euo pipefail
cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants.tsv}
work=${MUTANT_DIR:-build/mutants}/draw
verilator=${VERILATOR:-verilator}
per_class=15
seed=
follow=0

while (($# > 0)); do
  case $1 in
  --seed)
    seed=$2
    shift 2
    ;;
  --per-class)
    per_class=$2
    shift 2
    ;;
  --follow)
    follow=1
    shift
    ;;
  *)
    echo "mutants_draw.sh: unknown argument $1" >&2
    exit 2
    ;;
  esac
done

control_files='wv_ctrl.sv wv_counters.sv wv_reset_sync.sv wv_aligner.sv wv_align_startup.sv wv_tick_vote.sv'
excluded_files='wv_pkg.sv wv_crc_pkg.sv wv_fakeram7_128x64.sv'

# operators, in order of preference: == to !=, != to ==, && to ||, || to &&, >= to >,
# < to <=, > to >=, + to -, - to +, & to |, | to &, ^ to |, << to >>, >> to <<, 1'b1 to
# 1'b0, 1'b0 to 1'b1, ! removed, ~ removed, '0 to '1, '1 to '0, a sized literal or cast
# number plus one, an index by a name plus one, an if condition negated, the value of a
# nonblocking assignment inverted, the value of a blocking or continuous assignment inverted
operator_names='eq ne and or ge lt gt plus minus bitand bitor xor shl shr one zero not invert fill0 fill1
const index if nba assign'

# awk functions shared by the candidate scan and the mutation
read -r -d '' mutate_awk <<'EOF' || true
function trim(s) {
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  return s
}

function replace_at(s, start, length_old, text) {
  return substr(s, 1, start - 1) text substr(s, start + length_old)
}

# the first match of re, with the operator offset characters into the match
function swap(s, re, offset, length_old, text) {
  if (!match(s, re)) return ""
  return replace_at(s, RSTART + offset, length_old, text)
}

function hex_value(digits,    i, value) {
  value = 0
  for (i = 1; i <= length(digits); i++) {
    value = value * 16 + index("0123456789abcdef", tolower(substr(digits, i, 1))) - 1
  }
  return value
}

function binary_text(value, width,    text) {
  text = ""
  while (width-- > 0) {
    text = (value % 2) text
    value = int(value / 2)
  }
  return text
}

function hex_text(value, width,    text, digits) {
  digits = int((width + 3) / 4)
  text = ""
  while (digits-- > 0) {
    text = substr("0123456789abcdef", value % 16 + 1, 1) text
    value = int(value / 16)
  }
  return text
}

# a sized literal, or a number in a size cast, plus one
function plus_one(s,    literal, width, base, digits, value, quote) {
  if (match(s, /[0-9]+'[bdh][0-9a-fA-F_]+/)) {
    literal = substr(s, RSTART, RLENGTH)
    quote = index(literal, "'")
    width = substr(literal, 1, quote - 1) + 0
    base = substr(literal, quote + 1, 1)
    digits = substr(literal, quote + 2)
    gsub(/_/, "", digits)
    if (width < 1 || width > 48) return ""
    if (base == "d") value = digits + 0
    else if (base == "h") value = hex_value(digits)
    else value = hex_value_binary(digits)
    value = (value + 1) % (2 ^ width)
    if (base == "d") digits = sprintf("%d", value)
    else if (base == "h") digits = hex_text(value, width)
    else digits = binary_text(value, width)
    return replace_at(s, RSTART, RLENGTH, width "'" base digits)
  }
  if (match(s, /'\([0-9]+\)/)) {
    value = substr(s, RSTART + 2, RLENGTH - 3) + 1
    return replace_at(s, RSTART, RLENGTH, "'(" value ")")
  }
  return ""
}

function hex_value_binary(digits,    i, value) {
  value = 0
  for (i = 1; i <= length(digits); i++) value = value * 2 + (substr(digits, i, 1) == "1")
  return value
}

# the closing parenthesis that matches the one at position start
function closing(s, start,    i, depth, c) {
  depth = 0
  for (i = start; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") depth++
    else if (c == ")" && --depth == 0) return i
  }
  return 0
}

function negate_if(s,    start, stop) {
  if (!match(s, /(^|[^a-z_])if \(/)) return ""
  start = RSTART + RLENGTH - 1
  stop = closing(s, start)
  if (stop == 0) return ""
  return substr(s, 1, start) "!(" substr(s, start + 1, stop - start - 1) "))" substr(s, stop + 1)
}

# a name with any selects and members
function lvalue() {
  return "[A-Za-z_]([A-Za-z0-9_.]|\\[[^]]*\\])*"
}

# the value of an assignment that ends on this line, inverted
function invert_value(s, re,    start) {
  if (!match(s, re)) return ""
  start = RSTART + RLENGTH
  if (substr(s, length(s), 1) != ";") return ""
  return substr(s, 1, start - 1) "~(" substr(s, start, length(s) - start) ");"
}

function mutation(s, name) {
  if (name == "eq") return swap(s, "[^=!<>]==[^=]", 1, 2, "!=")
  if (name == "ne") return swap(s, "!=[^=]", 0, 2, "==")
  if (name == "and") return swap(s, "&&", 0, 2, "||")
  if (name == "or") return swap(s, "[|][|]", 0, 2, "&&")
  if (name == "ge") return swap(s, "[^>]>=", 1, 2, ">")
  if (name == "lt") return swap(s, " < ", 1, 1, "<=")
  if (name == "gt") return swap(s, " > ", 1, 1, ">=")
  if (name == "plus") return swap(s, " [+] ", 1, 1, "-")
  if (name == "minus") return swap(s, " - ", 1, 1, "+")
  if (name == "bitand") return swap(s, " & ", 1, 1, "|")
  if (name == "bitor") return swap(s, " [|] ", 1, 1, "&")
  if (name == "xor") return swap(s, " \\^ ", 1, 1, "|")
  if (name == "shl") return swap(s, " << ", 1, 2, ">>")
  if (name == "shr") return swap(s, " >> ", 1, 2, "<<")
  if (name == "one") return swap(s, "1'b1", 0, 4, "1'b0")
  if (name == "zero") return swap(s, "1'b0", 0, 4, "1'b1")
  if (name == "not") return swap(s, "!([^=]|$)", 0, 1, "")
  if (name == "invert") return swap(s, "~", 0, 1, "")
  if (name == "fill0") return swap(s, "[ ({,:=]'0", 1, 2, "'1")
  if (name == "fill1") return swap(s, "[ ({,:=]'1", 1, 2, "'0")
  if (name == "const") return plus_one(s)
  if (name == "index") return index_plus_one(s)
  if (name == "if") return negate_if(s)
  if (name == "nba") return invert_value(s, "^" lvalue() " *<= ")
  if (name == "assign") return invert_value(s, "^(assign )?" lvalue() " *= ")
  return ""
}

# an index by a name, off by one
function index_plus_one(s) {
  if (!match(s, /\[[A-Za-z_][A-Za-z0-9_]*\]/)) return ""
  return replace_at(s, RSTART + RLENGTH - 1, 1, " + 1]")
}
EOF

# candidate lines: file, line, class, text
scan_awk='
BEGIN {
  split(names, name_list, " ")

  # control: a line of a control file, or one that names a control word
  split(control_files, list, " ")
  for (k in list) control_file[list[k]] = 1
  words = "valid ready pready pending enable en state count ptr wptr rptr index sending first last done commit busy arm push pop load sync fail stretch adopt realign configured epoch lap clear accept copy psel penable"
  split(words, list, " ")
  for (k in list) control_word[list[k]] = 1
}

FNR == 1 {
  header = 0
  typedef = 0
  declaration = 0
  depth = 0
  option_depth = -1
  base = FILENAME
  sub(/.*\//, "", base)
}

function is_control(s,    rest, identifier, parts, k, count) {
  if (base in control_file) return 1
  rest = s
  while (match(rest, /[A-Za-z_][A-Za-z0-9_]*/)) {
    identifier = tolower(substr(rest, RSTART, RLENGTH))
    rest = substr(rest, RSTART + RLENGTH)
    count = split(identifier, parts, "_")
    for (k = 1; k <= count; k++) if (parts[k] in control_word) return 1
  }
  return 0
}

# begin and end words of a line
function nesting(s,    count, tokens, k, total) {
  total = 0
  count = split(s, tokens, /[^A-Za-z0-9_]+/)
  for (k = 1; k <= count; k++) {
    if (tokens[k] == "begin") total++
    else if (tokens[k] == "end") total--
  }
  return total
}

{
  text = trim($0)
  code = text
  sub(/[ \t]*\/\/.*/, "", code)
  if (code == "") next

  # generate branches of the build options, the else branch only in the stripped build
  build = option_depth >= 0 && option_else ? "stripped" : "default"
  if (option_depth < 0 && code ~ /^if \((EG_EN|SPY_EN)\) begin : g_/) {
    option_depth = depth
    option_else = 0
  } else if (option_depth >= 0 && depth == option_depth + 1 && code ~ /^end else begin/) {
    option_else = 1
  }
  depth += nesting(code)
  if (option_depth >= 0 && depth <= option_depth) option_depth = -1

  # module header, up to the end of the port list
  if (code ~ /^module /) { header = 1 }
  if (header) {
    if (code ~ /^\);/) header = 0
    next
  }

  if (typedef) {
    if (code ~ /^}/) typedef = 0
    next
  }
  if (code ~ /^typedef /) {
    if (code !~ /;$/) typedef = 1
    next
  }

  # declarations, to their semicolon
  if (declaration) {
    if (code ~ /;$/) declaration = 0
    next
  }
  if (code ~ /^(logic|wire|reg|bit|byte|int|integer|longint|genvar|localparam|parameter|input|output|inout|function|task|import)[ ;[]/ ||
      code ~ /^[A-Za-z_][A-Za-z0-9_]*_[te] / ||
      code ~ /^[A-Za-z_][A-Za-z0-9_]*::[A-Za-z_][A-Za-z0-9_]* /) {
    if (code !~ /;$/) declaration = 1
    next
  }

  # no connections, structure or reset tests
  if (code ~ /^[.`$]/ || code ~ /^(end|endmodule|endfunction|endtask|endcase|endgenerate)( |$)/) next
  if (code ~ /^for \(/ || code ~ /begin : g_/ || code ~ /^always/) next
  if (code ~ /^if \(!rst_n\)/) next

  for (k = 1; k in name_list; k++) {
    if (mutation(code, name_list[k]) != "") {
      printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, is_control(code) ? "control" : "datapath", build, code
      next
    }
  }
}
'

files=()
for file in $(LC_ALL=C ls rtl/*.sv); do
  case " $excluded_files " in
  *" ${file#rtl/} "*) continue ;;
  esac
  files+=("$file")
done

mkdir -p "$work"
candidates=$work/candidates.tsv
awk -v names="$(echo $operator_names)" -v control_files="$control_files" \
  "$mutate_awk $scan_awk" "${files[@]}" >"$candidates"

# the table as it stands
header='# deliberate test bugs: one-line RTL faults planted in a copy of the RTL to measure the testbench, never part of the product'
columns='# id	unit	class	file	line	old	new	bench	test	build	simulator	seed'
if [[ ! -f $table ]]; then
  printf '%s\n%s\n' "$header" "$columns" >"$table"
fi
# a moved line is followed when its text is on exactly one line of its file, and a row
# whose text is on none or on several leaves the table
if ((follow)); then
  awk -F '\t' -v OFS='\t' '
    function load(file,    line, count) {
      if (file in loaded) return
      loaded[file] = 1
      count = 0
      while ((getline line < file) > 0) text[file, ++count] = line
      close(file)
      lines[file] = count
    }
    /^#/ || NF == 0 { print; next }
    {
      load($4)
      if (index(text[$4, $5], $6)) { print; next }
      found = 0
      for (k = 1; k <= lines[$4]; k++) if (index(text[$4, k], $6)) { found++; at = k }
      if (found == 1) {
        print "row " $1 ": " $4 ":" $5 " moved to line " at > "/dev/stderr"
        $5 = at
        print
      } else {
        print "row " $1 ": " $4 ":" $5 " is gone, the row leaves" > "/dev/stderr"
        print "# row " $1 " left: its line is gone (" $4 ":" $5 ")"
      }
    }' "$table" >"$work/followed.tsv"
  cp "$work/followed.tsv" "$table"
fi

draws=$(grep -c '^# draw ' "$table" || true)
seed=${seed:-$((draws + 1))}
last_id=$(awk -F '\t' '
  /^# row [0-9]+ left/ { split($0, words, " "); if (words[3] + 0 > last) last = words[3] + 0 }
  !/^#/ && NF { if ($1 + 0 > last) last = $1 + 0 }
  END { print last + 0 }' "$table")

# the same key and counter for every run, so one seed gives one stream
seeded_stream() {
  local key
  key=$(printf 'weaverville mutants %s' "$1" | sha256sum | cut -c 1-64)
  openssl enc -aes-256-ctr -K "$key" -iv 00000000000000000000000000000000 </dev/zero 2>/dev/null
}

# the row's bench and test: the unit's own bench, else the top-level test nearest the line
choose_test() {
  local file=$1 text=$2 base
  base=${file#rtl/wv_}
  base=${base%.sv}
  case $base in
  deskew_fifo | lane_rx | align_startup | tick_vote | aligner | link_rx)
    echo "rx random"
    ;;
  verdict_hold)
    echo "solver solver_verdict"
    ;;
  coef_bank | solver_column | tower_solver)
    if [[ $text =~ stage_read|rdata ]]; then
      echo "solver solver_readback"
    elif [[ $text =~ commit|pending|copy|stage|epoch|configured ]]; then
      echo "solver solver_commit_run"
    elif [[ $text =~ fail|verdict ]]; then
      echo "solver solver_verdict"
    else
      echo "solver solver_random"
    fi
    ;;
  sorter)
    echo "sorter random"
    ;;
  counters)
    echo "top counter_clear"
    ;;
  spy | ram_sp)
    echo "top spy"
    ;;
  reset_sync)
    echo "top reset_traffic"
    ;;
  ctrl)
    if [[ $text =~ spy ]]; then
      echo "top spy"
    elif [[ $text =~ commit|pending|copy|stage|hold|defer ]]; then
      echo "top commit_pending"
    elif [[ $text =~ thr|cut|thresholds ]]; then
      echo "top thresholds"
    elif [[ $text =~ count|clear|frames|adoptions|stretches ]]; then
      echo "top counter_clear"
    elif [[ $text =~ error|pslverr ]]; then
      echo "top unmapped"
    else
      echo "top regs"
    fi
    ;;
  *)
    echo "top random"
    ;;
  esac
}

# one mutated line in a scratch copy, linted as the row's build
lints_clean() {
  local file=$1 line=$2 old=$3 new=$4 build=$5 parameters
  parameters='-GEG_EN=1 -GSPY_EN=1'
  [[ $build == default ]] || parameters='-GEG_EN=0 -GSPY_EN=0'
  rm -rf "$work/rtl"
  cp -r rtl "$work/rtl"
  sed -i -e "s|^rtl/|$work/rtl/|" "$work"/rtl/*.f
  LINE=$line OLD=$old NEW=$new awk '
    FNR == ENVIRON["LINE"] {
      at = index($0, ENVIRON["OLD"])
      if (at) $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
    }
    { print }' "$file" >"$work/$file"
  # shellcheck disable=SC2086
  "$verilator" --lint-only --top-module wv_top $parameters lint/verilator.vlt \
    -f "$work/rtl/wv_$build.f" >"$work/lint.log" 2>&1
}

rows=$work/rows.tsv
: >"$rows"
added=0
for class in control datapath; do
  have=$(awk -F '\t' -v class=$class '!/^#/ && $3 == class' "$table" | wc -l)
  need=$((per_class - have))
  ((need > 0)) || continue

  # lines already in the table are not drawn again
  awk -F '\t' -v class=$class '
    NR == FNR { if (!/^#/ && NF) used[$4 "\t" $5] = 1; next }
    $3 == class && !(($1 "\t" $2) in used)' "$table" "$candidates" >"$work/$class.tsv"

  # the first operator whose fault passes lint
  while ((need > 0)) && IFS=$'\t' read -r file line _ build old; do
    for name in $operator_names; do
      new=$(awk -v name="$name" "$mutate_awk"' { print mutation($0, name) }' <<<"$old")
      [[ -n $new && $new != "$old" ]] || continue
      lints_clean "$file" "$line" "$old" "$new" "$build" || continue
      unit=${file#rtl/wv_}
      unit=${unit%.sv}
      read -r bench test < <(choose_test "$file" "$old")
      if [[ $build == stripped ]]; then
        bench=top
        test=random
      fi
      # every row runs in the event-driven simulator, which builds a bench in seconds
      # where a Verilator build takes up to a minute
      last_id=$((last_id + 1))
      printf '%d\t%s\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\tsim\t1\n' \
        "$last_id" "$unit" "$class" "$file" "$line" "$old" "$new" "$bench" "$test" "$build" >>"$rows"
      echo "drew $last_id: $file:$line ($class, $name)"
      need=$((need - 1))
      added=$((added + 1))
      break
    done
  done < <(LC_ALL=C sort -t $'\t' -k 1,1 -k 2,2n "$work/$class.tsv" |
    shuf --random-source=<(seeded_stream "$seed $class"))

  if ((need > 0)); then
    echo "mutants_draw.sh: only $((per_class - need)) new $class lines could be drawn" >&2
    exit 1
  fi
done

if ((added > 0)); then
  echo "# draw $((draws + 1)): seed $seed" >>"$table"
  cat "$rows" >>"$table"
fi
echo "$added rows added to $table"
