// Reset of the engine domain alone, seen in the bus domain: a four-phase handshake.
//
// Function: a level, set by the eclk reset (erst_ni) and cleared in eclk once aclk has
// acknowledged it, is synchronized into aclk (a_hold_o); aclk registers it as its acknowledge,
// which is synchronized back into eclk. a_hold_o is high from the synchronized level until the
// eclk side has seen the acknowledge and the cleared level has crossed back; a_lost_o is its
// rising edge in aclk (one cycle). A unit that holds its crossings while a_hold_o is high and
// takes everything in flight as lost at a_lost_o sees the reset at the same boundary as the
// asynchronous FIFOs' own clear sequences, whose synchronizers start from flops that this reset
// resets together with the level.
// Latency: a_hold_o rises 2 to 3 aclk cycles after erst_ni falls (or after the joint release,
// the level's reset value being 1) and falls 2 to 3 aclk cycles after the level clears, which is
// 2 to 3 eclk cycles after the acknowledge's rising edge.
// Handshakes: none at the ports; every crossing goes through hce_sync_2ff.

`default_nettype none

module hce_rst_seen_cdc (
    // Bus domain
    input  wire logic aclk_i,    // bus clock
    input  wire logic arst_ni,   // bus reset, active low, asynchronous
    output logic      a_hold_o,  // the engine domain's reset level, not yet acknowledged away
    output logic      a_lost_o,  // rising edge of a_hold_o: take everything in flight as lost
    // Engine domain
    input  wire logic eclk_i,    // engine clock
    input  wire logic erst_ni    // engine reset, active low, asynchronous
);

  logic e_rst_seen_q;  // eclk: set by the reset, cleared once aclk acknowledged it
  logic e_ack_sync;  // eclk: aclk's acknowledge
  logic a_rst_seen_sync;  // aclk: the level
  logic a_ack_q;  // aclk: the level as seen one cycle ago, the acknowledge

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_seen_reg
    if (!erst_ni) begin
      e_rst_seen_q <= 1'b1;
    end else if (e_ack_sync) begin
      e_rst_seen_q <= 1'b0;
    end
  end

  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_ack_q),
      .q_o   (e_ack_sync)
  );

  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_seen_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .d_i   (e_rst_seen_q),
      .q_o   (a_rst_seen_sync)
  );

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_ack_reg
    if (!arst_ni) begin
      a_ack_q <= 1'b0;
    end else begin
      a_ack_q <= a_rst_seen_sync;
    end
  end

  assign a_hold_o = a_rst_seen_sync;
  assign a_lost_o = a_rst_seen_sync && !a_ack_q;

endmodule

`default_nettype wire
