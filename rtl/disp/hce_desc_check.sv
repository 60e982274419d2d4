// Descriptor field check: decides a job's status before it is given to a core.
//
// Function: checks opcode, mode, key slot, reserved fields and output length against the
// programming model (architecture specification, "Descriptor checks", in the order listed
// there), then the multi-part checks M1 and M2 ("Multi-part sessions"), and computes the
// job's effective output length and customization-string length. needs_core_o is the NOR of
// all failures, formed beside the priority choice of the status, so that the dispatcher's class
// bits wait for no status: the check shares one aclk cycle with the queue manager's job FIFO
// and bypass multiplexers and the dispatcher's input register.
// Latency: combinational. Handshakes: none.

`default_nettype none

module hce_desc_check #(
    parameter int unsigned NumKeys = 16,  // key slots present
    parameter int unsigned NumCtx  = 64   // context slots present
) (
    input wire hce_pkg::job_t job_i,  // job from the queue manager
    output hce_pkg::status_e status_o,  // ST_OK or the first failed check
    output logic needs_core_o,  // the job runs on a core
    output logic [hce_pkg::LEN_W-1:0] out_len_o,  // bytes the engine writes
    output logic [16:0] cust_len_o  // N and S bytes read before the message
);

  import hce_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */  // address and length fields are not checked here
  desc_t      desc;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the address is not checked here
  desc_cust_t cust;
  /* verilator lint_on UNUSEDSIGNAL */
  mode_e      mode;
  opcode_e    opcode;
  logic       mode_ok;
  logic       fixed_out;

  assign desc   = job_i.desc;
  assign cust   = desc_cust_t'(desc.spec);
  assign mode   = mode_e'(desc.mode);
  assign opcode = opcode_e'(desc.opcode);

  // Parts of multi-part sessions (programming model, "Multi-part sessions").
  logic part;
  logic part_keyed;  // an OP_INIT of a keyed session: HMAC (FLAG_HMAC) or a KMAC mode
  logic part_cust_view;  // bytes 32..63 are the desc_cust_t view (an OP_INIT of such a mode)

  assign part = ((opcode == OP_INIT) || (opcode == OP_UPDATE) ||
      (opcode == OP_FINAL) || (opcode == OP_SQUEEZE) || (opcode == OP_CLEAR));
  assign part_keyed = (opcode == OP_INIT) && (desc.flags[FLAG_HMAC] || mode_is_kmac(mode));
  assign part_cust_view = (opcode == OP_INIT) && mode_has_cust(mode);

  // Mode allowed with the opcode: OP_MAC takes SHA-2 (HMAC) and KMAC modes, OP_HASH the rest;
  // the parts of a session any mode, OP_SQUEEZE an XOF only, OP_CLEAR no mode at all.
  always_comb begin
    mode_ok = 1'b0;
    if (opcode == OP_CLEAR) begin
      mode_ok = 1'b1;
    end else if (mode_is_valid(mode)) begin
      if (opcode == OP_MAC) begin
        mode_ok = mode_is_sha2(mode) || mode_is_kmac(mode);
      end else if (opcode == OP_SQUEEZE) begin
        mode_ok = mode_is_xof(mode);
      end else if (part) begin
        mode_ok = 1'b1;
      end else begin
        mode_ok = !mode_is_kmac(mode);
      end
    end
  end

  // Checks M1 and M2 of the parts.
  logic m1_bad;
  logic m2_bad;

  assign m1_bad = (32'(desc.ctx_slot) >= NumCtx) ||
      (desc.flags[FLAG_KEEP_CTX] && ((opcode != OP_FINAL) && (opcode != OP_SQUEEZE))) ||
      (desc.flags[FLAG_KEEP_CTX] && (opcode == OP_FINAL) && !mode_is_xof(
      mode
  )) || ((opcode == OP_INIT) && desc.flags[FLAG_HMAC] && !mode_is_sha2(
      mode
  )) || (part_keyed && (32'(desc.key_slot) >= NumKeys)) || (!part_keyed && (desc.key_slot != '0)) ||
      (!part_cust_view && (desc.spec != '0));
  assign m2_bad = ((desc.out_len != '0) &&
                   ((opcode == OP_INIT) || (opcode == OP_UPDATE) || (opcode == OP_CLEAR))) ||
      ((desc.src_len != '0) && ((opcode == OP_SQUEEZE) || (opcode == OP_CLEAR)));

  // Fixed-output modes take at most the digest size (a shorter length truncates).
  assign fixed_out = !mode_is_xof(mode) && !mode_is_kmac(mode);

  // Checks in specification order; the first failure decides the status. Whether the job runs
  // on a core is the NOR of all failures, in parallel with the priority choice, so that the
  // dispatcher's class bits do not wait for the status.
  logic fail_opcode;
  logic fail_mode;
  logic fail_field;  // reserved fields, the OP_MAC key slot, the customization view
  logic fail_length;  // a fixed-output length past the digest
  logic fail_m1;
  logic fail_m2;

  assign fail_opcode = (opcode != OP_HASH) && (opcode != OP_MAC) && !part;
  assign fail_mode = !mode_ok;
  assign fail_field = (desc.rsvd4 != '0) || (desc.flags[7:5] != '0) ||
      (desc.flags[FLAG_HMAC] && (opcode != OP_INIT)) ||
      ((opcode == OP_MAC) && (32'(desc.key_slot) >= NumKeys)) ||
      ((opcode != OP_CLEAR) && mode_has_cust(
          mode
      ) && (cust.rsvd != '0)) || ((opcode != OP_CLEAR) && mode_is_kmac(
          mode
      ) && (cust.n_len != '0));  // N is "KMAC"
  assign fail_length = (opcode != OP_CLEAR) && fixed_out &&
      (desc.out_len > LEN_W'(mode_digest_bytes(
      mode
  )));
  assign fail_m1 = part && m1_bad;
  assign fail_m2 = part && m2_bad;

  always_comb begin : check_order
    status_o = ST_OK;
    if (job_i.status != ST_OK) begin
      status_o = job_i.status;
    end else if (opcode == OP_NOP) begin
      status_o = ST_OK;
    end else if (fail_opcode) begin
      status_o = ST_BAD_OPCODE;
    end else if (fail_mode) begin
      status_o = ST_BAD_MODE;
    end else if (fail_field) begin
      status_o = ST_BAD_FIELD;
    end else if (fail_length) begin
      status_o = ST_BAD_LENGTH;
    end else if (fail_m1) begin
      status_o = ST_BAD_FIELD;
    end else if (fail_m2) begin
      status_o = ST_BAD_LENGTH;
    end
  end

  assign needs_core_o = (job_i.status == ST_OK) && (opcode != OP_NOP) &&
      !(fail_opcode || fail_mode || fail_field || fail_length || fail_m1 || fail_m2);

  // The job's identity is not checked here.
  logic unused_id;

  assign unused_id  = ^job_i.id;

  assign out_len_o  = (desc.out_len == '0) ? LEN_W'(mode_digest_bytes(mode)) : desc.out_len;
  assign cust_len_o = mode_has_cust(mode) ? (17'(cust.n_len) + 17'(cust.s_len)) : '0;

endmodule

`default_nettype wire
