../../../../rtl/blr_chirp_pkg.sv
../../../../rtl/blr_spad_detect_div.sv
../../../../rtl/blr_chirp_echo_add.sv
../../../../rtl/blr_chirp_echo_lzc.sv
../../../../rtl/blr_chirp_echo_float.sv
../../../../rtl/blr_chirp_echo_power.sv
../../../../rtl/blr_chirp_echo_keep.sv
../../../../rtl/blr_chirp_echo_finish.sv
../../../../rtl/blr_chirp_echo.sv
blr_chirp_echo_tb.sv
