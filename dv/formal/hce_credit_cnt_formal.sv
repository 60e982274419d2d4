// Formal wrapper of hce_credit_cnt: the cell's contract (doc/common.rst, "hce_credit_cnt").
//
// Function: drives the counter from free take and give inputs (reset after the first cycle)
// and checks, in every cycle out of reset, the count against a model written from the
// contract: MaxCredits after reset, one less after a take alone, one more after a give alone,
// unchanged after both or neither, and unchanged (saturated) after a take with none free or a
// give with all free, which are the user's protocol errors; so the count never leaves
// 0 .. MaxCredits and every take and give is accounted for. avail_o is "count not zero".
// Formal proofs only (dv/formal/credit_cnt.sby).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_credit_cnt_formal #(
    parameter int unsigned MaxCredits = 4,  // credits out of reset
    // Derived: count width.
    localparam int unsigned CountW = unsigned'($clog2(MaxCredits + 1))
) (
    input wire logic clk_i,   // clock
    input wire logic rst_ni,  // reset, active low (low in the first cycle)
    input wire logic take_i,  // use one credit
    input wire logic give_i   // return one credit
);

  localparam logic [CountW-1:0] FullCount = CountW'(MaxCredits);

  logic              avail;
  logic [CountW-1:0] count;

  hce_credit_cnt #(
      .MaxCredits(MaxCredits)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail),
      .count_o(count)
  );

  logic f_on;

  hce_formal_init u_init (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .on_o  (f_on)
  );

  // Credits free, from the contract.
  logic [CountW-1:0] f_count_q;
  logic [CountW-1:0] f_count_d;

  always_comb begin : count_next
    f_count_d = f_count_q;
    if (take_i && !give_i && (f_count_q != '0)) begin
      f_count_d = f_count_q - 1'b1;
    end else if (give_i && !take_i && (f_count_q != FullCount)) begin
      f_count_d = f_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : count_reg
    if (!rst_ni) begin
      f_count_q <= FullCount;
    end else begin
      f_count_q <= f_count_d;
    end
  end

  a_count :
  assert property (@(posedge clk_i) !f_on || (count == f_count_q));
  a_range :
  assert property (@(posedge clk_i) !f_on || (count <= FullCount));
  a_avail :
  assert property (@(posedge clk_i) !f_on || (avail == (count != '0)));

endmodule

`default_nettype wire
