`verilator_config
// Lint waivers for Verilator, each with its reason

// The assertion macros disable on the synchronously released reset that also
// drives the flops' asynchronous reset pins, which Verilator reports as mixed use.
lint_off -rule SYNCASYNCNET
