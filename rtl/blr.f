blr_pkg.sv
blr_post_pkg.sv
blr_dma_pkg.sv
blr_fifo.sv
blr_div.sv
blr_ram_1r1w.sv
blr_banks.sv
blr_seq.sv
blr_ingest.sv
blr_accum.sv
blr_fmt_xform.sv
blr_fmt_stream.sv
blr_fmt.sv
blr_echo_div.sv
blr_echo.sv
blr_post_acc.sv
blr_post_mul.sv
blr_post_round.sv
blr_post_sub.sv
blr_post_window.sv
blr_post_full.sv
blr_post_out.sv
blr_post.sv
blr_dma_pack.sv
blr_dma_beats.sv
blr_dma_wdata.sv
blr_dma.sv
blr_check.sv
blr_csr_pkg.sv
blr_run_ctrl.sv
blr_axil_port.sv
blr_csr.sv
blr_top.sv
