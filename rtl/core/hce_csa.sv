// Carry-save adder (3:2 compressor) with an optional carry split.
//
// Function: reduces three operands to a sum vector and a carry vector with
// x + y + z = sum_o + carry_o modulo 2^Width. With split_i = 1 the carry out of bit
// SplitBit-1 is dropped instead of entering bit SplitBit, so each part adds modulo its own
// width (dual-lane SHA-224/256). One full-adder level, no carry propagation.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_csa #(
    parameter int unsigned Width    = 64,  // operand bits
    parameter int unsigned SplitBit = 32   // first bit of the upper part when split
) (
    input  wire logic [Width-1:0] x_i,      // operand
    input  wire logic [Width-1:0] y_i,      // operand
    input  wire logic [Width-1:0] z_i,      // operand
    input  wire logic             split_i,  // 1: drop the carry at the split point
    output logic      [Width-1:0] sum_o,    // bitwise sum
    output logic      [Width-1:0] carry_o   // carries, already shifted to their weight
);

  if (SplitBit < 1 || SplitBit >= Width) begin : gen_split_check
    $error("hce_csa: SplitBit must lie inside the operand");
  end

  logic [Width-1:0] maj_bits;  // majority of the three operands, per bit

  assign sum_o    = x_i ^ y_i ^ z_i;
  assign maj_bits = (x_i & y_i) | (x_i & z_i) | (y_i & z_i);

  // Shift the carries one place up; the carry of bit SplitBit-1 is dropped when split.
  always_comb begin
    carry_o = {maj_bits[Width-2:0], 1'b0};
    carry_o[SplitBit] = maj_bits[SplitBit-1] & ~split_i;
  end

endmodule

`default_nettype wire
