../../../rtl/blr_pkg.sv
../../../rtl/blr_ram_1r1w.sv
../../../rtl/blr_banks.sv
../../../rtl/blr_fifo.sv
../../../rtl/blr_fmt_xform.sv
../../../rtl/blr_fmt_stream.sv
../../../rtl/blr_fmt.sv
blr_fmt_tb.sv
