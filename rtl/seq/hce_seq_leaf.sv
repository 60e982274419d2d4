// Leaf buffer of the chain and tree sequencer: a byte queue of the leaves of a tree job.
//
// Function: takes stream beats (the bytes from skip_i to keep_i - 1 of a beat: the first leaf
// beat may still hold template bytes) at the tail, and gives the first two leaves in place,
// bytes 0 .. 2n - 1 of the queue; a pop of one or two leaves moves the queue down by n or 2n
// bytes (an eight-stage byte shifter). Room for 136 bytes: two 64-byte leaves and one beat.
// Latency: a push or a pop takes effect at the next edge; the bytes and the fill are registers.
// Handshakes: none (the step control pushes only while room_o is high and pops only leaves
// that are in the queue; a pop and a push may come in the same cycle).

`default_nettype none

module hce_seq_leaf (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic clear_i,  // job start: empty
    input wire logic [7:0] n_i,  // leaf bytes
    // Push of one stream beat
    input wire logic push_i,
    input wire logic [hce_pkg::EBEAT_W-1:0] push_data_i,
    input wire logic [hce_pkg::EKEEP_CNT_W-1:0] push_keep_i,  // bytes 0 .. keep - 1 valid
    input wire logic [3:0] push_skip_i,  // bytes 0 .. skip - 1 are not leaf bytes
    output logic room_o,  // a whole beat fits
    // Pop of the first leaf or the first two
    input wire logic pop_i,
    input wire logic pop_two_i,
    // Queue
    output logic [hce_seq_pkg::LEAF_BUF_BYTES-1:0][7:0] bytes_o,
    output logic [7:0] fill_o  // bytes in the queue
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  localparam int unsigned ShiftStages = 8;  // pops of up to 128 bytes (two 64-byte leaves)

  logic [LEAF_BUF_BYTES-1:0][7:0] buf_q;
  logic [LEAF_BUF_BYTES-1:0][7:0] buf_d;
  logic [7:0] fill_q;
  logic [7:0] fill_d;
  logic [7:0] pop_bytes;
  logic [7:0] push_bytes;
  logic [ShiftStages:0][LEAF_BUF_BYTES-1:0][7:0] shift_stage;
  logic [7:0] fill_left;  // fill after the pop

  assign pop_bytes = pop_i ? (pop_two_i ? {n_i[6:0], 1'b0} : n_i) : 8'd0;
  assign push_bytes = push_i ? (8'(push_keep_i) - 8'(push_skip_i)) : 8'd0;
  assign fill_left = fill_q - pop_bytes;

  // Pop: bytes move down by pop_bytes.
  assign shift_stage[0] = buf_q;
  for (genvar s = 0; s < ShiftStages; s++) begin : gen_shift
    for (genvar i = 0; i < LEAF_BUF_BYTES; i++) begin : gen_byte
      if (int'(i) + (1 << s) < int'(LEAF_BUF_BYTES)) begin : gen_move
        assign shift_stage[s+1][i] = pop_bytes[s] ? shift_stage[s][i+(1<<s)] : shift_stage[s][i];
      end else begin : gen_edge
        assign shift_stage[s+1][i] = pop_bytes[s] ? 8'h00 : shift_stage[s][i];
      end
    end
  end

  // Push: beat byte skip + j lands at fill_left + j.
  always_comb begin : buffer_next
    buf_d = shift_stage[ShiftStages];
    for (int unsigned i = 0; i < LEAF_BUF_BYTES; i++) begin
      logic [7:0] rel;
      rel = 8'(i) - fill_left + 8'(push_skip_i);
      if (push_i && (8'(i) >= fill_left) && (rel < 8'(push_keep_i))) begin
        buf_d[i] = push_data_i[8*rel[2:0]+:8];
      end
    end
  end

  assign fill_d = fill_left + push_bytes;

  always_ff @(posedge clk_i) begin : buffer_reg
    if (push_i || pop_i) begin
      buf_q <= buf_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fill_reg
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (clear_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_d;
    end
  end

  assign room_o  = fill_q <= 8'(LEAF_BUF_BYTES - EBEAT_BYTES);
  assign bytes_o = buf_q;
  assign fill_o  = fill_q;

endmodule

`default_nettype wire
