ol_march_tb.sv
