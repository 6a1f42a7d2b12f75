[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top blr_spad_hist_formal blr_spad_pkg.sv blr_spad_hist_ram.sv blr_spad_hist.sv blr_spad_banks.sv blr_spad_hist_formal.sv
prep -top blr_spad_hist_formal

[files]
../../rtl/blr_spad_pkg.sv
blr_spad_hist_ram.sv
../../rtl/blr_spad_hist.sv
../../rtl/blr_spad_banks.sv
blr_spad_hist_formal.sv
