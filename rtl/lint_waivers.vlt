`verilator_config

// The assertions read rst_ni in their disable iff clause, which Verilator counts as a
// synchronous use beside the asynchronous reset of the flops. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The package holds the constants of every unit, and a lint run of a single unit leaves most
// of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/crn_pkg.sv"

// A name that is also a C++ word (abort) is renamed in the C++ that Verilator writes, so the
// warning has no effect on the design.
lint_off -rule SYMRSVDWORD -file "*"
