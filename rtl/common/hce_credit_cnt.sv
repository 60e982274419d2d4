// Credit counter.
//
// Function: counts free credits, starting at MaxCredits out of reset. take_i uses one credit,
// give_i returns one; both in one cycle leave the count unchanged. A take without a credit or
// a give past MaxCredits is a protocol error (flagged by the bound checker); the count then
// saturates instead of wrapping.
// Latency: count_o and avail_o change on the edge after take_i or give_i.
// Handshakes: none.

`default_nettype none

module hce_credit_cnt #(
    parameter int unsigned MaxCredits = 4,  // credits out of reset
    // Derived: count width.
    localparam int unsigned CountW = unsigned'($clog2(MaxCredits + 1))
) (
    input  wire logic              clk_i,    // clock
    input  wire logic              rst_ni,   // reset, active low, asynchronous
    input  wire logic              take_i,   // use one credit
    input  wire logic              give_i,   // return one credit
    output logic                   avail_o,  // at least one credit free
    output logic      [CountW-1:0] count_o   // credits free
);

  if (MaxCredits < 1) begin : gen_max_check
    $error("hce_credit_cnt: MaxCredits must be at least 1");
  end

  localparam logic [CountW-1:0] FullCount = CountW'(MaxCredits);

  logic [CountW-1:0] credit_count_q;
  logic [CountW-1:0] credit_count_d;
  logic              credit_count_en;

  // Next count: one step down on a take alone, one step up on a give alone.
  always_comb begin : count_next
    credit_count_d  = credit_count_q;
    credit_count_en = 1'b0;
    if (take_i && !give_i && (credit_count_q != '0)) begin
      credit_count_d  = credit_count_q - 1'b1;
      credit_count_en = 1'b1;
    end else if (give_i && !take_i && (credit_count_q != FullCount)) begin
      credit_count_d  = credit_count_q + 1'b1;
      credit_count_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : count_reg
    if (!rst_ni) begin
      credit_count_q <= FullCount;
    end else if (credit_count_en) begin
      credit_count_q <= credit_count_d;
    end
  end

  assign count_o = credit_count_q;
  assign avail_o = (credit_count_q != '0);

endmodule

`default_nettype wire
