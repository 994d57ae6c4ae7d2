[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D OL_FORMAL --top ol_lbist_compact_formal ol_lbist_pkg.sv ol_lbist_compact.sv ol_lbist_compact_check.sv
prep -top ol_lbist_compact_formal

[files]
rtl/ol_lbist_pkg.sv
rtl/ol_assert.svh
rtl/ol_lbist_compact.sv
dv/formal/ol_lbist_compact_check.sv
