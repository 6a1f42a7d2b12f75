[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D PROVE_PAGE -D PROVE_QUEUE_SHAPE -D PROVE_OUTSTANDING -D PROVE_FINAL -D PROVE_RING -D PROVE_BEATS -D PROVE_PACK -D PROVE_QUEUES -D PROVE_ORDER -D PROVE_PACK_LINKS --top blr_dma_formal blr_pkg.sv blr_dma_pkg.sv blr_fifo.sv blr_dma_pack.sv blr_dma_beats.sv blr_dma_wdata.sv blr_dma.sv blr_fifo_props.sv blr_dma_formal.sv
prep -top blr_dma_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_dma_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_dma_pack.sv
../../rtl/blr_dma_beats.sv
../../rtl/blr_dma_wdata.sv
../../rtl/blr_dma.sv
blr_fifo_props.sv
blr_dma_formal.sv
