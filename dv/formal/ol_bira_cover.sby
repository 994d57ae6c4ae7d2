[options]
mode cover
depth 12
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top ol_bira_formal ol_pkg.sv ol_bira.sv ol_bira_check.sv
prep -top ol_bira_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_bira.sv
dv/formal/ol_bira_check.sv
