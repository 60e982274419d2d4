// Key store intake (aclk): load port and CSR path arbiter, intake register, and the bus side of
// the toggle handshake that carries one operation to the engine domain and its done report back.
//
// Function: takes one operation at a time from the load port or the CSR path (round-robin when
// both wait) into the intake register (key_load_t, quasi-static), flips the request toggle,
// clears the register to zero when the acknowledgement toggle returns, and then waits for the
// done toggle, whose quasi-static key_done_t it captures and reports as a one-cycle pulse to the
// path that sent the operation. While the engine side is not ready (its reset or its zero fill
// after reset, e_ready_i) nothing is taken, and an operation in flight is dropped without a
// report (the engine-domain reset has cleared every slot).
// Latency: handshake to request toggle 1 cycle; the operation's time in the key store plus two
// synchronizer delays to the done pulse.
// Handshakes: key_valid_i/key_ready_o and csr_valid_i/csr_ready_o valid/ready; the toggles are
// levels, each synchronized by hce_sync_2ff at its destination.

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
    // Crossing to the engine domain
    output logic                    req_tgl_o,       // flips when the intake register loads
    output hce_pkg::key_load_t      intake_o,        // quasi-static until the acknowledgement
    output logic                    intake_valid_o,  // quasi-static with intake_o
    input  wire logic               ack_tgl_i,       // eclk toggle, not synchronized yet
    input  wire logic               done_tgl_i,      // eclk toggle, not synchronized yet
    input  wire hce_pkg::key_done_t done_i,          // eclk register, stable at the toggle
    input  wire logic               e_ready_i        // eclk level, not synchronized yet
);

  import hce_pkg::*;

  // Intake states.
  typedef enum logic [1:0] {
    IN_IDLE = 2'd0,  // waiting for an operation
    IN_ACK  = 2'd1,  // intake register full, waiting for the acknowledgement
    IN_DONE = 2'd2   // register cleared, waiting for the done report
  } in_state_e;

  in_state_e in_state_q;
  in_state_e in_state_d;
  key_load_t in_reg_q;  // intake register: key material, reset and cleared to zero
  key_load_t in_reg_d;
  logic      in_reg_en;
  logic      in_valid_q;
  logic      in_req_tgl_q;
  logic      in_ack_seen_q;
  logic      in_done_seen_q;
  logic      in_csr_prio_q;  // the CSR path has priority at the next tie
  logic      in_take_port;
  logic      in_take_csr;
  logic      in_take;
  logic      in_ack_edge;
  logic      in_done_edge;
  key_done_t in_done_q;  // captured report
  logic      in_done_port_q;  // one-cycle report pulses
  logic      in_done_csr_q;

  // Synchronized toggles and ready level.
  logic      sync_ack_tgl;
  logic      sync_done_tgl;
  logic      sync_e_ready;

  hce_sync_2ff #(
      .Width(3)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({ack_tgl_i, done_tgl_i, e_ready_i}),
      .q_o   ({sync_ack_tgl, sync_done_tgl, sync_e_ready})
  );

  assign in_ack_edge  = (sync_ack_tgl != in_ack_seen_q);
  assign in_done_edge = (sync_done_tgl != in_done_seen_q);

  // ---------------------------------------------------------------------------------------------
  // Arbiter: one operation at a time, round-robin between the two paths at a tie
  // ---------------------------------------------------------------------------------------------
  assign key_ready_o  = (in_state_q == IN_IDLE) && sync_e_ready && (!csr_valid_i || !in_csr_prio_q);
  assign csr_ready_o  = (in_state_q == IN_IDLE) && sync_e_ready && (!key_valid_i || in_csr_prio_q);
  assign in_take_port = key_valid_i && key_ready_o;
  assign in_take_csr  = csr_valid_i && csr_ready_o;
  assign in_take      = in_take_port || in_take_csr;

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    in_state_d = in_state_q;
    unique case (in_state_q)
      IN_IDLE: begin
        if (in_take) begin
          in_state_d = IN_ACK;
        end
      end
      IN_ACK: begin
        if (in_ack_edge) begin
          in_state_d = IN_DONE;
        end
      end
      IN_DONE: begin
        if (in_done_edge) begin
          in_state_d = IN_IDLE;
        end
      end
      default: begin
        in_state_d = IN_IDLE;
      end
    endcase
    // The engine side reset or refilling: the operation in flight is gone.
    if (!sync_e_ready) begin
      in_state_d = IN_IDLE;
    end
  end

  // Intake register: loaded at the handshake, cleared once the engine side has captured it.
  always_comb begin
    in_reg_d  = '0;
    in_reg_en = 1'b0;
    if (in_take) begin
      in_reg_d  = in_take_csr ? csr_i : key_i;
      in_reg_en = 1'b1;
    end else if (((in_state_q == IN_ACK) && in_ack_edge) || !sync_e_ready) begin
      in_reg_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q     <= IN_IDLE;
      in_valid_q     <= 1'b0;
      in_req_tgl_q   <= 1'b0;
      in_ack_seen_q  <= 1'b0;
      in_done_seen_q <= 1'b0;
      in_csr_prio_q  <= 1'b0;
      in_done_port_q <= 1'b0;
      in_done_csr_q  <= 1'b0;
    end else begin
      in_state_q <= in_state_d;
      in_ack_seen_q <= sync_ack_tgl;
      in_done_seen_q <= sync_done_tgl;
      in_done_port_q <= (in_state_q == IN_DONE) && in_done_edge && sync_e_ready && !done_i.from_csr;
      in_done_csr_q <= (in_state_q == IN_DONE) && in_done_edge && sync_e_ready && done_i.from_csr;
      if (in_take) begin
        in_req_tgl_q  <= !in_req_tgl_q;
        in_csr_prio_q <= in_take_port;
      end
      if (in_reg_en) begin
        in_valid_q <= in_take;
      end
    end
  end

  // Key material: reset to zero like control state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reg_q <= '0;
    end else if (in_reg_en) begin
      in_reg_q <= in_reg_d;
    end
  end

  // The done report is stable in eclk from before its toggle flips until the next operation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_done_q <= '0;
    end else if ((in_state_q == IN_DONE) && in_done_edge) begin
      in_done_q <= done_i;
    end
  end

  assign req_tgl_o      = in_req_tgl_q;
  assign intake_o       = in_reg_q;
  assign intake_valid_o = in_valid_q;
  assign key_done_o     = in_done_port_q;
  assign key_done_rpt_o = in_done_q;
  assign csr_done_o     = in_done_csr_q;
  assign csr_done_rpt_o = in_done_q;

endmodule

`default_nettype wire
