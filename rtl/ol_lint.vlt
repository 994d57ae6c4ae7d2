`verilator_config
// Lint waivers for Verilator, each with its reason

// The assertion macros disable on the synchronously released reset that also
// drives the flops' asynchronous reset pins, which Verilator reports as mixed use.
lint_off -rule SYNCASYNCNET

// The package functions take whole geometry and record fields, and some call
// sites use only their low bits.
lint_off -rule UNUSEDSIGNAL -file "*/ol_pkg.sv" -match "*function variable*"
