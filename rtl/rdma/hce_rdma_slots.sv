// Read DMA slot table: burst slot allocation, read-buffer credits and per-slot beat counters.
//
// Function: slot s owns read-buffer beats s*16 .. s*16+15 and AXI ID s. A granted burst takes
// the lowest free slot and one credit (hce_credit_cnt); R beats of ID s are written to the next
// beat of slot s, so beats of different IDs may arrive in any order. Each slot presents its next
// drain item: a data beat once it has arrived, or after the last beat of a burst that closes a
// job, one flush item. The drain advances a slot by one item per grant; the slot and its credit
// are freed when its last item is drained (the buffer read of that beat is already issued, and
// a reused slot is not written before its new burst's AR is sent). The free is registered: its
// credit returns (free_o) in the next cycle, so that the credit counter and the reservation
// counts do not follow the drain's grant path in one cycle.
// Response time-out: from a slot's time-out (tout_i) its beats not received are fill items
// (item_fill_o: no buffer read, poisoned by the drain) and late beats are not written. A slot
// still quarantined (quar_i) when its last item drains stays allocated, with its credit, until
// the quarantine ends (quar_wait_o); it is then freed in the next cycle without a drain free
// (one free per cycle, so the credit counter sees one at a time).
// Latency: an R beat written in cycle t makes its item available in cycle t + 1; a slot freed in
// cycle t can be allocated in cycle t + 1 (while another credit is free) and its credit counts
// from cycle t + 2; free_o shows the free in cycle t + 1.
// Handshakes: none (alloc_i, rbeat_i and adv_i are one-cycle strobes).

