// SECDED test wrapper: encoder, an error mask, decoder.
//
// Function: code = hce_secded_enc(data_i); the decoder sees code ^ mask_i, so a test can flip
// any set of codeword bits, or (with mask_i = code_o ^ word) present any word to the decoder.
// Combinational. Latency and handshakes: none.

`default_nettype none

module hce_secded_tb #(
    parameter int unsigned DataWidth = 64,  // data bits
    // Derived: codeword bits.
    localparam int unsigned CodeWidth = DataWidth + hce_pkg::secded_check_bits(DataWidth)
) (
    input  wire logic [DataWidth-1:0] data_i,       // data to encode
    input  wire logic [CodeWidth-1:0] mask_i,       // codeword bits to flip
    output logic      [CodeWidth-1:0] code_o,       // encoder output
    output logic      [DataWidth-1:0] dec_data_o,   // decoder data
    output logic                      err_corr_o,   // decoder: single-bit error corrected
    output logic                      err_uncorr_o  // decoder: uncorrectable error
);

  logic [CodeWidth-1:0] code_err;

  hce_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data_i),
      .code_o(code_o)
  );

  assign code_err = code_o ^ mask_i;

  hce_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i      (code_err),
      .data_o      (dec_data_o),
      .err_corr_o  (err_corr_o),
      .err_uncorr_o(err_uncorr_o)
  );

endmodule

`default_nettype wire
