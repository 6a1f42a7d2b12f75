[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc --nomem bitwuzla

[script]
read_slang -D SYNTHESIS -D PROVE_QUEUES -D PROVE_HELPERS --top blr_dma_pack_queue_formal blr_pkg.sv blr_dma_pkg.sv blr_fifo.sv blr_dma_pack.sv blr_dma_beats.sv blr_fifo_props.sv blr_fifo_bind.sv blr_dma_pack_queue_formal.sv
prep -top blr_dma_pack_queue_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_dma_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_dma_pack.sv
../../rtl/blr_dma_beats.sv
blr_fifo_props.sv
blr_fifo_bind.sv
blr_dma_pack_queue_formal.sv
