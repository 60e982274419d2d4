// RAS unit: one injection command (an INJ_* register's level) from aclk to eclk.
//
// Function: the command word (its fields stable while ARM is 1, because the register ignores
// writes then) is sent through hce_cdc_hold at each change of ARM and again each time the eclk
// side comes out of its reset, so that the eclk copy follows the register as a level: after a
// reset of either domain the eclk side holds no command (it is reset with the engines, by
// either domain's reset) until the register's present one arrives. The word sent is the
// command as it is at the handshake, so a change that waits for the crossing sends the latest
// one, and a disarm followed by a new ARM reaches eclk as two words. The eclk side counts as
// up EUpCycles eclk cycles after its reset, seen in aclk through hce_sync_2ff (the crossing
// cell drops a word whose toggle reaches it earlier), and given as a_e_up_o; aclk sees every
// such reset while its period is shorter than EUpCycles eclk periods.
// Latency: a change of ARM to e_cmd_valid_o 4 to 5 eclk cycles with the crossing idle; after a
// reset of the eclk side, EUpCycles eclk cycles and 3 to 4 aclk cycles more before the send.
// Handshakes: none; a_cmd_i is a level, e_cmd_valid_o a single-cycle pulse.

`default_nettype none

module hce_ras_cmd_cdc #(
    parameter int unsigned Width = 8  // command word bits
) (
    // Bus domain
    input  wire logic             aclk_i,         // aclk
    input  wire logic             arst_ni,        // aclk reset
    input  wire logic [Width-1:0] a_cmd_i,        // the register's command word
    input  wire logic             a_armed_i,      // its ARM bit
    output logic                  a_e_up_o,       // the eclk side seen up after its reset
    // Engine domain
    input  wire logic             eclk_i,         // eclk
    input  wire logic             erst_ni,        // eclk side reset (either domain's reset)
    output logic                  e_cmd_valid_o,  // pulse: a command word arrived
    output logic      [Width-1:0] e_cmd_o         // the last command word, zero after reset
);

  // Eclk cycles after the eclk side's reset before a word is sent: at least the destination
  // start-up of hce_cdc_hold (three cycles), during which it takes a toggle without a word.
  localparam int unsigned EUpCycles = 3;

  if (Width < 1) begin : gen_width_check
    $error("hce_ras_cmd_cdc: Width must be at least 1, got %0d", Width);
  end

  // ---------------------------------------------------------------------------------------------
  // Eclk side up after its reset, seen in aclk
  // ---------------------------------------------------------------------------------------------
  logic [EUpCycles-1:0] e_up_q;  // shift register of ones after the eclk side's reset
  logic                 a_e_up;  // e_up_q's last stage, synchronized
  logic                 a_e_up_q;  // a_e_up of the previous aclk cycle
  logic                 a_e_restart;  // the eclk side has come out of a reset

  always_ff @(posedge eclk_i or negedge erst_ni) begin : e_up_reg
    if (!erst_ni) begin
      e_up_q <= '0;
    end else begin
      e_up_q <= {e_up_q[EUpCycles-2:0], 1'b1};
    end
  end

  hce_sync_2ff #(
      .Width(1)
  ) u_up_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .d_i   (e_up_q[EUpCycles-1]),
      .q_o   (a_e_up)
  );

  assign a_e_restart = a_e_up && !a_e_up_q;
  assign a_e_up_o    = a_e_up;

  // ---------------------------------------------------------------------------------------------
  // Send on each change of ARM and on each restart of the eclk side
  // ---------------------------------------------------------------------------------------------
  logic a_armed_q;  // ARM of the previous aclk cycle
  logic a_cmd_pend_q;  // a word to send
  logic a_cmd_new;  // a change of ARM or a restart of the eclk side
  logic a_cmd_ready;
  logic a_cmd_take;

  assign a_cmd_new  = (a_armed_i != a_armed_q) || a_e_restart;
  assign a_cmd_take = a_cmd_pend_q && a_cmd_ready;

  always_ff @(posedge aclk_i or negedge arst_ni) begin : a_cmd_regs
    if (!arst_ni) begin
      a_armed_q    <= 1'b0;
      a_e_up_q     <= 1'b0;
      a_cmd_pend_q <= 1'b0;
    end else begin
      a_armed_q <= a_armed_i;
      a_e_up_q  <= a_e_up;
      if (a_cmd_new || a_cmd_take) begin
        a_cmd_pend_q <= a_cmd_new;
      end
    end
  end

  hce_cdc_hold #(
      .Width     (Width),
      .ClearOnAck(1'b0)
  ) u_cmd_hold (
      .src_clk_i  (aclk_i),
      .src_rst_ni (arst_ni),
      .src_valid_i(a_cmd_pend_q),
      .src_ready_o(a_cmd_ready),
      .src_data_i (a_cmd_i),
      .src_ack_o  (),
      .dst_clk_i  (eclk_i),
      .dst_rst_ni (erst_ni),
      .dst_clr_i  (1'b0),
      .dst_valid_o(e_cmd_valid_o),
      .dst_data_o (e_cmd_o)
  );

endmodule

`default_nettype wire
