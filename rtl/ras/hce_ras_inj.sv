// RAS unit: one injection register (INJ_<RAM> or INJ_PAR[c]) and its one-shot rule.
//
// Function: holds the register's fields; a write of ARM = 1 while not armed takes the fields
// and arms; a write while armed is ignored except ARM = 0, which disarms; DONE (bit 3) is
// write 1 to clear. done_i (the access that took the injection) disarms and sets DONE. For a
// SECDED RAM (HasMask = 1) the codeword masks are decoded from BIT0, BIT1 and DOUBLE into a
// register when the fields are written (one one-hot decode per position; a position at or
// above CodeW flips nothing), and the write or read enable is ARM qualified by ON_READ, so the
// RAM sees a register-driven mask and exactly one access is injected.
// Latency: the command is armed the cycle after the CSR write; DONE and ARM follow done_i by
// one cycle.
// Handshakes: none; reg_we_i and done_i are single-cycle strobes.

`default_nettype none

module hce_ras_inj #(
    parameter logic        [31:0] FieldMask = 32'h00ff_ff06,  // RWA field bits (ARM and DONE apart)
    parameter bit                 HasMask   = 1'b1,           // 1: SECDED RAM injector with masks
    parameter int unsigned        CodeW     = 72              // codeword bits of the RAM
) (
    input  wire logic             clk_i,        // aclk
    input  wire logic             rst_ni,       // aclk reset, active low
    // Register access from the RAS register block
    input  wire logic             reg_we_i,     // write of this register (strobes merged)
    input  wire logic [     31:0] reg_wdata_i,  // written value
    output logic      [     31:0] reg_value_o,  // read value
    // Injection command
    output logic                  armed_o,      // ARM
    output logic      [     31:0] fields_o,     // field bits (FieldMask), stable while armed
    output logic                  wr_en_o,      // mask the next write (HasMask)
    output logic      [CodeW-1:0] wr_mask_o,    // codeword bits to flip on that write
    output logic                  rd_en_o,      // mask the next read (HasMask)
    output logic      [CodeW-1:0] rd_mask_o,    // codeword bits to flip on that read
    input  wire logic             done_i        // pulse: the injected access was taken
);

  import hce_pkg::*;

  // Register fields common to every injection register.
  localparam int unsigned ArmBit = 0;
  localparam int unsigned OnReadBit = 1;
  localparam int unsigned DoubleBit = 2;
  localparam int unsigned DoneBit = 3;
  localparam int unsigned Bit0Lsb = 8;
  localparam int unsigned Bit1Lsb = 16;

  if (CodeW < 1 || CodeW > (1 << RAS_BITPOS_W)) begin : gen_code_w_check
    $error("hce_ras_inj: CodeW must be 1 to %0d, got %0d", 1 << RAS_BITPOS_W, CodeW);
  end
  if (FieldMask[ArmBit] || FieldMask[DoneBit]) begin : gen_field_mask_check
    $error("hce_ras_inj: FieldMask must not include ARM (bit 0) or DONE (bit 3)");
  end

  // ---------------------------------------------------------------------------------------------
  // Register next state
  // ---------------------------------------------------------------------------------------------
  logic        armed_q;
  logic        done_q;
  logic [31:0] fields_q;
  logic        arm_set;  // a write arms the injector
  logic        arm_clr;  // a disarm or the injected access
  logic        fields_we;  // fields taken (a write while not armed)

  assign fields_we = reg_we_i && !armed_q;
  assign arm_set   = fields_we && reg_wdata_i[ArmBit];
  assign arm_clr   = (reg_we_i && armed_q && !reg_wdata_i[ArmBit]) || (armed_q && done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      armed_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      if (arm_set) begin
        armed_q <= 1'b1;
      end else if (arm_clr) begin
        armed_q <= 1'b0;
      end
      // A done and a clear in one cycle leave DONE set.
      if (armed_q && done_i) begin
        done_q <= 1'b1;
      end else if (reg_we_i && reg_wdata_i[DoneBit]) begin
        done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : fields_reg
    if (!rst_ni) begin
      fields_q <= '0;
    end else if (fields_we) begin
      fields_q <= reg_wdata_i & FieldMask;
    end
  end

  assign armed_o     = armed_q;
  assign fields_o    = fields_q;
  assign reg_value_o = fields_q | (32'(armed_q) << ArmBit) | (32'(done_q) << DoneBit);

  // ---------------------------------------------------------------------------------------------
  // Codeword masks of a SECDED RAM injector
  // ---------------------------------------------------------------------------------------------
  if (HasMask) begin : gen_mask
    logic [CodeW-1:0] mask_q;
    logic [CodeW-1:0] mask_d;
    logic [RAS_BITPOS_W-1:0] bit0;
    logic [RAS_BITPOS_W-1:0] bit1;

    assign bit0 = reg_wdata_i[Bit0Lsb+:RAS_BITPOS_W];
    assign bit1 = reg_wdata_i[Bit1Lsb+:RAS_BITPOS_W];

    // One-hot decode of each position; DOUBLE with BIT1 = BIT0 flips one bit.
    always_comb begin : mask_decode
      for (int unsigned i = 0; i < CodeW; i++) begin
        mask_d[i] = (32'(bit0) == i) || (reg_wdata_i[DoubleBit] && (32'(bit1) == i));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : mask_reg
      if (!rst_ni) begin
        mask_q <= '0;
      end else if (fields_we) begin
        mask_q <= mask_d;
      end
    end

    assign wr_en_o   = armed_q && !fields_q[OnReadBit];
    assign rd_en_o   = armed_q && fields_q[OnReadBit];
    assign wr_mask_o = mask_q;
    assign rd_mask_o = mask_q;
  end else begin : gen_no_mask
    assign wr_en_o   = 1'b0;
    assign rd_en_o   = 1'b0;
    assign wr_mask_o = '0;
    assign rd_mask_o = '0;
  end

endmodule

`default_nettype wire
