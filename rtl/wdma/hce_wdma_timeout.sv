// Write DMA response time-outs: per-slot tick counters and quarantine.
//
// Function: each burst slot counts time-out ticks (the RAS unit's tick, one every 2^PRESCALE
// aclk cycles) from the later of its AW handshake and its WLAST handshake on the bus until its
// B; the first tick after the later handshake only arms the count, so the count never starts
// inside a tick period. A slot whose count reaches limit_i (1 to 255; 0 disables) before its
// B times out: tout_o[k] stands for its B (the response tracking retires it with
// ST_WR_TIMEOUT) and one RAS event (AXI_WR with the burst's job, or AXI_CPL for a burst of the
// completion writer, class TIMEOUT, the AXI ID) is given. When the slot retires with its B still
// missing it is quarantined (quar_o[k]): it keeps its AXI ID, which is not used again, until the
// late B arrives, which frees it. At most one slot times out per cycle (the lowest due one; the
// others stay due). A time-out that finds NumOutstanding - 1 slots quarantined already gives
// stuck_o; the slot is quarantined anyway.
// Latency: tout_o 2 cycles after the tick that completes the count, so between
// limit_i * 2^PRESCALE + 3 and (limit_i + 1) * 2^PRESCALE + 2 cycles after the later handshake;
// the event one cycle after tout_o.
// Handshakes: none; every input is a single-cycle strobe or a level.

