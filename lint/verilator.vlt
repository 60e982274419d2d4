// Lint waivers of `make lint` for Verilator, each with its reason.
`verilator_config
// Package-wide constants and mode functions are used by some configurations only.
lint_off -rule UNUSEDPARAM -file "*hce_pkg.sv"
// Field names such as 'queue' match C++ words; Verilator renames them internally.
lint_off -rule SYMRSVDWORD -file "*hce_pkg.sv"
// Outputs of common cells that a user does not need (a FIFO's level, say) are left open on
// purpose, by name, so that the reader sees them.
lint_off -rule PINCONNECTEMPTY
