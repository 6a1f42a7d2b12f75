[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D PROVE_QUEUES --top blr_fifo_formal blr_pkg.sv blr_fifo.sv blr_fifo_props.sv blr_fifo_formal.sv
prep -top blr_fifo_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_fifo.sv
blr_fifo_props.sv
blr_fifo_formal.sv
