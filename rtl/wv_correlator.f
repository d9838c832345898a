// packages
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_bdt_pkg.sv
rtl/wv_pf_pkg.sv

// wrappers
rtl/wv_reset_sync.sv

// receiver shared with the classifier
rtl/wv_bdt_frame_rx.sv

-f rtl/wv_pf_units.f
