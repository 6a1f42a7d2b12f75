../../../../rtl/blr_chirp_pkg.sv
../../../../rtl/blr_chirp_tables_pkg.sv
../../../../rtl/blr_ram_1r1w.sv
../../../../rtl/blr_chirp_cordic.sv
../../../../rtl/blr_chirp_nco.sv
../../../../rtl/blr_chirp_mix.sv
../../../../rtl/blr_chirp_cic.sv
../../../../rtl/blr_chirp_fir.sv
blr_chirp_frontend_tb.sv
