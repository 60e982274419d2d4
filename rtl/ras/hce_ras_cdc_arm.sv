// RAS unit: the eclk side of an injection command's ARM level.
//
// Function: synchronizes the aclk ARM level (hce_sync_2ff), registers it and gives its rising
// edge, at which the command's fields (static in aclk while ARM is 1) are sampled settled.
// Latency: ARM to the rising-edge pulse 2 to 3 eclk cycles; armed_o one cycle after the pulse
// rises with it. Handshakes: none (level in, pulse and level out).

`default_nettype none

module hce_ras_cdc_arm (
    input  wire logic eclk_i,    // eclk
    input  wire logic erst_ni,   // eclk reset
    input  wire logic a_arm_i,   // ARM (aclk level)
    output logic      e_sync_o,  // ARM synchronized to eclk
    output logic      e_rise_o,  // pulse: the synchronized ARM rose
    output logic      e_armed_o  // the synchronized ARM, registered
);

  logic e_armed_q;

  hce_sync_2ff #(
      .Width(1)
  ) u_arm_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_arm_i),
      .q_o   (e_sync_o)
  );

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_arm_reg
    if (!erst_ni) begin
      e_armed_q <= 1'b0;
    end else begin
      e_armed_q <= e_sync_o;
    end
  end

  assign e_rise_o  = e_sync_o && !e_armed_q;
  assign e_armed_o = e_armed_q;

endmodule

`default_nettype wire
