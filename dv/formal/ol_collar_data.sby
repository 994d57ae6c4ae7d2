[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D OL_FORMAL_SKIP_ORDER -D OL_FORMAL_SKIP_PROGRESS -D OL_FORMAL_DATA -D OL_FORMAL_SMALL_OPS -D OL_FORMAL_QUEUE_PROVED --top ol_collar_order_formal ol_pkg.sv ol_collar_window.sv ol_collar.sv ol_collar_order_check.sv
prep -top ol_collar_order_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_collar_window.sv
rtl/ol_collar.sv
dv/formal/ol_collar_order_check.sv
