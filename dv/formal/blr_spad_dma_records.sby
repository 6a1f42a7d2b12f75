[options]
mode bmc
depth 20
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top blr_spad_dma_records_formal blr_spad_pkg.sv blr_dma_ring_pkg.sv blr_spad_dma_pkg.sv blr_fifo.sv blr_dma_stream.sv blr_spad_dma_pack.sv blr_spad_dma_formal_wdata.sv blr_dma_ring.sv blr_spad_dma.sv blr_spad_dma_formal_pkg.sv blr_spad_dma_formal_env.sv blr_spad_dma_records_formal.sv
setundef -anyseq
prep -top blr_spad_dma_records_formal

[files]
../../rtl/blr_spad_pkg.sv
../../rtl/blr_dma_ring_pkg.sv
../../rtl/blr_spad_dma_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_dma_stream.sv
../../rtl/blr_spad_dma_pack.sv
../../rtl/blr_dma_ring.sv
../../rtl/blr_spad_dma.sv
blr_spad_dma_formal_wdata.sv
blr_spad_dma_formal_pkg.sv
blr_spad_dma_formal_env.sv
blr_spad_dma_records_formal.sv
