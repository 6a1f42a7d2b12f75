[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top blr_accum_formal blr_pkg.sv blr_accum.sv blr_accum_formal.sv
prep -top blr_accum_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_accum.sv
blr_accum_formal.sv
