#!/usr/bin/env bash
# usage: scripts/mutants_eqy.sh ID [MODULE]
# proves MODULE (by default the module of the row file), with its default parameters, equal to
# its copy with the fault; dv/mutants/MODULE.match may name further nets to match, one a line
set -euo pipefail
cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants.tsv}
work=$(realpath -m "${MUTANT_DIR:-build/mutants}")/eqy/$1
seconds=${MUTANT_EQY_TIMEOUT:-900}
IFS=$'\t' read -r _ _ _ file line old new _ _ build _ < <(awk -F '\t' -v id="$1" '!/^#/ && $1 == id' "$table")
module=${2:-$(basename "$file" .sv)}

rm -rf "$work" && mkdir -p "$work/gate"
if [[ "$(sed -n "${line}p" "$file")" != *"$old"* ]]; then
  echo "FAIL eqy row $1: $file:$line no longer holds its text"
  exit 1
fi
LINE=$line OLD=$old NEW=$new awk 'FNR == ENVIRON["LINE"] { at = index($0, ENVIRON["OLD"])
  $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"])) } 1' \
  "$file" >"$work/gate/${file##*/}"

# every file of the row's build, with the row file taken from the copy in the gate
# and the proof environments of dv/mutants, which drive a module's inputs as its neighbours do
list_files() {
  local entry
  while read -r entry; do
    case $entry in
    -f\ *) list_files "${entry#-f }" ;;
    rtl/*.sv) echo "$PWD/$entry" ;;
    esac
  done < <(sed -e 's|//.*||' "$1")
}
[[ $build == stripped ]] && build=default
gold="$(list_files "rtl/wv_$build.f" | tr '\n' ' ') $(ls "$PWD"/dv/mutants/*.sv | tr '\n' ' ')"
gate=${gold/$PWD\/$file/$work\/gate\/${file##*/}}
extra=$PWD/dv/mutants/$module.match
cd "$work"

# Both sides are wrapped so that rst_n is asserted in the first cycle and the proof starts
# from reset. The outputs read zero in that first cycle, before the reset has taken hold. Registers without reset are matched by name and cut, so their contents are free
# but equal on both sides, and every other net inside the module is left unmatched. A name
# that the match patterns cannot spell stays unmatched, which only makes a partition larger.
yosys -q -p "read_slang --top $module $gold; prep -top $module; write_json ports.json"
python3 - "$module" <<'EOF'
import json, sys
module = sys.argv[1]
ports = json.load(open("ports.json"))["modules"][module]["ports"]
if "clk" not in ports or "rst_n" not in ports:
    sys.exit(f"{module} has no clk and rst_n")
with open("wrapper.sv", "w") as out:
    out.write("module wv_eqy_top (\n" + ",\n".join(
        f"    {port['direction']} logic [{len(port['bits']) - 1}:0] {name}" for name, port in ports.items()))
    out.write("\n);\n  logic first = 1'b1;\n  always_ff @(posedge clk) first <= 1'b0;\n")
    outputs = [name for name, port in ports.items() if port["direction"] == "output"]
    for name in outputs:
        out.write(f"  logic [{len(ports[name]['bits']) - 1}:0] dut_{name};\n")
        out.write(f"  assign {name} = first ? '0 : dut_{name};\n")
    out.write(f"  {module} dut (\n" + ",\n".join(
        f"      .{name}({'rst_n && !first' if name == 'rst_n' else 'dut_' + name if name in outputs else name})"
        for name in ports) + "\n  );\nendmodule\n")
EOF
yosys -q -p "read_slang --top wv_eqy_top $gold wrapper.sv; prep -top wv_eqy_top; flatten; write_json flat.json"
python3 - "$extra" >match.txt <<'EOF'
import json, os, re, sys
top = json.load(open("flat.json"))["modules"]["wv_eqy_top"]
if top["netnames"]["first"]["attributes"].get("init", "").lstrip("0") != "1":
    sys.exit("the first-cycle register has no initial value")
bits = {}
for name, net in top["netnames"].items():
    for bit in net["bits"]:
        bits.setdefault(bit, []).append(name)
matched = set(top["ports"])
for cell in top["cells"].values():
    if cell["type"] in ("$dff", "$dffe"):
        for bit in cell["connections"]["Q"]:
            matched.update(bits.get(bit, []))
matched.discard("first")
# nets inside the environment that are matched as well, each one proved in its own partition
if os.path.exists(sys.argv[1]):
    for name in (word for line in open(sys.argv[1]) for word in line.split("#")[0].split()):
        if name not in top["netnames"]:
            sys.exit(f"{sys.argv[1]} names {name}, which is no net of the design")
        matched.add(name)
print("\n".join(f"gold-match {name}" for name in sorted(matched) if re.fullmatch(r"[A-Za-z0-9_.]+", name)))
EOF
cat >row.eqy <<EOF
[gold]
read_slang --top wv_eqy_top $gold $work/wrapper.sv
prep -top wv_eqy_top
flatten

[gate]
read_slang --top wv_eqy_top $gate $work/wrapper.sv
prep -top wv_eqy_top
flatten

[match *]
nodefault
$(cat match.txt)

[strategy pdr]
use sby
engine abc pdr
depth 20
timeout $seconds
EOF

# an undecided or unfinished proof is no proof
if TMPDIR=/tmp timeout $((seconds + 300)) eqy -j "${MUTANT_EQY_JOBS:-2}" -f row.eqy -d run >eqy.log 2>&1; then
  echo "PASS eqy row $1: $module from reset equals its copy with the fault"
else
  echo "FAIL eqy row $1: $(grep -m 1 -E 'Could not prove|ERROR|DONE' eqy.log || echo 'no verdict'), see $work/eqy.log"
  exit 1
fi
