`verilator_config

// The assertions read rst_ni in their disable iff clause, which Verilator counts as a
// synchronous use beside the asynchronous reset of the flops. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
