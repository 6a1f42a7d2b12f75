../../../rtl/blr_pkg.sv
../../../rtl/blr_post_pkg.sv
../../../rtl/blr_fifo.sv
../../../rtl/blr_div.sv
../../../rtl/blr_post_acc.sv
../../../rtl/blr_post_mul.sv
../../../rtl/blr_post_round.sv
../../../rtl/blr_post_sub.sv
../../../rtl/blr_post_window.sv
../../../rtl/blr_post_full.sv
../../../rtl/blr_post_out.sv
../../../rtl/blr_echo_div.sv
../../../rtl/blr_echo.sv
../../../rtl/blr_post.sv
blr_post_tb.sv
