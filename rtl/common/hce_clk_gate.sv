// Clock gate with a latch on the enable (integrated clock gating cell model).
//
// Function: clk_o = clk_i while the enable sampled in the low phase of clk_i is high. The
// enable (en_i or test_en_i) is captured by a latch that is transparent while clk_i is low,
// so clk_o can neither glitch nor shorten a high phase. test_en_i forces the clock on for scan.
// Latency: an en_i change at a rising edge takes effect at the next rising edge.
// Handshakes: none. Synthesis with HCE_ASAP7_MACROS maps it to the ASAP7 ICGx1 cell.

`default_nettype none

module hce_clk_gate (
    input  wire logic clk_i,      // free-running clock
    input  wire logic en_i,       // functional enable, launched from clk_i rising edges
    input  wire logic test_en_i,  // scan enable, forces clk_o on
    output logic      clk_o       // gated clock
);

`ifdef HCE_ASAP7_MACROS

  // Technology cell: ASAP7 integrated clock gate, latch on ENA and SE, positive edge.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // Enable latch, transparent while clk_i is low; holds through the high phase.
  logic gate_en_l;

  /* verilator lint_off LATCH */
  // The latch is the clock gate's intended storage element (no flop can replace it).
  always_latch begin : enable_latch
    if (!clk_i) begin
      gate_en_l = en_i | test_en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_o = clk_i & gate_en_l;

`endif

endmodule

`default_nettype wire
