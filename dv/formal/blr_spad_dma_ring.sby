[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D PROVE_RING -D PROVE_HELPERS --top blr_spad_dma_ring_formal blr_spad_pkg.sv blr_dma_ring_pkg.sv blr_spad_dma_pkg.sv blr_spad_dma_ring_fifo.sv blr_spad_dma_ring_pack.sv blr_spad_dma_formal_wdata.sv blr_dma_ring.sv blr_spad_dma.sv blr_spad_dma_formal_pkg.sv blr_spad_dma_formal_env.sv blr_spad_dma_ring_formal.sv
setundef -anyseq
prep -top blr_spad_dma_ring_formal

[files]
../../rtl/blr_spad_pkg.sv
../../rtl/blr_dma_ring_pkg.sv
../../rtl/blr_spad_dma_pkg.sv
../../rtl/blr_dma_ring.sv
../../rtl/blr_spad_dma.sv
blr_spad_dma_ring_fifo.sv
blr_spad_dma_ring_pack.sv
blr_spad_dma_formal_wdata.sv
blr_spad_dma_formal_pkg.sv
blr_spad_dma_formal_env.sv
blr_spad_dma_ring_formal.sv
