[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top blr_spad_sched_formal blr_spad_pkg.sv blr_spad_sched.sv blr_spad_sched_formal.sv
prep -top blr_spad_sched_formal

[files]
../../rtl/blr_spad_pkg.sv
../../rtl/blr_spad_sched.sv
blr_spad_sched_formal.sv
