`verilator_config
// Coverage counts rtl/ only, so the testbench, its models and the bound checkers carry no points.
coverage_off -file "*/dv/*"
// Inlined into the four chain instances, the macro model's fault_t comes out as one C++ struct
// per instance under a single name, which the compiler refuses. Kept as a module of its own,
// it is written once.
no_inline -module "ol_mem_model"
// The lockstep testbenches are named relative to the top of the tree, where the pattern above
// does not match them. Left in, their points make the top-level runs take three times as long.
coverage_off -file "dv/tb/lockstep/*"
coverage_off -file "dv/unit/ol_ls_*"
