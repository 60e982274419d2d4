// Key store intake (aclk): load port and CSR path arbiter, and the bus side of the crossings
// that carry one operation to the engine domain and its done report back.
//
// Function: takes one operation at a time from the load port or the CSR path (round-robin when
// both wait) into the operation crossing (hce_cdc_hold in hce_keys, whose source register is
// the intake register: it holds the key until the engine side has taken it, then is zeroed),
// waits for the done report, which arrives through the report crossing as a pulse with its
// key_done_t, and takes the next operation once the operation crossing has its acknowledge
// too; the report is registered and given as a one-cycle pulse to the path that sent it. While
// the engine side is not ready (its reset or its zero fill after reset, e_ready_i) nothing is
// taken; an operation in flight when the engine side stops being ready gets its one report
// here, refused with KEY_REF_RESET (the engine-domain reset has cleared every slot), and the
// path stays not ready until the zero fill is done.
// Latency: handshake to the crossing 0 cycles (the crossing registers the word); the
// operation's time in the key store plus the two crossings to the done pulse, plus 1 cycle;
// the KEY_REF_RESET report 3 to 4 cycles after the engine side's ready falls.
// Handshakes: key_valid_i/key_ready_o and csr_valid_i/csr_ready_o valid/ready, and op_valid_o/
// op_ready_i to the crossing (valid only with ready); done_valid_i a pulse;
// e_ready_i an eclk level, synchronized here by hce_sync_2ff.

`default_nettype none

module hce_keys_intake (
    input  wire logic               clk_i,           // aclk
    input  wire logic               rst_ni,          // aclk reset, active low
    // Load port from the SoC key manager
    input  wire logic               key_valid_i,
    output logic                    key_ready_o,
    input  wire hce_pkg::key_load_t key_i,           // from_csr = 0
    output logic                    key_done_o,      // pulse: done report of a port operation
    output hce_pkg::key_done_t      key_done_rpt_o,  // held until the next report
    // CSR path (KEY_CMD)
    input  wire logic               csr_valid_i,
    output logic                    csr_ready_o,
    input  wire hce_pkg::key_load_t csr_i,           // from_csr = 1
    output logic                    csr_done_o,      // pulse: done report of a CSR operation
    output hce_pkg::key_done_t      csr_done_rpt_o,  // valid with csr_done_o
    // Crossings to and from the engine domain
    output logic                    op_valid_o,      // offer of the taken operation
    input  wire logic               op_ready_i,      // the operation crossing is idle
    output hce_pkg::key_load_t      op_o,            // the operation, taken with op_valid_o
    input  wire logic               done_valid_i,    // pulse: done report arrived
    input  wire hce_pkg::key_done_t done_i,          // the report, valid with done_valid_i
    input  wire logic               e_ready_i        // eclk level, not synchronized yet
);

  import hce_pkg::*;

  // Intake states.
  typedef enum logic {
    IN_IDLE = 1'b0,  // waiting for an operation
    IN_DONE = 1'b1   // operation sent, waiting for its done report
  } in_state_e;

  in_state_e in_state_q;
  in_state_e in_state_d;
  logic      in_csr_prio_q;  // the CSR path has priority at the next tie
  logic      in_take_port;
  logic      in_take_csr;
  logic      in_take;
  logic      in_done_take;
  key_done_t in_rpt;  // the report taken with in_done_take
  key_done_t in_op_q;  // path, operation and slot of the operation in flight (no key bits)
  key_done_t in_done_q;  // captured report
  logic      in_done_port_q;  // one-cycle report pulses
  logic      in_done_csr_q;
  logic      sync_e_ready;

  hce_sync_2ff #(
      .Width(1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (e_ready_i),
      .q_o   (sync_e_ready)
  );

  // An operation in flight ends with the report from the engine side, or with KEY_REF_RESET
  // once that side is seen not ready: its reset has dropped the operation (or the report on
  // its way back) and cleared every slot. A report that crosses before the engine side's ready
  // is seen low here is the one taken; none can arrive after it (the report crossing's source
  // register is cleared by the same reset that clears e_ready_i).
  assign in_done_take = (in_state_q == IN_DONE) && (done_valid_i || !sync_e_ready);

  always_comb begin : in_report
    in_rpt = done_i;
    if (!sync_e_ready) begin
      in_rpt        = in_op_q;
      in_rpt.reason = KEY_REF_RESET;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arbiter: one operation at a time, round-robin between the two paths at a tie
  // ---------------------------------------------------------------------------------------------
  // The crossing is idle once the acknowledge of the previous operation has returned; after a
  // reset of either domain it may still be finishing a word of before the reset.
  assign key_ready_o = (in_state_q == IN_IDLE) && sync_e_ready && op_ready_i &&
      (!csr_valid_i || !in_csr_prio_q);
  assign csr_ready_o = (in_state_q == IN_IDLE) && sync_e_ready && op_ready_i &&
      (!key_valid_i || in_csr_prio_q);
  assign in_take_port = key_valid_i && key_ready_o;
  assign in_take_csr = csr_valid_i && csr_ready_o;
  assign in_take = in_take_port || in_take_csr;

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    in_state_d = in_state_q;
    unique case (in_state_q)
      IN_IDLE: begin
        if (in_take) begin
          in_state_d = IN_DONE;
        end
      end
      IN_DONE: begin
        if (in_done_take) begin
          in_state_d = IN_IDLE;
        end
      end
      default: begin
        in_state_d = IN_IDLE;
      end
    endcase
  end

  // The taken operation goes straight into the crossing's hold register.
  assign op_valid_o = in_take;
  assign op_o       = in_take_csr ? csr_i : key_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q     <= IN_IDLE;
      in_csr_prio_q  <= 1'b0;
      in_done_port_q <= 1'b0;
      in_done_csr_q  <= 1'b0;
    end else begin
      in_state_q     <= in_state_d;
      in_done_port_q <= in_done_take && !in_rpt.from_csr;
      in_done_csr_q  <= in_done_take && in_rpt.from_csr;
      if (in_take) begin
        in_csr_prio_q <= in_take_port;
      end
    end
  end

  // What a KEY_REF_RESET report names: the sender's path, the operation and the slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin : in_op_reg
    if (!rst_ni) begin
      in_op_q <= '0;
    end else if (in_take) begin
      in_op_q.from_csr <= op_o.from_csr;
      in_op_q.op       <= op_o.op;
      in_op_q.slot     <= op_o.slot;
      in_op_q.reason   <= KEY_REF_NONE;
    end
  end

  // The done report, held for the port's report outputs until the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_done_q <= '0;
    end else if (in_done_take) begin
      in_done_q <= in_rpt;
    end
  end

  assign key_done_o     = in_done_port_q;
  assign key_done_rpt_o = in_done_q;
  assign csr_done_o     = in_done_csr_q;
  assign csr_done_rpt_o = in_done_q;

endmodule

`default_nettype wire
