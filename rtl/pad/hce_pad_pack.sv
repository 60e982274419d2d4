// Byte packer of one framing lane: chunks of 0 to 8 bytes in, 64-bit words out.
//
// Function: appends each input chunk (bytes 0 .. in_cnt_i-1 of in_data_i) to a 16-byte holding
// register and presents the oldest 8 bytes as a word once 8 are held. A marker chunk (fill or
// pad, no bytes) flushes the held bytes: the last word of the run leaves with fewer than 8
// bytes (0 to 8) and carries the marker. Bytes above the held count are always zero, so a
// flushed word is zero-filled.
// Latency: a chunk is in the output word one cycle after it is accepted.
// Handshakes: in_valid_i/in_ready_o (in_ready_o depends only on registers: held count <= 8 and
// no flush pending); out_valid_o/out_ready_i (out_valid_o and the word come from registers).
// clr_i empties the register (zeroization and the error path); it wins over both handshakes.

`default_nettype none

module hce_pad_pack
  import hce_pad_pkg::*;
(
  input  wire logic                  clk_i,        // eclk
  input  wire logic                  rst_ni,       // eclk reset, active low
  input  wire logic                  clr_i,        // empty the holding register
  // Input chunks
  input  wire logic                  in_valid_i,   // chunk present
  output logic                       in_ready_o,   // chunk taken
  input  wire logic [63:0]           in_data_i,    // bytes, byte 0 in bits 7:0
  input  wire logic [CNT_W-1:0]      in_cnt_i,     // valid bytes 0..8 (0 with a marker)
  input  wire mark_e                 in_mark_i,    // marker ending the run of bytes
  // Output words
  output logic                       out_valid_o,  // word present
  input  wire logic                  out_ready_i,  // word taken
  output logic [63:0]                out_data_o,   // bytes, byte 0 in bits 7:0
  output logic [CNT_W-1:0]           out_cnt_o,    // valid bytes 0..8
  output mark_e                      out_mark_o,   // marker of the run this word ends
  output logic                       empty_o       // nothing held, no flush pending
);

  localparam int unsigned HOLD_BYTES = 16;
  localparam int unsigned HCNT_W     = 5;  // held bytes 0..16

  logic [8*HOLD_BYTES-1:0] pk_hold_q;
  logic [8*HOLD_BYTES-1:0] pk_hold_d;
  logic                    pk_hold_en;
  logic [HCNT_W-1:0]       pk_cnt_q;
  logic [HCNT_W-1:0]       pk_cnt_d;
  mark_e                   pk_flush_q;
  mark_e                   pk_flush_d;

  logic                    pk_full_word;   // 8 or more bytes held
  logic                    pk_pop;         // output word taken
  logic                    pk_push;        // byte chunk taken
  logic                    pk_mark_in;     // marker taken
  logic [HCNT_W-1:0]       pk_cnt_pop;     // held bytes after the pop
  logic [8*HOLD_BYTES-1:0] pk_hold_pop;    // holding register after the pop
  logic [63:0]             pk_in_masked;   // input bytes above in_cnt_i cleared

  // Handshakes
  assign pk_full_word = (pk_cnt_q >= HCNT_W'(8));
  assign in_ready_o   = (pk_flush_q == MARK_NONE) && (pk_cnt_q <= HCNT_W'(8));
  assign out_valid_o  = pk_full_word || (pk_flush_q != MARK_NONE);
  assign out_data_o   = pk_hold_q[63:0];
  assign out_cnt_o    = pk_full_word ? CNT_W'(8) : CNT_W'(pk_cnt_q);
  assign out_mark_o   = (pk_cnt_q <= HCNT_W'(8)) ? pk_flush_q : MARK_NONE;
  assign empty_o      = (pk_cnt_q == '0) && (pk_flush_q == MARK_NONE);

  assign pk_pop     = out_valid_o && out_ready_i;
  assign pk_push    = in_valid_i && in_ready_o && (in_mark_i == MARK_NONE);
  assign pk_mark_in = in_valid_i && in_ready_o && (in_mark_i != MARK_NONE);

  // Input mask: only bytes below the count enter the register.
  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      pk_in_masked[8*b+:8] = (CNT_W'(b) < in_cnt_i) ? in_data_i[8*b+:8] : 8'h00;
    end
  end

  // Pop: the oldest 8 bytes leave, zeros enter at the top.
  always_comb begin
    pk_cnt_pop  = pk_cnt_q;
    pk_hold_pop = pk_hold_q;
    if (pk_pop) begin
      pk_cnt_pop  = pk_full_word ? (pk_cnt_q - HCNT_W'(8)) : '0;
      pk_hold_pop = {64'h0, pk_hold_q[8*HOLD_BYTES-1:64]};
    end
  end

  // Merge: the chunk lands at the first free byte (0 to 8 after the pop).
  always_comb begin
    pk_hold_d = pk_hold_pop;
    pk_cnt_d  = pk_cnt_pop;
    if (pk_push) begin
      pk_hold_d = pk_hold_pop | ({64'h0, pk_in_masked} << {pk_cnt_pop, 3'b000});
      pk_cnt_d  = pk_cnt_pop + HCNT_W'(in_cnt_i);
    end
    if (clr_i) begin
      pk_hold_d = '0;
      pk_cnt_d  = '0;
    end
  end

  assign pk_hold_en = pk_pop || pk_push || clr_i;

  // Flush marker: set by a marker chunk, cleared when the word that carries it leaves.
  always_comb begin
    pk_flush_d = pk_flush_q;
    if (pk_pop && (out_mark_o != MARK_NONE)) begin
      pk_flush_d = MARK_NONE;
    end
    if (pk_mark_in) begin
      pk_flush_d = in_mark_i;
    end
    if (clr_i) begin
      pk_flush_d = MARK_NONE;
    end
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_cnt_q   <= '0;
      pk_flush_q <= MARK_NONE;
    end else begin
      pk_cnt_q   <= pk_cnt_d;
      pk_flush_q <= pk_flush_d;
    end
  end

  // The holding register is datapath but is reset: its zero bytes above the count are relied on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pk_hold_q <= '0;
    end else if (pk_hold_en) begin
      pk_hold_q <= pk_hold_d;
    end
  end

endmodule

`default_nettype wire
