[options]
mode cover
depth 22
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top ol_resp_formal ol_pkg.sv ol_fifo.sv ol_resp.sv ol_resp_check.sv
prep -top ol_resp_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_fifo.sv
rtl/ol_resp.sv
dv/formal/ol_resp_check.sv
