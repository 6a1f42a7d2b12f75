../../../rtl/blr_pkg.sv
../../../rtl/blr_dma_pkg.sv
../../../rtl/blr_fifo.sv
../../../rtl/blr_dma_pack.sv
../../../rtl/blr_dma_beats.sv
../../../rtl/blr_dma_wdata.sv
../../../rtl/blr_dma.sv
blr_dma_tb.sv
