ol_march_tb.sv
../formal/ol_march_check.sv
../formal/ol_march_bind.sv
