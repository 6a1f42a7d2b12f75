blr_csr_pkg.sv
blr_chirp_pkg.sv
blr_chirp_tables_pkg.sv
blr_dma_ring_pkg.sv
blr_fifo.sv
blr_ram_1p.sv
blr_ram_1r1w.sv
blr_axil_port.sv
blr_run_ctrl.sv
blr_chirp_csr_check.sv
blr_chirp_csr.sv
blr_chirp_cordic.sv
blr_chirp_nco.sv
blr_chirp_mix.sv
blr_chirp_cic.sv
blr_chirp_fir.sv
blr_chirp_accum.sv
blr_chirp_banks.sv
blr_chirp_fft_twiddle.sv
blr_chirp_fft_delay.sv
blr_chirp_fft_stage.sv
blr_chirp_fft_window.sv
blr_chirp_fft.sv
blr_spad_detect_div.sv
blr_chirp_echo_add.sv
blr_chirp_echo_lzc.sv
blr_chirp_echo_float.sv
blr_chirp_echo_power.sv
blr_chirp_echo_keep.sv
blr_chirp_echo_finish.sv
blr_chirp_echo.sv
blr_dma_beats.sv
blr_dma_stream.sv
blr_dma_ring.sv
blr_chirp_dma_wdata.sv
blr_chirp_dma.sv
blr_chirp_top.sv
