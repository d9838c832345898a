[tasks]
prove_small small prove
prove_large large prove
prove_long long prove
prove_wide wide prove
prove_full full prove
cover small

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
small: read_slang --top wv_sorter_formal -G LIST_LENGTH=3 -G NUM_INPUTS=2 -G KEY_W=3 wv_pkg.sv wv_sorter.sv wv_sorter_formal.sv
large: read_slang --top wv_sorter_formal -G LIST_LENGTH=4 -G NUM_INPUTS=3 -G KEY_W=2 wv_pkg.sv wv_sorter.sv wv_sorter_formal.sv
long: read_slang --top wv_sorter_formal -G LIST_LENGTH=8 -G NUM_INPUTS=2 -G KEY_W=2 wv_pkg.sv wv_sorter.sv wv_sorter_formal.sv
wide: read_slang --top wv_sorter_formal -G LIST_LENGTH=5 -G NUM_INPUTS=5 -G KEY_W=2 wv_pkg.sv wv_sorter.sv wv_sorter_formal.sv
full: read_slang --top wv_sorter_formal -G LIST_LENGTH=8 -G NUM_INPUTS=5 -G KEY_W=1 wv_pkg.sv wv_sorter.sv wv_sorter_formal.sv
prep -top wv_sorter_formal

[files]
rtl/wv_pkg.sv
rtl/wv_sorter.sv
dv/formal/wv_sorter_formal.sv
