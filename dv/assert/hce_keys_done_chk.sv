// Load port done report checker, bound to hce_keys_intake.
//
// Function: key_done_o is a one-cycle pulse, given only for a load port operation taken and not
// yet reported, and the port takes no operation while one is owed its report (key_ready_o low
// from the handshake until the done report; integration guide, "Key port"). An operation in
// flight while the engine side is not ready (its reset or zero fill) is dropped without a
// report (key store specification, "Intake and crossing"): the owed operation is then
// forgotten. The CSR path's reports (csr_done_o) are not the port's and are not counted.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_keys_done_chk (
    input wire logic clk_i,        // aclk
    input wire logic rst_ni,       // aclk reset, active low
    input wire logic key_valid_i,  // load port valid
    input wire logic key_ready_o,  // load port ready
    input wire logic key_done_o,   // done report pulse
    input wire logic e_ready_i     // engine side ready, synchronized to aclk
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  logic take;
  logic owed_q;  // a port operation taken and not yet reported
  logic done_q;  // key_done_o in the cycle before

  assign take = key_valid_i && key_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      owed_q <= take || (owed_q && !key_done_o && e_ready_i);
      done_q <= key_done_o;
    end
  end

  a_key_done_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) key_done_o |-> owed_q && !done_q)
  else
    $error(
        "%s",
        $sampled(
            done_q
        ) ? "key_done_o high for more than one cycle" :
            "key_done_o without a load port operation owed its report"
    );

  a_key_one_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) take |-> !owed_q || key_done_o)
  else $error("load port operation taken while the previous one is owed its done report");

  c_key_done :
  cover property (@(posedge clk_i) disable iff (chk_off) key_done_o);

endmodule

`default_nettype wire
