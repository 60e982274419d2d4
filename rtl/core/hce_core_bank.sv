// State bank of the unified hash core: 25 lanes of 64 bits, each with a parity bit.
//
// Function: lane i loads lane_d_i[i] where lane_we_i[i] is set. Its parity bit is stored in
// the same cycle: par_wr_i[i] (even parity of the written data, computed by the datapath
// beside the data; for the lanes that take a SHA-2 adder output, from the adder output on the
// parity bit's own path) where par_gen_i[i] is set, or par_d_i[i] where a lane only moves to
// another position (SHA-2 window and working-variable shifts), so that a parity error travels
// with its data. flip_i[i] inverts the stored parity of lane i (error injection) in the same
// cycle, written or not. Every lane with chk_en_i[i] set is checked against its parity each
// cycle, so a data bit that flips in any lane after its write is reported while the lane is
// in use: err_o is combinational from the registers.
// Latency: one cycle from write to lane_q_o. Handshakes: none.

`default_nettype none

module hce_core_bank (
    input  wire logic                                           clk_i,      // eclk
    input  wire logic                                           rst_ni,     // reset, active low
    // Write side
    input  wire logic [hce_pkg::LANES-1:0]                      lane_we_i,  // lane write enables
    input  wire logic [hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] lane_d_i,   // lane write data
    input  wire logic [hce_pkg::LANES-1:0]                      par_wr_i,   // parity of lane_d_i
    input  wire logic [hce_pkg::LANES-1:0]                      par_gen_i,  // store par_wr_i
    input  wire logic [hce_pkg::LANES-1:0]                      par_d_i,    // moved parity
    input  wire logic [hce_pkg::LANES-1:0]                      flip_i,     // invert stored parity
    // Read side
    output logic      [hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] lane_q_o,   // lanes
    output logic      [hce_pkg::LANES-1:0]                      par_q_o,    // parity of each lane
    // Parity check
    input  wire logic [hce_pkg::LANES-1:0]                      chk_en_i,   // lanes in use
    output logic                                                err_o,      // a used lane is bad
    output logic      [hce_pkg::LANES-1:0]                      bad_o       // lanes that are bad
);

  localparam int unsigned N = hce_pkg::LANES;

  logic [N-1:0] par_next;  // parity written into each lane
  logic [N-1:0] par_en;  // parity register enables
  logic [N-1:0] lane_bad;  // lane data and parity disagree
  logic [N-1:0] par_q;  // stored parity bits

  // Lane data registers: enabled by lane_we_i only.
  for (genvar i = 0; i < N; i++) begin : gen_lane
    always_ff @(posedge clk_i) begin
      if (lane_we_i[i]) begin
        lane_q_o[i] <= lane_d_i[i];
      end
    end
  end

  // Parity next value and enable.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      par_next[i] = (lane_we_i[i] ? (par_gen_i[i] ? par_wr_i[i] : par_d_i[i]) : par_q[i]) ^
                    flip_i[i];
      par_en[i] = lane_we_i[i] | flip_i[i];
    end
  end

  // Parity registers are reset so that an unused lane never reports an error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (par_en[i]) begin
          par_q[i] <= par_next[i];
        end
      end
    end
  end

  // Check on use.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      lane_bad[i] = (^lane_q_o[i]) ^ par_q[i];
    end
  end

  assign par_q_o = par_q;
  assign err_o   = |(lane_bad & chk_en_i);
  assign bad_o   = lane_bad & chk_en_i;

endmodule

`default_nettype wire
