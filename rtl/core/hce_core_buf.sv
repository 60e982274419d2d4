// Message block buffer of the unified hash core.
//
// Function: collects the next block (SHA-2) or rate block (Keccak) from the framing unit while
// the bank computes the current one, and hands it over in one cycle (take_i). In 64-bit modes
// word i goes to entry i; in SHA-224/256 modes (w32_i) word i of job lane l carries
// {W[2i], W[2i+1]} into entries 2i and 2i+1, half l, so the two lanes of a pair fill their own
// halves in any interleaving (lane 1 only in that format). A lane's block is complete (full_o)
// at its blk_last word; msg_last marks the pass's final block (final_o). blk_i writes a whole
// block of the lanes it names in one cycle, while they are active, hold no word of their block
// and have no word offered. lane_ready_o[l] is a register, set a cycle ahead from the next
// cycle's collection and fill state: a word offered with it is taken (stored, or dropped for a
// lane that drop_d_i names). take_i empties the taken lanes; clear_i[l] zeroizes half l.
// Parity: one even-parity bit per entry half; bad_o names the halves whose data and parity
// disagree (registers only). inj_i applies a pending injection at the next write of its entry
// half by a word or block that the lane takes (never at a clear, nor at or above blk_words_i
// of a 64-bit block load, which no pass reads).
// Latency: a word or block is in buf_o the cycle after its handshake. Handshakes: word and
// block valid/ready.

