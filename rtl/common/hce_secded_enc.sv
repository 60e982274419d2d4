// SECDED encoder (Hsiao code with inverted check bits).
//
// Function: code_o = {check, data_i} with check[j] = parity of the data bits in row j of
// the parity-check matrix, inverted where InvMask is set (hce_secded_pkg). InvMask is chosen
// so that neither the all-zero nor the all-one word is a codeword: a RAM that reads back
// all zeros or all ones reports an uncorrectable error.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_secded_enc #(
    parameter int unsigned DataWidth = 64,  // data bits
    // Derived: check bits and code width.
    localparam int unsigned CheckW = hce_pkg::secded_check_bits(DataWidth),
    localparam int unsigned CodeW = DataWidth + CheckW
) (
    input  wire logic [DataWidth-1:0] data_i,  // data to protect
    output logic      [    CodeW-1:0] code_o   // {check bits, data}
);

  if ((DataWidth < 1) || (DataWidth > hce_secded_pkg::MaxDataW) ||
      (CheckW > hce_secded_pkg::MaxCheckW)) begin : gen_width_check
    $error("hce_secded_enc: DataWidth must be 1 to hce_secded_pkg::MaxDataW");
  end

  // Parity-check matrix columns and inverted check bits.
  localparam hce_secded_pkg::col_tab_t Cols = hce_secded_pkg::data_cols(DataWidth, CheckW);
  localparam hce_secded_pkg::col_t InvMask = hce_secded_pkg::inv_mask(DataWidth, CheckW);

  if (InvMask == '0) begin : gen_inv_check
    $error("hce_secded_enc: no check-bit inversion keeps all-zero and all-one words invalid");
  end

  logic [CheckW-1:0] enc_check;

  for (genvar j = 0; j < CheckW; j++) begin : gen_check
    // Data bits covered by check bit j.
    logic [DataWidth-1:0] row_mask;
    for (genvar i = 0; i < DataWidth; i++) begin : gen_row_bit
      assign row_mask[i] = Cols[i][j];
    end
    assign enc_check[j] = (^(data_i & row_mask)) ^ InvMask[j];
  end

  assign code_o = {enc_check, data_i};

endmodule

`default_nettype wire
