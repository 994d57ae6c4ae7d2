[options]
mode cover
depth 30
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top ol_march_formal ol_pkg.sv ol_march.sv ol_march_check.sv
prep -top ol_march_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_march.sv
dv/formal/ol_march_check.sv
