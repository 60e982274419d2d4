// Checker of a core's spill and refill paths (hce_disp_spill) across a reset of the eclk side
// alone: no spill or refill transfer of one job reaches another.
//
// Function: each transfer gets an identity when it enters aclk, the core's tree job (the last
// tree header into the bridge) and the count of eclk resets seen before it (epoch), kept here
// in issue order: a spill node when its first word leaves the spill crossing, a refill read
// when its request leaves the request crossing. A spill write's response may cross to the
// engine only for a node of the current job and epoch, and is dropped only for one of an
// earlier epoch; likewise a refill stream's words. Nothing crosses while the reset level is
// held, and the unit reads busy while a transfer of an earlier epoch is left. In eclk, counted
// from the engine's own reset: a spill response reaches the engine only for a node it sent, a
// refill word only for a request it made. Written from the chain and tree sequencer document
// ("Spill and refill interfaces") and the programming model ("Reset of one domain alone").
// Input-only; bound by dv/assert/hce_disp_bind.sv. Latency, handshakes: none.

`default_nettype none

module hce_disp_spill_rst_chk (
    // aclk side
    input wire logic             aclk_i,
    input wire logic             arst_ni,
    input wire logic             hold_i,           // reset level held
    input wire logic             lost_i,           // reset edge
    input wire logic             job_tree_i,       // a tree header enters the bridge
    input wire hce_pkg::job_id_t job_id_i,         // its identity
    input wire logic             node_start_i,     // a node's first word leaves the crossing
    input wire logic             sfifo_take_i,     // a spill word is taken from the crossing
    input wire logic             fill_i,           // a node is being completed with zero words
    input wire logic             done_take_i,      // a spill write's response is taken
    input wire logic             done_fwd_i,       // ... and written into the crossing
    input wire logic             req_take_i,       // a refill request leaves the crossing
    input wire logic             rd_take_i,        // a refill stream beat is taken
    input wire logic             rd_last_i,        // ... the stream's last
    input wire logic             word_push_i,      // a refill word is written into the crossing
    input wire logic             busy_i,           // recovery in progress
    // eclk side, the engine's ports
    input wire logic             eclk_i,
    input wire logic             erst_ni,
    input wire logic             e_spill_valid_i,
    input wire logic             e_spill_ready_i,
    input wire logic             e_spill_last_i,
    input wire logic             e_done_valid_i,
    input wire logic             e_req_valid_i,
    input wire logic             e_req_ready_i,
    input wire logic             e_dat_valid_i,
    input wire logic             e_dat_ready_i,
    input wire logic             e_dat_last_i
);

  import hce_pkg::*;

  localparam int unsigned EpochW = 4;  // resets told apart (an identity 16 resets old aliases)
  localparam int unsigned Depth = 16;  // transfers kept per kind (the design has at most 10)
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = 5;  // transfers outstanding at the engine

  typedef struct packed {
    logic [EpochW-1:0] epoch;
    job_id_t           id;
  } ident_t;

  // Off at the first clock edge, where a simulator may see random initial values before the
  // reset; a flop rather than a test of $time. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   a_armed = 1'b0;
  bit   e_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic a_off;
  logic e_off;

  always @(posedge aclk_i) begin
    a_armed <= 1'b1;
  end

  always @(posedge eclk_i) begin
    e_armed <= 1'b1;
  end

  assign a_off = !arst_ni || !a_armed;
  assign e_off = !erst_ni || !e_armed;

  // ---------------------------------------------------------------------------------------------
  // The current identity: the core's tree job and the epoch
  // ---------------------------------------------------------------------------------------------
  ident_t cur_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      cur_q <= '0;
    end else begin
      if (lost_i) begin
        cur_q.epoch <= cur_q.epoch + EpochW'(1);
      end
      if (job_tree_i) begin
        cur_q.id <= job_id_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Identities of the spill nodes without a response and of the refill reads without the end
  // of their stream, in issue order
  // ---------------------------------------------------------------------------------------------
  ident_t [Depth-1:0] node_q;
  logic   [ PtrW-1:0] node_wr_q;
  logic   [ PtrW-1:0] node_rd_q;
  logic   [ PtrW : 0] node_cnt_q;
  ident_t             node_head;
  ident_t [Depth-1:0] rf_q;
  logic   [ PtrW-1:0] rf_wr_q;
  logic   [ PtrW-1:0] rf_rd_q;
  logic   [ PtrW : 0] rf_cnt_q;
  ident_t             rf_head;
  logic               rf_end;

  assign rf_end = rd_take_i && rd_last_i;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      node_wr_q  <= '0;
      node_rd_q  <= '0;
      node_cnt_q <= '0;
      rf_wr_q    <= '0;
      rf_rd_q    <= '0;
      rf_cnt_q   <= '0;
    end else begin
      if (node_start_i) begin
        node_q[node_wr_q] <= cur_q;
        node_wr_q         <= node_wr_q + PtrW'(1);
      end
      if (done_take_i) begin
        node_rd_q <= node_rd_q + PtrW'(1);
      end
      node_cnt_q <= node_cnt_q + (PtrW + 1)'(node_start_i) - (PtrW + 1)'(done_take_i);
      if (req_take_i) begin
        rf_q[rf_wr_q] <= cur_q;
        rf_wr_q       <= rf_wr_q + PtrW'(1);
      end
      if (rf_end) begin
        rf_rd_q <= rf_rd_q + PtrW'(1);
      end
      rf_cnt_q <= rf_cnt_q + (PtrW + 1)'(req_take_i) - (PtrW + 1)'(rf_end);
    end
  end

  assign node_head = node_q[node_rd_q];
  assign rf_head   = rf_q[rf_rd_q];

  a_hold_quiet :
  assert property (@(posedge aclk_i) disable iff (a_off)
      hold_i |-> !(sfifo_take_i || req_take_i || done_fwd_i || word_push_i))
  else $error("a spill or refill transfer crossed while the eclk reset level is held");

  a_shadow_room :
  assert property (@(posedge aclk_i) disable iff (a_off)
      (32'(node_cnt_q) + 32'(node_start_i) <= Depth) &&
      (32'(rf_cnt_q) + 32'(req_take_i) <= Depth))
  else $error("more spill nodes or refill reads in flight than this checker keeps");

  a_done_has_node :
  assert property (@(posedge aclk_i) disable iff (a_off) done_take_i |-> node_cnt_q != '0)
  else $error("spill write response taken with no spill node in flight");

  a_done_same_job :
  assert property (@(posedge aclk_i) disable iff (a_off) done_fwd_i |-> node_head == cur_q)
  else
    $error(
        "spill response of job q%0d[%0d] epoch %0d sent to the engine of job q%0d[%0d] epoch %0d",
        node_head.id.queue,
        node_head.id.sq_index,
        node_head.epoch,
        cur_q.id.queue,
        cur_q.id.sq_index,
        cur_q.epoch
    );

  a_done_drop_lost :
  assert property (@(posedge aclk_i) disable iff (a_off)
      (done_take_i && !done_fwd_i) |-> node_head.epoch != cur_q.epoch)
  else $error("spill write response of a node issued since the last eclk reset dropped");

  a_word_has_read :
  assert property (@(posedge aclk_i) disable iff (a_off)
      (rd_take_i || word_push_i) |-> rf_cnt_q != '0)
  else $error("refill stream taken with no refill read in flight");

  a_word_same_job :
  assert property (@(posedge aclk_i) disable iff (a_off) word_push_i |-> rf_head == cur_q)
  else
    $error(
        "refill word of job q%0d[%0d] epoch %0d sent to the engine of job q%0d[%0d] epoch %0d",
        rf_head.id.queue,
        rf_head.id.sq_index,
        rf_head.epoch,
        cur_q.id.queue,
        cur_q.id.sq_index,
        cur_q.epoch
    );

  a_word_drop_lost :
  assert property (@(posedge aclk_i) disable iff (a_off)
      (rd_take_i && !word_push_i) |-> rf_head.epoch != cur_q.epoch)
  else $error("refill stream beat of a read issued since the last eclk reset dropped");

  // Transfers of an earlier epoch are the oldest of their kind, so the heads tell.
  a_busy_stale :
  assert property (@(posedge aclk_i) disable iff (a_off)
      ((node_cnt_q != '0) && (node_head.epoch != cur_q.epoch)) ||
      ((rf_cnt_q != '0) && (rf_head.epoch != cur_q.epoch)) || fill_i |-> busy_i)
  else $error("a lost job's spill write or refill read left, but the spill paths read idle");

  // ---------------------------------------------------------------------------------------------
  // Engine side, counted from the engine's reset
  // ---------------------------------------------------------------------------------------------
  logic [CntW-1:0] e_nodes_q;  // nodes sent whole without a response
  logic [CntW-1:0] e_reads_q;  // refill requests made without their last word
  logic            e_node_sent;
  logic            e_landed;

  assign e_node_sent = e_spill_valid_i && e_spill_ready_i && e_spill_last_i;
  assign e_landed    = e_dat_valid_i && e_dat_ready_i && e_dat_last_i;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      e_nodes_q <= '0;
      e_reads_q <= '0;
    end else begin
      e_nodes_q <= e_nodes_q + CntW'(e_node_sent) - CntW'(e_done_valid_i);
      e_reads_q <= e_reads_q + CntW'(e_req_valid_i && e_req_ready_i) - CntW'(e_landed);
    end
  end

  a_e_done_ours :
  assert property (@(posedge eclk_i) disable iff (e_off) e_done_valid_i |-> e_nodes_q != '0)
  else $error("spill write response at an engine that has no spill node in flight since its reset");

  a_e_word_ours :
  assert property (@(posedge eclk_i) disable iff (e_off) e_dat_valid_i |-> e_reads_q != '0)
  else $error("refill word at an engine that has no refill request in flight since its reset");

  // Cover points: a node completed with zero words, a response and a stream beat dropped.
  c_fill :
  cover property (@(posedge aclk_i) disable iff (a_off) fill_i);
  c_done_drop :
  cover property (@(posedge aclk_i) disable iff (a_off) done_take_i && !done_fwd_i);
  c_word_drop :
  cover property (@(posedge aclk_i) disable iff (a_off) rd_take_i && !word_push_i);

endmodule

`default_nettype wire
