// ol_lbist with the clock wrappers on IHP SG13G2 cells
+incdir+../rtl
../rtl/ol_pkg.sv
../rtl/ol_lbist_table.sv
../rtl/ol_lbist_pkg.sv
../rtl/ol_sync.sv
../rtl/ol_rst_sync.sv
ol_clk_gate_sg13g2.sv
ol_clk_mux_sg13g2.sv
../rtl/ol_tap.sv
../rtl/ol_lbist_regs.sv
../rtl/ol_lbist_occ.sv
../rtl/ol_lbist_decomp.sv
../rtl/ol_lbist_compact.sv
../rtl/ol_lbist_misr.sv
../rtl/ol_lbist_seq.sv
../rtl/ol_lbist.sv
