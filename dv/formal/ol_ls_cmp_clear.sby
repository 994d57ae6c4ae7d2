[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D OL_FORMAL --top ol_ls_cmp_formal ol_ls_pkg.sv ol_ls_cmp.sv ol_ls_cmp_check.sv
prep -top ol_ls_cmp_formal

[files]
rtl/ol_ls_pkg.sv
rtl/ol_assert.svh
rtl/ol_ls_cmp.sv
dv/formal/ol_ls_cmp_check.sv
