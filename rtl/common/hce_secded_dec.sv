// SECDED decoder (Hsiao code with inverted check bits, see hce_secded_enc).
//
// Function: computes the syndrome of code_i = {check, data}; a zero syndrome is a clean
// word, a syndrome equal to a column of the parity-check matrix is a single-bit error (the
// data bit is flipped back, or the error was in a check bit) and any other non-zero syndrome
// is uncorrectable (every double-bit error, the all-zero and the all-one word).
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_secded_dec #(
    parameter int unsigned DataWidth = 64,  // data bits
    // Derived: check bits and code width.
    localparam int unsigned CheckW = hce_pkg::secded_check_bits(DataWidth),
    localparam int unsigned CodeW = DataWidth + CheckW
) (
    input  wire logic [    CodeW-1:0] code_i,       // {check bits, data} as stored
    output logic      [DataWidth-1:0] data_o,       // corrected data
    output logic                      err_corr_o,   // single-bit error, corrected
    output logic                      err_uncorr_o  // double-bit error or invalid codeword
);

  if ((DataWidth < 1) || (DataWidth > hce_secded_pkg::MaxDataW) ||
      (CheckW > hce_secded_pkg::MaxCheckW)) begin : gen_width_check
    $error("hce_secded_dec: DataWidth must be 1 to hce_secded_pkg::MaxDataW");
  end

  // Parity-check matrix columns and inverted check bits (as in the encoder).
  localparam hce_secded_pkg::col_tab_t Cols = hce_secded_pkg::data_cols(DataWidth, CheckW);
  localparam hce_secded_pkg::col_t InvMask = hce_secded_pkg::inv_mask(DataWidth, CheckW);

  logic [DataWidth-1:0] dec_data;
  logic [   CheckW-1:0] dec_check;
  logic [   CheckW-1:0] dec_syndrome;

  assign dec_data  = code_i[DataWidth-1:0];
  assign dec_check = code_i[CodeW-1:DataWidth];

  // Syndrome: recomputed check bits against the stored ones.
  for (genvar j = 0; j < CheckW; j++) begin : gen_syndrome
    // Data bits covered by check bit j.
    logic [DataWidth-1:0] row_mask;
    for (genvar i = 0; i < DataWidth; i++) begin : gen_row_bit
      assign row_mask[i] = Cols[i][j];
    end
    assign dec_syndrome[j] = (^(dec_data & row_mask)) ^ InvMask[j] ^ dec_check[j];
  end

  // Single-bit error in data bit i: the syndrome equals column i.
  logic [DataWidth-1:0] dec_data_hit;
  for (genvar i = 0; i < DataWidth; i++) begin : gen_data_hit
    assign dec_data_hit[i] = (dec_syndrome == Cols[i][CheckW-1:0]);
  end

  // Single-bit error in a check bit: the syndrome has exactly one bit set.
  logic dec_check_hit;
  assign dec_check_hit = (dec_syndrome != '0) && ((dec_syndrome & (dec_syndrome - 1'b1)) == '0);

  assign data_o        = dec_data ^ dec_data_hit;
  assign err_corr_o    = (|dec_data_hit) || dec_check_hit;
  assign err_uncorr_o  = (dec_syndrome != '0) && !err_corr_o;

endmodule

`default_nettype wire
