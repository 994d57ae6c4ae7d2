-F ../rtl/ol_mbist.f
ol_sram_sg13g2.sv
ol_mbist_macro.sv
