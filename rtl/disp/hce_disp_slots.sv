// Dispatcher slot table: serialization of jobs that use a context slot, the park registers
// and context affinity (aclk).
//
// Function: one entry per slot in flops (parts in flight, holder queue, holder core), one park
// register per queue (the slot of its parked job), per core the slot jobs in flight in order
// (lane 0, MaxJobs deep) and the resident slot. For each pick candidate that uses a slot it
// decides, from its copy of that slot's entry (kept by the window) alone: RUN on a core
// (behind the holder on its core, on the idle resident core, or on the usual choice), BUSY
// (held by another queue: ST_CTX_BUSY), PARK (wait in the queue's park register) or STALL.
// Counts the multi-part jobs dispatched and those sent to their resident core (32 bits,
// saturating).
// Latency: decisions are combinational from registers; a dispatch's table increment is
// registered and applied one edge later (the cycle after a dispatch has no pick), the lane-0
// jobs, residency and retire decrements on the next edge; the counters count one cycle late.
// Handshakes: dispatch, park and retire are pulses; a retire names its core's oldest lane-0
// job.

`default_nettype none

module hce_disp_slots #(
    parameter int unsigned NumCores = 4,  // engines, 1..4
    parameter int unsigned NumQueues = 8,  // queues, 1..8
    parameter int unsigned NumCtx = 64,  // context slots, 1..64
    parameter int unsigned MaxJobs = 2,  // jobs in flight per core lane, 1..4
    parameter int unsigned NumCand = 5,  // pick candidates decided in parallel
    // Derived: core index width.
    localparam int unsigned CoreW = hce_pkg::clog2_min1(NumCores)
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Pick candidates: the slot each uses, its queue, whether it is its queue's parked job
    input wire logic [NumCand-1:0] cand_uses_i,
    input wire logic [NumCand-1:0][hce_pkg::CTX_W-1:0] cand_slot_i,
    input wire logic [NumCand-1:0][hce_pkg::QUEUE_W-1:0] cand_queue_i,
    input wire logic [NumCand-1:0] cand_parked_i,
    // Each candidate's copy of its slot's entry, kept by the window (equal to the table's)
    input wire hce_disp_pkg::slot_ent_t [NumCand-1:0] cand_ent_i,
    // Table reads for the window: the slot of a job entering the window and of the chosen
    // parked job (entries as registered, before this cycle's events)
    input wire logic [1:0][hce_pkg::CTX_W-1:0] look_slot_i,
    output hce_disp_pkg::slot_ent_t [1:0] look_ent_o,
    // This cycle's table decrements, one per core: the retired part's slot
    output logic [NumCores-1:0] dec_valid_o,
    output logic [NumCores-1:0][hce_pkg::CTX_W-1:0] dec_slot_o,
    // The pending table increment: the part dispatched in the last cycle, applied to the table
    // at the end of this cycle (a register)
    output logic inc_valid_o,
    output logic [hce_pkg::CTX_W-1:0] inc_slot_o,
    output logic [hce_pkg::QUEUE_W-1:0] inc_queue_o,
    output logic [CoreW-1:0] inc_core_o,
    // Cores: idle (no job in flight on either lane), lane 0 below MaxJobs, the usual choice
    input wire logic [NumCores-1:0] core_idle_i,
    input wire logic [NumCores-1:0] core_room_i,
    input wire logic usual_valid_i,
    input wire logic [CoreW-1:0] usual_core_i,
    // Decisions, one per candidate (meaningful where cand_uses_i)
    output hce_pkg::ctx_slot_act_e [NumCand-1:0] cand_act_o,
    output logic [NumCand-1:0][CoreW-1:0] cand_core_o,  // RUN core
    // Park registers: the slot of each queue's parked job, and whether no job holds it
    output logic [NumQueues-1:0] park_valid_o,
    output logic [NumQueues-1:0][hce_pkg::CTX_W-1:0] park_slot_o,
    output logic [NumQueues-1:0] park_free_o,  // valid and its slot's held count is 0
    input wire logic park_set_i,  // pulse: a job parks
    input wire logic [hce_pkg::QUEUE_W-1:0] park_queue_i,
    input wire logic [hce_pkg::CTX_W-1:0] park_slot_i,
    input wire logic park_clr_i,  // pulse: the parked job of park_clr_queue_i leaves
    input wire logic [hce_pkg::QUEUE_W-1:0] park_clr_queue_i,
    // Dispatch of a lane-0 or whole-core job to a core (pulse)
    input wire logic disp_valid_i,
    input wire logic disp_uses_i,  // uses a slot
    input wire logic disp_multi_i,  // multi-part
    input wire logic [hce_pkg::CTX_W-1:0] disp_slot_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] disp_queue_i,
    input wire logic [CoreW-1:0] disp_core_i,
    // Engine status of each core's oldest lane-0 job in the retire path (pulse per core)
    input wire logic [NumCores-1:0] ret_valid_i,
    input wire logic [NumCores-1:0] ret_ok_i,  // ST_OK
    input wire logic [NumCores-1:0] ret_ends_i,  // ends session
    // Affinity counters (to the CSR block)
    output logic [31:0] cnt_multi_o,
    output logic [31:0] cnt_resident_o
);

  import hce_pkg::*;
  import hce_disp_pkg::slot_ent_t;
  import hce_disp_pkg::SLOT_HELD_W;

  localparam int unsigned HeldW = $clog2(MaxJobs + 1);
  localparam int unsigned SlotIdxW = clog2_min1(NumCtx);
  localparam int unsigned QIdxW = clog2_min1(NumQueues);
  localparam int unsigned CntW = $clog2(MaxJobs + 1);

  if ((NumCores < 1) || (NumCores > MAX_CORES)) begin : gen_cores_check
    $error("hce_disp_slots: NumCores must be 1 to %0d", MAX_CORES);
  end
  if ((NumQueues < 1) || (NumQueues > MAX_QUEUES)) begin : gen_queues_check
    $error("hce_disp_slots: NumQueues must be 1 to %0d", MAX_QUEUES);
  end
  if ((NumCtx < 1) || (NumCtx > MAX_CTX)) begin : gen_ctx_check
    $error("hce_disp_slots: NumCtx must be 1 to %0d", MAX_CTX);
  end
  if ((MaxJobs < 1) || (MaxJobs > 4)) begin : gen_jobs_check
    $error("hce_disp_slots: MaxJobs must be 1 to 4");
  end
  if (HeldW > SLOT_HELD_W) begin : gen_held_check
    $error("hce_disp_slots: the window's held count (%0d bits) is too narrow", SLOT_HELD_W);
  end

  // One slot's entry.
  typedef struct packed {
    logic [HeldW-1:0] held;  // parts in flight
    logic [QUEUE_W-1:0] hold_queue;  // queue of the holders
    logic [CoreW-1:0] hold_core;  // core of the holders
  } tab_ent_t;

  // One lane-0 job in flight on a core.
  typedef struct packed {
    logic             uses;  // it uses a slot
    logic [CTX_W-1:0] slot;
  } core_job_t;

  tab_ent_t  [   NumCtx-1:0]              tab_q;
  logic      [NumQueues-1:0]              park_valid_q;
  logic      [NumQueues-1:0][  CTX_W-1:0] park_slot_q;
  core_job_t [ NumCores-1:0][MaxJobs-1:0] cj_q;  // entry 0 oldest
  logic      [ NumCores-1:0][   CntW-1:0] cj_cnt_q;
  logic      [ NumCores-1:0]              res_valid_q;
  logic      [ NumCores-1:0][  CTX_W-1:0] res_slot_q;

  // Table index of a 6-bit slot number and park index of a queue number: slots past NumCtx and
  // queues past NumQueues never reach the table (the dispatcher's check M1, the queue
  // manager's queue count), so their upper bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotIdxW-1:0] sidx(logic [CTX_W-1:0] slot);
    return SlotIdxW'(slot);
  endfunction

  function automatic logic [QIdxW-1:0] qidx(logic [QUEUE_W-1:0] queue_num);
    return QIdxW'(queue_num);
  endfunction

  // Core index of a holder core field: cores past NumCores never hold a slot.
  function automatic logic [CoreW-1:0] hcore(logic [CORE_W-1:0] core);
    return CoreW'(core);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Per core: youngest lane-0 job and its slot, room
  // ---------------------------------------------------------------------------------------------
  core_job_t [NumCores-1:0] cj_young;
  logic      [NumCores-1:0] cj_room;
  logic      [NumCores-1:0] cj_empty;

  always_comb begin : core_young
    for (int unsigned c = 0; c < NumCores; c++) begin
      cj_young[c] = '0;
      for (int unsigned j = 0; j < MaxJobs; j++) begin
        if (32'(cj_cnt_q[c]) == j + 1) begin
          cj_young[c] = cj_q[c][j];
        end
      end
      cj_empty[c] = (cj_cnt_q[c] == '0);
      cj_room[c]  = (32'(cj_cnt_q[c]) < MaxJobs) && core_room_i[c];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Table reads for the window, in the window's entry format
  // ---------------------------------------------------------------------------------------------
  always_comb begin : look
    for (int unsigned i = 0; i < 2; i++) begin
      tab_ent_t ent;
      ent                      = tab_q[sidx(look_slot_i[i])];
      look_ent_o[i].held       = SLOT_HELD_W'(ent.held);
      look_ent_o[i].hold_queue = ent.hold_queue;
      look_ent_o[i].hold_core  = CORE_W'(ent.hold_core);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decisions: from the candidate's copy of its slot entry, its queue's park register and four
  // compares with the resident slots
  // ---------------------------------------------------------------------------------------------
  always_comb begin : decide
    for (int unsigned k = 0; k < NumCand; k++) begin
      slot_ent_t             ent;
      logic      [CoreW-1:0] hold_core;
      logic                  park_same;
      logic                  res_hit;
      logic      [CoreW-1:0] res_core;
      ent = cand_ent_i[k];
      hold_core = hcore(ent.hold_core);
      park_same = park_valid_q[qidx(cand_queue_i[k])] &&
          (park_slot_q[qidx(cand_queue_i[k])] == cand_slot_i[k]);
      res_hit = 1'b0;
      res_core = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (res_valid_q[c] && (res_slot_q[c] == cand_slot_i[k]) && cj_empty[c] && core_idle_i[c])
        begin
          res_hit  = 1'b1;
          res_core = CoreW'(c);
        end
      end
      cand_act_o[k]  = CTX_ACT_STALL;
      cand_core_o[k] = '0;
      if (!cand_uses_i[k]) begin
        // A job without a slot: the window's own rules; the usual core.
        cand_act_o[k]  = CTX_ACT_RUN;
        cand_core_o[k] = usual_core_i;
      end else if ((ent.held != '0) && (ent.hold_queue != cand_queue_i[k])) begin
        cand_act_o[k] = CTX_ACT_BUSY;
      end else if (!cand_parked_i[k] && park_same) begin
        cand_act_o[k] = CTX_ACT_STALL;  // behind its queue's parked job of the same slot
      end else if (ent.held != '0) begin
        if (cj_room[hold_core] && cj_young[hold_core].uses &&
            (cj_young[hold_core].slot == cand_slot_i[k])) begin
          cand_act_o[k]  = CTX_ACT_RUN;
          cand_core_o[k] = hold_core;
        end else if (cand_parked_i[k] || !park_valid_q[qidx(cand_queue_i[k])]) begin
          cand_act_o[k] = CTX_ACT_PARK;
        end
      end else if (res_hit) begin
        cand_act_o[k]  = CTX_ACT_RUN;
        cand_core_o[k] = res_core;
      end else if (usual_valid_i) begin
        cand_act_o[k]  = CTX_ACT_RUN;
        cand_core_o[k] = usual_core_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot entries: one increment (a dispatch, a cycle late) and at most one decrement (the retire
  // of the holder core's oldest job) per slot and cycle
  // ---------------------------------------------------------------------------------------------
  // The dispatch's increment is registered here and applied at the next edge, so that the pick (the
  // dispatched slot, queue and core, selected at the end of the pick) reaches one register of them
  // instead of the decode and enables of all NumCtx entries. The table lags its holders by that one
  // cycle only, and nothing decides from it then: the dispatch has loaded the issue stage, so the
  // window picks nothing in the next cycle (the window's copies lag the same cycle and apply the
  // same increment); the two table reads take the pending increment from inc_*_o in the window, and
  // the park registers' free flags here. A retire of the dispatched part itself cannot come in that
  // cycle (its header has not left the issue stage), and would still count right: the entry takes
  // the increment and the decrement at one edge.
  logic                inc_valid_q;
  logic [   CTX_W-1:0] inc_slot_q;
  logic [ QUEUE_W-1:0] inc_queue_q;
  logic [   CoreW-1:0] inc_core_q;
  logic                disp_inc;  // a part is dispatched this cycle
  logic [NumCores-1:0] ret_uses;

  assign disp_inc = disp_valid_i && disp_uses_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : inc_valid_reg
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
    end else begin
      inc_valid_q <= disp_inc;
    end
  end

  always_ff @(posedge clk_i) begin : inc_data_reg
    if (disp_inc) begin
      inc_slot_q  <= disp_slot_i;
      inc_queue_q <= disp_queue_i;
      inc_core_q  <= disp_core_i;
    end
  end

  assign inc_valid_o = inc_valid_q;
  assign inc_slot_o  = inc_slot_q;
  assign inc_queue_o = inc_queue_q;
  assign inc_core_o  = inc_core_q;

  for (genvar c = 0; c < NumCores; c++) begin : gen_ret
    assign ret_uses[c]    = ret_valid_i[c] && (cj_cnt_q[c] != '0) && cj_q[c][0].uses;
    assign dec_valid_o[c] = ret_uses[c];
    assign dec_slot_o[c]  = cj_q[c][0].slot;
  end

  for (genvar s = 0; s < NumCtx; s++) begin : gen_tab
    logic     inc;
    logic     dec;
    tab_ent_t ent_d;

    assign inc = inc_valid_q && (32'(sidx(inc_slot_q)) == s);

    always_comb begin : dec_of
      dec = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (ret_uses[c] && (32'(sidx(cj_q[c][0].slot)) == s)) begin
          dec = 1'b1;
        end
      end
    end

    // A holder that retires at the edge before the increment leaves the entry at 0, and the
    // increment then writes its queue again: a part runs only behind holders of its own queue.
    always_comb begin : ent_next
      ent_d      = tab_q[s];
      ent_d.held = tab_q[s].held + HeldW'(inc) - HeldW'(dec);
      if (inc) begin
        ent_d.hold_core = inc_core_q;
        if (tab_q[s].held == '0) begin
          ent_d.hold_queue = inc_queue_q;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : ent_reg
      if (!rst_ni) begin
        tab_q[s] <= '0;
      end else if (inc || dec) begin
        tab_q[s] <= ent_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per core: the lane-0 jobs in flight (a shift register, oldest at 0) and the resident slot
  // ---------------------------------------------------------------------------------------------
  logic [NumCores-1:0] res_ret_clr;  // a failed or session-ending retire drops the residency

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    logic      push;
    logic      pop;
    core_job_t job_in;

    assign push        = disp_valid_i && (32'(disp_core_i) == c);
    assign pop         = ret_valid_i[c] && (cj_cnt_q[c] != '0);
    assign job_in.uses = disp_uses_i;
    assign job_in.slot = disp_slot_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin : cj_reg
      if (!rst_ni) begin
        cj_q[c]     <= '0;
        cj_cnt_q[c] <= '0;
      end else if (push || pop) begin
        for (int unsigned j = 0; j < MaxJobs; j++) begin
          // Entry j after the pop is entry j + 1 before it; the push lands behind the rest.
          core_job_t keep;
          keep = pop ? ((j + 1 < MaxJobs) ? cj_q[c][(j+1)%MaxJobs] : '0) : cj_q[c][j];
          if (push && (32'(cj_cnt_q[c]) - 32'(pop) == j)) begin
            cj_q[c][j] <= job_in;
          end else begin
            cj_q[c][j] <= keep;
          end
        end
        cj_cnt_q[c] <= cj_cnt_q[c] + CntW'(push) - CntW'(pop);
      end
    end

    // Resident slot: set by a multi-part job, cleared by any other job on the core, by a
    // multi-part job of the slot on another core, and by a failed or session-ending retire.
    logic res_set;
    logic res_clr;

    assign res_set = push && disp_uses_i && disp_multi_i;
    assign res_ret_clr[c] = ret_uses[c] && (!ret_ok_i[c] || ret_ends_i[c]) && res_valid_q[c] &&
        (res_slot_q[c] == cj_q[c][0].slot);
    assign res_clr = (push && !(disp_uses_i && disp_multi_i)) ||
        (disp_valid_i && disp_uses_i && disp_multi_i && (32'(disp_core_i) != c) &&
         res_valid_q[c] && (res_slot_q[c] == disp_slot_i)) || res_ret_clr[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin : res_reg
      if (!rst_ni) begin
        res_valid_q[c] <= 1'b0;
        res_slot_q[c]  <= '0;
      end else if (res_set) begin
        res_valid_q[c] <= 1'b1;
        res_slot_q[c]  <= disp_slot_i;
      end else if (res_clr) begin
        res_valid_q[c] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Park registers: set by a job that parks, cleared when the parked job leaves (to a core or
  // as a direct completion). A parked job may leave once its slot's held count is 0: one table
  // read per queue, and not while the pending increment is of its slot.
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NumQueues; q++) begin : gen_park
    logic set;
    logic clr;

    assign set = park_set_i && (32'(park_queue_i) == q);
    assign clr = park_clr_i && (32'(park_clr_queue_i) == q);
    logic slot_idle;  // the parked job's slot has no holder
    logic inc_pending;  // the pending increment is of the parked job's slot

    assign slot_idle = (tab_q[sidx(park_slot_q[q])].held == '0);
    assign inc_pending = inc_valid_q && (sidx(inc_slot_q) == sidx(park_slot_q[q]));
    assign park_free_o[q] = park_valid_q[q] && slot_idle && !inc_pending;

    always_ff @(posedge clk_i or negedge rst_ni) begin : park_reg
      if (!rst_ni) begin
        park_valid_q[q] <= 1'b0;
        park_slot_q[q]  <= '0;
      end else if (set) begin
        park_valid_q[q] <= 1'b1;
        park_slot_q[q]  <= park_slot_i;
      end else if (clr) begin
        park_valid_q[q] <= 1'b0;
      end
    end
  end

  assign park_valid_o = park_valid_q;
  assign park_slot_o  = park_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Affinity counters, saturating
  // ---------------------------------------------------------------------------------------------
  // The events are registered first (the counters count one cycle late), so that the
  // dispatch decision does not reach the 32-bit incrementers.
  logic disp_multi;
  logic disp_hit;
  logic disp_multi_q;
  logic disp_hit_q;

  assign disp_multi = disp_valid_i && disp_uses_i && disp_multi_i;
  // A retire in the same cycle takes effect first: a residency it drops is no hit.
  assign disp_hit   = disp_multi && res_valid_q[disp_core_i] &&
      (res_slot_q[disp_core_i] == disp_slot_i) && !res_ret_clr[disp_core_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
    if (!rst_ni) begin
      disp_multi_q   <= 1'b0;
      disp_hit_q     <= 1'b0;
      cnt_multi_o    <= '0;
      cnt_resident_o <= '0;
    end else begin
      disp_multi_q <= disp_multi;
      disp_hit_q   <= disp_hit;
      if (disp_multi_q && (cnt_multi_o != '1)) begin
        cnt_multi_o <= cnt_multi_o + 1'b1;
      end
      if (disp_hit_q && (cnt_resident_o != '1)) begin
        cnt_resident_o <= cnt_resident_o + 1'b1;
      end
    end
  end

endmodule

`default_nettype wire
