// Word crossing between two clock domains: the word is held in a source register while a
// request toggle crosses through hce_sync_2ff, and captured in the destination on the
// synchronized toggle; the destination's toggle returns as the acknowledge.
//
// Function: a source handshake loads {valid, data} into the hold register (cdc_hold_q) and
// flips the request toggle. The destination sees the toggle through hce_sync_2ff and, on the
// next edge, copies the hold register into its own register (dst_data_o) and pulses
// dst_valid_o; its seen toggle crosses back and, once equal to the request, ends the transfer
// in the source (src_ack_o pulse, the hold register's valid bit cleared, and with ClearOnAck
// its data zeroed). The hold register changes only while no transfer is in flight, so the only
// path between the domains, cdc_hold_q to the destination register, carries a word stable for
// at least two destination cycles (bounded by the SDC like a synchronizer input).
// Resets: each side resets alone. After a source reset the source waits until its synchronized
// acknowledge is meaningful; a toggle left by the old request is then seen by the destination
// with the valid bit clear and only acknowledged. After a destination reset the destination
// takes the toggle as it finds it, without a word: a word in flight across a destination reset
// is dropped (its source still sees the acknowledge), never delivered twice.
// Latency: source handshake to dst_valid_o 3 to 4 destination edges; to src_ack_o a further 2
// to 3 source edges after that; one word per round trip.
// Handshakes: src_valid_i/src_ready_o valid/ready; dst_valid_o and src_ack_o single-cycle pulses.

`default_nettype none

module hce_cdc_hold #(
    parameter int unsigned Width      = 8,    // data bits
    parameter bit          ClearOnAck = 1'b0  // zero the hold register once the word is taken
) (
    // Source domain
    input  wire logic             src_clk_i,    // source clock
    input  wire logic             src_rst_ni,   // source reset, active low, asynchronous
    input  wire logic             src_valid_i,  // a word to send
    output logic                  src_ready_o,  // no transfer in flight
    input  wire logic [Width-1:0] src_data_i,   // the word, taken at the handshake
    output logic                  src_ack_o,    // pulse: the destination has taken the word
    // Destination domain
    input  wire logic             dst_clk_i,    // destination clock
    input  wire logic             dst_rst_ni,   // destination reset, active low, asynchronous
    input  wire logic             dst_clr_i,    // zero the destination register
    output logic                  dst_valid_o,  // pulse: dst_data_o holds a new word
    output logic      [Width-1:0] dst_data_o    // held until the next word or dst_clr_i
);

  if (Width < 1) begin : gen_width_check
    $error("hce_cdc_hold: Width must be at least 1, got %0d", Width);
  end

  // Source edges after a source reset before the synchronized acknowledge shows the
  // destination's toggle (the synchronizer's two stages), and destination edges after a
  // destination reset before the seen toggle holds the synchronized request (one more).
  localparam int unsigned SrcUpCycles = 2;
  localparam int unsigned DstUpCycles = 3;

  // Hold register: the word and whether it is one (a toggle left from before a source reset
  // carries a clear valid bit).
  typedef struct packed {
    logic             valid;
    logic [Width-1:0] data;
  } hold_t;

  // ---------------------------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------------------------
  hold_t                   cdc_hold_q;  // read only by the destination register
  logic                    src_req_q;  // request toggle
  logic                    src_pend_q;  // a word of this side is in flight
  logic  [SrcUpCycles-1:0] src_up_q;  // shift register of ones after the reset
  logic                    src_ack_sync;  // destination's seen toggle, synchronized
  logic                    src_agree;  // the destination has seen the last toggle
  logic                    src_take;
  logic                    src_done;
  logic                    dst_seen_q;  // last toggle taken, returned as the acknowledge

  hce_sync_2ff #(
      .Width(1)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_seen_q),
      .q_o   (src_ack_sync)
  );

  assign src_agree   = (src_ack_sync == src_req_q);
  assign src_ready_o = src_up_q[SrcUpCycles-1] && src_agree && !src_pend_q;
  assign src_take    = src_valid_i && src_ready_o;
  assign src_done    = src_pend_q && src_agree;
  assign src_ack_o   = src_done;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : src_ctrl_regs
    if (!src_rst_ni) begin
      src_req_q  <= 1'b0;
      src_pend_q <= 1'b0;
      src_up_q   <= '0;
    end else begin
      src_up_q <= {src_up_q[SrcUpCycles-2:0], 1'b1};
      if (src_take) begin
        src_req_q <= !src_req_q;
      end
      if (src_take || src_done) begin
        src_pend_q <= src_take;
      end
    end
  end

  // The word may be secret (a key): reset to zero like control state, and zeroed after its
  // transfer with ClearOnAck.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : src_hold_reg
    if (!src_rst_ni) begin
      cdc_hold_q <= '0;
    end else if (src_take) begin
      cdc_hold_q.valid <= 1'b1;
      cdc_hold_q.data  <= src_data_i;
    end else if (src_done) begin
      cdc_hold_q.valid <= 1'b0;
      if (ClearOnAck) begin
        cdc_hold_q.data <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------------------------
  logic                   dst_req_sync;  // request toggle, synchronized
  logic [DstUpCycles-1:0] dst_up_q;  // shift register of ones after the reset
  logic                   dst_edge;
  logic                   dst_valid_q;
  logic [      Width-1:0] dst_data_q;

  hce_sync_2ff #(
      .Width(1)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Until the synchronizer shows the source's toggle after a destination reset, the seen
  // toggle follows it without a transfer.
  assign dst_edge = dst_up_q[DstUpCycles-1] && (dst_req_sync != dst_seen_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : dst_ctrl_regs
    if (!dst_rst_ni) begin
      dst_seen_q  <= 1'b0;
      dst_up_q    <= '0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_up_q    <= {dst_up_q[DstUpCycles-2:0], 1'b1};
      dst_seen_q  <= dst_req_sync;
      dst_valid_q <= dst_edge && cdc_hold_q.valid;
    end
  end

  // The hold register has been stable since the toggle flipped, at least two destination edges
  // before this capture.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : dst_data_reg
    if (!dst_rst_ni) begin
      dst_data_q <= '0;
    end else if (dst_clr_i) begin
      dst_data_q <= '0;
    end else if (dst_edge && cdc_hold_q.valid) begin
      dst_data_q <= cdc_hold_q.data;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

endmodule

`default_nettype wire
