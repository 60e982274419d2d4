// Checker of the engine's internal rules (hce_engine): core zeroization after a cut job, and
// the parity reports of chain and tree jobs.
//
// Function: from the cycle a cut job's squeeze command (ST_KEY_ZEROIZED) is taken until the
// core is zeroized, the core takes no pass command and no midstate, so that no pass of a later
// job runs on a core that still holds the cut job's key-dependent state (key store and engine
// microarchitecture, zeroization of the core). A chain or tree job that ends ST_STATE_PARITY
// sends its first parity report with its status (the error log record, PAR_CNT and the
// completion record's detail come from it; RAS unit microarchitecture, "Parity of the core's
// registers"), in whichever lane the failing pass ran: a split tree job's lane 1 reports are
// the tree's, kept in lane 0's registers, so lane 1's are empty from the cycle after the
// tree's header to its status (the header's cycle empties them). The cover points show the
// zeroization window reached (a command or midstate offered while it is owed) and a split tree
// ending on a report of either lane. Input-only, bound by name in hce_engine_int_bind.sv.
// Latency and handshakes: none.

`default_nettype none

module hce_engine_int_chk (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // engine reset, active low
    // Core zeroization after a cut job
    input wire logic zero_cut_i,  // a cut job's squeeze command is taken
    input wire logic core_zero_i,  // the core is zeroized in this cycle
    input wire logic cmd_valid_i,  // the sequencer offers a pass command
    input wire logic cmd_fire_i,  // the core takes a pass command
    input wire logic mid_valid_i,  // the sequencer offers a midstate
    input wire logic mid_fire_i,  // the core takes a midstate
    // Parity reports of chain and tree jobs
    input wire logic seq_job_i,  // a chain or tree job is in the sequencer's step controls
    input wire logic split_job_i,  // lane 0 runs a split tree job
    input wire logic sts_fire_i,  // a status leaves the engine
    input wire logic sts_parity_i,  // ... with ST_STATE_PARITY
    input wire logic par_err_valid_i,  // the report goes to the RAS unit with it
    input wire logic lane1_rep_i,  // the core's report of this cycle names lane 1
    input wire logic lane1_pend_i,  // lane 1's pending report register is full
    input wire logic lane1_held_i  // lane 1's held report register is full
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

  // ---------------------------------------------------------------------------------------------
  // Core zeroization: owed from the cut's squeeze command to the core's zeroization.
  // ---------------------------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------------------------
  // Parity reports: the split tree job ran in the last cycle too; a lane 1 report seen during
  // it (for the cover points).
  // ---------------------------------------------------------------------------------------------
  logic split_q;
  logic lane1_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q      <= 1'b0;
      lane1_seen_q <= 1'b0;
    end else begin
      split_q      <= split_job_i;
      lane1_seen_q <= split_job_i && (lane1_seen_q || lane1_rep_i);
    end
  end

  a_seq_parity_reported :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   seq_job_i && sts_fire_i && sts_parity_i |-> par_err_valid_i)
  else $error("a chain or tree job ended ST_STATE_PARITY without its parity report");

  a_split_lane1_empty :
  assert property (@(posedge clk_i) disable iff (chk_off)
                   split_job_i && split_q |-> !lane1_pend_i && !lane1_held_i)
  else $error("a parity report of a split tree job waits in lane 1, whose status never comes");

  c_split_lane1_parity :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  split_job_i && lane1_seen_q && sts_fire_i && sts_parity_i);
  c_split_parity :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  split_job_i && !lane1_seen_q && sts_fire_i && sts_parity_i);

endmodule

`default_nettype wire
