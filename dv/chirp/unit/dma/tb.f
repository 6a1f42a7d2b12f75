../../../../rtl/blr_chirp_pkg.sv
../../../../rtl/blr_dma_ring_pkg.sv
../../../../rtl/blr_fifo.sv
../../../../rtl/blr_dma_beats.sv
../../../../rtl/blr_dma_stream.sv
../../../../rtl/blr_dma_ring.sv
../../../../rtl/blr_chirp_dma_wdata.sv
../../../../rtl/blr_chirp_dma.sv
blr_chirp_dma_tb.sv
