// Load port done report checker, bound to hce_keys_intake.
//
// Function: key_done_o is a one-cycle pulse, given only for a load port operation taken and not
// yet reported, and the port takes no operation while one is owed its report (key_ready_o low
// from the handshake until the done report; integration guide, "Key port"). Every operation
// taken gets its report, also one in flight at a reset of the engine domain (key store
// specification, "Operations"): an owed report is cleared only by key_done_o, and the engine
// side, once seen not ready, reports within a few cycles. The CSR path's reports (csr_done_o)
// are not the port's and are not counted.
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

  // Cycles from the engine side seen not ready to the report of an operation in flight: the
  // intake reports in the cycle after it sees the level, and the pulse is registered.
  localparam int unsigned ResetReportCycles = 2;

  logic       take;
  logic       owed_q;  // a port operation taken and not yet reported
  logic       done_q;  // key_done_o in the cycle before
  logic [1:0] unready_q;  // cycles an owed report has waited with the engine side not ready

  assign take = key_valid_i && key_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= 1'b0;
      done_q    <= 1'b0;
      unready_q <= '0;
    end else begin
      owed_q <= take || (owed_q && !key_done_o);
      done_q <= key_done_o;
      unready_q <= (owed_q && !key_done_o && !e_ready_i && (unready_q != '1)) ?
          unready_q + 2'd1 : '0;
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

  a_key_ready_owed :
  assert property (@(posedge clk_i) disable iff (chk_off) owed_q && !key_done_o |-> !key_ready_o)
  else $error("key_ready_o high while a load port operation is owed its done report");

  a_key_reset_report :
  assert property (@(posedge clk_i) disable iff (chk_off) unready_q <= 2'(ResetReportCycles))
  else $error("load port operation in flight at an engine-side reset without a done report");

  c_key_reset_report :
  cover property (@(posedge clk_i) disable iff (chk_off) owed_q && !e_ready_i && key_done_o);

  c_key_done :
  cover property (@(posedge clk_i) disable iff (chk_off) key_done_o);

endmodule

`default_nettype wire
