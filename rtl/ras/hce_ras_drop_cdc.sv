// RAS unit: the count of dropped engine-side reports, from eclk to aclk.
//
// Function: each of NumIn eclk drop strobes (at most one drop per strobe and eclk cycle) steps
// its own RAS_DROP_CNT_W-bit counter, which wraps and is held Gray-coded in a flop; the Gray
// value crosses through hce_sync_2ff and is registered in binary in aclk. Every aclk cycle the
// cell gives the drops since the previous sample, the difference of two samples modulo
// 2^RAS_DROP_CNT_W, summed over the strobes: aclk never resets or clears the counters, so a
// clear of OVF_COUNT takes nothing from them. A reset of the eclk side returns its counters
// to zero, many bits at once: while aclk does not see that side up (a_e_up_i, from
// hce_ras_cmd_cdc) and in its first cycle up, no sample is counted and the base of the next
// difference is zero, so a disturbed sample is never counted and a drop after that reset is;
// drops that the reset finds not yet sampled are lost. Two samples differ by at most the eclk
// edges of one aclk period plus one, so the count is exact while eclk runs at most
// 2^RAS_DROP_CNT_W - 2 times faster than aclk and aclk sees every reset of the eclk side.
// Latency: a drop to a_drops_o 4 to 5 aclk cycles after its eclk edge.
// Handshakes: none; e_drop_i are single-cycle strobes, a_drops_o a count per cycle.

`default_nettype none

module hce_ras_drop_cdc #(
    parameter int unsigned NumIn = 1  // drop strobes, one counter each
) (
    // Bus domain
    input  wire logic                       aclk_i,     // aclk
    input  wire logic                       arst_ni,    // aclk reset
    input  wire logic                       a_e_up_i,   // eclk side seen up
    output hce_pkg::ras_drops_t             a_drops_o,  // drops this cycle
    // Engine domain
    input  wire logic                       eclk_i,     // eclk
    input  wire logic                       erst_ni,    // eclk side reset
    input  wire logic           [NumIn-1:0] e_drop_i    // pulses: a report dropped
);

  import hce_pkg::*;

  localparam int unsigned CntW = RAS_DROP_CNT_W;
  localparam int unsigned SampleMax = (1 << CntW) - 1;  // largest difference of two samples

  if (NumIn < 1 || NumIn * SampleMax >= (1 << RAS_DROP_W)) begin : gen_num_in_check
    $error(
        "hce_ras_drop_cdc: NumIn must be 1 to %0d, got %0d",
        ((1 << RAS_DROP_W) - 1) / SampleMax,
        NumIn
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Eclk: one counter per strobe, binary and its Gray code, both flops, so that the crossing
  // sees one bit change per step and never a glitch
  // ---------------------------------------------------------------------------------------------
  logic [NumIn-1:0][CntW-1:0] e_bin_q;
  logic [NumIn-1:0][CntW-1:0] e_gray_q;
  logic [NumIn-1:0][CntW-1:0] a_gray;  // synchronized Gray counts
  logic [NumIn-1:0][CntW-1:0] a_bin_q;  // their binary values, one aclk cycle later
  logic [NumIn-1:0][CntW-1:0] a_base_q;  // the previous sample
  logic [NumIn-1:0][CntW-1:0] a_diff;  // drops since the previous sample

  for (genvar i = 0; i < NumIn; i++) begin : gen_cnt
    logic [CntW-1:0] e_bin_d;
    logic [CntW-1:0] a_bin_d;

    assign e_bin_d = e_bin_q[i] + CntW'(1);

    always_ff @(posedge eclk_i or negedge erst_ni) begin : e_cnt_regs
      if (!erst_ni) begin
        e_bin_q[i]  <= '0;
        e_gray_q[i] <= '0;
      end else if (e_drop_i[i]) begin
        e_bin_q[i]  <= e_bin_d;
        e_gray_q[i] <= e_bin_d ^ (e_bin_d >> 1);
      end
    end

    hce_sync_2ff #(
        .Width(CntW)
    ) u_cnt_sync (
        .clk_i (aclk_i),
        .rst_ni(arst_ni),
        .d_i   (e_gray_q[i]),
        .q_o   (a_gray[i])
    );

    // Gray to binary: bit b is the XOR of the Gray bits b and above.
    always_comb begin : a_gray_decode
      a_bin_d[CntW-1] = a_gray[i][CntW-1];
      for (int b = CntW - 2; b >= 0; b--) begin
        a_bin_d[b] = a_bin_d[b+1] ^ a_gray[i][b];
      end
    end

    always_ff @(posedge aclk_i or negedge arst_ni) begin : a_sample_reg
      if (!arst_ni) begin
        a_bin_q[i] <= '0;
      end else begin
        a_bin_q[i] <= a_bin_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Aclk: the difference of two samples, taken from the second cycle in which the eclk side is
  // seen up; until then the base is zero, the counters' reset value. A sample reaches a_bin_q
  // one aclk cycle after the up level sampled with it reaches a_e_up_i, so a sample that a
  // reset disturbed (taken as the counters return to zero) is never counted, and the first
  // sample counted was taken with the up level high, after that reset had ended.
  // ---------------------------------------------------------------------------------------------
  logic                  a_e_up_q;  // a_e_up_i of the previous cycle
  logic                  a_count_on;  // samples are counted
  logic [RAS_DROP_W-1:0] a_sum;

  assign a_count_on = a_e_up_i && a_e_up_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_up_reg
    if (!arst_ni) begin
      a_e_up_q <= 1'b0;
    end else begin
      a_e_up_q <= a_e_up_i;
    end
  end

  for (genvar i = 0; i < NumIn; i++) begin : gen_diff
    assign a_diff[i] = a_count_on ? (a_bin_q[i] - a_base_q[i]) : '0;

    always_ff @(posedge aclk_i or negedge arst_ni) begin : a_base_reg
      if (!arst_ni) begin
        a_base_q[i] <= '0;
      end else begin
        a_base_q[i] <= a_count_on ? a_bin_q[i] : '0;
      end
    end
  end

  always_comb begin : a_diff_sum
    a_sum = '0;
    for (int unsigned i = 0; i < NumIn; i++) begin
      a_sum = a_sum + RAS_DROP_W'(a_diff[i]);
    end
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_drops_reg
    if (!arst_ni) begin
      a_drops_o <= '0;
    end else begin
      a_drops_o <= a_sum;
    end
  end

endmodule

`default_nettype wire
