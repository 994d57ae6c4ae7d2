../tb/ol_mem_model.sv
ol_collar_tb.sv
