+incdir+../rtl
../rtl/ol_pkg.sv
../rtl/ol_sync.sv
../rtl/ol_ram.sv
../rtl/ol_rst_ctrl.sv
../rtl/ol_stage.sv
../rtl/ol_tap.sv
../rtl/ol_apb_cfg.sv
../rtl/ol_apb_view.sv
../rtl/ol_apb.sv
../rtl/ol_sched_fit.sv
../rtl/ol_sched.sv
../rtl/ol_march.sv
../rtl/ol_resp.sv
../rtl/ol_diag.sv
../rtl/ol_bira.sv
../rtl/ol_repair.sv
../rtl/ol_collar_window.sv
../rtl/ol_collar.sv
../rtl/ol_retain.sv
../rtl/ol_online.sv
../rtl/ol_mbist.sv
ol_sram_sg13g2.sv
ol_mbist_macro.sv
