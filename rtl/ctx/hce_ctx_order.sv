// Context store: word order and write data of one engine's transfer.
//
// Function: for a restore or prefix read, the word read after word_i (count words, then the
// state words unless skipped, then the partial-block words) and whether word_i is the last;
// for a commit, the word written after word_i (count, state words if the pass wrote them,
// partial-block words, header last; an OP_INIT writes all 49 session words) and its data:
// the request's count and header (a keyed OP_INIT's with the key store's load count), a
// state word from the core's state read port (SHA-224/256 words in bits 31:0), a save buffer
// word, or zero.
// Latency: combinational on the transfer's registers.
// Handshakes: none.

`default_nettype none

module hce_ctx_order (
    input wire logic [hce_pkg::CTX_WORD_IDX_W-1:0] word_i,  // word to issue
    input wire logic [4:0] nstate_i,  // restore: state
    input wire logic [4:0] npart_i,  // restore: partial
    input wire hce_pkg::ctx_req_t req_i,  // the request
    input wire hce_pkg::key_gen_t key_gen_i,  // keyed OP_INIT
    // Restore
    output logic [hce_pkg::CTX_WORD_IDX_W-1:0] rd_next_o,
    output logic rd_last_o,
    // Commit
    output logic [hce_pkg::CTX_WORD_IDX_W-1:0] wr_next_o,
    output logic wr_hdr_o,  // header word
    output logic wr_need_core_o,  // state word
    output logic [4:0] wr_part_idx_o,  // save buffer
    output logic [hce_pkg::LANE_IDX_W-1:0] core_rd_idx_o,
    input wire logic [hce_pkg::LANE_W-1:0] core_rd_data_i,
    input wire logic [hce_pkg::CTX_WORD_W-1:0] sbuf_rd_data_i,
    output logic [hce_pkg::CTX_WORD_W-1:0] wr_data_o
);

  import hce_pkg::*;

  localparam int unsigned WordW = CTX_WORD_IDX_W;
  localparam int unsigned CntW = 5;  // state or partial word count, 0 to 25
  localparam logic [WordW-1:0] WordHdr = WordW'(CTX_WORD_HDR);
  localparam logic [WordW-1:0] WordCntLo = WordW'(CTX_WORD_CNT);
  localparam logic [WordW-1:0] WordCntHi = WordW'(CTX_WORD_CNT + 1);
  localparam logic [WordW-1:0] WordState = WordW'(CTX_WORD_STATE);
  localparam logic [WordW-1:0] WordPart = WordW'(CTX_WORD_PART);
  localparam logic [WordW-1:0] WordLastUsed = WordW'(CTX_USED_WORDS - 1);
  localparam logic [CntW-1:0] Sha2Words = CntW'(CTX_SHA2_STATE_WORDS);
  localparam logic [CntW-1:0] KeccakWords = CntW'(CTX_KECCAK_STATE_WORDS);

  // Word counts of the request's mode and partial block (commit).
  logic [CntW-1:0] req_nstate;
  logic [CntW-1:0] req_npart;
  logic [     8:0] req_part_round;

  assign req_nstate     = mode_is_keccak(req_i.mode) ? KeccakWords : Sha2Words;
  assign req_part_round = {1'b0, req_i.hdr.part_bytes} + 9'd7;
  assign req_npart      = CntW'(req_part_round >> 3);

  // ---------------------------------------------------------------------------------------------
  // Read issue order (E_READ): count words, state words, partial words
  // ---------------------------------------------------------------------------------------------
  logic [WordW-1:0] rd_state_last;
  logic [WordW-1:0] rd_part_last;
  logic             rd_in_state;
  logic             rd_last;
  logic [WordW-1:0] rd_next;

  assign rd_state_last = WordState + WordW'(nstate_i) - 1'b1;
  assign rd_part_last  = WordPart + WordW'(npart_i) - 1'b1;
  assign rd_in_state   = (word_i >= WordState) && (word_i < WordPart);

  always_comb begin : read_order
    rd_last = 1'b0;
    rd_next = word_i + 1'b1;
    if (word_i == WordCntHi) begin
      if (nstate_i != '0) begin
        rd_next = WordState;
      end else if (npart_i != '0) begin
        rd_next = WordPart;
      end else begin
        rd_last = 1'b1;
      end
    end else if (rd_in_state && (word_i == rd_state_last)) begin
      if (npart_i != '0) begin
        rd_next = WordPart;
      end else begin
        rd_last = 1'b1;
      end
    end else if (!rd_in_state && (word_i == rd_part_last)) begin
      rd_last = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write order (E_WRITE): count, state, partial, header last. An OP_INIT commit writes all 49
  // session words (zero where it has no data), so that every word of a valid slot is a
  // codeword that a session wrote even where the zero fill after reset has not run.
  // ---------------------------------------------------------------------------------------------
  logic             wr_fill;
  logic [WordW-1:0] wr_state_last;
  logic [WordW-1:0] wr_part_last;
  logic             wr_in_state;
  logic             wr_in_part;
  logic [WordW-1:0] wr_next;
  logic             wr_hdr;

  assign wr_fill       = (req_i.opcode == OP_INIT);
  assign wr_state_last = WordState + WordW'(req_nstate) - 1'b1;
  assign wr_part_last  = WordPart + WordW'(req_npart) - 1'b1;
  assign wr_in_state   = (word_i >= WordState) && (word_i < WordPart);
  assign wr_in_part    = (word_i >= WordPart);
  assign wr_hdr        = (word_i == WordHdr);

  always_comb begin : write_order
    wr_next = word_i + 1'b1;
    if (wr_fill) begin
      if (word_i == WordLastUsed) begin
        wr_next = WordHdr;
      end
    end else if (word_i == WordCntHi) begin
      if (req_i.state_wr) begin
        wr_next = WordState;
      end else if (req_npart != '0) begin
        wr_next = WordPart;
      end else begin
        wr_next = WordHdr;
      end
    end else if (wr_in_state && (word_i == wr_state_last)) begin
      wr_next = (req_npart != '0) ? WordPart : WordHdr;
    end else if (wr_in_part && (word_i == wr_part_last)) begin
      wr_next = WordHdr;
    end
  end

  // Write data of the word being issued.
  logic     [LANE_IDX_W-1:0] wr_state_idx;
  logic     [      CntW-1:0] wr_part_idx;
  logic                      wr_need_core;
  logic     [CTX_WORD_W-1:0] wr_core_word;
  logic     [CTX_WORD_W-1:0] wr_data;
  ctx_hdr_t                  wr_hdr_word;

  assign wr_state_idx = LANE_IDX_W'(word_i - WordState);
  assign wr_part_idx = CntW'(word_i - WordPart);
  assign wr_need_core = wr_in_state && req_i.state_wr && (CntW'(wr_state_idx) < req_nstate);
  assign core_rd_idx_o = wr_state_idx;
  // SHA-224/256 chaining words are stored in bits 31:0 with bits 63:32 zero.
  assign wr_core_word = mode_is_sha256_family(
      req_i.mode
  ) ? {32'h0, core_rd_data_i[31:0]} : core_rd_data_i;

  always_comb begin : write_hdr
    wr_hdr_word = req_i.hdr;
    if (wr_fill && req_i.hdr.keyed) begin
      wr_hdr_word.key_gen = key_gen_i;
    end
  end

  always_comb begin : write_data
    wr_data = '0;
    if (wr_hdr) begin
      wr_data = wr_hdr_word;
    end else if (word_i == WordCntLo) begin
      wr_data = req_i.byte_cnt[CTX_WORD_W-1:0];
    end else if (word_i == WordCntHi) begin
      wr_data = req_i.byte_cnt[CTX_CNT_W-1:CTX_WORD_W];
    end else if (wr_need_core) begin
      wr_data = wr_core_word;
    end else if (wr_in_part && (wr_part_idx < req_npart)) begin
      wr_data = sbuf_rd_data_i;
    end
  end


  assign rd_next_o      = rd_next;
  assign rd_last_o      = rd_last;
  assign wr_next_o      = wr_next;
  assign wr_hdr_o       = wr_hdr;
  assign wr_need_core_o = wr_need_core;
  assign wr_part_idx_o  = wr_part_idx;
  assign wr_data_o      = wr_data;

  // Request fields the word order does not use: routing, checks and the part's length.
  logic unused_req;

  assign unused_req = ^{req_i.op, req_i.slot, req_i.msg_len, req_i.state_kept};

endmodule

`default_nettype wire
