`verilator_config

// Bound checkers sample rst_n in "disable iff", which Verilator counts as a
// synchronous use next to the design's asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The package serves every unit and both set counts, so no single build uses
// every size, and the address and leader functions take whole words to use
// some of their bits.
lint_off -rule UNUSEDPARAM -file "*/sfl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/sfl_pkg.sv"

// The synchronizer's last flop drives every asynchronous reset of the slice,
// which is the purpose of the reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*/sfl_rst_sync.sv"
