// SECDED-protected RAM with error reporting and error injection.
//
// Function: words of DataWidth bits stored with hce_secded_enc check bits in hce_ram_2p
// (TwoPort = 1) or hce_ram_1p (TwoPort = 0, one shared port where a write has priority and
// a read in the same cycle is not allowed). Reads are decoded with hce_secded_dec and
// registered with their status and address. Injection: while inj_wr_i is high, a write
// stores its codeword XOR inj_wmask_i; while inj_rd_i is high, a read decodes the stored
// codeword XOR inj_rmask_i (the RAM keeps the right word). inj_wdone_o / inj_rdone_o
// pulse in the cycle such a masked access is taken, so an injector can hold its mask from arm
// to done and inject exactly one access.
// Latency: rd_valid_o, rd_data_o, rd_corr_o, rd_uncorr_o and err_addr_o two cycles after
// rd_en_i (RAM read, then decode and output register).
// Handshakes: none; the RAM accepts a read and a write every cycle (TwoPort = 1).

`default_nettype none

module hce_secded_ram #(
    parameter int unsigned Depth = 64,  // words
    parameter int unsigned DataWidth = 64,  // data bits per word
    parameter bit TwoPort = 1,  // 1 = separate read and write ports
    parameter bit ForceMacro = 1'b0,  // 1: RAM macros at any size (TwoPort = 1 only)
    // Derived: address width, check bits and codeword width.
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    localparam int unsigned CheckW = hce_pkg::secded_check_bits(DataWidth),
    localparam int unsigned CodeW = DataWidth + CheckW
) (
    input  wire logic                 clk_i,        // clock
    input  wire logic                 rst_ni,       // reset, active low, asynchronous
    // Write port
    input  wire logic                 wr_en_i,      // write this cycle
    input  wire logic [    AddrW-1:0] wr_addr_i,    // write word address
    input  wire logic [DataWidth-1:0] wr_data_i,    // write data
    // Read request
    input  wire logic                 rd_en_i,      // read this cycle
    input  wire logic [    AddrW-1:0] rd_addr_i,    // read word address
    // Read response, two cycles after the request
    output logic                      rd_valid_o,   // response valid
    output logic      [DataWidth-1:0] rd_data_o,    // corrected data
    output logic                      rd_corr_o,    // single-bit error corrected
    output logic                      rd_uncorr_o,  // uncorrectable error, data not usable
    output logic      [    AddrW-1:0] err_addr_o,   // address of this response
    // Error injection (masks are codeword wide: data bits, then check bits)
    input  wire logic                 inj_wr_i,     // XOR inj_wmask_i into written codes
    input  wire logic [    CodeW-1:0] inj_wmask_i,  // codeword bits to flip on a write
    input  wire logic                 inj_rd_i,     // XOR inj_rmask_i into read codes
    input  wire logic [    CodeW-1:0] inj_rmask_i,  // codeword bits to flip on a read
    output logic                      inj_wdone_o,  // pulse: a write was masked
    output logic                      inj_rdone_o   // pulse: a read was masked
);

  if (Depth < 2) begin : gen_depth_check
    $error("hce_secded_ram: Depth must be at least 2");
  end
  if (ForceMacro && !TwoPort) begin : gen_force_macro_check
    $error("hce_secded_ram: ForceMacro applies to the two-port RAM only");
  end

  // ---------------------------------------------------------------------------------------------
  // Write path: encode, inject
  // ---------------------------------------------------------------------------------------------
  logic [CodeW-1:0] wr_code;
  logic [CodeW-1:0] wr_code_stored;

  hce_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(wr_data_i),
      .code_o(wr_code)
  );

  assign wr_code_stored = inj_wr_i ? (wr_code ^ inj_wmask_i) : wr_code;
  assign inj_wdone_o = inj_wr_i && wr_en_i;

  // ---------------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------------
  logic [CodeW-1:0] ram_rd_code;
  logic             ram_rd_en;  // read issued to the RAM this cycle

  if (TwoPort) begin : gen_two_port
    assign ram_rd_en = rd_en_i;

    hce_ram_2p #(
        .Depth     (Depth),
        .Width     (CodeW),
        .ForceMacro(ForceMacro)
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
  logic             rd_inj_s1_q;  // this read is the masked one
  logic [CodeW-1:0] rd_mask_s1_q;
  logic [CodeW-1:0] rd_code_s1;  // RAM output with the read mask applied

  // The read mask is taken with the read request and applied at the RAM output, before the
  // decoder, so the stored word stays right.
  assign inj_rdone_o = inj_rd_i && ram_rd_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_valid_s1_reg
    if (!rst_ni) begin
      rd_valid_s1_q <= 1'b0;
      rd_inj_s1_q   <= 1'b0;
    end else begin
      rd_valid_s1_q <= ram_rd_en;
      rd_inj_s1_q   <= inj_rdone_o;
    end
  end

  always_ff @(posedge clk_i) begin : rd_addr_s1_reg
    if (ram_rd_en) begin
      rd_addr_s1_q <= rd_addr_i;
    end
    if (inj_rdone_o) begin
      rd_mask_s1_q <= inj_rmask_i;
    end
  end

  assign rd_code_s1 = rd_inj_s1_q ? (ram_rd_code ^ rd_mask_s1_q) : ram_rd_code;

  logic [DataWidth-1:0] dec_data;
  logic                 dec_corr;
  logic                 dec_uncorr;

  hce_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i      (rd_code_s1),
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
