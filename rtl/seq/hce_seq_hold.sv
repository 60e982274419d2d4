// Offer hold of the pass pairing: the lanes of a command or block offered to the core stay the
// same until the core takes it.
//
// Function: sel_o is pick_i while nothing is held; once an offer (offer_i) is not taken, the
// lanes offered are held and sel_o repeats them for as long as every one of those lanes still
// offers (a lane's abort withdraws its offer, and the held lanes with it).
// Latency: one register stage for the held lanes; sel_o is combinational.
// Handshakes: offer_i and ready_i are the core port's valid and ready.

`default_nettype none

module hce_seq_hold (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic [1:0] pick_i,  // lanes that may go now
    input wire logic [1:0] valid_i,  // lanes offering
    input wire logic offer_i,  // the offer is valid at the core port
    input wire logic ready_i,  // the core takes it
    output logic [1:0] sel_o  // lanes offered
);

  logic       hold_q;  // an offer was not taken
  logic [1:0] hold_sel_q;

  assign sel_o = hold_q ? (((valid_i & hold_sel_q) == hold_sel_q) ? hold_sel_q : 2'b00) : pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : hold_reg
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_sel_q <= 2'b00;
    end else begin
      hold_q     <= offer_i && !ready_i;
      hold_sel_q <= sel_o;
    end
  end

endmodule

`default_nettype wire
