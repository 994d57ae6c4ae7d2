[options]
mode cover
depth 24
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D OL_FORMAL_DATA -D OL_FORMAL_SKIP_SAVE_ORDER --top ol_collar_order_formal ol_pkg.sv ol_collar_window.sv ol_collar.sv ol_collar_order_check.sv
prep -top ol_collar_order_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_collar_window.sv
rtl/ol_collar.sv
dv/formal/ol_collar_order_check.sv
