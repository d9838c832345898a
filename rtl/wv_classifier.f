// packages
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_bdt_pkg.sv

// wrappers
rtl/wv_reset_sync.sv

-f rtl/wv_bdt_units.f
