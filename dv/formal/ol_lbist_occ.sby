[options]
mode prove
multiclock on
timeout 1800

[engines]
abc pdr

[script]
read_verilog -formal ol_formal_step.v
read_slang -D OL_FORMAL --top ol_lbist_occ_formal ol_lbist_pkg.sv ol_sync.sv ol_clk_gate.sv ol_clk_mux.sv ol_lbist_occ.sv ol_lbist_occ_check.sv
prep -top ol_lbist_occ_formal

[files]
rtl/ol_lbist_pkg.sv
rtl/ol_assert.svh
rtl/ol_sync.sv
rtl/ol_clk_gate.sv
rtl/ol_clk_mux.sv
rtl/ol_lbist_occ.sv
dv/formal/ol_lbist_occ_check.sv
dv/formal/ol_formal_step.v
