[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wv_deskew_fifo_formal wv_pkg.sv wv_deskew_fifo.sv wv_deskew_fifo_formal.sv
prep -top wv_deskew_fifo_formal

[files]
rtl/wv_pkg.sv
rtl/wv_deskew_fifo.sv
dv/formal/wv_deskew_fifo_formal.sv
