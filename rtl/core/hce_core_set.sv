// Second SHA-2 chaining register set of the unified hash core.
//
// Function: holds the initial chaining value H0..H7 of the next pass (or of a job lane that
// joins the running pass) while the chaining registers still belong to the previous pass. Each
// 32-bit half of the eight words is written on its own (SHA-224/256 job lane l in half l; both
// halves in 64-bit modes): iv_we_i loads the IV table's words, mid_we_i the sequencer's
// one-cycle midstate, wr_we_i one restore word at wr_idx_i, ch_we_i the chaining registers'
// words (a finished lane's state moves here, to be offered, in the cycle its half of the
// chaining registers takes the set's value for the next job). A block start reads the set for
// the halves that start a new pass.
// zero_i[h] clears half h of every word (an abort of its lane, or a zeroization), so that no
// secret stays behind. The fill state (which halves hold a value) is kept by the sequencer.
// Latency: set_o one cycle after a write. Handshakes: none.

`default_nettype none

module hce_core_set (
    input wire logic clk_i,  // eclk
    // Writes, at most one source per half and cycle (the sequencer's fill decode)
    input wire logic [hce_core_pkg::JOB_LANES-1:0] iv_we_i,  // halves taking iv_i
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] iv_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] mid_we_i,  // halves taking mid_i
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] mid_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] wr_we_i,  // halves of word wr_idx_i
    input wire logic [hce_pkg::LANE_IDX_W-1:0] wr_idx_i,  // restore word index 0..7
    input wire logic [hce_pkg::LANE_W-1:0] wr_data_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] ch_we_i,  // halves taking ch_i
    input wire logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] ch_i,
    input wire logic [hce_core_pkg::JOB_LANES-1:0] zero_i,  // clear these halves
    // State
    output logic [hce_core_pkg::CHAIN_WORDS-1:0][hce_pkg::LANE_W-1:0] set_o
);

  import hce_core_pkg::*;

  localparam int unsigned HW = HALF_W;

  logic [CHAIN_WORDS-1:0][JOB_LANES-1:0]         half_we;
  logic [CHAIN_WORDS-1:0][JOB_LANES-1:0][HW-1:0] half_d;

  // Write decode per word and half; zeroization wins over every source.
  always_comb begin
    for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
      for (int unsigned h = 0; h < JOB_LANES; h++) begin
        half_we[k][h] = 1'b0;
        half_d[k][h]  = '0;
        if (zero_i[h]) begin
          half_we[k][h] = 1'b1;
        end else if (ch_we_i[h]) begin
          half_we[k][h] = 1'b1;
          half_d[k][h]  = ch_i[k][h*HW+:HW];
        end else if (iv_we_i[h]) begin
          half_we[k][h] = 1'b1;
          half_d[k][h]  = iv_i[k][h*HW+:HW];
        end else if (mid_we_i[h]) begin
          half_we[k][h] = 1'b1;
          half_d[k][h]  = mid_i[k][h*HW+:HW];
        end else if (wr_we_i[h] && (wr_idx_i == hce_pkg::LANE_IDX_W'(k))) begin
          half_we[k][h] = 1'b1;
          half_d[k][h]  = wr_data_i[h*HW+:HW];
        end
      end
    end
  end

  // Datapath registers, written only through the enables above.
  for (genvar k = 0; k < CHAIN_WORDS; k++) begin : gen_word
    for (genvar h = 0; h < JOB_LANES; h++) begin : gen_half
      always_ff @(posedge clk_i) begin
        if (half_we[k][h]) begin
          set_o[k][h*HW+:HW] <= half_d[k][h];
        end
      end
    end
  end

endmodule

`default_nettype wire
