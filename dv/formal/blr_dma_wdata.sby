[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top blr_dma_wdata_formal blr_pkg.sv blr_dma_pkg.sv blr_fifo.sv blr_dma_beats.sv blr_dma_wdata.sv blr_fifo_props.sv blr_dma_wdata_formal.sv
prep -top blr_dma_wdata_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_dma_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_dma_beats.sv
../../rtl/blr_dma_wdata.sv
blr_fifo_props.sv
blr_dma_wdata_formal.sv
