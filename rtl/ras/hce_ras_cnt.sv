// RAS unit: the event counters.
//
// Function: per SECDED RAM a CORR and an UNCORR count, a parity count, an AXI response count and
// a time-out count, 16 bits each, saturating; each counts every event of its kind in a cycle
// (several inputs may count at once). clear_i (RAS_CTRL.CNT_CLEAR) clears every counter; the
// events of that cycle are lost to the counters. thresh_hit_o[r]: RAM r's CORR count reaches
// thresh_i (CORR_THRESH, 0 off) in this cycle's update.
// Latency: a count is visible the cycle after its event. Handshakes: none.

`default_nettype none

module hce_ras_cnt #(
    parameter int unsigned NumInc = 11,  // event inputs counted
    // Derived: counter slots (the RAMs' CORR and UNCORR, parity, AXI, time-out)
    localparam int unsigned NumRams = hce_pkg::RAS_NUM_RAMS,
    localparam int unsigned NumCnt = 2 * NumRams + 3
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    input wire logic [NumInc-1:0] inc_valid_i,  // event this cycle
    input wire hce_pkg::ras_err_word_t [NumInc-1:0] inc_err_i,  // its error word
    input wire logic clear_i,  // CNT_CLEAR
    input wire logic [hce_pkg::RAS_CNT_W-1:0] thresh_i,  // CORR_THRESH
    output logic [NumCnt-1:0][hce_pkg::RAS_CNT_W-1:0] cnt_o,  // counters
    output logic [NumRams-1:0] thresh_hit_o  // threshold reached
);

  import hce_pkg::*;

  localparam int unsigned CntPar = 2 * NumRams;
  localparam int unsigned CntAxi = CntPar + 1;
  localparam int unsigned CntTo = CntAxi + 1;
  localparam int unsigned IncW = $clog2(NumInc + 1);

  if (NumInc < 1) begin : gen_inc_check
    $error("hce_ras_cnt: NumInc must be at least 1");
  end

  logic          [NumCnt-1:0][     IncW-1:0] cnt_inc;  // events counted in each slot this cycle
  logic          [NumCnt-1:0][RAS_CNT_W-1:0] cnt_q;
  logic          [NumInc-1:0]                inc_valid;
  ras_err_word_t [NumInc-1:0]                inc_err;

  assign inc_valid = inc_valid_i;
  assign inc_err   = inc_err_i;

  always_comb begin : cnt_route
    cnt_inc = '0;
    for (int unsigned i = 0; i < NumInc; i++) begin
      for (int unsigned r = 0; r < NumRams; r++) begin
        if (inc_valid[i] && inc_err[i].src == ras_src_e'(r + 1)) begin
          if (inc_err[i].cls == RAS_CLASS_CORR) begin
            cnt_inc[2*r] = cnt_inc[2*r] + IncW'(1);
          end
          if (inc_err[i].cls == RAS_CLASS_UNCORR) begin
            cnt_inc[2*r+1] = cnt_inc[2*r+1] + IncW'(1);
          end
        end
      end
      if (inc_valid[i] && inc_err[i].cls == RAS_CLASS_PARITY) begin
        cnt_inc[CntPar] = cnt_inc[CntPar] + IncW'(1);
      end
      if (inc_valid[i] && (inc_err[i].cls == RAS_CLASS_SLVERR ||
                           inc_err[i].cls == RAS_CLASS_DECERR)) begin
        cnt_inc[CntAxi] = cnt_inc[CntAxi] + IncW'(1);
      end
      if (inc_valid[i] && inc_err[i].cls == RAS_CLASS_TIMEOUT) begin
        cnt_inc[CntTo] = cnt_inc[CntTo] + IncW'(1);
      end
    end
  end

  for (genvar k = 0; k < NumCnt; k++) begin : gen_cnt
    logic [RAS_CNT_W:0] sum;

    assign sum = (RAS_CNT_W + 1)'(cnt_q[k]) + (RAS_CNT_W + 1)'(cnt_inc[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
      if (!rst_ni) begin
        cnt_q[k] <= '0;
      end else if (clear_i) begin
        cnt_q[k] <= '0;
      end else if (cnt_inc[k] != '0) begin
        cnt_q[k] <= sum[RAS_CNT_W] ? '1 : sum[RAS_CNT_W-1:0];
      end
    end
  end

  // A CORR count reaching the threshold (compared with the count it is being set to).
  for (genvar r = 0; r < NumRams; r++) begin : gen_thresh
    logic [RAS_CNT_W:0] next;

    assign next = (RAS_CNT_W + 1)'(cnt_q[2*r]) + (RAS_CNT_W + 1)'(cnt_inc[2*r]);
    assign thresh_hit_o[r] = !clear_i && (cnt_inc[2*r] != '0) &&
                                (thresh_i != '0) &&
                                (next >= (RAS_CNT_W + 1)'(thresh_i));
  end

  assign cnt_o = cnt_q;

endmodule

`default_nettype wire
