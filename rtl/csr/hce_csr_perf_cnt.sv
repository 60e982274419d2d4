// One performance counter: Width bits, saturating, incremented by 0, 1 or 2 per cycle.
//
// Function: value_o counts inc_i while it is not all ones and holds there (saturates); clear_i
// sets it to 0 and wins over an increment in the same cycle. The +1 and +2 sums come from
// parallel-prefix incrementers (the +2 one increments bits Width-1:1), so a 48-bit counter is
// a few gate levels deep at the aclk period.
// Latency: inc_i to value_o 1 cycle. Handshakes: none.

`default_nettype none

module hce_csr_perf_cnt #(
    parameter int unsigned Width = 48  // counter bits, 2 or more
) (
    input  wire logic             clk_i,    // aclk
    input  wire logic             rst_ni,   // aclk reset
    input  wire logic             clear_i,  // PERF_CTRL.CLEAR pulse
    input  wire logic [      1:0] inc_i,    // events this cycle, 0 to 2
    output logic      [Width-1:0] value_o   // counter
);

  if (Width < 3) begin : gen_width_check
    $error("hce_csr_perf_cnt: Width must be at least 3");
  end

  logic [Width-1:0] cnt_q;
  logic [Width-1:0] sum_one;  // cnt_q + 1
  logic             full_one;  // cnt_q is all ones
  logic [Width-1:1] sum_two_hi;  // bits Width-1:1 of cnt_q + 2
  logic             full_two;  // cnt_q + 2 would pass all ones
  logic [Width-1:0] cnt_d;

  hce_inc_prefix #(
      .Width(Width)
  ) u_inc_one (
      .a_i    (cnt_q),
      .sum_o  (sum_one),
      .carry_o(full_one)
  );

  hce_inc_prefix #(
      .Width(Width - 1)
  ) u_inc_two (
      .a_i    (cnt_q[Width-1:1]),
      .sum_o  (sum_two_hi),
      .carry_o(full_two)
  );

  always_comb begin : cnt_next
    unique case (inc_i)
      2'd1:    cnt_d = full_one ? cnt_q : sum_one;
      2'd2:    cnt_d = full_two ? '1 : {sum_two_hi, cnt_q[0]};
      default: cnt_d = cnt_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_regs
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (clear_i) begin
      cnt_q <= '0;
    end else if (inc_i != 2'd0) begin
      cnt_q <= cnt_d;
    end
  end

  assign value_o = cnt_q;

endmodule

`default_nettype wire