`default_nettype none

module hce_rdma_slots #(
    parameter  int unsigned DataWidth  = 128,                            // AXI data bits, 64 or 128
    parameter  int unsigned NumSlots   = 16,                             // slots, 1..16
    // Derived widths, not to be overridden
    localparam int unsigned BeatBytes  = DataWidth / 8,
    localparam int unsigned BeatIdxW   = $clog2(BeatBytes),
    localparam int unsigned KeepW      = $clog2(BeatBytes + 1),
    localparam int unsigned SlotW      = hce_pkg::clog2_min1(NumSlots),
    localparam int unsigned BurstBeats = 16,
    localparam int unsigned LenW       = $clog2(BurstBeats),
    localparam int unsigned CntW       = $clog2(BurstBeats + 1),
    localparam int unsigned RamAddrW   = $clog2(NumSlots * BurstBeats)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Allocation by the issue arbiter
    output logic credit_avail_o,  // a slot is free
    output logic [$clog2(NumSlots+1)-1:0] credit_count_o,  // free slots
    output logic [SlotW-1:0] alloc_slot_o,  // lowest free slot
    input wire logic alloc_i,  // take alloc_slot_o now
    input wire logic [LenW-1:0] alloc_len_i,  // ARLEN of the burst
    input wire logic [BeatIdxW-1:0] alloc_first_i,  // first byte of beat 0
    input wire logic [KeepW-1:0] alloc_end_i,  // bytes of the last beat
    input wire logic alloc_data_i,  // 1: AXI burst follows
    input wire logic alloc_cmd_end_i,  // burst ends a command
    input wire logic alloc_close_i,  // burst closes a job
    // R beats (registered AXI R channel)
    input wire logic rbeat_i,  // an R beat is written
    input wire logic [hce_pkg::AXI_ID_W-1:0] rbeat_id_i,  // its RID
    output logic rbuf_wr_en_o,  // buffer write enable
    output logic [RamAddrW-1:0] rbuf_wr_addr_o,  // buffer beat address
    // Drain items, one per slot
    output logic [NumSlots-1:0] item_avail_o,  // next item can drain
    output logic [NumSlots-1:0] item_last_o,  // it is the slot's last
    output logic [NumSlots-1:0] item_data_o,  // 1: data beat; 0: flush
    output logic [NumSlots-1:0][LenW-1:0] item_beat_o,  // beat index in the slot
    output logic [NumSlots-1:0][BeatIdxW-1:0] item_lo_o,  // first valid byte
    output logic [NumSlots-1:0][KeepW-1:0] item_bytes_o,  // valid bytes from lo
    output logic [NumSlots-1:0] item_cmd_end_o,  // last data of a command
    output logic [NumSlots-1:0] item_fin_o,  // last data of a job
    input wire logic adv_i,  // drain one item
    input wire logic [SlotW-1:0] adv_slot_i,  // of this slot
    input wire logic adv_last_i,  // its last: free the slot
    // Response time-out (hce_rdma_timeout)
    input wire logic [NumSlots-1:0] tout_i,  // pulse: the slot timed out
    input wire logic [NumSlots-1:0] quar_i,  // its late RLAST is not in yet
    output logic [NumSlots-1:0] item_fill_o,  // next item is a beat never received
    output logic free_o,  // a slot was freed last cycle; its credit returns now
    // Status
    output logic [NumSlots-1:0] slot_busy_o,  // slot allocated
    output logic [NumSlots-1:0] quar_wait_o,  // drained; allocated until its quarantine ends
    output logic [NumSlots-1:0][CntW-1:0] rcv_o  // beats received (written)
);

  import hce_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Slot registers
  // -----------------------------------------------------------------------------------------------
  logic [NumSlots-1:0]               busy_q;  // slot allocated
  logic [NumSlots-1:0][    CntW-1:0] rcv_q;  // beats written
  logic [NumSlots-1:0][    CntW-1:0] rdp_q;  // items drained
  logic [NumSlots-1:0][    LenW-1:0] len_q;  // ARLEN
  logic [NumSlots-1:0][    CntW-1:0] beats_q;  // data beats: ARLEN + 1, 0 for a 0-byte close
  logic [NumSlots-1:0][BeatIdxW-1:0] first_q;  // first valid byte of beat 0
  logic [NumSlots-1:0][   KeepW-1:0] end_q;  // valid bytes of the last beat
  logic [NumSlots-1:0]               data_q;  // AXI burst (not a 0-byte close)
  logic [NumSlots-1:0]               cmd_end_q;  // last burst of its command
  logic [NumSlots-1:0]               close_q;  // a flush item follows the last beat
  logic [NumSlots-1:0]               fill_q;  // timed out: missing beats are fill items
  logic [NumSlots-1:0]               held_q;  // drained, waiting for the quarantine to end

  // -----------------------------------------------------------------------------------------------
  // Allocation: lowest free slot, one credit per slot
  // -----------------------------------------------------------------------------------------------
  logic [NumSlots-1:0]               alloc_dec;  // one-hot of alloc_slot_o, gated by alloc_i
  logic [NumSlots-1:0]               free_dec;  // one-hot of the slot freed this cycle
  logic                              free_any;
  logic                              free_q;  // free_any, registered: the credit returns

  always_comb begin : alloc_pick
    alloc_slot_o = '0;
    for (int unsigned s = NumSlots; s > 0; s--) begin
      if (!busy_q[s-1]) begin
        alloc_slot_o = SlotW'(s - 1);
      end
    end
  end

  always_comb begin : alloc_decode
    alloc_dec = '0;
    alloc_dec[alloc_slot_o] = alloc_i;
  end


  hce_credit_cnt #(
      .MaxCredits(NumSlots)
  ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (alloc_i),
      .give_i (free_q),
      .avail_o(credit_avail_o),
      .count_o(credit_count_o)
  );

  // -----------------------------------------------------------------------------------------------
  // R beat write address: beat rcv_q[id] of slot id. Beats of an ID that is not allocated, or
  // beyond the burst length, are not written (the bound checker flags them).
  // -----------------------------------------------------------------------------------------------
  logic [  NumSlots-1:0] rbeat_dec;  // one-hot of the slot written this cycle
  logic [     SlotW-1:0] rbeat_slot;
  logic                  rbeat_in_range;
  logic                  rbeat_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SlotW+LenW-1:0] rbeat_addr;  // {slot, beat}; with one slot its slot bit is unused
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : rbeat_write
    rbeat_in_range = (rbeat_id_i < AXI_ID_W'(NumSlots));
    rbeat_slot = rbeat_in_range ? SlotW'(rbeat_id_i) : '0;
    rbeat_ok       = rbeat_i && rbeat_in_range && busy_q[rbeat_slot] && !fill_q[rbeat_slot] &&
                     (rcv_q[rbeat_slot] < beats_q[rbeat_slot]);
    rbuf_wr_en_o = rbeat_ok;
    rbeat_addr = {rbeat_slot, rcv_q[rbeat_slot][LenW-1:0]};
    rbuf_wr_addr_o = rbeat_addr[RamAddrW-1:0];
    rbeat_dec = '0;
    rbeat_dec[rbeat_slot] = rbeat_ok;
  end

  // -----------------------------------------------------------------------------------------------
  // Drain items: one per data beat, and one flush item after the last beat of a closing burst.
  // -----------------------------------------------------------------------------------------------
  // Compares of registers only (no adder), so that the drain request starts shallow.
  logic [NumSlots-1:0] at_last;  // rdp_q is the burst's last beat

  always_comb begin : items
    for (int unsigned s = 0; s < NumSlots; s++) begin
      at_last[s] = data_q[s] && (rdp_q[s] == CntW'(len_q[s]));
      item_data_o[s] = (rdp_q[s] < beats_q[s]);
      item_fill_o[s] = fill_q[s] && item_data_o[s] && (rcv_q[s] <= rdp_q[s]);
      item_avail_o[s]   = busy_q[s] && !held_q[s] &&
                          (!item_data_o[s] || (rcv_q[s] > rdp_q[s]) || fill_q[s]);
      item_last_o[s] = close_q[s] ? (rdp_q[s] == beats_q[s]) : at_last[s];
      item_beat_o[s] = rdp_q[s][LenW-1:0];
      item_lo_o[s] = (rdp_q[s] == '0) ? first_q[s] : '0;
      item_bytes_o[s] = (at_last[s] ? end_q[s] : KeepW'(BeatBytes)) - KeepW'(item_lo_o[s]);
      item_cmd_end_o[s] = item_data_o[s] && at_last[s] && cmd_end_q[s];
      item_fin_o[s] = item_data_o[s] && at_last[s] && close_q[s];
    end
  end

  // A drained last item frees its slot unless the slot is quarantined; a held slot whose
  // quarantine has ended is freed in a cycle with no drain free (lowest first).
  logic                drain_free;
  logic [NumSlots-1:0] hold_set;
  logic [NumSlots-1:0] release_dec;

  always_comb begin : free_decode
    drain_free = adv_i && adv_last_i && !quar_i[adv_slot_i];
    hold_set = '0;
    hold_set[adv_slot_i] = adv_i && adv_last_i && quar_i[adv_slot_i];
    release_dec = '0;
    for (int unsigned s = NumSlots; s > 0; s--) begin
      if (held_q[s-1] && !quar_i[s-1]) begin
        release_dec = '0;
        release_dec[s-1] = !drain_free;
      end
    end
    free_dec = '0;
    free_dec[adv_slot_i] = drain_free;
    free_dec = free_dec | release_dec;
    free_any = |free_dec;
  end

  // The free, one cycle late: the credit counter takes it from this register (at most one free
  // per cycle, so none is lost).
  always_ff @(posedge clk_i or negedge rst_ni) begin : free_reg
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free_any;
    end
  end

  assign free_o = free_q;

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    logic adv_here;

    assign adv_here = adv_i && (adv_slot_i == SlotW'(unsigned'(s)));

    always_ff @(posedge clk_i or negedge rst_ni) begin : busy_reg
      if (!rst_ni) begin
        busy_q[s] <= 1'b0;
      end else if (alloc_dec[s] || free_dec[s]) begin
        busy_q[s] <= alloc_dec[s];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : tout_regs
      if (!rst_ni) begin
        fill_q[s] <= 1'b0;
        held_q[s] <= 1'b0;
      end else begin
        if (alloc_dec[s] || tout_i[s]) begin
          fill_q[s] <= tout_i[s];
        end
        if (hold_set[s] || free_dec[s]) begin
          held_q[s] <= hold_set[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : rcv_reg
      if (!rst_ni) begin
        rcv_q[s] <= '0;
      end else if (alloc_dec[s] || rbeat_dec[s]) begin
        rcv_q[s] <= alloc_dec[s] ? '0 : rcv_q[s] + CntW'(1'b1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : rdp_reg
      if (!rst_ni) begin
        rdp_q[s] <= '0;
      end else if (alloc_dec[s] || adv_here) begin
        rdp_q[s] <= alloc_dec[s] ? '0 : rdp_q[s] + CntW'(1'b1);
      end
    end

    // Burst description: written at allocation, read only while the slot is busy.
    always_ff @(posedge clk_i) begin : desc_reg
      if (alloc_dec[s]) begin
        len_q[s] <= alloc_len_i;
        beats_q[s] <= alloc_data_i ? CntW'(alloc_len_i) + CntW'(1'b1) : '0;
        first_q[s] <= alloc_first_i;
        end_q[s] <= alloc_end_i;
        data_q[s] <= alloc_data_i;
        cmd_end_q[s] <= alloc_cmd_end_i;
        close_q[s] <= alloc_close_i;
      end
    end
  end

  assign slot_busy_o = busy_q;
  assign quar_wait_o = held_q;
  assign rcv_o       = rcv_q;

endmodule

`default_nettype wire
