// Pulse synchronizer: carries single-cycle events from one clock domain to another.
//
// Function: four-phase request/acknowledge over two hce_sync_2ff cells. An event raises the
// source request; the destination gives one dst_pulse_o cycle on the request's rising edge and
// returns the synchronized request level as the acknowledge; the source lowers the request on
// the acknowledge and is idle again when the acknowledge has fallen. Events that arrive during
// a transfer are merged into one pending event, sent next: close events may merge, none is
// lost. Reset of one domain alone: it never gives a destination pulse by itself, and a request
// in flight across it is dropped or delivered once, never twice. After a source reset the
// source waits two cycles for a sampled acknowledge; an event in the first 2 + 3 x (destination
// period / source period) source cycles after a source reset may still merge into a transfer
// that started before the reset and be shown before it (software-visible events such as abort
// are not sent during reset recovery).
// Latency: 2 to 3 destination cycles from the source edge that starts a transfer; a transfer
// keeps the source busy for about 6 destination plus 6 source cycles.
// Handshakes: none at the ports (events are single-cycle strobes).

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

  // ---------------------------------------------------------------------------------------------
  // Source: pending event, request, synchronized acknowledge
  // ---------------------------------------------------------------------------------------------
  logic [1:0] src_live_q;  // shifts in ones after reset: the acknowledge holds samples
  logic src_req_q;  // request level, held until acknowledged
  logic src_pend_q;  // an event waits for the next transfer
  logic src_ack_sync;  // destination acknowledge in the source domain
  logic src_idle;  // request and acknowledge both low
  logic src_start;  // a transfer starts this cycle

  // The acknowledge synchronizer's first two outputs after reset are its reset value, not
  // samples: the destination may still hold a request from before the reset.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_live_q <= '0;
    end else if (!src_live_q[1]) begin
      src_live_q <= {src_live_q[0], 1'b1};
    end
  end

  assign src_idle  = src_live_q[1] && !src_req_q && !src_ack_sync;
  assign src_start = src_idle && (src_pulse_i || src_pend_q);

  // The request rises to start a transfer and falls once the destination has seen it.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_start || (src_req_q && src_ack_sync)) begin
      src_req_q <= src_start;
    end
  end

  // An event that cannot start a transfer now is kept for the next one.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_pend_q <= 1'b0;
    end else if (src_start || src_pulse_i) begin
      src_pend_q <= !src_start;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Destination: synchronized request, edge detect, arming after reset
  // ---------------------------------------------------------------------------------------------
  logic       dst_req_sync;  // source request in the destination domain
  logic       dst_req_q;  // its value one destination cycle earlier
  logic [1:0] dst_live_q;  // shifts in ones after reset: the synchronizer holds samples
  logic       dst_armed_q;  // a sampled low request has been seen since the destination reset

  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_req_q <= 1'b0;
    end else begin
      dst_req_q <= dst_req_sync;
    end
  end

  // The synchronizer's first two outputs after reset are its reset value, not samples.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_live_q <= '0;
    end else if (!dst_live_q[1]) begin
      dst_live_q <= {dst_live_q[0], 1'b1};
    end
  end

  // A request already high when the destination leaves reset belongs to an event from before
  // the reset: it is acknowledged but gives no pulse.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_armed_q <= 1'b0;
    end else if (dst_live_q[1] && !dst_req_sync) begin
      dst_armed_q <= 1'b1;
    end
  end

  assign dst_pulse_o = dst_req_sync && !dst_req_q && dst_armed_q;

  // The acknowledge is the synchronized request level, returned to the source domain.
  hce_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_req_sync),
      .q_o   (src_ack_sync)
  );

endmodule

`default_nettype wire