`default_nettype none

module hce_wdma_timeout #(
    parameter int unsigned NumOutstanding = 8,  // burst slots, 1..8
    // Derived: quarantined-slot count width
    localparam int unsigned QuarW = $clog2(NumOutstanding + 1)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Time base and limit from the RAS unit
    input wire logic tick_i,  // time-out tick
    input wire logic [hce_pkg::RAS_TO_LIMIT_W-1:0] limit_i,  // WR_LIMIT
    // Slot events (one bit per slot)
    input wire logic [NumOutstanding-1:0] alloc_i,  // burst allocated
    input wire logic [NumOutstanding-1:0] cpl_i,  // the writer's burst
    input wire hce_pkg::job_id_t [NumOutstanding-1:0] job_i,  // each slot's job (a core's burst)
    input wire logic [NumOutstanding-1:0] aw_i,  // its AW handshake now
    input wire logic [NumOutstanding-1:0] wlast_i,  // its WLAST handshake now
    input wire logic [NumOutstanding-1:0] b_i,  // its B now
    input wire logic [NumOutstanding-1:0] bdone_i,  // its B received
    input wire logic [NumOutstanding-1:0] free_i,  // retired now
    // Time-out state
    output logic [NumOutstanding-1:0] tout_o,  // timed out
    output logic [NumOutstanding-1:0] quar_o,  // quarantined
    output logic [QuarW-1:0] quar_count_o,  // slots quarantined
    output logic stuck_o,  // pulse: no room
    // RAS event of a time-out
    output logic ev_valid_o,  // pulse
    output hce_pkg::ras_event_t ev_o
);

  import hce_pkg::*;
  import hce_wdma_pkg::*;


  if (NumOutstanding < 1 || NumOutstanding > MAX_OUTSTANDING) begin : gen_bad_outstanding
    $error("hce_wdma_timeout: NumOutstanding must be 1 to 8");
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot counters: counting from the later of the AW and WLAST handshakes until the B, or
  // the time-out
  // ---------------------------------------------------------------------------------------------
  // AXI4 lets the subordinate wait for both the AW and the last W handshake before BVALID
  // (AMBA AXI and ACE Protocol Specification, section A3.3.1), and W runs ahead of AW here, so
  // a burst is waiting for its B only once both handshakes have happened. The two handshake
  // flags are registered, so counting starts the cycle after the later handshake; the B comes
  // a cycle after both at the earliest.
  logic       [NumOutstanding-1:0][RAS_TO_LIMIT_W-1:0] cnt_q;
  logic       [NumOutstanding-1:0]                     aw_seen_q;  // AW handshake done
  logic       [NumOutstanding-1:0]                     wlast_seen_q;  // WLAST handshake done
  logic       [NumOutstanding-1:0]                     arm_q;  // a tick seen since both
  logic       [NumOutstanding-1:0]                     tout_q;
  logic       [NumOutstanding-1:0]                     tpend_q;  // timed out, not retired yet
  logic       [NumOutstanding-1:0]                     quar_q;
  logic       [NumOutstanding-1:0]                     wait_b;  // both handshakes, B not in yet
  logic       [NumOutstanding-1:0]                     due;  // count at the limit
  logic       [NumOutstanding-1:0]                     take;  // the one slot that times out now
  logic                                                limit_on;
  logic                                                pick_ev_valid;
  ras_event_t                                          pick_ev;

  assign limit_on = (limit_i != '0);

  always_comb begin : wait_flags
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      wait_b[k] = aw_seen_q[k] && wlast_seen_q[k] && !bdone_i[k];
    end
  end

  always_comb begin : due_flags
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      due[k] = limit_on && wait_b[k] && !b_i[k] && !tout_q[k] && (cnt_q[k] >= limit_i);
    end
  end

  for (genvar k = 0; k < NumOutstanding; k++) begin : gen_slot
    logic arm_set;
    logic count_en;
    logic quar_set;

    // The first tick while waiting arms the count and is not counted: it may come in the
    // cycle after the handshake, so counting it would time a burst out up to a tick early.
    assign arm_set  = tick_i && wait_b[k] && !arm_q[k];
    assign count_en = tick_i && wait_b[k] && arm_q[k] && (cnt_q[k] < limit_i);
    // Retired with the B still missing (and not arriving in this cycle).
    assign quar_set = free_i[k] && tout_q[k] && !bdone_i[k] && !b_i[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin : slot_regs
      if (!rst_ni) begin
        cnt_q[k]        <= '0;
        aw_seen_q[k]    <= 1'b0;
        wlast_seen_q[k] <= 1'b0;
        arm_q[k]        <= 1'b0;
        tout_q[k]       <= 1'b0;
        tpend_q[k]      <= 1'b0;
        quar_q[k]       <= 1'b0;
      end else begin
        if (alloc_i[k]) begin
          cnt_q[k] <= '0;
        end else if (count_en) begin
          cnt_q[k] <= cnt_q[k] + RAS_TO_LIMIT_W'(1);
        end
        if (alloc_i[k]) begin
          aw_seen_q[k] <= 1'b0;
        end else if (aw_i[k]) begin
          aw_seen_q[k] <= 1'b1;
        end
        if (alloc_i[k]) begin
          wlast_seen_q[k] <= 1'b0;
        end else if (wlast_i[k]) begin
          wlast_seen_q[k] <= 1'b1;
        end
        if (alloc_i[k]) begin
          arm_q[k] <= 1'b0;
        end else if (arm_set) begin
          arm_q[k] <= 1'b1;
        end
        if (alloc_i[k]) begin
          tout_q[k] <= 1'b0;
        end else if (take[k]) begin
          tout_q[k] <= 1'b1;
        end
        if (take[k]) begin
          tpend_q[k] <= 1'b1;
        end else if (free_i[k]) begin
          tpend_q[k] <= 1'b0;
        end
        if (quar_set) begin
          quar_q[k] <= 1'b1;
        end else if (b_i[k]) begin
          quar_q[k] <= 1'b0;
        end
      end
    end
  end

  assign tout_o = tout_q;
  assign quar_o = quar_q;

  // ---------------------------------------------------------------------------------------------
  // The pick of one due slot, the quarantine count, the no-room report and the event. A slot
  // counts as quarantined from its time-out: until it retires, and after that while
  // quarantined.
  // ---------------------------------------------------------------------------------------------
  hce_ras_to_pick #(
      .NumSlots(NumOutstanding),
      .QuarMax (NumOutstanding - 1),
      .SrcMain (RAS_SRC_AXI_WR),
      .SrcAlt  (RAS_SRC_AXI_CPL),
      .IdBase  (WR_ID_BASE)
  ) u_pick (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .due_i       (due),
      .quar_i      (quar_q | tpend_q),
      .alt_i       (cpl_i),
      .take_o      (take),
      .quar_count_o(quar_count_o),
      .stuck_o     (stuck_o),
      .ev_valid_o  (pick_ev_valid),
      .ev_o        (pick_ev)
  );

  // The job of the slot that times out, registered with the pick's event: a core's burst
  // names its job (job_valid, queue, sq_index), as its completion detail does; a record
  // write's names none (the queue manager reports the failed record with its job).
  logic    take_core;  // the slot taken now holds a core's burst
  job_id_t take_job;
  logic    ev_core_q;
  job_id_t ev_job_q;

  always_comb begin : take_job_mux
    take_core = 1'b0;
    take_job  = '0;
    for (int unsigned k = 0; k < NumOutstanding; k++) begin
      if (take[k]) begin
        take_core = !cpl_i[k];
        take_job  = job_i[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ev_job_regs
    if (!rst_ni) begin
      ev_core_q <= 1'b0;
      ev_job_q  <= '0;
    end else if (take != '0) begin
      ev_core_q <= take_core;
      ev_job_q  <= take_core ? take_job : '0;
    end
  end

  always_comb begin : ev_build
    ev_o               = pick_ev;
    ev_o.err.job_valid = ev_core_q;
    ev_o.err.queue     = ev_job_q.queue;
    ev_o.sq_index      = ev_job_q.sq_index;
  end

  assign ev_valid_o = pick_ev_valid;

endmodule

`default_nettype wire
