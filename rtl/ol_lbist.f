+incdir+.
ol_pkg.sv
ol_lbist_table.sv
ol_lbist_pkg.sv
ol_sync.sv
ol_rst_sync.sv
ol_clk_gate.sv
ol_clk_mux.sv
ol_tap.sv
ol_lbist_regs.sv
ol_lbist_occ.sv
ol_lbist_decomp.sv
ol_lbist_compact.sv
ol_lbist_misr.sv
ol_lbist_seq.sv
ol_lbist.sv
