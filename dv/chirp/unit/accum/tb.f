../../../../rtl/blr_chirp_pkg.sv
../../../../rtl/blr_ram_1p.sv
../../../../rtl/blr_chirp_banks.sv
../../../../rtl/blr_chirp_accum.sv
blr_chirp_accum_tb.sv
