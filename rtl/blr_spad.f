blr_spad_pkg.sv
blr_spad_csr_pkg.sv
blr_dma_ring_pkg.sv
blr_spad_dma_pkg.sv
blr_fifo.sv
blr_ram_1p.sv
blr_csr_pkg.sv
blr_run_ctrl.sv
blr_axil_port.sv
blr_spad_csr_check.sv
blr_spad_csr.sv
blr_spad_sched.sv
blr_spad_ingest.sv
blr_spad_hist.sv
blr_spad_banks.sv
blr_spad_rate_div.sv
blr_spad_rate_scan.sv
blr_spad_rate_stats.sv
blr_spad_rate_beats.sv
blr_spad_rate.sv
blr_spad_detect_div.sv
blr_spad_detect_window.sv
blr_spad_detect_sig.sv
blr_spad_detect_peak.sv
blr_spad_detect_finish.sv
blr_spad_detect.sv
blr_dma_stream.sv
blr_spad_dma_pack.sv
blr_dma_beats.sv
blr_spad_dma_wdata.sv
blr_dma_ring.sv
blr_spad_dma.sv
blr_spad_top.sv
