-F ../../../rtl/blr_chirp.f
blr_chirp_tb_top.sv
