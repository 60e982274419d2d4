// Context store: checks C1 to C3 of a restore or prefix read, and its word counts.
//
// Function: on the transfer's request and the slot's registered header: C1 and C2 (the
// header's state and mode against the part's opcode and mode; a prefix read's own rule: an
// unkeyed session of whole blocks), C3 (a keyed session's key load count against the key
// store's), an uncorrectable header (ST_ECC_CTX); whether the state words are skipped (the
// core still holds them, the session is at its IV, or an OP_UPDATE absorbs no block); and the
// restore's state and partial-block word counts.
// Latency: combinational; the transfer sequencer registers the results in E_CHECK.
// Handshakes: none.

`default_nettype none

module hce_ctx_check (
    input wire hce_pkg::ctx_req_t req_i,  // the transfer's request
    input wire hce_pkg::ctx_hdr_t hdr_i,  // the slot's header
    input wire logic hdr_uncorr_i,  // header uncorrectable
    input wire hce_pkg::key_gen_t key_gen_i,  // count of hdr_i.key_slot
    input wire logic resident_valid_i,  // engine's resident slot
    input wire logic [hce_pkg::CTX_W-1:0] resident_slot_i,
    output hce_pkg::status_e status_o,  // first failed check
    output logic clear_o,  // C1 or C3: empty the slot
    output logic skip_o,  // state words skipped
    output logic [4:0] nstate_o,  // state words of the mode
    output logic [4:0] npart_o  // partial-block words
);

  import hce_pkg::*;

  localparam int unsigned CntW = 5;  // state or partial word count, 0 to 25
  localparam logic [CntW-1:0] Sha2Words = CntW'(CTX_SHA2_STATE_WORDS);
  localparam logic [CntW-1:0] KeccakWords = CntW'(CTX_KECCAK_STATE_WORDS);

  // Word counts of the header's mode.
  logic [CntW-1:0] hdr_nstate;
  logic [CntW-1:0] hdr_npart;
  logic [     8:0] hdr_part_round;

  assign hdr_nstate     = mode_is_keccak(hdr_i.mode) ? KeccakWords : Sha2Words;
  assign hdr_part_round = {1'b0, hdr_i.part_bytes} + 9'd7;
  assign hdr_npart      = CntW'(hdr_part_round >> 3);

  // ---------------------------------------------------------------------------------------------
  // Checks C1 to C3
  // ---------------------------------------------------------------------------------------------
  status_e       chk_status;
  logic          chk_skip;
  logic          chk_clear;
  logic          chk_state_ok;
  logic          chk_mode_ok;
  logic    [7:0] chk_rem;  // bytes that complete the partial block
  logic          chk_no_block;
  logic          chk_resident;

  always_comb begin : check_state
    chk_state_ok = 1'b0;
    unique case (req_i.opcode)
      OP_UPDATE, OP_FINAL: chk_state_ok = (hdr_i.state == CTX_ST_ABSORB);
      OP_SQUEEZE:          chk_state_ok = (hdr_i.state == CTX_ST_SQUEEZE);
      default:             chk_state_ok = 1'b0;
    endcase
    if (req_i.op == CTX_OP_PREFIX) begin
      // A prefix is an unkeyed session of whole blocks: no partial block, not at the IV.
      chk_state_ok = (hdr_i.state == CTX_ST_ABSORB) && !hdr_i.keyed && !hdr_i.at_iv &&
          (hdr_i.part_bytes == '0);
    end
  end

  assign chk_mode_ok  = (hdr_i.mode == req_i.mode);
  assign chk_rem      = mode_block_bytes(hdr_i.mode) - hdr_i.part_bytes;
  assign chk_no_block = (req_i.msg_len < LEN_W'(chk_rem));
  assign chk_resident = resident_valid_i && (resident_slot_i == req_i.slot) && req_i.state_kept;

  always_comb begin : check_status
    chk_clear = 1'b0;
    if (hdr_uncorr_i) begin
      chk_status = ST_ECC_CTX;
      chk_clear  = 1'b1;
    end else if (!chk_state_ok || !chk_mode_ok) begin
      chk_status = ST_CTX_INVALID;
    end else if (hdr_i.keyed && (hdr_i.key_gen != key_gen_i)) begin
      chk_status = ST_KEY_CHANGED;
      chk_clear  = 1'b1;
    end else begin
      chk_status = ST_OK;
    end
  end

  // State words are skipped where the core already holds them (resident), where the session
  // is at its IV, and for an update that absorbs no block; a prefix read always sends them.
  assign chk_skip = (req_i.op == CTX_OP_RESTORE) &&
      (hdr_i.at_iv || chk_resident || ((req_i.opcode == OP_UPDATE) && chk_no_block));


  assign status_o = chk_status;
  assign clear_o = chk_clear;
  assign skip_o = chk_skip;
  assign nstate_o = hdr_nstate;
  assign npart_o = hdr_npart;

  // Request fields a check does not use (the commit's header, count and state flag) and
  // header fields it does not read (squeeze offset, key slot, customization flag).
  logic unused_fields;

  assign unused_fields = ^{req_i.hdr, req_i.byte_cnt, req_i.state_wr, hdr_i};

endmodule

`default_nettype wire