`default_nettype none

module hce_core_buf (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Block words from the framing unit
    input wire logic word_valid_i,  // offered while its lane is ready, not dropped
    input wire hce_pkg::blk_word_t word_i,
    output logic [hce_core_pkg::JOB_LANES-1:0] lane_ready_o,  // a word of lane l is taken now
    // Whole blocks from the chain and tree sequencer
    input wire logic blk_valid_i,
    output logic blk_ready_o,
    input wire hce_pkg::core_blk_t blk_i,
    // Blocks collected in this cycle and in the next (hce_core_seq)
    input wire logic w32_i,  // SHA-224/256 word format
    input wire logic [hce_core_pkg::JOB_LANES-1:0] lane_act_i,  // job lanes taking words
    input wire logic w32_d_i,  // ... in the next cycle
    input wire logic [hce_core_pkg::JOB_LANES-1:0] lane_act_d_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] drop_d_i,  // lanes whose words drop then
    input wire logic [hce_pkg::LANE_IDX_W-1:0] blk_words_i,  // entries of a 64-bit block
    // Hand-over to the bank
    input wire logic [hce_core_pkg::JOB_LANES-1:0] take_i,  // lanes whose block is taken
    input wire logic [hce_core_pkg::JOB_LANES-1:0] clear_i,  // zeroize and empty, per half
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] buf_o,  // block words
    output logic [hce_core_pkg::JOB_LANES-1:0] full_o,  // block complete, per lane
    output logic [hce_core_pkg::JOB_LANES-1:0] final_o,  // it is the final block
    output logic empty_o,  // no word held
    // Parity (group BLKBUF)
    input wire hce_core_pkg::par_arm_t inj_i,  // pending injection
    output logic inj_hit0_o,  // its word0 flip applied in this cycle
    output logic inj_hit1_o,  // its word1 flip applied in this cycle
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_core_pkg::JOB_LANES-1:0] bad_o
);

  localparam int unsigned NL = hce_core_pkg::JOB_LANES;
  localparam int unsigned DEPTH = hce_pkg::MAX_RATE_LANES;
  localparam int unsigned HW = hce_core_pkg::HALF_W;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned DEPTH_W32 = 8;  // words of a SHA-224/256 block (two entries each)

  logic [   NL-1:0][          IDX_W-1:0] wr_idx_q;  // next word of each lane's block
  logic [   NL-1:0][          IDX_W-1:0] wr_idx_d;
  logic [   NL-1:0]                      full_q;
  logic [   NL-1:0]                      full_d;
  logic [   NL-1:0]                      final_q;
  logic [   NL-1:0]                      final_d;
  logic [   NL-1:0]                      started_q;  // at least one word of the block is held
  logic [   NL-1:0]                      started_d;
  logic [   NL-1:0]                      lane_open;  // lanes with room for a word
  logic [   NL-1:0]                      lane_take;  // ... and not emptied in this cycle
  logic [   NL-1:0]                      lane_rdy_d;  // word readies of the next cycle
  logic                                  word_lane;  // lane the offered word belongs to
  logic [   NL-1:0]                      word_lanes;  // lane of an offered word, as a mask
  logic                                  word_fire;  // word handshake
  logic [DEPTH-1:0][             NL-1:0] half_we;  // entry half write enables
  logic [DEPTH-1:0][hce_pkg::LANE_W-1:0] entry_d;  // entry write data
  logic [   NL-1:0]                      blk_lanes;  // lanes the offered block fills
  logic                                  blk_fire;  // block handshake
  logic [   NL-1:0]                      blk_room;  // lanes that can take a whole block

  assign word_lane = w32_i ? word_i.lane : 1'b0;
  assign word_lanes = word_valid_i ? (NL'(1) << word_lane) : '0;
  // A lane takes its block from one port: no block while a word of that lane is offered (the
  // word was promised a cycle earlier by the lane's ready).
  assign blk_lanes = w32_i ? blk_i.lanes : 2'b01;
  assign blk_room = lane_act_i & ~full_q & ~started_q & ~clear_i & ~word_lanes;
  assign blk_ready_o = (blk_lanes != '0) && ((blk_lanes & ~blk_room) == '0);
  assign blk_fire = blk_valid_i && blk_ready_o;
  assign lane_open = hce_core_pkg::buf_open(w32_i, lane_act_i, full_q);
  assign lane_take = lane_open & ~clear_i;
  assign word_fire = word_valid_i && lane_take[word_i.lane];

  // Entry write enables and data: one 64-bit entry, or two halves in SHA-224/256 format. A
  // cleared half is written with zeros (a word is never accepted into a cleared half).
  always_comb begin
    half_we = '0;
    entry_d = buf_o;
    if (blk_fire) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned h = 0; h < NL; h++) begin
          if (w32_i ? (blk_lanes[h] && (i < 2 * DEPTH_W32)) : 1'b1) begin
            half_we[i][h]        = 1'b1;
            entry_d[i][h*HW+:HW] = blk_i.data[i][h*HW+:HW];
          end
        end
      end
    end
    if (word_fire && !w32_i) begin
      half_we[wr_idx_q[0]] = '1;
      entry_d[wr_idx_q[0]] = word_i.data;
    end else if (word_fire) begin
      half_we[{wr_idx_q[word_lane][IDX_W-2:0], 1'b0}][word_lane] = 1'b1;
      half_we[{wr_idx_q[word_lane][IDX_W-2:0], 1'b1}][word_lane] = 1'b1;
      if (word_lane) begin
        entry_d[{wr_idx_q[1][IDX_W-2:0], 1'b0}][2*HW-1:HW] = word_i.data[2*HW-1:HW];
        entry_d[{wr_idx_q[1][IDX_W-2:0], 1'b1}][2*HW-1:HW] = word_i.data[HW-1:0];
      end else begin
        entry_d[{wr_idx_q[0][IDX_W-2:0], 1'b0}][HW-1:0] = word_i.data[2*HW-1:HW];
        entry_d[{wr_idx_q[0][IDX_W-2:0], 1'b1}][HW-1:0] = word_i.data[HW-1:0];
      end
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned h = 0; h < NL; h++) begin
        if (clear_i[h]) begin
          half_we[i][h]        = 1'b1;
          entry_d[i][h*HW+:HW] = '0;
        end
      end
    end
  end

  // Entry registers: datapath, written only through the enables above, each half with its
  // parity bit (of the data before an injected flip).
  logic [DEPTH-1:0][NL-1:0] par_q;
  logic [DEPTH-1:0]         hit0;
  logic [DEPTH-1:0]         hit1;
  for (genvar i = 0; i < DEPTH; i++) begin : gen_entry
    hce_core_pkg::par_hit_t inj;
    logic [hce_pkg::LANE_W-1:0] wr_d;
    logic [NL-1:0] par_d;
    logic [NL-1:0] inj_we;  // halves written with a value that the block's lane reads
    assign inj_we = (blk_fire && !w32_i && (i >= 32'(blk_words_i))) ? '0 : (half_we[i] & ~clear_i);
    assign inj = hce_core_pkg::par_hit(inj_i, hce_pkg::PAR_WORD_W'(i), inj_we);
    assign wr_d = entry_d[i] ^ inj.mask;
    assign par_d = hce_core_pkg::par_halves(entry_d[i]) ^ inj.pflip;
    assign hit0[i] = inj.hit0;
    assign hit1[i] = inj.hit1;
    always_ff @(posedge clk_i) begin
      if (half_we[i][0]) begin
        buf_o[i][HW-1:0] <= wr_d[HW-1:0];
        par_q[i][0]      <= par_d[0];
      end
    end
    always_ff @(posedge clk_i) begin
      if (half_we[i][1]) begin
        buf_o[i][2*HW-1:HW] <= wr_d[2*HW-1:HW];
        par_q[i][1]         <= par_d[1];
      end
    end
    assign bad_o[i] = hce_core_pkg::par_halves(buf_o[i]) ^ par_q[i];
  end
  assign inj_hit0_o = |hit0;
  assign inj_hit1_o = |hit1;

  // Fill state per lane.
  always_comb begin
    wr_idx_d  = wr_idx_q;
    full_d    = full_q;
    final_d   = final_q;
    started_d = started_q;
    for (int unsigned l = 0; l < NL; l++) begin
      if (take_i[l] || clear_i[l]) begin
        wr_idx_d[l]  = '0;
        full_d[l]    = 1'b0;
        final_d[l]   = 1'b0;
        started_d[l] = 1'b0;
      end else if (blk_fire && blk_lanes[l]) begin
        full_d[l]    = 1'b1;
        final_d[l]   = blk_i.msg_last[l];
        started_d[l] = 1'b1;
      end else if (word_fire && (word_lane == l[0])) begin
        wr_idx_d[l]  = wr_idx_q[l] + 1'b1;
        full_d[l]    = word_i.blk_last;
        final_d[l]   = word_i.blk_last && word_i.msg_last;
        started_d[l] = 1'b1;
      end
    end
  end

  // Word readies of the next cycle: room in the lane's half as the next cycle's collection and
  // fill state give it, or a lane whose words the core drops. A lane made ready here takes a
  // word in the next cycle whatever comes then: an abort or zeroization in that cycle drops the
  // word, and a block load of that lane waits (blk_room).
  assign lane_rdy_d = hce_core_pkg::buf_open(w32_d_i, lane_act_d_i, full_d) | drop_d_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_idx_q     <= '0;
      full_q       <= '0;
      final_q      <= '0;
      started_q    <= '0;
      lane_ready_o <= '0;
    end else begin
      wr_idx_q     <= wr_idx_d;
      full_q       <= full_d;
      final_q      <= final_d;
      started_q    <= started_d;
      lane_ready_o <= lane_rdy_d;
    end
  end

  assign full_o  = full_q;
  assign final_o = final_q;
  assign empty_o = (started_q == '0);

endmodule

`default_nettype wire
