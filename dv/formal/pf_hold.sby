# Unbounded by k-induction at depth 8, on the framer alone. Its inputs follow the pass
# schedule that the fixed-latency proof asserts at the top level, and the pass header it is
# handed is the one that the slot proof checks. The header and the candidates are free. The
# CRC in words 8 to 15 is not proved here and is checked by the benches.
[tasks]
framer_hold framer prove
cover framer

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
framer: read_slang --top wv_pf_framer wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_pf_framer.sv wv_pf_pass_env_formal.sv wv_pf_framer_formal.sv
hierarchy -top wv_pf_framer
proc
prep -top wv_pf_framer
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_bdt_pkg.sv
rtl/wv_pf_pkg.sv
rtl/wv_pf_framer.sv
dv/formal/wv_pf_pass_env_formal.sv
dv/formal/wv_pf_framer_formal.sv
