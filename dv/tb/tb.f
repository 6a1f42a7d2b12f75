-F ../../rtl/blr.f
blr_tb_top.sv
