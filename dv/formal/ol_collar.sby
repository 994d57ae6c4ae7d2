[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang --top ol_collar_formal ol_pkg.sv ol_collar_window.sv ol_collar.sv ol_collar_check.sv
prep -top ol_collar_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_collar_window.sv
rtl/ol_collar.sv
dv/formal/ol_collar_check.sv
