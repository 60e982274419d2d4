// Node stack of the chain and tree sequencer: the left children of a tree job that wait for
// their right sibling, in a SECDED-protected single-port RAM.
//
// Function: a push writes the W = ceil(n / 8) words of a node (bytes in memory order from the
// first word's byte 0) at the stack pointer, one word a cycle; a pop reads the W words below
// the stack pointer into the left-child register. A single-bit error is corrected (rd_corr_o
// pulses for the RAS unit); a double-bit error sets ecc_err_o until the next job. The stack
// window holds STACK_WORDS words; the step control never pushes past it (no spill: a job that
// would need one is refused by the dispatcher's check).
// Latency: a push takes W cycles, a pop W + 2 (the RAM read and the decode register); busy_o
// is high meanwhile. Handshakes: push_i and pop_i are accepted while busy_o is low.

`default_nettype none

module hce_seq_stack (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic clear_i,  // job start: empty stack, error flag cleared
    input wire logic [3:0] words_i,  // W, 1 to 8
    // Operations
    input wire logic push_i,
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] push_val_i,  // held during the push
    input wire logic pop_i,
    output logic busy_o,
    // Popped node
    output logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] left_o,
    // Errors
    output logic rd_corr_o,  // pulse: a single-bit error was corrected
    output logic ecc_err_o,  // a double-bit error was read in this job
    // Injection (the RAS unit's injection registers): flip one or two code bits of the words
    // written while the level is held
    input wire logic inj_single_i,
    input wire logic inj_double_i
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  typedef enum logic [1:0] {
    K_IDLE,  // no operation
    K_PUSH,  // writing words
    K_POP    // reading words, then waiting for the last response
  } stk_state_e;

  // A node as bytes (memory order) and as stack words (byte 0 in bits 7:0 of word 0).
  typedef logic [VAL_BYTES-1:0][7:0] stk_bytes_t;
  typedef logic [VAL_BEATS-1:0][LANE_W-1:0] stk_words_t;

  stk_state_e                                state_q;
  stk_state_e                                state_d;
  logic       [  STACK_ADDR_W:0]             sp_q;  // words in use
  logic       [             3:0]             cnt_q;  // words written or read requests issued
  logic       [             3:0]             rsp_q;  // read responses taken
  logic       [STACK_ADDR_W-1:0]             ram_addr;
  logic                                      ram_wr;
  logic                                      ram_rd;
  logic                                      rd_valid;
  logic       [      LANE_W-1:0]             rd_data;
  logic                                      rd_uncorr;
  logic                                      ecc_q;
  logic       [   VAL_BEATS-1:0][LANE_W-1:0] left_q;
  logic       [   VAL_BEATS-1:0][LANE_W-1:0] push_words;

  assign push_words = stk_words_t'(push_val_i);
  assign ram_wr = (state_q == K_PUSH);
  assign ram_rd = (state_q == K_POP) && (cnt_q != words_i);
  // Push: words sp .. sp + W - 1; pop: words sp - W .. sp - 1, the stack pointer already down.
  assign ram_addr = STACK_ADDR_W'(sp_q + (STACK_ADDR_W + 1)'(cnt_q));

  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      K_IDLE: begin
        if (push_i) begin
          state_d = K_PUSH;
        end else if (pop_i) begin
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
      ecc_q   <= 1'b0;
    end else if (clear_i) begin
      state_q <= K_IDLE;
      sp_q    <= '0;
      cnt_q   <= '0;
      rsp_q   <= '0;
      ecc_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == K_IDLE) && pop_i && !push_i) begin
        sp_q <= sp_q - (STACK_ADDR_W + 1)'(words_i);
      end
      if ((state_q == K_PUSH) && (state_d == K_IDLE)) begin
        sp_q <= sp_q + (STACK_ADDR_W + 1)'(words_i);
      end
      if (state_q == K_IDLE) begin
        cnt_q <= '0;
        rsp_q <= '0;
      end else begin
        if (ram_wr || ram_rd) begin
          cnt_q <= cnt_q + 4'd1;
        end
        if (rd_valid) begin
          rsp_q <= rsp_q + 4'd1;
        end
      end
      if (rd_valid && rd_uncorr) begin
        ecc_q <= 1'b1;
      end
    end
  end

  // Injection masks: data bit 0 for a single-bit error, data bits 0 and 1 for a double-bit one.
  localparam int unsigned StackCodeW = LANE_W + secded_check_bits(LANE_W);

  logic [StackCodeW-1:0] inj_wmask;

  always_comb begin : inj_mask
    inj_wmask    = '0;
    inj_wmask[0] = inj_single_i || inj_double_i;
    inj_wmask[1] = inj_double_i;
  end

  hce_secded_ram #(
      .Depth    (STACK_WORDS),
      .DataWidth(LANE_W),
      .TwoPort  (1'b0)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (ram_wr),
      .wr_addr_i  (ram_addr),
      .wr_data_i  (push_words[cnt_q[2:0]]),
      .rd_en_i    (ram_rd),
      .rd_addr_i  (ram_addr),
      .rd_valid_o (rd_valid),
      .rd_data_o  (rd_data),
      .rd_corr_o  (rd_corr_o),
      .rd_uncorr_o(rd_uncorr),
      .err_addr_o (),
      .inj_wr_i   (inj_single_i || inj_double_i),
      .inj_wmask_i(inj_wmask),
      .inj_rd_i   (1'b0),
      .inj_rmask_i('0),
      .inj_wdone_o(),
      .inj_rdone_o()
  );

  always_ff @(posedge clk_i) begin : left_reg
    if (rd_valid && (state_q == K_POP)) begin
      left_q[rsp_q[2:0]] <= rd_data;
    end
  end

  assign left_o    = stk_bytes_t'(left_q);
  assign busy_o    = state_q != K_IDLE;
  assign ecc_err_o = ecc_q;

endmodule

`default_nettype wire
