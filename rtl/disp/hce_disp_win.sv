// Dispatcher job window and pick: holds checked jobs, pairs dual-lane jobs, keeps per-queue
// order and fences, and reserves core lanes (aclk).
//
// Function: a window of Depth checked jobs, oldest first (the gaps left by a pick closed in the
// next cycle), plus the incoming job. Each cycle the issue stage is empty, the oldest job that
// may go and has a resource is registered into the issue stage: a failed or empty job (direct),
// a whole-core job, a pair of two dual-lane jobs (the oldest eligible one in lane 0, a partner from
// the window in lane 1), or, with LaneJobs, one dual-lane job into one lane with room (the first of
// a pair of one queue too, where no core has room in both lanes). A job may go when no older job of
// its queue is in the window and, with FLAG_FENCE, no job of its queue is in flight; a fenced or
// waiting job holds only its own queue. The oldest eligible job without a partner waits at most
// PairWaitCycles, or PairWaitFetchCycles while a descriptor submitted behind it has not reached the
// window, and not at all while a core (a lane, with LaneJobs) is free and no other job is behind
// it. Lanes are reserved at the pick, so a pick never sees a stale lane. A queue whose oldest job
// waits for its context slot raises its hold level to the queue manager. A dispatched part's slot
// table increment is applied from a register a cycle later, in which no pick is made.
// Latency: incoming job to issue stage 1 cycle when it goes at once.
// Handshakes: in_valid_i/in_ready_o valid/ready (in_ready_o from a register); the issue stage
// is a register loaded only while empty and emptied by iss_done_i.

