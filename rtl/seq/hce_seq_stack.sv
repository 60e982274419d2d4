// Node stack of the chain and tree sequencer: the left children of a tree job that wait for
// their right sibling, in a SECDED-protected single-port RAM, with the RAS unit's injection,
// scrub and error-report ports.
//
// Function: a push writes the W = ceil(n / 8) words of a node (bytes in memory order from the
// first word's byte 0) at the stack pointer, one word a cycle; a pop reads the W words below
// the stack pointer and gives each, decoded, with its index in the node (left_valid_o,
// left_idx_o, left_word_o: word 0 first, one cycle each, for the image to patch in place; no
// register holds the node). A single-bit error is corrected; a double-bit
// error read by a pop sets ecc_err_o and keeps the word address (err_addr_o) until the next
// job. A scrub request reads one live word (below the stack pointer) and writes a corrected
// word back; a request for a word that is not live is granted with no access. The scrubber
// holds the port from its read to its write-back, so no node word is written in between: a
// push or pop that arrives meanwhile is held pending (busy_o high) and starts after it.
// Latency: a push takes W cycles, a pop W + 2 (the RAM read and the decode register), each up
// to 4 cycles later behind a scrub; a scrub holds the port 3 cycles (4 with a write-back).
// Handshakes: push_i and pop_i are one-cycle pulses while busy_o is low; valid/ready on the
// scrub request; the injection inputs are levels, taken by a cycle's node write or pop read
// (stk_ras_inj_wr_acc_o, _rd_acc_o) and held until stk_ras_inj_done_o; the error report is a
// registered pulse, one cycle after the decode.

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
    // RAS unit: injection masks (codeword wide), scrub requests, error reports
    input wire logic ras_stk_inj_wr_i,  // XOR ras_stk_inj_wmask_i into written codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_wmask_i,
    input wire logic ras_stk_inj_rd_i,  // XOR ras_stk_inj_rmask_i into read codewords
    input wire logic [hce_pkg::STK_CODE_W-1:0] ras_stk_inj_rmask_i,
    output logic stk_ras_inj_done_o,  // pulse: a masked write or read
    output logic stk_ras_inj_wr_acc_o,  // a node write in this cycle (it takes the write mask)
    output logic stk_ras_inj_rd_acc_o,  // a pop read in this cycle (it takes the read mask)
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

  typedef enum logic [1:0] {
    K_IDLE,  // no operation
    K_PUSH,  // writing words
    K_POP    // reading words, then waiting for the last response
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
  logic       [  STACK_ADDR_W:0]             sp_q;  // words in use
  logic       [             3:0]             cnt_q;  // words written or read requests issued
  logic       [             3:0]             rsp_q;  // read responses taken
  logic                                      push_pend_q;  // a push waits for the scrubber
  logic                                      pop_pend_q;  // a pop waits for the scrubber
  logic                                      push_go;  // a push starts in this cycle
  logic                                      pop_go;  // a pop starts in this cycle
  logic                                      scr_busy;  // the scrubber holds the port
  logic                                      scr_take;  // a scrub request is granted
  logic                                      scr_live;  // the requested word holds a node
  logic                                      scr_rd;  // scrub read of the RAM
  logic                                      scr_wb;  // scrub write-back
  logic                                      scr_dec;  // the scrub read is decoded
  logic       [STACK_ADDR_W-1:0]             scr_addr_q;
  logic                                      op_wr;  // push write
  logic                                      op_rd;  // pop read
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
  // Node operations: a pulse starts at once when the scrubber does not hold the port, else it
  // waits pending; the scrubber is granted only when no operation runs, starts or waits.
  // ---------------------------------------------------------------------------------------------
  assign push_go = (state_q == K_IDLE) && !scr_busy && (push_i || push_pend_q);
  assign pop_go = (state_q == K_IDLE) && !scr_busy && !push_go && (pop_i || pop_pend_q);

  assign push_words = stk_words_t'(push_val_i);
  assign op_wr = (state_q == K_PUSH);
  assign op_rd = (state_q == K_POP) && (cnt_q != words_i);
  // Push: words sp .. sp + W - 1; pop: words sp - W .. sp - 1, the stack pointer already down.
  assign op_addr = STACK_ADDR_W'(sp_q + (STACK_ADDR_W + 1)'(cnt_q));

  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      K_IDLE: begin
        if (push_go) begin
          state_d = K_PUSH;
        end else if (pop_go) begin
          state_d = K_POP;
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
      default: state_d = K_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : control_reg
    if (!rst_ni) begin
      state_q <= K_IDLE;
      sp_q    <= '0;
      cnt_q   <= '0;
      rsp_q   <= '0;
    end else if (clear_i) begin
      state_q <= K_IDLE;
      sp_q    <= '0;
      cnt_q   <= '0;
      rsp_q   <= '0;
    end else begin
      state_q <= state_d;
      if (pop_go) begin
        sp_q <= sp_q - (STACK_ADDR_W + 1)'(words_i);
      end
      if ((state_q == K_PUSH) && (state_d == K_IDLE)) begin
        sp_q <= sp_q + (STACK_ADDR_W + 1)'(words_i);
      end
      if (state_q == K_IDLE) begin
        cnt_q <= '0;
        rsp_q <= '0;
      end else begin
        if (op_wr || op_rd) begin
          cnt_q <= cnt_q + 4'd1;
        end
        if (rd_valid) begin
          rsp_q <= rsp_q + 4'd1;
        end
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

  // A pop's uncorrectable word ends the job; the scrubber's is only reported (the next pop of
  // the word finds it again).
  always_ff @(posedge clk_i or negedge rst_ni) begin : ecc_reg
    if (!rst_ni) begin
      ecc_q      <= 1'b0;
      ecc_addr_q <= '0;
    end else if (clear_i) begin
      ecc_q      <= 1'b0;
      ecc_addr_q <= '0;
    end else if (rd_valid && rd_uncorr && (state_q == K_POP) && !ecc_q) begin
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
                    !pop_i && !push_pend_q && !pop_pend_q && !clear_i;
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
  // RAM port: the step control's operation or the scrubber's, never both (checker). Injection
  // masks apply to node writes and pop reads only, so that an armed injection reaches a job.
  // ---------------------------------------------------------------------------------------------
  assign ram_wr    = op_wr || scr_wb;
  assign ram_rd    = op_rd || scr_rd;
  assign ram_addr  = scr_rd ? ras_stk_scrub_addr_i : (scr_wb ? scr_addr_q : op_addr);
  assign ram_wdata = scr_wb ? rd_data : push_words[cnt_q[2:0]];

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

  assign busy_o     = (state_q != K_IDLE) || push_pend_q || pop_pend_q;
  assign ecc_err_o  = ecc_q;
  assign err_addr_o = ecc_addr_q;

endmodule

`default_nettype wire
