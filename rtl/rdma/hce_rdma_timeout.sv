// Read DMA response time-outs: per-slot tick counters and quarantine.
//
// Function: each read slot counts time-out ticks (the RAS unit's tick, one every 2^PRESCALE
// aclk cycles) from its AR handshake, restarting at each of its R beats, until its RLAST. A
// slot whose count reaches limit_i (1 to 255; 0 disables) first times out: tout_o[s] pulses
// (the slot table delivers the beats not received as poisoned fill beats), one RAS event
// (AXI_DESC for a descriptor fetch, else AXI_RD; class TIMEOUT; the AXI ID) is given, and the
// slot is quarantined (quar_o[s]) until the late RLAST of its burst arrives, which frees it.
// While quarantined the slot keeps its AXI ID and its AXI credit, so a late response is never
// taken for a new burst. At most one slot times out per cycle (the lowest due one; the others
// stay due). A time-out that finds the quarantine room used up gives stuck_o; the slot is
// quarantined anyway. The room is NumSlots - NumClients slots, so that the slots left give
// every client one, and at most NumOutstanding - 1, so that an AXI credit is left.
// Latency: tout_o one cycle after the count reaches the limit; the event one cycle later.
// Handshakes: none; every input is a single-cycle strobe or a level.

`default_nettype none

module hce_rdma_timeout #(
    parameter int unsigned NumSlots = 16,  // read slots, 1..16
    parameter int unsigned NumClients = 9,  // clients of the read DMA
    parameter int unsigned NumOutstanding = 16,  // AXI read credits
    // Derived: quarantined-slot count width
    localparam int unsigned QuarW = $clog2(NumSlots + 1)
) (
    input  wire logic                                         clk_i,         // aclk
    input  wire logic                                         rst_ni,        // aclk reset
    // Time base and limit from the RAS unit
    input  wire logic                                         tick_i,        // time-out tick
    input  wire logic           [hce_pkg::RAS_TO_LIMIT_W-1:0] limit_i,       // RD_LIMIT
    // Slot events (one bit per slot)
    input  wire logic           [               NumSlots-1:0] ar_i,          // AR handshake
    input  wire logic           [               NumSlots-1:0] desc_i,        // descriptor fetch
    input  wire logic           [               NumSlots-1:0] rbeat_i,       // an R beat now
    input  wire logic           [               NumSlots-1:0] rlast_i,       // its RLAST now
    // Time-out state
    output logic                [               NumSlots-1:0] tout_o,        // pulse: timed out
    output logic                [               NumSlots-1:0] quar_o,        // quarantined
    output logic                [                  QuarW-1:0] quar_count_o,  // slots quarantined
    output logic                                              stuck_o,       // pulse: no room
    // RAS event of a time-out
    output logic                                              ev_valid_o,    // pulse
    output hce_pkg::ras_event_t                               ev_o
);

  import hce_pkg::*;

  // Quarantine room that leaves every client a slot and an AXI credit free (RAS unit
  // microarchitecture, "Response time-outs", "Quarantine").
  localparam int unsigned QuarSlots = (NumSlots > NumClients) ? NumSlots - NumClients : 0;
  localparam int unsigned QuarAxi = (NumOutstanding > 1) ? NumOutstanding - 1 : 0;
  localparam int unsigned QuarMax = (QuarSlots < QuarAxi) ? QuarSlots : QuarAxi;

  if (NumSlots < 1 || NumSlots > 16) begin : gen_bad_slots
    $error("hce_rdma_timeout: NumSlots must be 1 to 16");
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot counters: counting from the AR handshake or the last R beat, until RLAST
  // ---------------------------------------------------------------------------------------------
  logic [NumSlots-1:0][RAS_TO_LIMIT_W-1:0] cnt_q;
  logic [NumSlots-1:0]                     wait_q;  // AR sent, RLAST not in, not timed out
  logic [NumSlots-1:0]                     quar_q;
  logic [NumSlots-1:0]                     due;  // count at the limit
  logic [NumSlots-1:0]                     take;  // the one slot that times out now
  logic                                    limit_on;

  assign limit_on = (limit_i != '0);

  always_comb begin : due_flags
    for (int unsigned s = 0; s < NumSlots; s++) begin
      due[s] = limit_on && wait_q[s] && !rbeat_i[s] && (cnt_q[s] >= limit_i);
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    logic count_en;

    assign count_en = tick_i && wait_q[s] && !rbeat_i[s] && (cnt_q[s] < limit_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
      if (!rst_ni) begin
        cnt_q[s]  <= '0;
        wait_q[s] <= 1'b0;
        quar_q[s] <= 1'b0;
      end else begin
        if (ar_i[s] || rbeat_i[s]) begin
          cnt_q[s] <= '0;
        end else if (count_en) begin
          cnt_q[s] <= cnt_q[s] + RAS_TO_LIMIT_W'(1);
        end
        if (ar_i[s]) begin
          wait_q[s] <= 1'b1;
        end else if (rlast_i[s] || take[s]) begin
          wait_q[s] <= 1'b0;
        end
        // The late RLAST of a timed-out burst ends its quarantine.
        if (take[s]) begin
          quar_q[s] <= 1'b1;
        end else if (rlast_i[s]) begin
          quar_q[s] <= 1'b0;
        end
      end
    end
  end

  assign tout_o = take;
  assign quar_o = quar_q;

  // ---------------------------------------------------------------------------------------------
  // The pick of one due slot, the quarantine count, the no-room report and the event
  // ---------------------------------------------------------------------------------------------
  hce_ras_to_pick #(
      .NumSlots(NumSlots),
      .QuarMax (QuarMax),
      .SrcMain (RAS_SRC_AXI_RD),
      .SrcAlt  (RAS_SRC_AXI_DESC),
      .IdBase  ('0)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .due_i       (due),
      .quar_i      (quar_q),
      .alt_i       (desc_i),
      .take_o      (take),
      .quar_count_o(quar_count_o),
      .stuck_o     (stuck_o),
      .ev_valid_o  (ev_valid_o),
      .ev_o        (ev_o)
  );

endmodule

`default_nettype wire
