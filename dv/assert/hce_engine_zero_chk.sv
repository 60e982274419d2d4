// Checker of the core zeroization after a job cut short by a key zeroization (hce_engine).
//
// Function: from the cycle a cut job's squeeze command (ST_KEY_ZEROIZED) is taken until the
// core is zeroized, the core takes no pass command and no midstate, so that no pass of a later
// job runs on a core that still holds the cut job's key-dependent state (key store and engine
// microarchitecture, zeroization of the core). The cover points show the window reached: a
// command or midstate offered while the zeroization is owed. Input-only, bound by name in
// hce_engine_zero_bind.sv. Latency and handshakes: none.

`default_nettype none

module hce_engine_zero_chk (
    input wire logic clk_i,        // eclk
    input wire logic rst_ni,       // engine reset, active low
    input wire logic zero_cut_i,   // a cut job's squeeze command is taken
    input wire logic core_zero_i,  // the core is zeroized in this cycle
    input wire logic cmd_valid_i,  // the sequencer offers a pass command
    input wire logic cmd_fire_i,   // the core takes a pass command
    input wire logic mid_valid_i,  // the sequencer offers a midstate
    input wire logic mid_fire_i    // the core takes a midstate
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  // A zeroization is owed from the cut's squeeze command to the core's zeroization.
  logic owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (zero_cut_i) begin
      owed_q <= 1'b1;
    end else if (core_zero_i) begin
      owed_q <= 1'b0;
    end
  end

  a_no_pass_before_zero :
  assert property (@(posedge clk_i) disable iff (chk_off) owed_q |-> !cmd_fire_i && !mid_fire_i)
  else $error("a pass command or midstate taken before the core was zeroized after a cut job");

  c_cmd_owed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owed_q && cmd_valid_i);
  c_mid_owed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owed_q && mid_valid_i);

endmodule

`default_nettype wire
