// Performance counter checker, bound to hce_csr_perf.
//
// Function: the read select of the counters is one-hot or zero; no counter is offered more
// than two events in a cycle; the dispatcher's pair events come in twos and never exceed its
// eligible-job events.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_csr_perf_chk #(
    parameter int unsigned NumCnt = 17
) (
    input wire logic                   clk_i,
    input wire logic                   rst_ni,
    input wire logic [NumCnt-1:0]      rd_sel_i,     // counter read select
    input wire logic [NumCnt-1:0][1:0] inc_i,        // events per counter, registered
    input wire logic [       1:0]      pair_elig_i,  // dispatcher: pairable jobs issued
    input wire logic [       1:0]      paired_i      // dispatcher: jobs issued as a pair
);

  a_rd_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_sel_i))
  else $error("hce_csr_perf_chk: counter read select is not one-hot");

  for (genvar i = 0; i < NumCnt; i++) begin : gen_inc
    a_inc_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inc_i[i] != 2'd3)
    else $error("hce_csr_perf_chk: counter %0d offered three events", i);
  end

  a_paired_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (paired_i == 2'd0 || paired_i == 2'd2) && (paired_i <= pair_elig_i))
  else $error("hce_csr_perf_chk: pair events not in twos or above the eligible events");

endmodule

`default_nettype wire
