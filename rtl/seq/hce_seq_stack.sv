// Node stack of the chain and tree sequencer: the left children of a tree job that wait for
// their right sibling, in a SECDED single-port RAM that holds the top C = floor(64 / W) nodes
// and spills the rest to the job's spill area; the RAS unit's injection, scrub, report ports.
// Function: depth d nodes, position d in slot d mod C of W = ceil(n / 8) words. A push writes
// a node's W words (bytes in memory order from word 0's byte 0) into slot d mod C; at d >= C
// it first sends that slot's node (position d - C) on the spill port, offset (d - C) x 8W. A
// pop reads the slot below, one decoded word a cycle with its index (left_*_o); at d' >= C
// after it, a refill of position d' - C into the freed slot is queued, requested when no spill
// write is in flight, landed in request order. A pop waits for its node to land; a push at
// d >= C for every refill. A single-bit error is corrected; a double-bit error read by a pop
// or a spill sets ecc_err_o (err_addr_o); a failed spill write or poisoned refill word sets
// xfer_err_o with its status. A scrub request reads one live word and writes a corrected word
// back, holding the port from its read to its write-back (no node word is written between).
// Latency: a push W cycles (a spill before it 3 per word), a pop W + 2, a refill W; each up to
// 4 cycles later behind a scrub; a scrub holds the port 3 cycles (4 with a write-back).
// Handshakes: push_i and pop_i are one-cycle pulses while busy_o is low; valid/ready on the
// spill, refill request, refill data and scrub ports; spill dones are pulses; the injection
// inputs are levels, taken by a cycle's node write or read (stk_ras_inj_wr_acc_o, _rd_acc_o)
// and held until stk_ras_inj_done_o; the error report is a registered pulse.

