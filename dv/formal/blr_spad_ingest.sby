[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D PROVE_QUEUES --top blr_spad_ingest_formal blr_spad_pkg.sv blr_fifo.sv blr_spad_ingest.sv blr_fifo_props.sv blr_spad_ingest_formal.sv
prep -top blr_spad_ingest_formal

[files]
../../rtl/blr_spad_pkg.sv
../../rtl/blr_fifo.sv
../../rtl/blr_spad_ingest.sv
blr_fifo_props.sv
blr_spad_ingest_formal.sv
