// Checker of one engine's hold of the context store's RAM port (hce_ctx_eng).
//
// Function: a restore or prefix read that holds the port with no read issued and none in
// flight (its restore word buffer full, the consumers not taking) gives the port up within
// PauseCycles + 1 cycles, so that one engine whose core or framing unit does not take its words
// never stops the other engines' transfers (context store microarchitecture, "Bounded port
// hold"). The cover point shows a restore that gave the port up. Input-only, bound by name in
// hce_ctx_bind.sv. Latency and handshakes: none.

`default_nettype none

module hce_ctx_eng_chk #(
    parameter int unsigned PauseCycles = 8  // the sequencer's parameter
) (
    input wire logic clk_i,       // eclk
    input wire logic rst_ni,      // reset, active low
    input wire logic read_i,      // a restore or prefix read holds the port
    input wire logic progress_i,  // a read issued or in flight
    input wire logic pause_i      // the transfer has given the port up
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

  localparam int unsigned CntW = $clog2(PauseCycles + 4);

  logic [CntW-1:0] idle_q;  // cycles held with no progress

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (read_i && !progress_i) begin
      idle_q <= (32'(idle_q) < (PauseCycles + 3)) ? (idle_q + 1'b1) : idle_q;
    end else begin
      idle_q <= '0;
    end
  end

  a_restore_stall_bound :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(idle_q) <= (PauseCycles + 1))
  else $error("a restore held the context store port %0d cycles with no read", idle_q);

  c_restore_paused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pause_i);

endmodule

`default_nettype wire