`default_nettype none

module hce_seq_stack (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic clear_i,  // job start: empty stack, error flag cleared
    input wire logic [3:0] words_i,  // W, 1 to 8
    // Operations of the step control
    input wire logic push_i,
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] push_val_i,  // held during the push
    input wire logic pop_i,
    output logic busy_o,
    // Popped node, one decoded word a cycle (bytes in memory order from bits 7:0)
    output logic left_valid_o,
    output logic [2:0] left_idx_o,  // word of the node, 0 to W - 1
    output logic [hce_pkg::LANE_W-1:0] left_word_o,
    // Uncorrectable word read by a pop in this job, and its address
    output logic ecc_err_o,
    output logic [hce_pkg::STK_ADDR_W-1:0] err_addr_o,
    // Spill and refill (the job's spill area, through the engine's spill and refill paths)
    input wire logic stop_i,  // the job has failed or was aborted: no new spill or refill
    output logic spill_valid_o,
    input wire logic spill_ready_i,
    output hce_pkg::spill_beat_t spill_o,
    input wire logic spill_done_valid_i,  // pulse: a spill write's response, in issue order
    input wire hce_pkg::status_e spill_done_sts_i,
    output logic rf_req_valid_o,
    input wire logic rf_req_ready_i,
    output hce_pkg::rf_req_t rf_req_o,
    input wire logic rf_dat_valid_i,
    output logic rf_dat_ready_o,
    input wire hce_pkg::rf_beat_t rf_dat_i,
    output logic xfer_err_o,  // a spill write or refill read of this job failed
    output hce_pkg::status_e xfer_sts_o,  // its status, the first in issue order
    output logic quiet_o,  // no spill or refill of the job is running or outstanding
    // RAS unit: injection masks (codeword wide), scrub requests, error reports
    input wire logic ras_stk_inj_wr_i,  // XOR ras_stk_inj_wmask_i into written codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_wmask_i,
    input wire logic ras_stk_inj_rd_i,  // XOR ras_stk_inj_rmask_i into read codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_rmask_i,
    output logic stk_ras_inj_done_o,  // pulse: a masked write or read
    output logic stk_ras_inj_wr_acc_o,  // a push or refill write (takes the write mask)
    output logic stk_ras_inj_rd_acc_o,  // a pop or spill read (takes the read mask)
    input wire logic ras_stk_scrub_valid_i,  // scrub one word (read, correct, write back)
    output logic ras_stk_scrub_ready_o,
    input wire logic [hce_pkg::STK_ADDR_W-1:0] ras_stk_scrub_addr_i,
    output logic stk_ras_err_valid_o,  // pulse per corrected or uncorrectable read
    output hce_pkg::stk_err_t stk_ras_err_o
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  if (STACK_WORDS != STK_WORDS) begin : gen_words_check
    $error("hce_seq_stack: hce_seq_pkg::STACK_WORDS must equal hce_pkg::STK_WORDS");
  end
  if (LANE_W != STK_WORD_W) begin : gen_width_check
    $error("hce_seq_stack: a stack word must be one 64-bit lane (hce_pkg::STK_WORD_W)");
  end
  if (STK_ADDR_W > ENG_ERR_ADDR_W) begin : gen_addr_check
    $error("hce_seq_stack: the stack word address must fit hce_pkg::ENG_ERR_ADDR_W");
  end

  if (STACK_WORDS != 64) begin : gen_cap_check
    $error("hce_seq_stack: the capacity table is for 64 stack words");
  end

  localparam int unsigned DepW = 5;  // nodes on the stack, spilled ones included
  localparam int unsigned CapW = 7;  // C, up to 64
  localparam int unsigned PendW = 5;  // refills queued and not landed (fewer than C)
  localparam int unsigned InflW = 5;  // spill writes without a response

  typedef enum logic [2:0] {
    K_IDLE,   // no operation
    K_SPILL,  // a push's spill: reading the slot's words one at a time, sending them
    K_PUSH,   // writing words
    K_POP,    // reading words, then waiting for the last response
    K_FILL    // writing a refilled node's words as they arrive
  } stk_state_e;

  typedef enum logic [1:0] {
    SCR_IDLE,  // port free for the step control
    SCR_RD,    // scrub read in the RAM
    SCR_DEC,   // scrub read decoded (rd_valid)
    SCR_WB     // corrected word written back
  } scr_state_e;

  // A node as stack words (byte 0 in bits 7:0 of word 0).
  typedef logic [VAL_BEATS-1:0][LANE_W-1:0] stk_words_t;

  stk_state_e                                state_q;
  stk_state_e                                state_d;
  scr_state_e                                scr_state_q;
  scr_state_e                                scr_state_d;
  logic       [  STACK_ADDR_W:0]             sp_q;  // words in use: min(d, C) x W
  logic       [        DepW-1:0]             dep_q;  // depth d in nodes
  logic       [STACK_ADDR_W-1:0]             top_q;  // first word of slot d mod C
  logic       [ SPILL_OFF_W-1:0]             off_q;  // (d - C) x 8W once d >= C, else 0
  logic       [             3:0]             cnt_q;  // words written or read requests issued
  logic       [             3:0]             rsp_q;  // read responses (spill: words sent)
  logic                                      push_pend_q;  // a push waits for the port
  logic                                      pop_pend_q;  // a pop waits for the port
  logic                                      push_go;  // a push starts in this cycle
  logic                                      pop_go;  // a pop starts in this cycle
  logic                                      fill_go;  // a refill's words start to land
  logic                                      scr_busy;  // the scrubber holds the port
  logic                                      scr_take;  // a scrub request is granted
  logic                                      scr_live;  // the requested word holds a node
  logic                                      scr_rd;  // scrub read of the RAM
  logic                                      scr_wb;  // scrub write-back
  logic                                      scr_dec;  // the scrub read is decoded
  logic       [STACK_ADDR_W-1:0]             scr_addr_q;
  logic                                      op_wr;  // push or refill write
  logic                                      op_rd;  // pop or spill read
  logic       [STACK_ADDR_W-1:0]             op_addr;
  logic                                      ram_wr;
  logic                                      ram_rd;
  logic       [STACK_ADDR_W-1:0]             ram_addr;
  logic       [      LANE_W-1:0]             ram_wdata;
  logic                                      rd_valid;
  logic       [      LANE_W-1:0]             rd_data;
  logic                                      rd_corr;
  logic                                      rd_uncorr;
  logic       [STACK_ADDR_W-1:0]             rd_addr;
  logic                                      inj_wdone;
  logic                                      inj_rdone;
  logic                                      ecc_q;
  logic       [STACK_ADDR_W-1:0]             ecc_addr_q;
  logic       [   VAL_BEATS-1:0][LANE_W-1:0] push_words;

  // ---------------------------------------------------------------------------------------------
  // Window: C = floor(64 / W) nodes in slots of W words, and the slot pointers (no modulo: a
  // slot pointer moves by W and wraps at C x W).
  // ---------------------------------------------------------------------------------------------
  logic       [        CapW-1:0]             cap;  // C
  logic       [  STACK_ADDR_W:0]             cap_words;  // C x W
  logic       [  STACK_ADDR_W:0]             top_up;  // top_q + W, before the wrap
  logic       [STACK_ADDR_W-1:0]             top_next;  // slot after top_q
  logic       [STACK_ADDR_W-1:0]             top_prev;  // slot before top_q
  logic       [STACK_ADDR_W-1:0]             last_slot;  // first word of slot C - 1
  logic       [ SPILL_OFF_W-1:0]             node_bytes;  // 8W
  logic                                      deep;  // d >= C: a push spills
  logic                                      deep_pop;  // d > C: a pop queues a refill

  always_comb begin : capacity_table
    unique case (words_i)
      4'd1: cap = CapW'(64);
      4'd2: cap = CapW'(32);
      4'd3: cap = CapW'(21);
      4'd4: cap = CapW'(16);
      4'd5: cap = CapW'(12);
      4'd6: cap = CapW'(10);
      4'd7: cap = CapW'(9);
      default: cap = CapW'(8);
    endcase
    unique case (words_i)
      4'd3, 4'd7: cap_words = (STACK_ADDR_W + 1)'(63);
      4'd5, 4'd6: cap_words = (STACK_ADDR_W + 1)'(60);
      default: cap_words = (STACK_ADDR_W + 1)'(64);
    endcase
  end

  assign top_up = (STACK_ADDR_W + 1)'(top_q) + (STACK_ADDR_W + 1)'(words_i);
  assign top_next = (top_up == cap_words) ? '0 : STACK_ADDR_W'(top_up);
  assign last_slot = STACK_ADDR_W'(cap_words - (STACK_ADDR_W + 1)'(words_i));
  assign top_prev = (top_q == '0) ? last_slot : (top_q - STACK_ADDR_W'(words_i));
  assign node_bytes = SPILL_OFF_W'({words_i, 3'b000});
  assign deep = CapW'(dep_q) >= cap;
  assign deep_pop = CapW'(dep_q) > cap;

  // ---------------------------------------------------------------------------------------------
  // Refills: needs queued by pops, requests, landings. Pending positions are contiguous below
  // the window: the oldest lands first, at position land_pos_q in slot land_q.
  // ---------------------------------------------------------------------------------------------
  logic [PendW-1:0] pend_q;  // refills queued and not landed
  logic [PendW-1:0] unreq_q;  // of those, not yet requested
  logic [SPILL_OFF_W-1:0] req_off_q;  // offset of the oldest refill not yet requested
  logic [STACK_ADDR_W-1:0] land_q;  // slot of the oldest refill not landed
  logic [DepW-1:0] land_pos_q;  // its position
  logic [InflW-1:0] infl_q;  // spill writes without a response
  logic xerr_q;
  status_e xsts_q;
  logic need;  // the starting pop queues a refill
  logic req_fire;
  logic land_end;  // a refill's last word is written
  logic pop_block;  // the pop's node has still to land
  logic push_block;  // the push must spill the lowest position, which has still to land
  logic halt;  // no new spill or refill: the job failed or was aborted
  logic [STACK_ADDR_W-1:0] land_prev;  // slot before land_q: the next refill lands there

  assign halt           = stop_i || xerr_q || ecc_q;
  assign land_prev      = (land_q == '0) ? last_slot : (land_q - STACK_ADDR_W'(words_i));
  assign need           = pop_go && deep_pop && !halt;
  assign pop_block      = (pend_q != '0) && ((dep_q - DepW'(1)) <= land_pos_q);
  assign push_block     = deep && (pend_q != '0);

  assign rf_req_valid_o = (unreq_q != '0) && (infl_q == '0) && !halt;
  assign rf_req_o.off   = req_off_q;
  assign rf_req_o.len   = SPILL_LEN_W'(node_bytes);
  assign req_fire       = rf_req_valid_o && rf_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : refill_reg
    if (!rst_ni) begin
      pend_q     <= '0;
      unreq_q    <= '0;
      req_off_q  <= '0;
      land_q     <= '0;
      land_pos_q <= '0;
    end else if (clear_i) begin
      pend_q     <= '0;
      unreq_q    <= '0;
      req_off_q  <= '0;
      land_q     <= '0;
      land_pos_q <= '0;
    end else if (halt) begin
      // Refills not yet requested are dropped; those requested still land (and are drained).
      pend_q  <= pend_q - unreq_q - PendW'(land_end);
      unreq_q <= '0;
      if (land_end) begin
        land_q     <= land_prev;
        land_pos_q <= land_pos_q - DepW'(1);
      end
    end else begin
      pend_q  <= pend_q + PendW'(need) - PendW'(land_end);
      unreq_q <= unreq_q + PendW'(need) - PendW'(req_fire);
      // Needs are for consecutive positions downwards: the next one's offset is 8W lower.
      if (need && ((unreq_q - PendW'(req_fire)) == '0)) begin
        req_off_q <= off_q - node_bytes;
      end else if (req_fire) begin
        req_off_q <= req_off_q - node_bytes;
      end
      if (need && (pend_q == '0)) begin
        land_q     <= top_prev;
        land_pos_q <= DepW'(CapW'(dep_q) - CapW'(1) - cap);
      end else if (land_end) begin
        land_q     <= land_prev;
        land_pos_q <= land_pos_q - DepW'(1);
      end
    end
  end

  // Spill writes in flight, and the first failure of a spill write or refill read. Spills and
  // refills alternate in issue order (a refill waits for every spill's response, a spill for
  // every refill's words), so the first failure seen is the first in issue order.
  logic spill_start;  // a spill's first word is sent

  always_ff @(posedge clk_i or negedge rst_ni) begin : xfer_reg
    if (!rst_ni) begin
      infl_q <= '0;
      xerr_q <= 1'b0;
      xsts_q <= ST_OK;
    end else if (clear_i) begin
      infl_q <= '0;
      xerr_q <= 1'b0;
      xsts_q <= ST_OK;
    end else begin
      infl_q <= infl_q + InflW'(spill_start) - InflW'(spill_done_valid_i);
      if (!xerr_q && spill_done_valid_i && (spill_done_sts_i != ST_OK)) begin
        xerr_q <= 1'b1;
        xsts_q <= spill_done_sts_i;
      end else if (!xerr_q && rf_dat_valid_i && rf_dat_ready_o && rf_dat_i.poison) begin
        xerr_q <= 1'b1;
        xsts_q <= rf_dat_i.status;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Node operations: a pulse starts at once when the port is free and its node may move, else
  // it waits pending; a refill's words start landing when the port is free (before a waiting
  // pop, which may need them); the scrubber is granted only when nothing runs, starts or waits.
  // ---------------------------------------------------------------------------------------------
  assign fill_go = (state_q == K_IDLE) && !scr_busy && rf_dat_valid_i && (pend_q != unreq_q);
  assign push_go = (state_q == K_IDLE) && !scr_busy && !fill_go && (push_i || push_pend_q) &&
                   !push_block;
  assign pop_go = (state_q == K_IDLE) && !scr_busy && !fill_go && !push_go &&
                  (pop_i || pop_pend_q) && !pop_block;

  // Spill: one word read at a time, held in the RAM wrapper's output register until sent.
  logic spl_wait_q;  // a spill word is read and not yet sent
  logic spl_word_q;  // the RAM's output register holds it
  logic spill_fire;
  logic fill_fire;

  assign push_words = stk_words_t'(push_val_i);
  assign spill_valid_o = (state_q == K_SPILL) && spl_word_q;
  assign spill_o.off = off_q;
  assign spill_o.len = SPILL_LEN_W'(node_bytes);
  assign spill_o.data = rd_data;
  assign spill_o.last = rsp_q == (words_i - 4'd1);
  assign spill_fire = spill_valid_o && spill_ready_i;
  assign spill_start = spill_fire && (rsp_q == '0);
  assign rf_dat_ready_o = state_q == K_FILL;
  assign fill_fire = rf_dat_valid_i && rf_dat_ready_o;
  assign land_end = fill_fire && (cnt_q == (words_i - 4'd1));

  assign op_wr = (state_q == K_PUSH) || fill_fire;
  assign op_rd = ((state_q == K_POP) && (cnt_q != words_i)) ||
                 ((state_q == K_SPILL) && !spl_wait_q && (cnt_q != words_i));
  // Push and spill: slot top_q; pop: the slot below, top_q already moved; fill: slot land_q.
  always_comb begin : op_address
    unique case (state_q)
      K_FILL:  op_addr = land_q + STACK_ADDR_W'(cnt_q);
      default: op_addr = top_q + STACK_ADDR_W'(cnt_q);
    endcase
  end

  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      K_IDLE: begin
        if (fill_go) begin
          state_d = K_FILL;
        end else if (push_go) begin
          state_d = (deep && !halt) ? K_SPILL : K_PUSH;
        end else if (pop_go) begin
          state_d = K_POP;
        end
      end
      K_SPILL: begin
        if (spill_fire && spill_o.last) begin
          state_d = K_PUSH;
        end
      end
      K_PUSH: begin
        if (cnt_q == words_i - 4'd1) begin
          state_d = K_IDLE;
        end
      end
      K_POP: begin
        if (rd_valid && (rsp_q == words_i - 4'd1)) begin
          state_d = K_IDLE;
        end
      end
      K_FILL: begin
        if (land_end) begin
          state_d = K_IDLE;
        end
      end
      default: state_d = K_IDLE;
    endcase
  end

  // The depth, the slot pointer, the words in use and the spill offset move once per node: a
  // push at its end, a pop at its start (its words are read from the slot below).
  logic push_end;

  assign push_end = (state_q == K_PUSH) && (state_d == K_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin : control_reg
    if (!rst_ni) begin
      state_q <= K_IDLE;
      sp_q    <= '0;
      dep_q   <= '0;
      top_q   <= '0;
      off_q   <= '0;
      cnt_q   <= '0;
      rsp_q   <= '0;
    end else if (clear_i) begin
      state_q <= K_IDLE;
      sp_q    <= '0;
      dep_q   <= '0;
      top_q   <= '0;
      off_q   <= '0;
      cnt_q   <= '0;
      rsp_q   <= '0;
    end else begin
      state_q <= state_d;
      if (pop_go) begin
        dep_q <= dep_q - DepW'(1);
        top_q <= top_prev;
        if (!deep || (CapW'(dep_q) == cap)) begin
          sp_q <= sp_q - (STACK_ADDR_W + 1)'(words_i);
        end
        if (deep_pop) begin
          off_q <= off_q - node_bytes;
        end
      end
      if (push_end) begin
        dep_q <= dep_q + DepW'(1);
        top_q <= top_next;
        if (!deep) begin
          sp_q <= sp_q + (STACK_ADDR_W + 1)'(words_i);
        end
        if (deep) begin
          off_q <= off_q + node_bytes;
        end
      end
      if ((state_q == K_IDLE) || (state_d != state_q)) begin
        cnt_q <= '0;
        rsp_q <= '0;
      end else begin
        if (op_wr || op_rd) begin
          cnt_q <= cnt_q + 4'd1;
        end
        if ((rd_valid && (state_q == K_POP)) || spill_fire) begin
          rsp_q <= rsp_q + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : spill_word_reg
    if (!rst_ni) begin
      spl_wait_q <= 1'b0;
      spl_word_q <= 1'b0;
    end else if (clear_i) begin
      spl_wait_q <= 1'b0;
      spl_word_q <= 1'b0;
    end else begin
      if ((state_q == K_SPILL) && op_rd) begin
        spl_wait_q <= 1'b1;
      end else if (spill_fire) begin
        spl_wait_q <= 1'b0;
      end
      if ((state_q == K_SPILL) && rd_valid) begin
        spl_word_q <= 1'b1;
      end else if (spill_fire) begin
        spl_word_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pending_reg
    if (!rst_ni) begin
      push_pend_q <= 1'b0;
      pop_pend_q  <= 1'b0;
    end else if (clear_i) begin
      push_pend_q <= 1'b0;
      pop_pend_q  <= 1'b0;
    end else begin
      push_pend_q <= (push_i || push_pend_q) && !push_go;
      pop_pend_q  <= (pop_i || pop_pend_q) && !pop_go;
    end
  end

  // A pop's or a spill's uncorrectable word ends the job; the scrubber's is only reported (the
  // next pop of the word finds it again).
  always_ff @(posedge clk_i or negedge rst_ni) begin : ecc_reg
    if (!rst_ni) begin
      ecc_q      <= 1'b0;
      ecc_addr_q <= '0;
    end else if (clear_i) begin
      ecc_q      <= 1'b0;
      ecc_addr_q <= '0;
    end else if (rd_valid && rd_uncorr && ((state_q == K_POP) || (state_q == K_SPILL)) &&
                 !ecc_q) begin
      ecc_q      <= 1'b1;
      ecc_addr_q <= rd_addr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scrubber: read, decode, write back a corrected word. The port is held throughout, so the
  // write-back never races a node push; the decoded word stays in the RAM's output register
  // (no other read happens meanwhile) and is written back from there.
  // ---------------------------------------------------------------------------------------------
  assign scr_busy = scr_state_q != SCR_IDLE;
  assign scr_live = (STACK_ADDR_W + 1)'(ras_stk_scrub_addr_i) < sp_q;
  assign scr_take = ras_stk_scrub_valid_i && (state_q == K_IDLE) && !scr_busy && !push_i &&
                    !pop_i && !push_pend_q && !pop_pend_q && !fill_go && !clear_i;
  assign ras_stk_scrub_ready_o = scr_take;
  assign scr_rd = scr_take && scr_live;
  assign scr_wb = scr_state_q == SCR_WB;
  assign scr_dec = scr_state_q == SCR_DEC;

  always_comb begin : scr_next
    scr_state_d = scr_state_q;
    unique case (scr_state_q)
      SCR_IDLE: begin
        if (scr_rd) begin
          scr_state_d = SCR_RD;
        end
      end
      SCR_RD:  scr_state_d = SCR_DEC;
      SCR_DEC: scr_state_d = (rd_valid && rd_corr) ? SCR_WB : SCR_IDLE;
      SCR_WB:  scr_state_d = SCR_IDLE;
      default: scr_state_d = SCR_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : scr_state_reg
    if (!rst_ni) begin
      scr_state_q <= SCR_IDLE;
    end else begin
      scr_state_q <= scr_state_d;
    end
  end

  always_ff @(posedge clk_i) begin : scr_addr_reg
    if (scr_rd) begin
      scr_addr_q <= ras_stk_scrub_addr_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAM port: the stack's operation or the scrubber's, never both (checker). Injection masks
  // apply to node writes and reads (push, refill, pop, spill) only, so that an armed injection
  // reaches a job.
  // ---------------------------------------------------------------------------------------------
  assign ram_wr = op_wr || scr_wb;
  assign ram_rd = op_rd || scr_rd;
  assign ram_addr = scr_rd ? ras_stk_scrub_addr_i : (scr_wb ? scr_addr_q : op_addr);
  assign ram_wdata = scr_wb ? rd_data :
                     ((state_q == K_FILL) ? rf_dat_i.data : push_words[cnt_q[2:0]]);

  hce_secded_ram #(
      .Depth    (STACK_WORDS),
      .DataWidth(LANE_W),
      .TwoPort  (1'b0)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (ram_wr),
      .wr_addr_i  (ram_addr),
      .wr_data_i  (ram_wdata),
      .rd_en_i    (ram_rd),
      .rd_addr_i  (ram_addr),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .rd_corr_o  (rd_corr),
      .rd_uncorr_o(rd_uncorr),
      .err_addr_o (rd_addr),
      .inj_wr_i   (ras_stk_inj_wr_i && !scr_wb),
      .inj_wmask_i(ras_stk_inj_wmask_i),
      .inj_rd_i   (ras_stk_inj_rd_i && !scr_rd),
      .inj_rmask_i(ras_stk_inj_rmask_i),
      .inj_wdone_o(inj_wdone),
      .inj_rdone_o(inj_rdone)
  );

  assign stk_ras_inj_done_o = inj_wdone || inj_rdone;
  // The accesses that take a mask when it is enabled, decoded from the operation state only
  // (never a scrub access), so the RAS unit can enable one core's stack among several.
  assign stk_ras_inj_wr_acc_o = op_wr;
  assign stk_ras_inj_rd_acc_o = op_rd;

  // A pop's responses, in order: the scrubber never reads while a pop runs.
  assign left_valid_o = rd_valid && (state_q == K_POP);
  assign left_idx_o = rsp_q[2:0];
  assign left_word_o = rd_data;

  // Error report of every read with an error, the scrubber's marked as such.
  always_ff @(posedge clk_i or negedge rst_ni) begin : ras_err_reg
    if (!rst_ni) begin
      stk_ras_err_valid_o <= 1'b0;
      stk_ras_err_o       <= '0;
    end else begin
      stk_ras_err_valid_o <= rd_valid && (rd_corr || rd_uncorr);
      if (rd_valid) begin
        stk_ras_err_o.corr   <= rd_corr;
        stk_ras_err_o.uncorr <= rd_uncorr;
        stk_ras_err_o.scrub  <= scr_dec;
        stk_ras_err_o.addr   <= rd_addr;
      end
    end
  end

  // A refill's landing is not the step control's operation: a push or pop offered during it
  // waits pending.
  assign busy_o = ((state_q != K_IDLE) && (state_q != K_FILL)) || push_pend_q || pop_pend_q;
  assign ecc_err_o = ecc_q;
  assign err_addr_o = ecc_addr_q;
  assign xfer_err_o = xerr_q;
  assign xfer_sts_o = xsts_q;
  assign quiet_o = (state_q != K_SPILL) && (state_q != K_FILL) && (infl_q == '0) && (pend_q == '0);

  // A refill's words are counted (W per refill), so its last flag is not needed here.
  logic unused_rf_last;

  assign unused_rf_last = rf_dat_i.last;

endmodule

`default_nettype wire
