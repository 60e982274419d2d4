// CSR error causes: ERR_CAUSE, ERR_CAUSE_EN and ERR_ADDR behind the error interrupt.
//
// Function: each error event sets its ERR_CAUSE bit (err_cause_e); a write of 1 clears a bit,
// and an event in the same cycle as its clear leaves it set. In every cycle in which an event
// sets a bit that ERR_CAUSE_EN enables, irq_err_set_o pulses, which sets IRQ_STATUS.ERR in the
// queue manager (through the IRQ_TEST set path). ERR_ADDR captures the first refused access
// (VALID, WRITE, AXPROT, byte address) while DECODE, PROT and LOCKED are all 0, and clears when
// software clears the last of those three.
// Latency: ERR_CAUSE and irq_err_set_o one cycle after the event.
// Handshakes: none; events and the clear mask are one-cycle pulses.

`default_nettype none

module hce_csr_err (
    input  wire logic        clk_i,            // aclk
    input  wire logic        rst_ni,           // aclk reset, active low
    // Events (pulses), bit i of err_cause_e
    input  wire logic [ 7:0] event_i,
    // A refused access in this cycle (with event_i's DECODE, PROT or LOCKED bit)
    input  wire logic        refused_i,
    input  wire logic        refused_write_i,
    input  wire logic [ 2:0] refused_prot_i,
    input  wire logic [11:0] refused_addr_i,
    // Register writes
    input  wire logic        wr_cause_i,       // ERR_CAUSE write
    input  wire logic        wr_enable_i,      // ERR_CAUSE_EN write
    input  wire logic [31:0] wr_data_i,        // write-1 bits (ERR_CAUSE) or merged (ERR_CAUSE_EN)
    // Read values
    output logic      [ 7:0] cause_o,
    output logic      [ 7:0] enable_o,
    output logic      [31:0] addr_o,           // ERR_ADDR
    // Error interrupt
    output logic             irq_err_set_o     // pulse: set IRQ_STATUS.ERR
);

  import hce_pkg::*;

  localparam int unsigned ERR_ADDR_VALID_BIT = 31;
  localparam int unsigned ERR_ADDR_WRITE_BIT = 12;
  localparam int unsigned ERR_ADDR_PROT_LSB = 13;
  localparam logic [7:0] ACCESS_CAUSES = 8'((1 << ERR_CAUSE_DECODE) | (1 << ERR_CAUSE_PROT) |
                                            (1 << ERR_CAUSE_LOCKED));
  localparam logic [7:0] ENABLE_RESET = 8'hFF;

  logic [ 7:0] cause_q;
  logic [ 7:0] cause_d;
  logic [ 7:0] enable_q;
  logic [31:0] addr_q;
  logic        irq_q;
  logic        addr_free;  // no access cause set: the next refused access is captured

  assign cause_d   = (cause_q & ~(wr_cause_i ? wr_data_i[7:0] : 8'h00)) | event_i;
  assign addr_free = ((cause_q & ACCESS_CAUSES) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q  <= '0;
      enable_q <= ENABLE_RESET;
      addr_q   <= '0;
      irq_q    <= 1'b0;
    end else begin
      cause_q <= cause_d;
      irq_q   <= ((event_i & enable_q) != '0);
      if (wr_enable_i) begin
        enable_q <= wr_data_i[7:0];
      end
      if (refused_i && addr_free && !addr_q[ERR_ADDR_VALID_BIT]) begin
        addr_q                       <= '0;
        addr_q[ERR_ADDR_VALID_BIT]   <= 1'b1;
        addr_q[ERR_ADDR_WRITE_BIT]   <= refused_write_i;
        addr_q[ERR_ADDR_PROT_LSB+:3] <= refused_prot_i;
        addr_q[11:0]                 <= refused_addr_i;
      end else if (!addr_free && ((cause_d & ACCESS_CAUSES) == '0)) begin
        addr_q <= '0;
      end
    end
  end

  assign cause_o       = cause_q;
  assign enable_o      = enable_q;
  assign addr_o        = addr_q;
  assign irq_err_set_o = irq_q;

  logic unused_wr;
  assign unused_wr = ^wr_data_i[31:8];

endmodule

`default_nettype wire
