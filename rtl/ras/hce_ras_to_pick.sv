// RAS response time-out pick: one time-out per cycle, the quarantine count and the event.
//
// Function: of the slots whose time-out is due (due_i), the lowest takes it in this cycle
// (take_o, one-hot or zero; the others stay due). quar_count_o counts the slots that hold a
// quarantine (quar_i). A take registers one RAS event: source SrcAlt when the slot's alt_i is
// set, else SrcMain; class TIMEOUT; address IdBase + slot (the slot's AXI ID); and stuck_o
// when QuarMax slots were quarantined already. Shared by the read and write DMAs'
// time-out counters.
// Latency: take_o combinational from due_i; ev_valid_o, ev_o and stuck_o one cycle later.
// Handshakes: none.

`default_nettype none

module hce_ras_to_pick #(
    parameter int unsigned NumSlots = 8,  // slots, 1 to 16
    parameter int unsigned QuarMax = 7,  // quarantined slots that leave the DMA usable
    parameter hce_pkg::ras_src_e SrcMain = hce_pkg::RAS_SRC_AXI_RD,  // event source
    parameter hce_pkg::ras_src_e SrcAlt = hce_pkg::RAS_SRC_AXI_DESC,  // source when alt_i
    parameter logic [hce_pkg::AXI_ID_W-1:0] IdBase = '0,  // AXI ID of slot 0
    // Derived: quarantined-slot count width
    localparam int unsigned QuarW = $clog2(NumSlots + 1)
) (
    input  wire logic                          clk_i,         // aclk
    input  wire logic                          rst_ni,        // aclk reset
    input  wire logic           [NumSlots-1:0] due_i,         // time-out due
    input  wire logic           [NumSlots-1:0] quar_i,        // slot counts as quarantined
    input  wire logic           [NumSlots-1:0] alt_i,         // slot's event is SrcAlt
    output logic                [NumSlots-1:0] take_o,        // times out now
    output logic                [   QuarW-1:0] quar_count_o,  // slots quarantined
    output logic                               stuck_o,       // pulse: no room
    output logic                               ev_valid_o,    // pulse
    output hce_pkg::ras_event_t                ev_o
);

  import hce_pkg::*;

  localparam int unsigned SlotW = clog2_min1(NumSlots);

  if (NumSlots < 1 || NumSlots > 16) begin : gen_bad_slots
    $error("hce_ras_to_pick: NumSlots must be 1 to 16");
  end

  logic [NumSlots-1:0] take;
  logic [   QuarW-1:0] quar_count;
  logic [   SlotW-1:0] take_idx;
  logic                take_alt;

  always_comb begin : pick
    take = '0;
    for (int unsigned s = NumSlots; s > 0; s--) begin
      if (due_i[s-1]) begin
        take = '0;
        take[s-1] = 1'b1;
      end
    end
  end

  always_comb begin : quar_sum
    quar_count = '0;
    take_idx   = '0;
    take_alt   = 1'b0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      quar_count = quar_count + QuarW'(quar_i[s]);
      if (take[s]) begin
        take_idx = SlotW'(s);
        take_alt = alt_i[s];
      end
    end
  end

  assign take_o       = take;
  assign quar_count_o = quar_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ev_regs
    if (!rst_ni) begin
      ev_valid_o <= 1'b0;
      stuck_o    <= 1'b0;
      ev_o       <= '0;
    end else begin
      ev_valid_o <= take != '0;
      stuck_o    <= (take != '0) && (32'(quar_count) >= QuarMax);
      if (take != '0) begin
        ev_o          <= '0;
        ev_o.err.src  <= take_alt ? SrcAlt : SrcMain;
        ev_o.err.cls  <= RAS_CLASS_TIMEOUT;
        ev_o.err.addr <= RAS_ADDR_W'(IdBase + AXI_ID_W'(take_idx));
      end
    end
  end

endmodule

`default_nettype wire
