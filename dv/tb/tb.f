+incdir+.
ol_tb_pkg.sv
ol_tb_if.sv
ol_mem_model.sv
ol_fuse_model.sv
ol_tb_node.sv
tb.sv
../formal/ol_collar_order_check.sv
../formal/ol_resp_check.sv
../formal/ol_diag_check.sv
../formal/ol_march_check.sv
../formal/ol_stage_check.sv
../formal/ol_collar_bind.sv
../formal/ol_resp_bind.sv
../formal/ol_diag_bind.sv
../formal/ol_march_bind.sv
../formal/ol_stage_bind.sv
