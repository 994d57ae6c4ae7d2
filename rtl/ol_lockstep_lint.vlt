`verilator_config
// Lint waivers of the lockstep build, each with its reason, beside those of ol_lint.vlt
