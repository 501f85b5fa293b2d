`verilator_config

// Bound checkers sample rst_n in "disable iff", which Verilator counts as a
// synchronous use next to the design's asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
