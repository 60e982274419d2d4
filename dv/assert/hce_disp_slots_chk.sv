// Dispatcher slot table checker, bound to every hce_disp_slots.
//
// Function: keeps its own count of the jobs in flight per slot (a dispatch of a slot job adds one;
// the retire of a core's oldest lane-0 job, tracked here in a FIFO per core of its own, takes one
// from that job's slot) and checks the table against it: the table takes a dispatch's increment
// one edge late, so its held count plus the pending increment equals the count; a slot's jobs in
// flight are all of one queue and on one core, so no two engines or queues ever hold one slot; a
// retire releases a held slot, and each dispatched slot job is released exactly once (the count
// never goes below zero and never past MaxJobs); no dispatch or park of a slot job (no slot
// decision) is made while an increment is pending. A park register is set only while empty and
// cleared only while set. Input-only. Latency and handshakes: none. No property is checked at the
// first clock edge, where a simulator may see the random initial values before the reset and the
// inputs are driven.

`default_nettype none

module hce_disp_slots_chk #(
    parameter int unsigned NumCores = 4,  // engines
    parameter int unsigned NumQueues = 8,  // queues
    parameter int unsigned NumCtx = 64,  // slots
    parameter int unsigned MaxJobs = 2,  // jobs in flight per core lane
    localparam int unsigned CoreW = hce_pkg::clog2_min1(NumCores),
    localparam int unsigned HeldW = $clog2(MaxJobs + 1),
    localparam int unsigned EntW = HeldW + hce_pkg::QUEUE_W + CoreW
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Dispatch of a lane-0 or whole-core job
    input wire logic disp_valid_i,
    input wire logic disp_uses_i,
    input wire logic [hce_pkg::CTX_W-1:0] disp_slot_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] disp_queue_i,
    input wire logic [CoreW-1:0] disp_core_i,
    // The table's pending increment (the last cycle's dispatch of a slot job)
    input wire logic pend_valid_i,
    input wire logic [hce_pkg::CTX_W-1:0] pend_slot_i,
    // Retire of each core's oldest lane-0 job
    input wire logic [NumCores-1:0] ret_valid_i,
    // The table: per slot {held, queue, core}
    input wire logic [NumCtx-1:0][EntW-1:0] tab_i,
    // Park registers
    input wire logic [NumQueues-1:0] park_valid_i,
    input wire logic park_set_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] park_queue_i,
    input wire logic park_clr_i,
    input wire logic [hce_pkg::QUEUE_W-1:0] park_clr_queue_i
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  localparam int unsigned CntW = $clog2(MaxJobs + 2);
  localparam int unsigned FifoW = $clog2(MaxJobs + 1);

  // One lane-0 job in flight on a core, as seen at its dispatch.
  typedef struct packed {
    logic                      uses;
    logic [hce_pkg::CTX_W-1:0] slot;
  } job_t;

  // Per core: the lane-0 jobs in flight, oldest first.
  job_t [NumCores-1:0][       MaxJobs-1:0] fifo_q;
  logic [NumCores-1:0][         FifoW-1:0] fifo_cnt_q;
  logic [NumCores-1:0]                     ret_uses;  // the retired job used a slot
  logic [NumCores-1:0][hce_pkg::CTX_W-1:0] ret_slot;

  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    logic push;
    logic pop;

    assign push        = disp_valid_i && (32'(disp_core_i) == c);
    assign pop         = ret_valid_i[c] && (fifo_cnt_q[c] != '0);
    assign ret_uses[c] = pop && fifo_q[c][0].uses;
    assign ret_slot[c] = fifo_q[c][0].slot;

    always_ff @(posedge clk_i or negedge rst_ni) begin : fifo_reg
      if (!rst_ni) begin
        fifo_q[c]     <= '0;
        fifo_cnt_q[c] <= '0;
      end else begin
        for (int unsigned j = 0; j < MaxJobs; j++) begin
          job_t next;
          next = fifo_q[c][j];
          if (pop) begin
            next = (j + 1 < MaxJobs) ? fifo_q[c][j+1] : '0;
          end
          if (push && ((32'(fifo_cnt_q[c]) - 32'(pop)) == j)) begin
            next.uses = disp_uses_i;
            next.slot = disp_slot_i;
          end
          fifo_q[c][j] <= next;
        end
        fifo_cnt_q[c] <= fifo_cnt_q[c] + FifoW'(push) - FifoW'(pop);
      end
    end

    a_ret_known_job :
    assert property (@(posedge clk_i) disable iff (chk_off)
        ret_valid_i[c] |-> (fifo_cnt_q[c] != '0))
    else $error("slot table: retire on core %0d with no lane-0 job in flight", c);

    a_core_room :
    assert property (@(posedge clk_i) disable iff (chk_off)
        push && !pop |-> (32'(fifo_cnt_q[c]) < MaxJobs))
    else $error("slot table: more than %0d lane-0 jobs dispatched to core %0d", MaxJobs, c);
  end

  // Per slot: the checker's count of jobs in flight, their queue and core.
  for (genvar s = 0; s < NumCtx; s++) begin : gen_slot
    logic [CntW-1:0] cnt_q;
    logic [hce_pkg::QUEUE_W-1:0] queue_q;
    logic [CoreW-1:0] core_q;
    logic inc;
    logic [1:0] dec;
    logic [HeldW-1:0] held;
    logic [hce_pkg::QUEUE_W-1:0] tab_queue;
    logic [CoreW-1:0] tab_core;

    logic pend_hit;  // the table's pending increment is of this slot

    assign inc = disp_valid_i && disp_uses_i && (32'(disp_slot_i) == s);
    assign pend_hit = pend_valid_i && (32'(pend_slot_i) == s);
    assign {held, tab_queue, tab_core} = tab_i[s];

    always_comb begin : dec_count
      dec = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (ret_uses[c] && (32'(ret_slot[c]) == s)) begin
          dec = dec + 2'd1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
      if (!rst_ni) begin
        cnt_q   <= '0;
        queue_q <= '0;
        core_q  <= '0;
      end else begin
        cnt_q <= cnt_q + CntW'(inc) - CntW'(dec);
        if (inc) begin
          queue_q <= disp_queue_i;
          core_q  <= disp_core_i;
        end
      end
    end

    a_one_release :
    assert property (@(posedge clk_i) disable iff (chk_off)
        (dec != '0) |-> (dec == 2'd1) && ((cnt_q != '0) || inc))
    else $error("slot table: slot %0d released twice, or released while not held", s);

    a_held_bound :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(cnt_q) <= MaxJobs)
    else $error("slot table: slot %0d held by %0d jobs", s, cnt_q);

    a_one_holder :
    assert property (@(posedge clk_i) disable iff (chk_off)
        inc && (32'(cnt_q) > 32'(dec)) |-> (disp_queue_i == queue_q) && (disp_core_i == core_q))
    else
      $error(
          "slot table: slot %0d dispatched to queue %0d core %0d, held by queue %0d core %0d",
          s,
          disp_queue_i,
          disp_core_i,
          queue_q,
          core_q
      );

    a_held_count :
    assert property (@(posedge clk_i) disable iff (chk_off) 32'(held) + 32'(pend_hit) == 32'(cnt_q))
    else $error("slot table: slot %0d held count %0d, %0d jobs in flight", s, held, cnt_q);

    a_held_owner :
    assert property (@(posedge clk_i) disable iff (chk_off)
        (32'(cnt_q) > 32'(pend_hit)) |-> (tab_queue == queue_q) && (tab_core == core_q))
    else $error("slot table: slot %0d entry names another queue or core than its holders", s);
  end

  // The table and the window's copies of its entries lag a dispatch by one cycle, in which no
  // slot decision may be taken: the dispatch has loaded the issue stage, so nothing is picked.
  a_pend_no_pick :
  assert property (@(posedge clk_i) disable iff (chk_off)
      pend_valid_i |-> !(disp_valid_i && disp_uses_i) && !park_set_i)
  else $error("slot table: a slot job dispatched or parked while an increment is pending");

  for (genvar q = 0; q < NumQueues; q++) begin : gen_park
    a_park_set_empty :
    assert property (@(posedge clk_i) disable iff (chk_off)
        park_set_i && (32'(park_queue_i) == q) |-> !park_valid_i[q])
    else $error("slot table: queue %0d parks a job while its park register is full", q);

    a_park_clr_full :
    assert property (@(posedge clk_i) disable iff (chk_off)
        park_clr_i && (32'(park_clr_queue_i) == q) |-> park_valid_i[q])
    else $error("slot table: queue %0d's empty park register released", q);
  end

endmodule

`default_nettype wire
