[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top blr_dma_pack_formal blr_pkg.sv blr_dma_pkg.sv blr_fifo.sv blr_dma_pack.sv blr_dma_pack_formal.sv
prep -top blr_dma_pack_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_dma_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_dma_pack.sv
blr_dma_pack_formal.sv
