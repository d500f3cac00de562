`verilator_config

// The package serves every unit, so any one lint top leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/czn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/common/czn_pkg.sv"

// SCALE_NAN is an int constant written as 8'hFF. The value is right and the
// widening is intended, until the literal is written unsized.
lint_off -rule WIDTHEXPAND -file "*czn_pkg.sv" -match "*SCALE_NAN*"

// The bound checkers sample rst_n in "disable iff", which Verilator counts as a
// synchronous use of a net that the design flops use as asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// An output left open as ".level()" is how we mark a port that is not needed
// here, such as the level of a FIFO whose fullness is not used.
lint_off -rule PINCONNECTEMPTY
