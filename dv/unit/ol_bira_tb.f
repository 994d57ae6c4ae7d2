ol_bira_tb.sv
