// Checker of a dispatcher retire path's write DMA and completion ports.
//
// Function: valid/ready rules (hce_hs_chk) on the write command, write source and completion
// ports; the bytes sent on the write source port after a write command equal that command's
// length exactly (every beat but the last full, the last marked, nothing before the command);
// a completion with a status other than ST_OK reports 0 output bytes. Written from the port
// comments of hce_disp_retire, the write DMA's packed-stream rule and the programming model's
// completion record. Input-only; bound by dv/assert/hce_disp_bind.sv. Latency, handshakes:
// none.

`default_nettype none

module hce_disp_retire_chk (
    input wire logic                                        clk_i,           // aclk
    input wire logic                                        rst_ni,          // reset, active low
    // Write DMA command and source port
    input wire logic                                        wr_cmd_valid_i,
    input wire logic                                        wr_cmd_ready_i,
    input wire hce_pkg::wr_cmd_t                            wr_cmd_i,
    input wire logic                                        wr_src_valid_i,
    input wire logic                                        wr_src_ready_i,
    input wire logic             [    hce_pkg::EBEAT_W-1:0] wr_src_data_i,
    input wire logic             [hce_pkg::EKEEP_CNT_W-1:0] wr_src_keep_i,
    input wire logic                                        wr_src_last_i,
    // Completion request
    input wire logic                                        cpl_valid_i,
    input wire logic                                        cpl_ready_i,
    input wire hce_pkg::status_e                            cpl_status_i,
    input wire logic             [      hce_pkg::LEN_W-1:0] cpl_out_bytes_i
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  import hce_pkg::*;

  localparam int unsigned SrcW = EBEAT_W + EKEEP_CNT_W + 1;

  hce_hs_chk #(
      .Width($bits(wr_cmd_t))
  ) u_cmd_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_cmd_valid_i),
      .ready_i(wr_cmd_ready_i),
      .data_i (wr_cmd_i)
  );

  hce_hs_chk #(
      .Width(SrcW)
  ) u_src_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_src_valid_i),
      .ready_i(wr_src_ready_i),
      .data_i ({wr_src_data_i, wr_src_keep_i, wr_src_last_i})
  );

  hce_hs_chk #(
      .Width($bits(status_e) + LEN_W)
  ) u_cpl_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cpl_valid_i),
      .ready_i(cpl_ready_i),
      .data_i ({cpl_status_i, cpl_out_bytes_i})
  );

  // Byte count of the command in progress. The retire path issues a command and then sends
  // its bytes; it issues the next command only after the last byte of the one before.
  logic             open_q;  // a command was accepted and its last byte not yet sent
  logic [LEN_W-1:0] left_q;  // bytes of that command still to come
  logic             cmd_fire;
  logic             src_fire;

  assign cmd_fire = wr_cmd_valid_i && wr_cmd_ready_i;
  assign src_fire = wr_src_valid_i && wr_src_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      left_q <= '0;
    end else if (cmd_fire) begin
      open_q <= 1'b1;
      left_q <= wr_cmd_i.len;
    end else if (src_fire) begin
      open_q <= !wr_src_last_i;
      left_q <= left_q - LEN_W'(wr_src_keep_i);
    end
  end

  a_no_cmd_while_open :
  assert property (@(posedge clk_i) disable iff (chk_off) cmd_fire |-> !open_q)
  else $error("write command issued before the last byte of the one before");

  a_src_after_cmd :
  assert property (@(posedge clk_i) disable iff (chk_off) wr_src_valid_i |-> open_q)
  else $error("write source beat without an open command");

  a_keep_range :
  assert property (@(posedge clk_i) disable iff (chk_off)
      wr_src_valid_i |-> (wr_src_keep_i != '0) &&
                         (wr_src_keep_i <= EKEEP_CNT_W'(EBEAT_BYTES)))
  else $error("write source beat keep %0d out of range", wr_src_keep_i);

  a_full_unless_last :
  assert property (@(posedge clk_i) disable iff (chk_off)
      wr_src_valid_i && !wr_src_last_i |-> wr_src_keep_i == EKEEP_CNT_W'(EBEAT_BYTES))
  else $error("write source beat of %0d bytes before the last", wr_src_keep_i);

  a_last_at_length :
  assert property (@(posedge clk_i) disable iff (chk_off)
      wr_src_valid_i |-> (wr_src_last_i == (LEN_W'(wr_src_keep_i) == left_q)))
  else
    $error(
        "write source last %0d with keep %0d and %0d bytes left",
        wr_src_last_i,
        wr_src_keep_i,
        left_q
    );

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (chk_off)
      wr_src_valid_i |-> LEN_W'(wr_src_keep_i) <= left_q)
  else $error("write source beat of %0d bytes with %0d left", wr_src_keep_i, left_q);

  a_error_no_bytes :
  assert property (@(posedge clk_i) disable iff (chk_off)
      cpl_valid_i && (cpl_status_i != ST_OK) |-> cpl_out_bytes_i == '0)
  else $error("completion status %0h with %0d output bytes", cpl_status_i, cpl_out_bytes_i);

  // The data bytes are checked by the digest scoreboards, not here.
  logic unused_data;
  assign unused_data = ^wr_src_data_i;

endmodule

`default_nettype wire