`default_nettype none

module hce_disp_win #(
    parameter int unsigned NumCores            = 4,     // engines, 1..4
    parameter int unsigned MaxJobs             = 2,     // jobs in flight per lane
    parameter int unsigned PairWaitCycles      = 64,    // longest wait of a lone dual-lane job
    parameter int unsigned PairWaitFetchCycles = 320,   // ... while a job is behind it
    parameter bit          LaneJobs            = 1'b0,  // the engine runs a lone paired header
    parameter int unsigned Depth               = 4,     // window entries, 2..8
    parameter int unsigned NumCtx              = 64,    // context slots, 1..64
    parameter int unsigned NumQueues           = 8      // queues (park registers), 1..8
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset, active low
    // Checked job from the input register
    input wire logic in_valid_i,
    output logic in_ready_o,
    input wire hce_disp_pkg::disp_job_t in_job_i,
    input wire logic more_i,  // another job is offered or submitted behind it
    // Issue stage
    output logic iss_valid_o,
    input wire logic iss_done_i,  // the issue stage finishes this cycle
    output hce_disp_pkg::iss_kind_e iss_kind_o,
    output logic [hce_pkg::clog2_min1(NumCores)-1:0] iss_core_o,
    output logic iss_lane_o,  // lane of an ISS_LANE job
    output hce_disp_pkg::disp_job_t [1:0] iss_job_o,  // lane 0 (or the only) job, lane 1 job
    // Lane releases from the retire paths: a job of the lane left the engine
    input wire logic [NumCores-1:0][1:0] lane_free_i,
    input wire logic [NumCores-1:0] whole_free_i,  // the lane 0 job freed was whole-core
    input wire logic [NumCores-1:0] ret_ok_i,  // that lane 0 job ended ST_OK
    input wire logic [NumCores-1:0] ret_ends_i,  // that lane 0 job ended its session
    // Completions leaving the dispatcher
    input wire logic cpl_fire_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] cpl_queue_i,
    // Status and coverage
    output logic lone_timeout_o,  // a lone dual-lane job goes after waiting PairWaitCycles
    output logic [NumQueues-1:0] ctx_hold_o,  // the queue waits for a slot (reg.)
    output logic [31:0] ctx_multi_o,  // multi-part jobs dispatched (saturating)
    output logic [31:0] ctx_resident_o,  // of those, sent to their resident core
    output logic idle_o  // no job in the window or the issue stage
);

  import hce_pkg::*;
  import hce_disp_pkg::*;

  localparam int unsigned CoreW = clog2_min1(NumCores);
  localparam int unsigned NumLanes = 2 * NumCores;
  localparam int unsigned LaneIdxW = clog2_min1(NumLanes);
  // Candidates: the window entries, the incoming job and one parked job whose slot is free.
  localparam int unsigned NumCand = Depth + 2;
  localparam int unsigned ParkCand = Depth + 1;  // index of the parked candidate
  localparam int unsigned PQIdxW = clog2_min1(NumQueues);
  localparam int unsigned CandW = clog2_min1(NumCand);
  localparam int unsigned OccW = $clog2(MaxJobs + 1);
  localparam int unsigned QCntW = 6;  // jobs of one queue in flight (the queue manager: 16)
  localparam int unsigned WaitW = $clog2(PairWaitFetchCycles + 1);
  localparam logic [OccW-1:0] OCC_MAX = OccW'(MaxJobs);
  localparam logic [WaitW-1:0] WAIT_MAX = WaitW'(PairWaitCycles);
  localparam logic [WaitW-1:0] WAIT_FETCH_MAX = WaitW'(PairWaitFetchCycles);
  localparam int unsigned KindW = $bits(iss_kind_e);  // issue kind code

  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_disp_win: NumCores must be 1 to %0d, got %0d", MAX_CORES, NumCores);
  end
  if (MaxJobs < 1 || MaxJobs > 4) begin : gen_jobs_check
    $error("hce_disp_win: MaxJobs must be 1 to 4, got %0d", MaxJobs);
  end
  if (Depth < 2 || Depth > 8) begin : gen_depth_check
    $error("hce_disp_win: Depth must be 2 to 8, got %0d", Depth);
  end
  if (PairWaitCycles < 1 || PairWaitCycles > 1024) begin : gen_wait_check
    $error("hce_disp_win: PairWaitCycles must be 1 to 1024, got %0d", PairWaitCycles);
  end
  if (PairWaitFetchCycles < PairWaitCycles || PairWaitFetchCycles > 1024) begin : gen_fetch_check
    $error("hce_disp_win: PairWaitFetchCycles must be PairWaitCycles to 1024");
  end
  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_queues_check
    $error("hce_disp_win: NumQueues must be 1 to %0d, got %0d", MAX_QUEUES, NumQueues);
  end

  // ---------------------------------------------------------------------------------------------
  // Registers: window, lane occupancy, jobs in flight per queue, issue stage
  // ---------------------------------------------------------------------------------------------
  disp_job_t [     Depth-1:0]                      win_q;
  logic      [     Depth-1:0]                      win_valid_q;  // entries 0 .. n-1 valid
  logic      [  NumCores-1:0][      1:0][OccW-1:0] occ_q;  // jobs reserved per lane
  logic      [MAX_QUEUES-1:0][QCntW-1:0]           qjobs_q;  // picked, not yet completed
  logic      [MAX_QUEUES-1:0]                      qjobs_none_q;  // qjobs_q is 0
  logic      [     WaitW-1:0]                      wait_q;  // cycles the oldest lone job waited
  logic                                            iss_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Lane state from the occupancy registers (shallow: compares of registers)
  // ---------------------------------------------------------------------------------------------
  logic      [  NumCores-1:0]                      core_idle;  // both lanes empty
  logic      [  NumCores-1:0]                      core_room;  // both lanes below MaxJobs
  logic      [  NumLanes-1:0]                      lane_free;  // lane empty
  logic      [  NumLanes-1:0]                      lane_room;  // lane below MaxJobs
  logic      [  NumLanes-1:0]                      lane_reuse;  // lane empty, the other lane busy
  // A tree job whose node stack may spill holds its core until its status: its refill reads
  // use the core's lane 1 read client (hce_disp_spill), which no later job's reads may share.
  logic      [  NumCores-1:0]                      spill_hold;  // a register compare

  always_comb begin : lane_state
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        lane_free[2*c+l] = occ_q[c][l] == '0;
        lane_room[2*c+l] = (occ_q[c][l] != OCC_MAX) && !spill_hold[c];
      end
      for (int unsigned l = 0; l < 2; l++) begin
        lane_reuse[2*c+l] = lane_free[2*c+l] && !lane_free[2*c+1-l];
      end
      core_idle[c] = lane_free[2*c] && lane_free[2*c+1];
      core_room[c] = lane_room[2*c] && lane_room[2*c+1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Park registers (one job per queue): a part whose slot is held by an earlier job of its
  // queue that it cannot follow on the holder's core leaves the window into its queue's park
  // register, so that the queue's later jobs that do not depend on it go on. The job fields
  // are registered here, the slot and the valid bit in hce_disp_slots. The parked candidate is
  // the lowest queue whose parked job's slot is free (held count 0): a parked job waits only
  // for its slot, and a pick takes one per cycle, so no parked job waits on another for long.
  // ---------------------------------------------------------------------------------------------
  //
  // The choice is registered: the lowest free queue is found from this cycle's park registers
  // and table and offered in the next cycle, with its slot's table entry looked up here and
  // updated with this cycle's events. The offer is checked again then against the park
  // register (it may have left or been refilled) and the updated entry (a job of another queue
  // may have taken the slot): the parked job goes only while its slot is free, as before.
  // ---------------------------------------------------------------------------------------------
  disp_job_t [NumQueues-1:0]            park_job_q;
  logic      [NumQueues-1:0]            park_valid;
  logic      [NumQueues-1:0][CTX_W-1:0] park_slot;
  logic      [NumQueues-1:0]            park_free;
  logic                                 park_any_d;  // a parked job may leave
  logic      [   PQIdxW-1:0]            park_idx_d;  // its queue
  logic                                 park_any_q;  // the registered choice
  logic      [   PQIdxW-1:0]            park_idx_q;
  slot_ent_t                            park_sent_q;  // its slot's table entry
  slot_ent_t                            park_look_ent;  // that entry, read this cycle
  slot_ent_t                            park_sent_d;

  always_comb begin : park_choice
    park_any_d = 1'b0;
    park_idx_d = '0;
    for (int unsigned q = NumQueues; q > 0; q--) begin
      if (park_free[q-1]) begin
        park_any_d = 1'b1;
        park_idx_d = PQIdxW'(q - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : park_choice_reg
    if (!rst_ni) begin
      park_any_q <= 1'b0;
    end else begin
      park_any_q <= park_any_d;
    end
  end

  always_ff @(posedge clk_i) begin : park_choice_data_reg
    if (park_any_d) begin
      park_idx_q  <= park_idx_d;
      park_sent_q <= park_sent_d;
    end
  end

  // Queue numbers past NumQueues never reach the dispatcher (the queue manager's count).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PQIdxW-1:0] pqidx(logic [QUEUE_W-1:0] queue_num);
    return PQIdxW'(queue_num);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Candidates: window entries 0 .. Depth-1 (oldest first), the incoming job, the parked job
  // ---------------------------------------------------------------------------------------------
  disp_job_t [NumCand-1:0]              cand;
  logic      [NumCand-1:0]              cand_valid;
  logic      [NumCand-1:0][NumCand-1:0] older_same;  // [k][j]: j older than k, same queue
  logic      [NumCand-1:0]              cand_go;  // no older job of its queue, fence clear

  always_comb begin : candidates
    for (int unsigned k = 0; k < Depth; k++) begin
      cand[k]       = win_q[k];
      cand_valid[k] = win_valid_q[k];
    end
    cand[Depth]          = in_job_i;
    cand_valid[Depth]    = in_valid_i && in_ready_o;
    cand[ParkCand]       = park_job_q[park_idx_q];
    cand_valid[ParkCand] = park_any_q && park_valid[park_idx_q] && (park_sent_q.held == '0);
  end

  always_comb begin : queue_order
    for (int unsigned k = 0; k < NumCand; k++) begin
      for (int unsigned j = 0; j < NumCand; j++) begin
        older_same[k][j] = (j < k) && cand_valid[j] && (cand[j].id.queue == cand[k].id.queue);
      end
      // A fenced job also waits for its queue's parked job (it depends on every earlier job).
      cand_go[k] = cand_valid[k] && (older_same[k] == '0) &&
                   (!cand[k].fence || (qjobs_none_q[cand[k].id.queue] &&
                                       !park_valid[pqidx(cand[k].id.queue)]));
    end
    // The parked job is older than every job of its queue in the window: it took the queue's
    // order when it parked.
    cand_go[ParkCand] = cand_valid[ParkCand] &&
        (!cand[ParkCand].fence || qjobs_none_q[cand[ParkCand].id.queue]);
  end

  // ---------------------------------------------------------------------------------------------
  // Pairing: the oldest eligible window job that may go (lane 0) and the oldest later eligible
  // window job whose only older job of its queue is that one (lane 1). A fenced job is never
  // the second of a pair: it must wait for the first to complete.
  // ---------------------------------------------------------------------------------------------
  logic [NumCand-1:0] first_oh;  // one-hot or zero, window entries only
  logic [NumCand-1:0] second_oh;
  logic               first_valid;
  logic               has_pair;

  always_comb begin : pair_find
    logic found;
    logic first_chain;  // the first is a chain job: its partner must be one too
    first_oh    = '0;
    found       = 1'b0;
    first_chain = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (!found && cand_go[k] && cand[k].pairable) begin
        first_oh[k] = 1'b1;
        found       = 1'b1;
        first_chain = cand[k].seq_pair;
      end
    end
    first_valid = found;
    second_oh   = '0;
    found       = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (!found && !first_oh[k] && cand_valid[k] && cand[k].pairable && !cand[k].fence &&
          (cand[k].seq_pair == first_chain) &&
          ((older_same[k] & ~first_oh) == '0)) begin
        second_oh[k] = 1'b1;
        found        = 1'b1;
      end
    end
    has_pair = first_valid && found;
  end

  // ---------------------------------------------------------------------------------------------
  // Lone wait. The oldest eligible job without a partner goes alone once it has waited
  // PairWaitCycles with no job behind it (none in the input register, none offered by the
  // queue manager, no descriptor submitted to an enabled, not halted queue and not yet handed
  // on: in_valid_i and more_i), or
  // PairWaitFetchCycles in all: a partner already submitted waits in a descriptor fetch,
  // which may queue behind the read DMA's data bursts. It goes at once when a core (with
  // LaneJobs, a lane) is free and no other job is behind it, or, with LaneJobs, when a lane is
  // free beside a busy one (it then pairs with the job running there). The incoming job never
  // waits in the input register: it enters the window unless it goes at once.
  // ---------------------------------------------------------------------------------------------
  logic free_unit;  // a core (LaneJobs: a lane) is free
  logic reuse_lane;  // LaneJobs: a lane is free beside a busy one
  logic behind;  // a job is in the input register, offered or submitted behind the window
  logic wait_done;
  logic first_go;  // the oldest eligible job goes without a partner
  logic in_go;  // the incoming eligible job goes at once

  assign free_unit = LaneJobs ? (lane_free != '0) : (core_idle != '0);
  assign reuse_lane = LaneJobs && (lane_reuse != '0);
  assign behind = more_i || in_valid_i;
  assign wait_done = (wait_q >= WAIT_MAX) && (!behind || (wait_q == WAIT_FETCH_MAX));
  assign first_go   = wait_done || reuse_lane ||
                      (free_unit && ((cand_valid & ~first_oh) == '0) && !more_i);
  assign in_go = reuse_lane || (free_unit && (win_valid_q == '0) && !more_i);

  // ---------------------------------------------------------------------------------------------
  // Selection: the oldest candidate that may go, is not waiting and has its resource
  // ---------------------------------------------------------------------------------------------
  iss_kind_e [NumCand-1:0] cand_kind;
  logic [NumCand-1:0] cand_sel;
  logic [NumCand-1:0] sel_oh;
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker reads the picked job by index
  logic [CandW-1:0] sel_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sel_valid;
  logic pick;  // a candidate is taken this cycle
  logic pick_iss;  // ... into the issue stage
  logic pick_park;  // ... into its queue's park register
  iss_kind_e pick_kind;

  // Parts of multi-part sessions: the slot table (hce_disp_slots) decides each part's core
  // (behind the slot's holder, the idle resident core, or the usual round-robin core), whether
  // it ends at once with ST_CTX_BUSY (held by another queue), parks (its slot is held by an
  // earlier job of its queue that it cannot follow) or waits where it is (its queue's park
  // register is taken, or it uses the parked job's slot).
  logic [NumCand-1:0] cand_part;
  ctx_slot_act_e [NumCand-1:0] slot_act;
  logic [NumCand-1:0][CoreW-1:0] slot_core;
  logic [NumCand-1:0] cand_busy;  // ends with ST_CTX_BUSY, no core
  logic [NumCand-1:0] cand_run;  // may go to slot_core
  logic [NumCand-1:0] cand_park;  // may move to its park register
  logic slot_disp;  // a lane 0 or whole-core job is picked
  logic [NumCand-1:0][CTX_W-1:0] cand_slots;
  logic [NumCand-1:0][QUEUE_W-1:0] cand_queues;
  logic [NumCores-1:0] ret_lane0_free;

  // A part in the input register never goes from there (it enters the window first, where its
  // slot entry is read), so the incoming candidate's slot decisions are 0 and the slot table
  // does not decide for it: no path from the input register through the table into the pick.
  logic [NumCand-1:0] cand_slot_use;  // candidates the slot table decides for
  // A slot user that is not a session part is a chain or tree job with SEQ_PRE_CTX (its record's
  // seq_ctx bit): it never parks (a park register holds no chain or tree view); where a part
  // would park it waits where it is, as a stalled part does, and holds its queue.
  logic [NumCand-1:0] cand_stall;  // a slot user that waits where it is

  always_comb begin : parts
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_part[k] = cand[k].part;
      cand_slot_use[k] = cand_part[k] && (k != Depth);
      cand_busy[k] = cand_slot_use[k] && (slot_act[k] == CTX_ACT_BUSY);
      cand_run[k] = cand_slot_use[k] && (slot_act[k] == CTX_ACT_RUN);
      cand_park[k]     = cand_slot_use[k] && (slot_act[k] == CTX_ACT_PARK) && (k != ParkCand) &&
                         !cand[k].seq_ctx;
      cand_stall[k]    = cand_part[k] && ((slot_act[k] == CTX_ACT_STALL) ||
                                          ((slot_act[k] == CTX_ACT_PARK) && cand[k].seq_ctx));
    end
  end

  // A pair goes as a pair to a core with room in both lanes. With LaneJobs, where no core has
  // room in both lanes, a partner of another queue may go alone as a lane job (it is a later
  // candidate that may go), but a partner of the first's queue may not go before the first: such
  // a pair sends its first job alone as a lane job instead (the partner is then the oldest
  // eligible job and follows under the lone wait rules). So a lane with room never waits for a
  // pair to find a core. A chain pair never splits: its jobs run in both lanes of one sequencer.
  // Registered lane state and the pair search's own queue compares only.
  logic pair_one_queue;  // the partner is of the first's queue
  logic pair_whole;  // a pair goes as a pair, else its first as a lane job

  always_comb begin : pair_queue
    pair_one_queue = 1'b0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (second_oh[k] && ((older_same[k] & first_oh) != '0)) begin
        pair_one_queue = 1'b1;
      end
    end
  end

  assign pair_whole = !LaneJobs || (core_room != '0) || !pair_one_queue;

  always_comb begin : kinds
    for (int unsigned k = 0; k < NumCand; k++) begin
      if (!cand[k].core_job || cand_busy[k]) begin
        cand_kind[k] = ISS_DIRECT;
      end else if (first_oh[k] && has_pair && (pair_whole || cand[k].seq_pair)) begin
        cand_kind[k] = ISS_PAIR;
      end else if (cand[k].pairable && !cand[k].seq_pair && LaneJobs) begin
        cand_kind[k] = ISS_LANE;
      end else begin
        cand_kind[k] = ISS_WHOLE;
      end
    end
  end

  always_comb begin : select
    logic found;
    for (int unsigned k = 0; k < NumCand; k++) begin
      logic waits;
      logic has_res;
      waits = 1'b0;
      if (first_oh[k]) begin
        waits = !has_pair && !first_go;
      end else if (k == Depth) begin
        // A part goes from the window only: its slot entry is looked up as it enters.
        waits = cand_part[k] || (cand[k].pairable && (first_valid || !in_go));
      end
      unique case (cand_kind[k])
        ISS_DIRECT: has_res = 1'b1;
        ISS_LANE:   has_res = lane_room != '0;
        default:    has_res = cand_part[k] ? (cand_run[k] || cand_park[k]) : (core_room != '0);
      endcase
      cand_sel[k] = cand_go[k] && !waits && has_res;
    end
    sel_oh  = '0;
    sel_idx = '0;
    found   = 1'b0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      if (!found && cand_sel[k]) begin
        sel_oh[k] = 1'b1;
        sel_idx   = CandW'(k);
        found     = 1'b1;
      end
    end
    sel_valid = found;
  end

  // The selected candidate's fields are read through AND-OR multiplexers of the one-hot
  // selection, and its queue as a one-hot code decoded from the registers beforehand, so that no
  // binary index is encoded and decoded after the selection (sel_idx is for the checker).
  logic                                  sel_park;  // it moves to its park register
  logic                                  sel_part;  // it is a part
  logic                                  sel_seq_ctx;  // ... a chain or tree job's prefix read
  logic                                  sel_busy;  // it ends with ST_CTX_BUSY
  logic                                  sel_spill;  // a tree job whose node stack may spill
  logic [     KindW-1:0]                 sel_kind_bits;
  logic [     CoreW-1:0]                 sel_slot_core;
  logic [     CTX_W-1:0]                 sel_slot;
  logic [   QUEUE_W-1:0]                 sel_queue;
  logic [MAX_QUEUES-1:0]                 sel_queue_oh;
  logic [   NumCand-1:0][MAX_QUEUES-1:0] cand_queue_oh;  // decoded from the records

  always_comb begin : cand_queue_dec
    for (int unsigned k = 0; k < NumCand; k++) begin
      for (int unsigned q = 0; q < MAX_QUEUES; q++) begin
        cand_queue_oh[k][q] = cand[k].id.queue == QUEUE_W'(q);
      end
    end
  end

  always_comb begin : sel_read
    sel_park      = 1'b0;
    sel_part      = 1'b0;
    sel_seq_ctx   = 1'b0;
    sel_busy      = 1'b0;
    sel_spill     = 1'b0;
    sel_kind_bits = '0;
    sel_slot_core = '0;
    sel_slot      = '0;
    sel_queue     = '0;
    sel_queue_oh  = '0;
    for (int unsigned k = 0; k < NumCand; k++) begin
      if (sel_oh[k]) begin
        sel_park      = sel_park | cand_park[k];
        sel_part      = sel_part | cand_part[k];
        sel_seq_ctx   = sel_seq_ctx | cand[k].seq_ctx;
        sel_busy      = sel_busy | cand_busy[k];
        sel_spill     = sel_spill | cand[k].spill;
        sel_kind_bits = sel_kind_bits | KindW'(cand_kind[k]);
        sel_slot_core = sel_slot_core | slot_core[k];
        sel_slot      = sel_slot | cand[k].ctx_slot;
        sel_queue     = sel_queue | cand[k].id.queue;
        sel_queue_oh  = sel_queue_oh | cand_queue_oh[k];
      end
    end
  end

  assign pick      = sel_valid && !iss_valid_q;
  assign pick_park = pick && sel_park;
  assign pick_iss  = pick && !sel_park;
  assign pick_kind = iss_kind_e'(sel_kind_bits);

  // ---------------------------------------------------------------------------------------------
  // Core and lane choice, round-robin: an idle core first for a whole job or a pair; for a lane
  // job (a lone job or the first of a split pair) a lane beside a busy one first, then an empty
  // lane, then any lane with room.
  // ---------------------------------------------------------------------------------------------
  logic [NumCores-1:0] core_req;
  logic [NumLanes-1:0] lane_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the index outputs are used
  logic [NumCores-1:0] core_gnt;
  logic [NumLanes-1:0] lane_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   CoreW-1:0] core_idx;
  logic [LaneIdxW-1:0] lane_idx;
  logic                core_any;
  logic                lane_any;
  logic                core_ack;
  logic                lane_ack;

  assign core_req = (core_idle != '0) ? core_idle : core_room;
  assign core_ack = pick_iss && (pick_kind == ISS_WHOLE || pick_kind == ISS_PAIR);
  assign lane_ack = pick_iss && (pick_kind == ISS_LANE);

  always_comb begin : lane_request
    if (lane_reuse != '0) begin
      lane_req = lane_reuse;
    end else if (lane_free != '0) begin
      lane_req = lane_free;
    end else begin
      lane_req = lane_room;
    end
  end

  hce_arb_rr #(
      .N(NumCores)
  ) u_core_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (core_req),
      .ack_i      (core_ack),
      .gnt_o      (core_gnt),
      .gnt_idx_o  (core_idx),
      .gnt_valid_o(core_any)
  );

  hce_arb_rr #(
      .N(NumLanes)
  ) u_lane_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lane_req),
      .ack_i      (lane_ack),
      .gnt_o      (lane_gnt),
      .gnt_idx_o  (lane_idx),
      .gnt_valid_o(lane_any)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue stage register
  // ---------------------------------------------------------------------------------------------
  logic [ CoreW-1:0] pick_core;
  logic              pick_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 is the lane, taken from lane_idx
  logic [LaneIdxW:0] lane_idx_ext;  // lane index with a zero on top: core = bits above bit 0
  /* verilator lint_on UNUSEDSIGNAL */

  assign lane_idx_ext = {1'b0, lane_idx};

  always_comb begin : pick_target
    if (pick_kind == ISS_LANE) begin
      pick_core = CoreW'(lane_idx_ext[LaneIdxW:1]);
      pick_lane = lane_idx[0];
    end else begin
      pick_core = sel_part ? sel_slot_core : core_idx;
      pick_lane = 1'b0;
    end
  end

  assign slot_disp = pick_iss && ((pick_kind == ISS_WHOLE) || (pick_kind == ISS_PAIR) ||
      ((pick_kind == ISS_LANE) && !pick_lane));

  // The hold ends with the tree's own status: the lane 0 frees of the jobs picked before it
  // on its core come first (a lane's statuses leave in pick order), and are counted down. A
  // tree that failed its checks completes without a core and holds none.
  for (genvar c = 0; c < NumCores; c++) begin : gen_spill_hold
    logic [OccW:0] hold_wait_q;  // lane 0 frees of the core until the spilling tree's own

    always_ff @(posedge clk_i or negedge rst_ni) begin : spill_hold_reg
      if (!rst_ni) begin
        hold_wait_q <= '0;
      end else if (pick_iss && (pick_kind == ISS_WHOLE) && sel_spill &&
                   (pick_core == CoreW'(unsigned'(c)))) begin
        hold_wait_q <= (OccW + 1)'(occ_q[c][0]) + (OccW + 1)'(1) - (OccW + 1)'(lane_free_i[c][0]);
      end else if ((hold_wait_q != '0) && lane_free_i[c][0]) begin
        hold_wait_q <= hold_wait_q - (OccW + 1)'(1);
      end
    end

    assign spill_hold[c] = hold_wait_q != '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Slot table entries kept by the window jobs: each job's entry is read from the table once,
  // as it enters the window (or, for the parked candidate, at the registered park choice), and
  // then follows the table's own increments (a dispatch of its slot) and decrements (a retire
  // of a job of its slot), so that it equals the table's entry for its slot and the pick reads
  // no table entry through a slot-number multiplexer.
  //
  // The increment of a dispatched part is the table's pending increment (hce_disp_slots): it is
  // applied to the table and to the copies at the edge after the dispatch, from registers, so no
  // copy and no table entry waits for the pick. The dispatch has loaded the issue stage, so no
  // pick is made in the cycle in which the copies lag; a job entering the window then, and the
  // park choice, read the table and add the pending increment as they add the decrements.
  // ---------------------------------------------------------------------------------------------
  slot_ent_t [   Depth-1:0]            win_sent_q;  // entry of each window job's slot
  slot_ent_t [ NumCand-1:0]            cand_sent;
  slot_ent_t                           in_look_ent;  // the incoming job's slot entry
  logic      [NumCores-1:0]            tab_dec_valid;  // a table decrement, per core
  logic      [NumCores-1:0][CTX_W-1:0] tab_dec_slot;  // of this slot
  logic                                tab_inc_valid;  // the pending increment
  logic      [   CTX_W-1:0]            tab_inc_slot;
  logic      [ QUEUE_W-1:0]            tab_inc_queue;
  logic      [   CoreW-1:0]            tab_inc_core;

  // This cycle's table events: the pending increment (a part dispatched in the last cycle) and
  // the retires of the cores' oldest lane-0 parts (one decrement each).
  typedef struct packed {
    logic                           inc;
    logic [CTX_W-1:0]               inc_slot;
    logic [QUEUE_W-1:0]             inc_queue;
    logic [CORE_W-1:0]              inc_core;
    logic [NumCores-1:0]            dec;
    logic [NumCores-1:0][CTX_W-1:0] dec_slot;
  } tab_evt_t;

  tab_evt_t tab_evt;

  // The table's update of one slot's entry for this cycle's events (as hce_disp_slots does).
  // inc: the dispatched part uses this slot (evt.inc and evt.inc_slot == slot, given by the
  // caller, see slot_hit).
  /* verilator lint_off UNUSEDSIGNAL */  // evt.inc and evt.inc_slot come in as inc
  function automatic slot_ent_t sent_next(slot_ent_t ent, logic [CTX_W-1:0] slot, logic inc,
                                          tab_evt_t evt);
    /* verilator lint_on UNUSEDSIGNAL */
    slot_ent_t nxt;
    logic      dec;
    dec = 1'b0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (evt.dec[c] && (evt.dec_slot[c] == slot)) begin
        dec = 1'b1;
      end
    end
    nxt      = ent;
    nxt.held = ent.held + SLOT_HELD_W'(inc) - SLOT_HELD_W'(dec);
    if (inc) begin
      nxt.hold_core = evt.inc_core;
      if (ent.held == '0) begin
        nxt.hold_queue = evt.inc_queue;
      end
    end
    return nxt;
  endfunction

  always_comb begin : tab_events
    tab_evt.inc       = tab_inc_valid;
    tab_evt.inc_slot  = tab_inc_slot;
    tab_evt.inc_queue = tab_inc_queue;
    tab_evt.inc_core  = CORE_W'(tab_inc_core);
    tab_evt.dec       = tab_dec_valid;
    tab_evt.dec_slot  = tab_dec_slot;
  end

  always_comb begin : cand_sent_of
    for (int unsigned k = 0; k < Depth; k++) begin
      cand_sent[k] = win_sent_q[k];
    end
    cand_sent[Depth]    = in_look_ent;  // not used: a part goes from the window only
    cand_sent[ParkCand] = park_sent_q;
  end

  // Table reads: 0 for the job entering the window, 1 for the parked job chosen now.
  logic      [1:0][CTX_W-1:0] look_slots;
  slot_ent_t [1:0]            look_ents;

  assign look_slots[0] = in_job_i.ctx_slot;
  assign look_slots[1] = park_slot[park_idx_d];
  assign in_look_ent = look_ents[0];
  assign park_look_ent = look_ents[1];
  assign park_sent_d = sent_next(
      park_look_ent,
      park_slot[park_idx_d],
      tab_evt.inc && (tab_evt.inc_slot == park_slot[park_idx_d]),
      tab_evt
  );

  // The pending increment hits a window job's entry or the incoming job's: a compare of
  // registers.
  logic [Depth:0] slot_hit;  // [j]: the pending increment is of window job j's slot

  always_comb begin : slot_compare
    for (int unsigned j = 0; j < Depth; j++) begin
      slot_hit[j] = tab_inc_valid && (win_q[j].ctx_slot == tab_inc_slot);
    end
    slot_hit[Depth] = tab_inc_valid && (in_job_i.ctx_slot == tab_inc_slot);
  end

  hce_disp_slots #(
      .NumCores (NumCores),
      .NumQueues(NumQueues),
      .NumCtx   (NumCtx),
      .MaxJobs  (MaxJobs),
      .NumCand  (NumCand)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cand_uses_i     (cand_slot_use),
      .cand_slot_i     (cand_slots),
      .cand_ent_i      (cand_sent),
      .cand_queue_i    (cand_queues),
      .cand_parked_i   (NumCand'(1) << ParkCand),
      .core_idle_i     (core_idle),
      .core_room_i     (core_room),
      .usual_valid_i   (core_any),
      .usual_core_i    (core_idx),
      .cand_act_o      (slot_act),
      .cand_core_o     (slot_core),
      .look_slot_i     (look_slots),
      .look_ent_o      (look_ents),
      .dec_valid_o     (tab_dec_valid),
      .dec_slot_o      (tab_dec_slot),
      .inc_valid_o     (tab_inc_valid),
      .inc_slot_o      (tab_inc_slot),
      .inc_queue_o     (tab_inc_queue),
      .inc_core_o      (tab_inc_core),
      .park_valid_o    (park_valid),
      .park_slot_o     (park_slot),
      .park_free_o     (park_free),
      .park_set_i      (pick_park),
      .park_queue_i    (sel_queue),
      .park_slot_i     (sel_slot),
      .park_clr_i      (pick && sel_oh[ParkCand]),
      .park_clr_queue_i(cand[ParkCand].id.queue),
      .disp_valid_i    (slot_disp),
      .disp_uses_i     (sel_part),
      .disp_multi_i    (sel_part && !sel_seq_ctx),
      .disp_slot_i     (sel_slot),
      .disp_queue_i    (sel_queue),
      .disp_core_i     (pick_core),
      .ret_valid_i     (ret_lane0_free),
      .ret_ok_i        (ret_ok_i),
      .ret_ends_i      (ret_ends_i),
      .cnt_multi_o     (ctx_multi_o),
      .cnt_resident_o  (ctx_resident_o)
  );

  always_comb begin : slot_fields
    for (int unsigned k = 0; k < NumCand; k++) begin
      cand_slots[k]  = cand[k].ctx_slot;
      cand_queues[k] = cand[k].id.queue;
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      ret_lane0_free[c] = lane_free_i[c][0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job records of the issue stage and the park registers, a cycle after the pick. The pick
  // registers where its jobs' records are in the next cycle: a window job at the position it
  // moves to (the window closes the gaps of the cycle before, "Window update" below), the
  // incoming job at the position its record is written to behind them, a parked job in its park
  // register; each stays there for that cycle (a picked window job is a gap until the cycle
  // after). In that cycle the issue stage's records are read there through a multiplexer of
  // registers with a registered select, and registered with it; a parking job's record is
  // written into its queue's park register, which is not read before the next cycle (the park
  // choice sees the register full only then). So no wide register waits for the pick.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned JobW = $bits(disp_job_t);

  logic      [     Depth-1:0] rec0_pos_d;  // next cycle's window position of the lane 0 (only) job
  logic      [     Depth-1:0] rec1_pos_d;  // ... of a pair's lane 1 job
  logic      [     Depth-1:0] rec0_pos_q;
  logic      [     Depth-1:0] rec1_pos_q;
  logic      [ NumQueues-1:0] rec0_park_q;  // one-hot: the lane 0 job is this queue's parked job
  logic                       rec0_busy_q;  // it was refused by the slot table: ST_CTX_BUSY
  logic      [    PQIdxW-1:0] park_load_pq_q;  // park register that the job picked to park goes to
  logic                       iss_first_q;  // the issue stage was loaded at the last edge
  logic                       park_load_q;  // a job was picked to park at the last edge
  logic      [      JobW-1:0] rec0_bits;
  logic      [      JobW-1:0] rec1_bits;
  disp_job_t                  rec0_now;  // the picked records, read where they are
  disp_job_t                  rec1_now;
  disp_job_t [           1:0] iss_job_q;
  logic      [MAX_QUEUES-1:0] second_queue_oh;  // queue of a pair's lane 1 job, one-hot

  // Positions after the window's move at this edge: the n-th valid entry goes to position n and
  // the incoming job's record behind the last one (as win_next does).
  always_comb begin : rec_pos_next
    int unsigned n;
    rec0_pos_d = '0;
    rec1_pos_d = '0;
    n          = 0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (win_valid_q[k]) begin
        rec0_pos_d[n] = sel_oh[k];
        rec1_pos_d[n] = second_oh[k];
        n++;
      end
    end
    if (n < Depth) begin
      rec0_pos_d[n] = sel_oh[Depth];
    end
  end

  always_comb begin : second_queue_sel
    second_queue_oh = '0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (second_oh[k]) begin
        second_queue_oh = second_queue_oh | cand_queue_oh[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rec_ctrl_regs
    if (!rst_ni) begin
      iss_first_q <= 1'b0;
      park_load_q <= 1'b0;
    end else begin
      iss_first_q <= pick_iss;
      park_load_q <= pick_park;
    end
  end

  always_ff @(posedge clk_i) begin : rec_sel_regs
    if (pick) begin
      rec0_pos_q     <= rec0_pos_d;
      rec1_pos_q     <= rec1_pos_d;
      rec0_park_q    <= sel_oh[ParkCand] ? (NumQueues'(1) << park_idx_q) : '0;
      rec0_busy_q    <= sel_busy;
      park_load_pq_q <= pqidx(sel_queue);
    end
  end

  // One-hot (or zero) selects: AND-OR multiplexers of the window positions and the park register.
  always_comb begin : rec_read
    rec0_bits = '0;
    rec1_bits = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      rec0_bits = rec0_bits | ({JobW{rec0_park_q[q]}} & JobW'(park_job_q[q]));
    end
    for (int unsigned p = 0; p < Depth; p++) begin
      rec0_bits = rec0_bits | ({JobW{rec0_pos_q[p]}} & JobW'(win_q[p]));
      rec1_bits = rec1_bits | ({JobW{rec1_pos_q[p]}} & JobW'(win_q[p]));
    end
    rec0_now = disp_job_t'(rec0_bits);
    rec1_now = disp_job_t'(rec1_bits);
    // A part refused by the slot table leaves as a direct job.
    if (rec0_busy_q) begin
      rec0_now.status   = ST_CTX_BUSY;
      rec0_now.core_job = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : iss_valid_reg
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (pick_iss || iss_done_i) begin
      iss_valid_q <= pick_iss;
    end
  end

  always_ff @(posedge clk_i) begin : iss_regs
    if (pick_iss) begin
      iss_kind_o <= pick_kind;
      iss_core_o <= pick_core;
      iss_lane_o <= pick_lane;
    end
  end

  always_ff @(posedge clk_i) begin : iss_job_regs
    if (iss_first_q) begin
      iss_job_q[0] <= rec0_now;
      iss_job_q[1] <= rec1_now;
    end
  end

  // In the issue stage's first cycle its records come from where the picked jobs are, after
  // that from its own registers.
  assign iss_job_o[0] = iss_first_q ? rec0_now : iss_job_q[0];
  assign iss_job_o[1] = iss_first_q ? rec1_now : iss_job_q[1];
  assign iss_valid_o  = iss_valid_q;

  // A part carries no chain or tree view, so that field of a park register is not stored (its
  // flops are constant). A parked job is always a window job (a part goes from the window
  // only), so its record is at rec0_pos_q.
  disp_job_t park_job_in;

  always_comb begin : park_job_fields
    park_job_in      = rec0_now;
    park_job_in.view = '0;
  end

  for (genvar q = 0; q < NumQueues; q++) begin : gen_park_job
    always_ff @(posedge clk_i) begin : park_job_reg
      if (park_load_q && (park_load_pq_q == PQIdxW'(unsigned'(q)))) begin
        park_job_q[q] <= park_job_in;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Window update. The pick clears the valid bits of the entries it takes and leaves their
  // payload in place as holes; in the next cycle every valid entry moves down over the holes,
  // in order, and the incoming job's payload is written behind them. So the payload registers'
  // multiplexers and enables follow the registered valid bits and the input register only, and
  // the pick drives only the valid bits and the slot entries (narrow), never the wide payload.
  // A hole lasts one cycle and never reorders jobs: the pick reads the entries by position,
  // oldest first, and skips invalid ones, so it sees the same jobs in the same order as with a
  // window moved at the pick. in_ready_o (a position free) comes from the valid register.
  // ---------------------------------------------------------------------------------------------
  logic      [Depth-1:0] win_rm;  // entries leaving
  logic                  in_push;  // the incoming job's payload is written behind the entries
  logic                  in_take;  // ... and it enters the window (it did not go at once)
  logic                  win_move;  // the window holds a job or takes one
  disp_job_t [Depth-1:0] win_d;
  logic      [Depth-1:0] win_valid_d;

  assign in_ready_o = !(&win_valid_q);
  assign win_rm = pick ? (sel_oh[Depth-1:0] | ((pick_kind == ISS_PAIR) ? second_oh[Depth-1:0] :
                                                                          '0)) : '0;
  assign in_push = in_valid_i && in_ready_o;
  assign in_take = in_push && !(pick && sel_oh[Depth]);
  assign win_move = (win_valid_q != '0) || in_push;

  slot_ent_t [Depth-1:0] win_sent_d;

  // Positions from the registered valid bits: the n-th valid entry moves to position n, and the
  // incoming job goes to the position after the last one (free: in_ready_o).
  always_comb begin : win_next
    int unsigned n;
    win_d       = win_q;
    win_sent_d  = win_sent_q;
    win_valid_d = '0;
    n           = 0;
    for (int unsigned k = 0; k < Depth; k++) begin
      if (win_valid_q[k]) begin
        win_d[n]       = win_q[k];
        win_sent_d[n]  = sent_next(win_sent_q[k], win_q[k].ctx_slot, slot_hit[k], tab_evt);
        win_valid_d[n] = !win_rm[k];
        n++;
      end
    end
    if (in_push && n < Depth) begin
      win_d[n]       = in_job_i;
      win_sent_d[n]  = sent_next(in_look_ent, in_job_i.ctx_slot, slot_hit[Depth], tab_evt);
      win_valid_d[n] = in_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : win_valid_reg
    if (!rst_ni) begin
      win_valid_q <= '0;
    end else if (win_move) begin
      win_valid_q <= win_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : win_regs
    if (win_move) begin
      win_q <= win_d;
    end
  end

  // The slot entries follow the table in every cycle that the window holds a job, not only
  // when the window moves.
  always_ff @(posedge clk_i) begin : win_sent_regs
    if (win_move) begin
      win_sent_q <= win_sent_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lone wait counter: counts while the oldest eligible job has no partner and does not go
  // ---------------------------------------------------------------------------------------------
  logic first_picked;

  assign first_picked = pick_iss && ((sel_oh & first_oh) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : wait_reg
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!first_valid || has_pair || first_picked) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_FETCH_MAX) begin
      wait_q <= wait_q + WaitW'(1);
    end
  end

  assign lone_timeout_o = first_picked && !has_pair && wait_done;

  // ---------------------------------------------------------------------------------------------
  // Lane occupancy: reserved at the pick, released when the retire path takes the lane's status
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NumCores; c++) begin : gen_occ
    for (genvar l = 0; l < 2; l++) begin : gen_lane
      logic take;
      logic give;

      always_comb begin : occ_events
        take = 1'b0;
        if (pick_iss && pick_core == CoreW'(unsigned'(c))) begin
          unique case (pick_kind)
            ISS_WHOLE, ISS_PAIR: take = 1'b1;
            ISS_LANE:            take = pick_lane == l[0];
            default:             take = 1'b0;
          endcase
        end
        give = lane_free_i[c][l] || (l == 1 && whole_free_i[c]);
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin : occ_reg
        if (!rst_ni) begin
          occ_q[c][l] <= '0;
        end else if (take != give) begin
          occ_q[c][l] <= take ? occ_q[c][l] + OccW'(1) : occ_q[c][l] - OccW'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Jobs in flight per queue, for FLAG_FENCE: picked (one or two per cycle) to completed
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < MAX_QUEUES; q++) begin : gen_qjobs
    logic [1:0] inc;
    logic       dec;

    always_comb begin : qjobs_events
      inc = 2'd0;
      if (pick_iss && sel_queue_oh[q]) begin
        inc = 2'd1;
      end
      if (pick_iss && pick_kind == ISS_PAIR && second_queue_oh[q]) begin
        inc = inc + 2'd1;
      end
      dec = cpl_fire_i && (cpl_queue_i == QUEUE_W'(unsigned'(q)));
    end

    // The count's zero flag is a register of its own, so that the fence test of the pick reads
    // one bit per queue: the next count is 0 when the count is 0 and the increments equal the
    // decrement, or it is 1 and a completion alone leaves (compares of the register, then the
    // late events).
    logic qjobs_one;

    assign qjobs_one = qjobs_q[q] == QCntW'(1'b1);

    always_ff @(posedge clk_i or negedge rst_ni) begin : qjobs_reg
      if (!rst_ni) begin
        qjobs_q[q]    <= '0;
        qjobs_none_q[q] <= 1'b1;
      end else if (inc != {1'b0, dec}) begin
        qjobs_q[q]    <= qjobs_q[q] + QCntW'(inc) - QCntW'(dec);
        qjobs_none_q[q] <= qjobs_one && (inc == 2'd0) && dec;
      end
    end
  end

  assign idle_o = (win_valid_q == '0) && !iss_valid_q && (park_valid == '0);

  // ---------------------------------------------------------------------------------------------
  // Context hold, per queue (registered, to the queue manager): the queue's oldest window job
  // is a part that waits for its context slot (held by earlier jobs of its queue that it cannot
  // follow while the queue's park register is taken, or behind the parked job of that slot).
  // The queue manager then hands on no more jobs of that queue, so that its followers do not
  // fill the window while it waits. A part that waits only for a core with room holds nothing.
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] ctx_hold_d;
  logic [NumQueues-1:0] ctx_hold_q;

  always_comb begin : ctx_hold_next
    ctx_hold_d = '0;
    for (int unsigned k = 0; k < Depth; k++) begin
      logic [PQIdxW-1:0] q;
      logic              slot_wait;
      q         = pqidx(cand[k].id.queue);
      slot_wait = (cand_sent[k].held != '0) || park_valid[q];
      if (cand_go[k] && cand_stall[k] && slot_wait) begin
        ctx_hold_d[q] = 1'b1;
      end
    end
  end

  // The levels keep their value in the cycle in which a dispatched part's increment is pending
  // (the copies lag it by that cycle), so a hold that a dispatch raises or drops shows a cycle
  // later.
  always_ff @(posedge clk_i or negedge rst_ni) begin : ctx_hold_reg
    if (!rst_ni) begin
      ctx_hold_q <= '0;
    end else if (!tab_inc_valid) begin
      ctx_hold_q <= ctx_hold_d;
    end
  end

  assign ctx_hold_o = ctx_hold_q;

  // The arbiters' valid outputs are implied by the resource checks of the selection.
  logic unused_any;

  assign unused_any = core_any ^ lane_any;

endmodule

`default_nettype wire
