// SECDED-protected RAM with error reporting and error injection.
//
// Function: words of DataWidth bits stored with hce_secded_enc check bits in hce_ram_2p
// (TwoPort = 1) or hce_ram_1p (TwoPort = 0, one shared port where a write has priority and
// a read in the same cycle is not allowed). Reads are decoded with hce_secded_dec and
// registered with their status and address. While inj_single_i (inj_double_i) is high, every
// write stores its codeword with bit 0 (bits 0 and 1) flipped.
// Latency: rd_valid_o, rd_data_o, rd_corr_o, rd_uncorr_o and err_addr_o two cycles after
// rd_en_i (RAM read, then decode and output register).
// Handshakes: none; the RAM accepts a read and a write every cycle (TwoPort = 1).

`default_nettype none

module hce_secded_ram #(
    parameter int unsigned Depth = 64,  // words
    parameter int unsigned DataWidth = 64,  // data bits per word
    parameter bit TwoPort = 1,  // 1 = separate read and write ports
    // Derived: address width.
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  wire logic                 clk_i,         // clock
    input  wire logic                 rst_ni,        // reset, active low, asynchronous
    // Write port
    input  wire logic                 wr_en_i,       // write this cycle
    input  wire logic [    AddrW-1:0] wr_addr_i,     // write word address
    input  wire logic [DataWidth-1:0] wr_data_i,     // write data
    // Read request
    input  wire logic                 rd_en_i,       // read this cycle
    input  wire logic [    AddrW-1:0] rd_addr_i,     // read word address
    // Read response, two cycles after the request
    output logic                      rd_valid_o,    // response valid
    output logic      [DataWidth-1:0] rd_data_o,     // corrected data
    output logic                      rd_corr_o,     // single-bit error corrected
    output logic                      rd_uncorr_o,   // uncorrectable error, data not usable
    output logic      [    AddrW-1:0] err_addr_o,    // address of this response
    // Error injection
    input  wire logic                 inj_single_i,  // flip code bit 0 of every write
    input  wire logic                 inj_double_i   // flip code bits 0 and 1 of every write
);

  localparam int unsigned CheckW = hce_pkg::secded_check_bits(DataWidth);
  localparam int unsigned CodeW = DataWidth + CheckW;
  // Code bits flipped by the two injection modes.
  localparam logic [CodeW-1:0] InjSingleMask = CodeW'(1);
  localparam logic [CodeW-1:0] InjDoubleMask = CodeW'(3);

  if (Depth < 2) begin : gen_depth_check
    $error("hce_secded_ram: Depth must be at least 2");
  end

  // ---------------------------------------------------------------------------------------------
  // Write path: encode, inject
  // ---------------------------------------------------------------------------------------------
  logic [CodeW-1:0] wr_code;
  logic [CodeW-1:0] wr_inj_mask;
  logic [CodeW-1:0] wr_code_stored;

  hce_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  assign wr_inj_mask    = inj_double_i ? InjDoubleMask : (inj_single_i ? InjSingleMask : '0);
  assign wr_code_stored = wr_code ^ wr_inj_mask;

  // ---------------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------------
  logic [CodeW-1:0] ram_rd_code;
  logic             ram_rd_en;  // read issued to the RAM this cycle

  if (TwoPort) begin : gen_two_port
    assign ram_rd_en = rd_en_i;

    hce_ram_2p #(
        .Depth(Depth),
        .Width(CodeW)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_code_stored),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(ram_rd_code)
    );
  end else begin : gen_one_port
    // A write takes the port; a read in the same cycle is dropped (and flagged by the
    // bound checker).
    assign ram_rd_en = rd_en_i && !wr_en_i;

    hce_ram_1p #(
        .Depth(Depth),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (wr_en_i || rd_en_i),
        .we_i   (wr_en_i),
        .addr_i (wr_en_i ? wr_addr_i : rd_addr_i),
        .wdata_i(wr_code_stored),
        .rdata_o(ram_rd_code)
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Read path: stage 1 (RAM output), decode, stage 2 (outputs)
  // ---------------------------------------------------------------------------------------------
  logic             rd_valid_s1_q;
  logic [AddrW-1:0] rd_addr_s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_valid_s1_reg
    if (!rst_ni) begin
      rd_valid_s1_q <= 1'b0;
    end else begin
      rd_valid_s1_q <= ram_rd_en;
    end
  end

  always_ff @(posedge clk_i) begin : rd_addr_s1_reg
    if (ram_rd_en) begin
      rd_addr_s1_q <= rd_addr_i;
    end
  end

  logic [DataWidth-1:0] dec_data;
  logic                 dec_corr;
  logic                 dec_uncorr;

  hce_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i      (ram_rd_code),
      .data_o      (dec_data),
      .err_corr_o  (dec_corr),
      .err_uncorr_o(dec_uncorr)
  );

  logic                 rd_valid_s2_q;
  logic                 rd_corr_s2_q;
  logic                 rd_uncorr_s2_q;
  logic [DataWidth-1:0] rd_data_s2_q;
  logic [    AddrW-1:0] rd_addr_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_status_s2_regs
    if (!rst_ni) begin
      rd_valid_s2_q  <= 1'b0;
      rd_corr_s2_q   <= 1'b0;
      rd_uncorr_s2_q <= 1'b0;
    end else begin
      rd_valid_s2_q  <= rd_valid_s1_q;
      rd_corr_s2_q   <= rd_valid_s1_q && dec_corr;
      rd_uncorr_s2_q <= rd_valid_s1_q && dec_uncorr;
    end
  end

  always_ff @(posedge clk_i) begin : rd_data_s2_regs
    if (rd_valid_s1_q) begin
      rd_data_s2_q <= dec_data;
      rd_addr_s2_q <= rd_addr_s1_q;
    end
  end

  assign rd_valid_o  = rd_valid_s2_q;
  assign rd_data_o   = rd_data_s2_q;
  assign rd_corr_o   = rd_corr_s2_q;
  assign rd_uncorr_o = rd_uncorr_s2_q;
  assign err_addr_o  = rd_addr_s2_q;

endmodule

`default_nettype wire
