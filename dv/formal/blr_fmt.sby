[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top blr_fmt_formal blr_pkg.sv blr_fmt_xform.sv blr_fmt_stream.sv blr_fmt.sv blr_fmt_formal.sv
prep -top blr_fmt_formal

[files]
../../rtl/blr_pkg.sv
../../rtl/blr_fmt_xform.sv
../../rtl/blr_fmt_stream.sv
../../rtl/blr_fmt.sv
blr_fmt_formal.sv
