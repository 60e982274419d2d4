`verilator_config
// Line and branch coverage exclusions of `make coverage` (the coverage build of dv/hce_sim.py,
// HCE_COVERAGE=1). One exclusion a line, a file or a region of the RTL, and its reason on the
// same line after "//"; dv/coverage/hce_coverage.py fails on a coverage_off line without one.
// The checkers' cover points (--coverage-user) are counted whatever this file says.

// Not RTL: the bound checkers, test wrappers and RAM models under dv/ are measured by their
// cover points, not by line coverage.
coverage_off -file "dv/*"  // testbench and checker code, not the design
