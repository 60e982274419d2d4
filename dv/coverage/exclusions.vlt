`verilator_config
// Line and branch coverage exclusions of `make coverage` (the coverage build of dv/hce_sim.py,
// HCE_COVERAGE=1). One exclusion a line: a file, or a region of an RTL file (-lines, its
// first line or first-last) whose reason, after "//", starts with a quoted piece of the
// region's first line; dv/coverage/hce_coverage.py fails on an exclusion without a reason and
// on a region whose first line no longer holds that text. The checkers' cover points
// (--coverage-user) are counted whatever this file says.

// Not RTL: the bound checkers, test wrappers and RAM models under dv/ are measured by their
// cover points, not by line coverage.
coverage_off -file "dv/*"  // testbench and checker code, not the design

// Constant functions, called only in localparam initializers and evaluated at elaboration;
// their bodies are instrumented all the same and never run in simulation.
coverage_off -file "rtl/common/hce_ram_1p_tiles.sv" -lines 88-111  // "tiles_of": and pick_macro
coverage_off -file "rtl/common/hce_ram_2p_tiles.sv" -lines 43-66  // "tiles_of": and pick_macro
coverage_off -file "rtl/core/hce_keccak_round.sv" -lines 25-40  // "rho_offsets": table RHO

// State machine defaults. The state register is enum-typed, reset to an enumerated state and
// assigned only enumerated states, so after reset it holds no other encoding: where every
// encoding has an arm the default is never taken, and where some have none (the number of
// encodings with an arm is given) none of those is ever held.
coverage_off -file "rtl/common/hce_fifo_async.sv" -lines 164  // "wr_state_d = W_REQ": 4 of 4
coverage_off -file "rtl/common/hce_fifo_async.sv" -lines 283  // "rd_state_d = R_WAIT": 4 of 4
coverage_off -file "rtl/core/hce_core_seq.sv" -lines 256  // "state_d = ST_IDLE": 8 of 8
coverage_off -file "rtl/core/hce_core_seq.sv" -lines 351  // "default: ;": output decode, 8 of 8
coverage_off -file "rtl/ctx/hce_ctx.sv" -lines 319  // "scr_state_d = SCR_IDLE": 4 of 4
coverage_off -file "rtl/keys/hce_keys_intake.sv" -lines 122-124  // "default: begin": 2 of 2
coverage_off -file "rtl/keys/hce_keys_use.sv" -lines 210-212  // "default: begin": 4 of 4
coverage_off -file "rtl/pad/hce_pad_frame.sv" -lines 304-306  // "default: begin": 6 of 8
coverage_off -file "rtl/seq/hce_seq_ctl.sv" -lines 482  // "state_d = S_IDLE": 19 of 32
coverage_off -file "rtl/seq/hce_seq_stack.sv" -lines 151  // "state_d = K_IDLE": 3 of 4
coverage_off -file "rtl/seq/hce_seq_stack.sv" -lines 241  // "scr_state_d = SCR_IDLE": 4 of 4
