`verilator_config
// Lint waivers of the logic BIST build, each with its reason, beside those of ol_lint.vlt

// ol_lbist reuses ol_tap, which takes its access types from ol_pkg, so the memory BIST
// constants of that package have no reader in this build.
lint_off -rule UNUSEDPARAM -file "*/ol_pkg.sv"
