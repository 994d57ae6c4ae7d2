`verilator_config
// Lint waivers of the lockstep build, each with its reason, beside those of ol_lint.vlt

// The data port decides device accesses by region and attribute and checks the attribute in
// stage U, so some request fields have no reader
lint_off -rule UNUSEDSIGNAL -file "*/ol_ls_commit.sv" -match "*'p_req_i'*"

// Stage U hands the whole sample to the data port, whose fetch ready and reset flag belong to
// other units
lint_off -rule UNUSEDSIGNAL -file "*/ol_ls_commit.sv" -match "*'stage_u_i'*"
