+incdir+.
ol_pkg.sv
ol_sync.sv
ol_rst_sync.sv
ol_rst_ctrl.sv
ol_stage.sv
ol_tap.sv
ol_apb_cfg.sv
ol_apb_view.sv
ol_apb.sv
ol_sched_fit.sv
ol_sched_requests.sv
ol_sched_results.sv
ol_sched_collars.sv
ol_sched.sv
ol_march.sv
ol_fifo.sv
ol_resp.sv
ol_diag.sv
ol_bira.sv
ol_repair.sv
ol_collar_window.sv
ol_collar.sv
ol_retain.sv
ol_online.sv
ol_mbist.sv
