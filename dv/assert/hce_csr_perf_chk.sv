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

  // The inputs are registered here first, so that every property reads one register stage.
  logic [NumCnt-1:0]      rd_sel_q;
  logic [NumCnt-1:0][1:0] inc_q;
  logic [       1:0]      pair_elig_q;
  logic [       1:0]      paired_q;
  logic                   live_q;  // the registers hold a cycle out of reset

  // Armed at a clock edge inside the first reset: before it, the simulator's random initial
  // values can give clock edges with rst_ni high. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit                     chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= chk_armed;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_sel_q    <= rd_sel_i;
    inc_q       <= inc_i;
    pair_elig_q <= pair_elig_i;
    paired_q    <= paired_i;
  end

  a_rd_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed) live_q |-> $onehot0(
      rd_sel_q
  ))
  else $error("hce_csr_perf_chk: counter read select is not one-hot");

  for (genvar i = 0; i < NumCnt; i++) begin : gen_inc
    a_inc_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed)
        live_q |-> (inc_q[i] != 2'd3))
    else $error("hce_csr_perf_chk: counter %0d offered three events", i);
  end

  a_paired_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !chk_armed)
                   live_q |-> ((paired_q == 2'd0 || paired_q == 2'd2) && (paired_q <= pair_elig_q)))
  else $error("hce_csr_perf_chk: pair events not in twos or above the eligible events");

endmodule

`default_nettype wire
