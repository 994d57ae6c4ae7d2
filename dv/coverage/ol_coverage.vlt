`verilator_config
// Coverage counts rtl/ only, so the testbench, its models and the bound checkers carry no points.
coverage_off -file "*/dv/*"
