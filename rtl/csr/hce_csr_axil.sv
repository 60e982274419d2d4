// AXI4-Lite front end of the CSR block: the five channels, their holding registers and the
// response registers.
//
// Function: takes AW and W independently and performs the write (wr_o.fire) in the cycle in
// which both are present, each either held from an earlier handshake or taken in this cycle;
// the register groups answer with wr_slverr_i in that cycle, and B carries SLVERR or OKAY. AR
// is registered and held for one cycle (rd_o.held), in which the register groups give the read
// value and rd_slverr_i; R carries the value, or 0 with SLVERR.
// Latency: B valid 1 cycle after the later of the AW and W handshakes; R valid 2 cycles after
// the AR handshake. Handshakes: one write and one read transaction outstanding (AW and W are
// not accepted while B is pending, AR not while a read is held or R is pending); B and R are
// held until ready.

`default_nettype none

module hce_csr_axil #(
    parameter int unsigned AddrWidth = 12  // AXI4-Lite address bits, 12 to 32
) (
    input  wire logic                                clk_i,             // aclk
    input  wire logic                                rst_ni,            // aclk reset
    // AXI4-Lite subordinate: write address
    input  wire logic                                s_axil_awvalid_i,  // AW valid
    output logic                                     s_axil_awready_o,  // AW ready
    input  wire logic                [AddrWidth-1:0] s_axil_awaddr_i,   // byte address
    input  wire logic                [          2:0] s_axil_awprot_i,   // access rule
    // AXI4-Lite subordinate: write data
    input  wire logic                                s_axil_wvalid_i,   // W valid
    output logic                                     s_axil_wready_o,   // W ready
    input  wire logic                [         31:0] s_axil_wdata_i,    // data
    input  wire logic                [          3:0] s_axil_wstrb_i,    // byte enables
    // AXI4-Lite subordinate: write response
    output logic                                     s_axil_bvalid_o,   // B valid
    input  wire logic                                s_axil_bready_i,   // B ready
    output logic                     [          1:0] s_axil_bresp_o,    // OKAY, SLVERR
    // AXI4-Lite subordinate: read address
    input  wire logic                                s_axil_arvalid_i,  // AR valid
    output logic                                     s_axil_arready_o,  // AR ready
    input  wire logic                [AddrWidth-1:0] s_axil_araddr_i,   // byte address
    input  wire logic                [          2:0] s_axil_arprot_i,   // access rule
    // AXI4-Lite subordinate: read data
    output logic                                     s_axil_rvalid_o,   // R valid
    input  wire logic                                s_axil_rready_i,   // R ready
    output logic                     [         31:0] s_axil_rdata_o,    // data
    output logic                     [          1:0] s_axil_rresp_o,    // OKAY, SLVERR
    // Register groups: the write performed and its refusal (in the same cycle)
    output hce_csr_map_pkg::csr_wr_t                 wr_o,              // write
    input  wire logic                                wr_slverr_i,       // refused
    // Register groups: the read held, its refusal and its value (in the same cycle)
    output hce_csr_map_pkg::csr_rd_t                 rd_o,              // read
    input  wire logic                                rd_slverr_i,       // refused
    input  wire logic                [         31:0] rd_value_i         // register value
);

  import hce_csr_map_pkg::*;

  if (AddrWidth < CSR_ADDR_W || AddrWidth > 32) begin : gen_aw_check
    $error("hce_csr_axil: AddrWidth must be 12 to 32");
  end

  // ---------------------------------------------------------------------------------------------
  // Write channel: AW and W taken independently; the write is performed in the cycle in which
  // both are present, each either held from an earlier handshake or taken in this cycle
  // ---------------------------------------------------------------------------------------------
  logic        aw_held_q;
  logic [11:2] aw_addr_q;  // word address
  logic        aw_high_q;  // address bits above the 12-bit map are not zero
  logic [ 2:0] aw_prot_q;
  logic        w_held_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        b_valid_q;
  logic [ 1:0] b_resp_q;
  logic        aw_take;  // AW handshake this cycle
  logic        w_take;  // W handshake this cycle
  logic        aw_high;  // AWADDR bits above the 12-bit map are not zero

  // One write outstanding: AW and W are taken only while no B is pending, so a held AW or W
  // always belongs to the write in progress.
  assign s_axil_awready_o = !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = !w_held_q && !b_valid_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign aw_high = (AddrWidth > CSR_ADDR_W) && ((s_axil_awaddr_i >> CSR_ADDR_W) != '0);
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;

  always_comb begin : wr_select
    wr_o.fire = (aw_held_q || aw_take) && (w_held_q || w_take);
    wr_o.addr = aw_held_q ? aw_addr_q : s_axil_awaddr_i[11:2];
    wr_o.high = aw_held_q ? aw_high_q : aw_high;
    wr_o.prot = aw_held_q ? aw_prot_q : s_axil_awprot_i;
    wr_o.data = w_held_q ? w_data_q : s_axil_wdata_i;
    wr_o.strb = w_held_q ? w_strb_q : s_axil_wstrb_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_ctrl_regs
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (wr_o.fire) begin
        aw_held_q <= 1'b0;
      end else if (aw_take) begin
        aw_held_q <= 1'b1;
      end
      if (wr_o.fire) begin
        w_held_q <= 1'b0;
      end else if (w_take) begin
        w_held_q <= 1'b1;
      end
      if (wr_o.fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // A channel taken without its partner waits in its holding register.
  always_ff @(posedge clk_i) begin : wr_data_regs
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i[11:2];
      aw_high_q <= aw_high;
      aw_prot_q <= s_axil_awprot_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : wr_resp_regs
    if (!rst_ni) begin
      b_resp_q <= RESP_OKAY;
    end else if (wr_o.fire) begin
      b_resp_q <= wr_slverr_i ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read channel: address registered, data multiplexed and registered one cycle later
  // ---------------------------------------------------------------------------------------------
  logic        ar_held_q;
  logic [11:2] ar_addr_q;  // word address
  logic        ar_high_q;
  logic [ 2:0] ar_prot_q;
  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [ 1:0] r_resp_q;
  logic        ar_take;  // AR handshake this cycle

  assign s_axil_arready_o = !ar_held_q && !r_valid_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;
  assign rd_o.held = ar_held_q;
  assign rd_o.addr = ar_addr_q;
  assign rd_o.high = ar_high_q;
  assign rd_o.prot = ar_prot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_ctrl_regs
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
      end
      if (ar_held_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : rd_data_regs
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i[11:2];
      ar_high_q <= (AddrWidth > CSR_ADDR_W) && ((s_axil_araddr_i >> CSR_ADDR_W) != '0);
      ar_prot_q <= s_axil_arprot_i;
    end
    if (ar_held_q) begin
      r_data_q <= rd_slverr_i ? '0 : rd_value_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_resp_regs
    if (!rst_ni) begin
      r_resp_q <= RESP_OKAY;
    end else if (ar_held_q) begin
      r_resp_q <= rd_slverr_i ? RESP_SLVERR : RESP_OKAY;
    end
  end

endmodule

`default_nettype wire
