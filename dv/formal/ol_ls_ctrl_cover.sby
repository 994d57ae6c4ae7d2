[options]
mode cover
depth 45
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D OL_FORMAL --top ol_ls_ctrl_formal ol_ls_pkg.sv ol_ls_ctrl.sv ol_ls_ctrl_check.sv
prep -top ol_ls_ctrl_formal

[files]
rtl/ol_ls_pkg.sv
rtl/ol_assert.svh
rtl/ol_ls_ctrl.sv
dv/formal/ol_ls_ctrl_check.sv
