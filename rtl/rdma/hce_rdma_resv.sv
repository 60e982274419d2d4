// Read DMA slot reservation: live slots held per client, spare slots and issue permission.
//
// Function: a client holds a slot from its issue (iss_gnt_i) until the drain ends the slot
// (end_client_i; a live slot). A client holding no live slot may take a slot whenever one is
// free; a client holding live slots takes another only while more slots are free than clients
// hold none (spare_q: free slots minus clients holding no live slot). So every client can get a
// slot even while another client's output is stalled with its slots full. The spare count goes
// below zero when quarantined slots leave the pool (the slot credit returns only at the late
// RLAST); then only clients holding none take the slots freed.
// Latency: iss_ok_o is a function of registers and slot_avail_i; a grant moves the counts in the
// next cycle; an end moves them one cycle later (end_client_i is registered first, in the cycle
// in which the slot table's registered free returns the slot's credit, slot_free_i).
// Handshakes: none (iss_gnt_i and end_client_i are one-hot or zero strobes).

`default_nettype none

module hce_rdma_resv #(
    parameter int unsigned NumSlots = 16,  // read-buffer slots, 1..16
    parameter int unsigned NumClients = 9,  // clients, 1..NumSlots
    // Derived widths, not to be overridden
    localparam int unsigned SlotCntW = $clog2(NumSlots + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Slot credits (hce_rdma_slots)
    input wire logic slot_avail_i,  // a slot credit is free
    input wire logic slot_free_i,  // a slot's credit returns (freed last cycle)
    // Issue
    input wire logic [NumClients-1:0] iss_gnt_i,  // one-hot grant: the client takes a slot
    output logic [NumClients-1:0] iss_ok_o,  // the client may take a slot
    // Drain
    input wire logic [NumClients-1:0] end_client_i  // the drain ended a slot of the client
);

  localparam int unsigned SpareW = SlotCntW + 1;  // signed: free slots minus clients holding none
  localparam logic signed [SpareW-1:0] SpareInit = SpareW'(NumSlots - NumClients);

  if (NumClients < 1 || NumSlots < NumClients || NumSlots > 16) begin : gen_chk_params
    $error(
        "hce_rdma_resv: need 1 <= NumClients <= NumSlots <= 16, got %0d clients, %0d slots",
        NumClients,
        NumSlots
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Counts and issue permission. The rule breaks the deadlock where one lane of a paired core
  // holds every slot while the core waits for the other lane's data.
  // Quarantine: a timed-out slot drains its missing beats as fill items like any live slot; once
  // drained, a slot still quarantined is no longer its client's (that client may take a slot as
  // a client holding none) and is out of the pool until its late RLAST returns its credit. The
  // pool shrinks then, so the spare count can go below 0 (at most by the slots so taken out):
  // while it is, no client that holds a live slot takes another, and the slots freed go to the
  // clients holding none.
  // Timing: the drain's end of a slot comes late in its cycle (the drain's grant, the last-item
  // and quarantine selects), so the counts take it from registers: the slot table registers its
  // free (slot_free_i: the credit returns), and end_client_q the drained slot's client (the
  // drain's one-hot free strobe). No path runs from the slot pointers through the drain arbiter
  // and the issue grant into the counts or the credits in one cycle. A live slot's credit and
  // its client's count move in the same cycle, so the counts match the credits in every cycle;
  // a freed slot counts as free (for every client) one cycle later than it is drained.
  // -----------------------------------------------------------------------------------------------
  logic        [NumClients-1:0]               end_client_q;  // the drain's end, registered
  logic        [NumClients-1:0][SlotCntW-1:0] held_q;  // live slots held per client
  logic        [NumClients-1:0]               held_none;  // client holds no live slot
  logic        [NumClients-1:0]               held_one;  // client holds exactly one live slot
  logic signed [    SpareW-1:0]               spare_q;
  logic signed [    SpareW-1:0]               spare_d;
  logic                                       spare_pos;  // spare_q above 0

  always_comb begin : resv_flags
    spare_pos = (spare_q > 0);
    for (int unsigned c = 0; c < NumClients; c++) begin
      held_none[c] = (held_q[c] == '0);
      held_one[c]  = (held_q[c] == SlotCntW'(1'b1));
      iss_ok_o[c]  = held_none[c] ? slot_avail_i : spare_pos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : end_reg
    if (!rst_ni) begin
      end_client_q <= '0;
    end else begin
      end_client_q <= end_client_i;
    end
  end

  // Spare count: a returned credit raises it; a take by a client that holds live slots lowers
  // it, and so does the end of a client's only live slot unless that client takes a slot in
  // the same cycle. The three come from different sources, so the step is -2 to +1; the
  // candidates are computed from the register, the late grant only selects one.
  logic                     spare_up;  // a slot credit returns
  logic                     spare_take;  // a take by a client that holds live slots
  logic                     spare_end;  // a client's last live slot ended, and it takes none now
  logic        [       1:0] spare_down;  // 0 to 2 steps down
  logic        [       2:0] spare_step;  // {up, steps down}
  logic signed [SpareW-1:0] spare_inc;
  logic signed [SpareW-1:0] spare_dec;
  logic signed [SpareW-1:0] spare_dec2;

  always_comb begin : spare_next
    spare_up   = slot_free_i;
    spare_take = (iss_gnt_i & ~held_none) != '0;
    spare_end  = (end_client_q & held_one & ~iss_gnt_i) != '0;
    spare_down = 2'(spare_take) + 2'(spare_end);
    spare_step = {spare_up, spare_down};
    spare_inc  = spare_q + SpareW'(1);
    spare_dec  = spare_q - SpareW'(1);
    spare_dec2 = spare_q - SpareW'(2);
    unique case (spare_step)
      3'b001, 3'b110: spare_d = spare_dec;
      3'b010:         spare_d = spare_dec2;
      3'b100:         spare_d = spare_inc;
      default:        spare_d = spare_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : spare_reg
    if (!rst_ni) begin
      spare_q <= SpareInit;
    end else if (spare_step != 3'b000) begin
      spare_q <= spare_d;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_held
    logic take;
    logic give;

    assign take = iss_gnt_i[c];
    assign give = end_client_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin : held_reg
      if (!rst_ni) begin
        held_q[c] <= '0;
      end else if (take != give) begin
        held_q[c] <= take ? held_q[c] + SlotCntW'(1'b1) : held_q[c] - SlotCntW'(1'b1);
      end
    end
  end

endmodule

`default_nettype wire
