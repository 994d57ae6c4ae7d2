[options]
mode cover
depth 22
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top ol_diag_formal ol_pkg.sv ol_fifo.sv ol_diag.sv ol_diag_check.sv
prep -top ol_diag_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_fifo.sv
rtl/ol_diag.sv
dv/formal/ol_diag_check.sv
