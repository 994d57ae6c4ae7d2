[options]
mode prove
multiclock on
timeout 1800

[engines]
abc pdr

[script]
read_verilog -formal ol_formal_step.v
read_slang --extern-modules --top ol_rst_ctrl_formal ol_pkg.sv ol_sync.sv ol_rst_sync.sv ol_rst_ctrl.sv ol_rst_ctrl_check.sv
prep -top ol_rst_ctrl_formal

[files]
rtl/ol_pkg.sv
rtl/ol_assert.svh
rtl/ol_sync.sv
rtl/ol_rst_sync.sv
rtl/ol_rst_ctrl.sv
dv/formal/ol_rst_ctrl_check.sv
dv/formal/ol_formal_step.v
