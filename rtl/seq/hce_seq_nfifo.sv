// Node FIFO of the chain and tree sequencer: the leaf pairs' parents of a SHA-256 tree job that
// runs in both lanes, from lane 1 (which hashes the leaf pairs) to lane 0 (which reduces them).
//
// Function: a FIFO of Depth values of up to 32 bytes (a SHA-256 node), written whole from lane
// 1's value register and read as a pair: the oldest value in bytes 0 to 31 of pair_o and the
// next in bytes 32 to 63; a pop takes one value (a carried last node) or two (a pair).
// Latency: a push or pop takes effect at the next edge; the read is combinational.
// Handshakes: none: push_i only with room_o high, pop_i only with enough values held (the step
// controls check both before they start the pass that pushes or the patch that pops).

`default_nettype none

module hce_seq_nfifo #(
    parameter int unsigned Depth = 8  // values held
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    input wire logic clear_i,  // job start: empty
    // Write: one node value
    input wire logic push_i,
    input wire logic [hce_seq_pkg::NODE_BYTES-1:0][7:0] push_val_i,
    // Read: the two oldest values
    input wire logic pop_i,
    input wire logic pop_two_i,  // with pop_i: take two values
    output logic [2*hce_seq_pkg::NODE_BYTES-1:0][7:0] pair_o,
    output logic [$clog2(Depth+1)-1:0] count_o,
    output logic room_o  // a push fits
);

  import hce_seq_pkg::*;

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);

  if ((Depth < 2) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $error("hce_seq_nfifo: Depth must be a power of two of at least 2");
  end

  logic [Depth-1:0][NODE_BYTES-1:0][7:0] mem_q;
  logic [ PtrW-1:0]                      rd_q;
  logic [ PtrW-1:0]                      wr_q;
  logic [ CntW-1:0]                      cnt_q;
  logic [ CntW-1:0]                      cnt_d;
  logic [ PtrW-1:0]                      rd_next;

  assign rd_next = rd_q + 1'b1;
  assign pair_o[NODE_BYTES-1:0] = mem_q[rd_q];
  assign pair_o[2*NODE_BYTES-1:NODE_BYTES] = mem_q[rd_next];
  assign count_o = cnt_q;
  assign room_o = cnt_q != CntW'(Depth);

  always_comb begin : count_next
    cnt_d = cnt_q;
    if (push_i) begin
      cnt_d = cnt_d + 1'b1;
    end
    if (pop_i) begin
      cnt_d = cnt_d - (pop_two_i ? CntW'(2) : CntW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : pointer_reg
    if (!rst_ni) begin
      rd_q  <= '0;
      wr_q  <= '0;
      cnt_q <= '0;
    end else if (clear_i) begin
      rd_q  <= '0;
      wr_q  <= '0;
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_d;
      if (push_i) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + (pop_two_i ? PtrW'(2) : PtrW'(1));
      end
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin : entry_reg
      if (push_i && (wr_q == PtrW'(unsigned'(e)))) begin
        mem_q[e] <= push_val_i;
      end
    end
  end

endmodule

`default_nettype wire
