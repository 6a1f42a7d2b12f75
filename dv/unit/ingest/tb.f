../../../rtl/blr_pkg.sv
../../../rtl/blr_ram_1r1w.sv
../../../rtl/blr_ingest.sv
blr_ingest_tb.sv
