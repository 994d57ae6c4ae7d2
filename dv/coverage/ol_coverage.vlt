`verilator_config
// Coverage counts rtl/ only, so the testbench, its models and the bound checkers carry no points.
coverage_off -file "*/dv/*"
// Inlined into the four chain instances, the macro model's fault_t comes out as one C++ struct
// per instance under a single name, which the compiler refuses. Kept as a module of its own,
// it is written once.
no_inline -module "ol_mem_model"
