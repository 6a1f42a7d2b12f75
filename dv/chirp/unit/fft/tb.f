../../../../rtl/blr_chirp_pkg.sv
../../../../rtl/blr_chirp_tables_pkg.sv
../../../../rtl/blr_ram_1p.sv
../../../../rtl/blr_ram_1r1w.sv
../../../../rtl/blr_fifo.sv
../../../../rtl/blr_chirp_fft_window.sv
../../../../rtl/blr_chirp_fft_twiddle.sv
../../../../rtl/blr_chirp_fft_delay.sv
../../../../rtl/blr_chirp_fft_stage.sv
../../../../rtl/blr_chirp_fft.sv
blr_chirp_fft_tb.sv
