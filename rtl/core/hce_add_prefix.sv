// Parallel-prefix carry-propagate adder with an optional carry split.
//
// Function: sum_o = a_i + b_i modulo 2^Width (Kogge-Stone prefix network, log2(Width) levels
// of generate/propagate merging). With split_i = 1 the carry does not cross from bit
// SplitBit-1 into bit SplitBit, so the adder works as two independent adders of SplitBit and
// Width - SplitBit bits (dual-lane SHA-224/256). The split is made by killing the generate and
// propagate of bit SplitBit-1 at the prefix input; that bit's own sum still uses its
// propagate.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_add_prefix #(
    parameter int unsigned Width    = 64,  // operand bits
    parameter int unsigned SplitBit = 32   // first bit of the upper part when split
) (
    input  wire logic [Width-1:0] a_i,      // first operand
    input  wire logic [Width-1:0] b_i,      // second operand
    input  wire logic             split_i,  // 1: no carry from bit SplitBit-1 into SplitBit
    output logic      [Width-1:0] sum_o     // sum, per part when split
);

  localparam int unsigned Levels = $clog2(Width);

  if (Width < 2) begin : gen_width_check
    $error("hce_add_prefix: Width must be at least 2");
  end
  if (SplitBit < 1 || SplitBit >= Width) begin : gen_split_check
    $error("hce_add_prefix: SplitBit must lie inside the operand");
  end

  logic [Width-1:0]            bit_prop;  // a xor b, also the sum before the carry
  logic [ Levels:0][Width-1:0] grp_gen  /* verilator split_var */;  // group generate per level
  // The group propagate of the last level is not needed (no carry-out); kept for regularity.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ Levels:0][Width-1:0] grp_prop  /* verilator split_var */;  // group propagate per level
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Width-1:0]            carry_in;  // carry into each bit

  // Bit generate and propagate; the split kills both at the bit below the split point.
  always_comb begin
    bit_prop    = a_i ^ b_i;
    grp_gen[0]  = a_i & b_i;
    grp_prop[0] = bit_prop;
    grp_gen[0][SplitBit-1]  = grp_gen[0][SplitBit-1] & ~split_i;
    grp_prop[0][SplitBit-1] = grp_prop[0][SplitBit-1] & ~split_i;
  end

  // Kogge-Stone levels: span doubles each level.
  for (genvar lvl = 0; lvl < Levels; lvl++) begin : gen_level
    for (genvar bt = 0; bt < Width; bt++) begin : gen_bit
      if (bt >= (1 << lvl)) begin : gen_merge
        assign grp_gen[lvl+1][bt] = grp_gen[lvl][bt] |
                                    (grp_prop[lvl][bt] & grp_gen[lvl][bt-(1<<lvl)]);
        assign grp_prop[lvl+1][bt] = grp_prop[lvl][bt] & grp_prop[lvl][bt-(1<<lvl)];
      end else begin : gen_pass
        assign grp_gen[lvl+1][bt]  = grp_gen[lvl][bt];
        assign grp_prop[lvl+1][bt] = grp_prop[lvl][bt];
      end
    end
  end

  // Carry into bit i is the group generate of bits i-1..0; no carry into bit 0.
  assign carry_in = {grp_gen[Levels][Width-2:0], 1'b0};
  assign sum_o    = bit_prop ^ carry_in;

endmodule

`default_nettype wire
