// Checker of a core's node stack spill and refill paths (hce_disp_spill), aclk side.
//
// Function: valid/ready rules (hce_hs_chk) on the spill words to the retire path and on the
// refill read commands; a refill read command ends its job (last set) and asks for 16 to 64
// bytes, a whole node; the lane 1 client's stream is taken only while a refill read is
// outstanding, and a refill stream's last beat only for an outstanding read; every spill node
// is W full words with last on the W-th (the retire path writes 8W bytes per command).
// Input-only; bound by dv/assert/hce_disp_bind.sv. Latency, handshakes: none.

`default_nettype none

module hce_disp_spill_chk #(
    parameter int unsigned DataWidth = 128  // read DMA stream bits
) (
    input wire logic aclk_i,
    input wire logic arst_ni,
    input wire logic a_spill_valid_o,
    input wire logic a_spill_ready_i,
    input wire logic [hce_pkg::ADDR_W-1:0] a_spill_addr_o,
    input wire hce_pkg::spill_beat_t a_spill_o,
    input wire logic a_rd_cmd_valid_o,
    input wire logic a_rd_cmd_ready_i,
    input wire hce_pkg::rd_cmd_t a_rd_cmd_o,
    input wire logic a_rd_valid_i,
    input wire logic a_rd_ready_o,
    input wire logic a_rd_last_i,
    input wire logic [4:0] out_q  // refill reads outstanding
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven; a flop rather than a test of $time, which would
  // cost a run-time call per check and evaluation. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge aclk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !arst_ni || !chk_armed;

  typedef struct packed {
    logic [hce_pkg::ADDR_W-1:0] addr;
    hce_pkg::spill_beat_t       beat;
  } spill_out_t;

  spill_out_t spill_out;

  assign spill_out.addr = a_spill_addr_o;
  assign spill_out.beat = a_spill_o;

  hce_hs_chk #(
      .Width($bits(spill_out_t))
  ) u_spill_hs (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(a_spill_valid_o),
      .ready_i(a_spill_ready_i),
      .data_i (spill_out)
  );

  hce_hs_chk #(
      .Width($bits(hce_pkg::rd_cmd_t))
  ) u_cmd_hs (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(a_rd_cmd_valid_o),
      .ready_i(a_rd_cmd_ready_i),
      .data_i (a_rd_cmd_o)
  );

  a_cmd_node :
  assert property (@(posedge aclk_i) disable iff (chk_off) a_rd_cmd_valid_o |->
      a_rd_cmd_o.last && (a_rd_cmd_o.len >= 16) && (a_rd_cmd_o.len <= 64) &&
      (a_rd_cmd_o.len[2:0] == '0))
  else
    $error(
        "refill read command not one whole node: %0d bytes, last %0d",
        a_rd_cmd_o.len,
        a_rd_cmd_o.last
    );

  a_stream_ours :
  assert property (@(posedge aclk_i) disable iff (chk_off) a_rd_ready_o |->
      a_rd_valid_i && (out_q != '0))
  else $error("lane 1 client's stream taken with no refill read outstanding");

  // Words of the spill node at the head, counted to its last.
  logic [3:0] words_q;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      words_q <= '0;
    end else if (a_spill_valid_o && a_spill_ready_i) begin
      words_q <= a_spill_o.last ? '0 : words_q + 4'd1;
    end
  end

  a_spill_node :
  assert property (@(posedge aclk_i) disable iff (chk_off) a_spill_valid_o |->
      (a_spill_o.last == (32'(words_q) + 1 == 32'(a_spill_o.len) / 8)) &&
      (32'(words_q) < 32'(a_spill_o.len) / 8))
  else
    $error(
        "spill word %0d of a node of %0d bytes: last %0d", words_q, a_spill_o.len, a_spill_o.last
    );

  // The stream's data and the burst's other fields are the read DMA checker's.
  logic unused_last;

  assign unused_last = a_rd_last_i;

endmodule

`default_nettype wire
