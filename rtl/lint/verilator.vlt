`verilator_config

// The package serves every unit, so any one lint top leaves most of it unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/czn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/common/czn_pkg.sv"

// The bound checkers sample rst_n in "disable iff", which Verilator counts as a
// synchronous use of a net that the design flops use as asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// At the top the same reset comes out of the reset synchronizer's last flop, so
// the warning names that flop instead.
lint_off -rule SYNCASYNCNET -file "*czn_reset_sync.sv" -match "*release_q*"

// An output left open as ".level()" is how we mark a port that is not needed
// here, such as the level of a FIFO whose fullness is not used.
lint_off -rule PINCONNECTEMPTY
