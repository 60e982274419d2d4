// Context store: restore word buffer of one engine.
//
// Function: takes each state or partial-block word that a restore reads back from the RAM
// (its word index in the slot, data and uncorrectable flag), numbers it (state word index, or
// partial word with its byte count on the last one), and buffers it in a FIFO of OutDepth
// words that feeds the core's restore port (state words) and the framing unit's partial-block
// port (partial words), in RAM order. clr_i drops every buffered word (abort), except a
// partial word offered and not taken in that cycle, which stays offered until taken.
// Latency: a word pushed is offered in the next cycle; one word per cycle either way.
// Handshakes: push_i has no ready: the transfer sequencer issues a read only while the free
// entries cover the reads in flight (level_o); state and partial ports are valid/ready (the
// state port follows the core's abort rule: a word offered in the abort cycle is dropped, as
// the core takes no restore word in that cycle and none of the aborted pass afterwards).

`default_nettype none

module hce_ctx_out #(
    parameter int unsigned OutDepth = 6,  // words buffered
    localparam int unsigned LevelW = $clog2(OutDepth + 1)
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Returning restore word
    input wire logic push_i,  // a state or partial word to buffer
    input wire logic [hce_pkg::CTX_WORD_IDX_W-1:0] word_i,  // its word index in the slot
    input wire logic [hce_pkg::CTX_WORD_W-1:0] data_i,
    input wire logic uncorr_i,  // uncorrectable: passed on as poison
    input wire logic [4:0] nstate_i,  // state words of the restore (0 when skipped)
    input wire logic [4:0] npart_i,  // partial words of the restore
    input wire logic [2:0] part_tail_i,  // part_bytes modulo 8: bytes of the last partial word
    input wire logic clr_i,  // drop every buffered word
    output logic [LevelW-1:0] level_o,  // words buffered
    output logic valid_o,  // a word is buffered
    // State words to the core
    output logic state_valid_o,
    input wire logic state_ready_i,
    output hce_core_pkg::core_state_word_t state_word_o,
    // Partial-block words to the framing unit
    output logic part_valid_o,
    input wire logic part_ready_i,
    output hce_pkg::ebeat_t part_o
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  localparam int unsigned WordW = CTX_WORD_IDX_W;
  localparam int unsigned CntW = 5;  // state or partial word count, 0 to 25
  localparam logic [WordW-1:0] WordState = WordW'(CTX_WORD_STATE);
  localparam logic [WordW-1:0] WordPart = WordW'(CTX_WORD_PART);

  if (OutDepth < 4) begin : gen_depth_check
    $error("hce_ctx_out: OutDepth must be at least 4 to stream one word per cycle");
  end
  if ((CTX_KECCAK_STATE_WORDS >= (1 << CntW)) || (CTX_PART_WORDS >= (1 << CntW))) begin
    : gen_cnt_check
    $error("hce_ctx_out: the word counts must fit 5 bits");
  end

  // One restore word in the buffer.
  typedef struct packed {
    logic                   is_part;  // partial-block word (else a state word)
    logic [LANE_IDX_W-1:0]  idx;      // state word index
    logic [CTX_WORD_W-1:0]  data;
    logic                   last;
    logic [EKEEP_CNT_W-1:0] keep;     // partial word: bytes held
    logic                   poison;   // uncorrectable word
  } out_word_t;

  logic                 is_part;
  logic      [CntW-1:0] part_idx;
  out_word_t            word_in;
  out_word_t            head;
  logic                 pop;
  logic                 fifo_valid;
  logic                 held_valid_q;  // a partial word offered at a clear, not yet taken
  out_word_t            held_q;

  assign is_part  = (word_i >= WordPart);
  assign part_idx = CntW'(word_i - WordPart);

  // The last partial word holds part_bytes modulo 8 bytes (8 when that is 0); the last state
  // word is the restore's nstate_i-th.
  always_comb begin : word_fields
    word_in         = '0;
    word_in.is_part = is_part;
    word_in.idx     = LANE_IDX_W'(word_i - WordState);
    word_in.data    = data_i;
    word_in.poison  = uncorr_i;
    word_in.keep    = EKEEP_CNT_W'(EBEAT_BYTES);
    if (is_part) begin
      word_in.last = (part_idx == (npart_i - 1'b1));
      if (word_in.last && (part_tail_i != '0)) begin
        word_in.keep = EKEEP_CNT_W'(part_tail_i);
      end
    end else begin
      word_in.last = (CntW'(word_in.idx) == (nstate_i - 1'b1));
    end
  end

  hce_fifo_sync #(
      .Width($bits(out_word_t)),
      .Depth(OutDepth)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clr_i     (clr_i),
      .wr_valid_i(push_i),
      .wr_ready_o(),
      .wr_data_i (word_in),
      .rd_valid_o(fifo_valid),
      .rd_ready_i(pop && !held_valid_q),
      .rd_data_o (head),
      .level_o   (level_o)
  );

  // A partial word offered to the framing unit when a clear comes is kept in a register and
  // offered until taken: valid holds until ready on that port whatever the abort does (the
  // session control takes it, replayed into a draining lane or dropped).
  always_ff @(posedge clk_i or negedge rst_ni) begin : held_valid_reg
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (clr_i && !held_valid_q) begin
      held_valid_q <= fifo_valid && head.is_part && !part_ready_i;
    end else if (part_ready_i) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : held_reg
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clr_i && !held_valid_q) begin
      held_q <= head;
    end
  end

  out_word_t out_head;
  logic      unused_head_kind;  // the port decides the kind from the FIFO head and held flag

  assign unused_head_kind = out_head.is_part;

  assign out_head         = held_valid_q ? held_q : head;
  assign valid_o          = fifo_valid || held_valid_q;
  assign state_valid_o    = fifo_valid && !head.is_part && !held_valid_q;
  assign part_valid_o     = held_valid_q || (fifo_valid && head.is_part);
  assign pop              = (state_valid_o && state_ready_i) || (part_valid_o && part_ready_i);

  always_comb begin : out_ports
    state_word_o      = '0;
    state_word_o.idx  = out_head.idx;
    state_word_o.data = out_head.data;
    state_word_o.last = out_head.last;
    part_o            = '0;
    part_o.data       = out_head.data;
    part_o.keep       = out_head.keep;
    part_o.last       = out_head.last;
    part_o.poison     = out_head.poison;
  end

endmodule

`default_nettype wire
