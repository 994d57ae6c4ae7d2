../tb/ol_mem_model.sv
ol_collar_tb.sv
../formal/ol_collar_order_check.sv
../formal/ol_collar_bind.sv
