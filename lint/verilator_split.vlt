// Directives (not waivers) for every Verilator run of the design: `make lint` and the
// simulation builds (dv/hce_sim.py). They change no behaviour.
`verilator_config
// The leaf buffer's byte shifter keeps its stages in one packed array, each stage computed
// from the one before: as one variable that reads as a combinational loop, which Verilator's
// loop breaking then spends most of its run on (about two thirds of a Secure-boot lint).
// Split into one variable per stage, the array has no loop.
split_var -module "hce_seq_leaf" -var "shift_stage"
