// Pulse synchronizer: carries a single-cycle pulse from one clock domain to another.
//
// Function: a pulse on src_pulse_i toggles a source-domain flop; the toggle crosses through
// hce_sync_2ff and each change of the synchronized level gives one dst_pulse_o cycle.
// Latency: 3 to 4 destination clock cycles. Pulses closer together than about four
// destination cycles plus one source cycle may merge into one; users send only events that
// tolerate merging (abort, zeroize) or space them out.

`default_nettype none

module hce_pulse_sync (
    // Source domain
    input  wire logic src_clk_i,    // source clock
    input  wire logic src_rst_ni,   // source reset, active low
    input  wire logic src_pulse_i,  // one-cycle event
    // Destination domain
    input  wire logic dst_clk_i,    // destination clock
    input  wire logic dst_rst_ni,   // destination reset, active low
    output logic      dst_pulse_o   // one-cycle event
);

  logic src_toggle_q;
  logic dst_toggle_sync;
  logic dst_toggle_q;

  // Source toggle: one change per event.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle_sync)
  );

  // Destination edge detect.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse_o = dst_toggle_sync ^ dst_toggle_q;

endmodule

`default_nettype wire
