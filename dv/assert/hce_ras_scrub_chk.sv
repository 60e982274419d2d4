// RAS scrub sequencer checker, bound to every hce_ras_scrub.
//
// Function: a grant comes only with a request; a request not granted is held with its address
// until the grant, unless the sequencer is disabled or the word leaves its eligibility; two
// grants are at least the minimum interval (16 cycles) apart, so the scrubber takes at most one
// read per interval; the walk pointer stays below Depth. Input-only. Latency and handshakes:
// none.

`default_nettype none

module hce_ras_scrub_chk #(
    parameter int unsigned Depth = 32,
    parameter int unsigned AddrW = 5
) (
    input wire logic             clk_i,
    input wire logic             rst_ni,
    input wire logic             enable_i,
    input wire logic [     15:0] interval_i,
    input wire logic [Depth-1:0] elig_i,
    input wire logic             req_o,
    input wire logic [AddrW-1:0] addr_o,
    input wire logic             gnt_i
);

  localparam int unsigned MinSpacing = 16;  // INTERVAL values 1 to 15 count as 16

  // The checks start at the first reset, armed at its falling edge or at a clock edge while it
  // is low: a reset low from time 0 (a synchronized reset whose flop starts at 0) has no falling
  // edge, and before the first reset the sequencer's state is not defined. The initial value is the
  // point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  a_gnt_with_req :
  assert property (@(posedge clk_i) disable iff (chk_off) gnt_i |-> req_o)
  else $error("scrub grant without a request");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (chk_off) req_o && !gnt_i |=> req_o && $stable(
      addr_o
  ) || !enable_i || interval_i == '0 || !elig_i[addr_o])
  else $error("scrub request dropped before its grant");

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(addr_o) < Depth)
  else $error("scrub walk pointer %0d beyond the RAM", addr_o);

  // Cycles since the last grant, saturating.
  int unsigned since_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : since_reg
    if (!rst_ni) begin
      since_gnt_q <= MinSpacing;
    end else if (gnt_i) begin
      since_gnt_q <= 1;
    end else if (since_gnt_q < MinSpacing) begin
      since_gnt_q <= since_gnt_q + 1;
    end
  end

  a_gnt_spacing :
  assert property (@(posedge clk_i) disable iff (chk_off) gnt_i |-> since_gnt_q >= MinSpacing)
  else $error("scrub grants %0d cycles apart, below the minimum interval", since_gnt_q);

endmodule

`default_nettype wire
