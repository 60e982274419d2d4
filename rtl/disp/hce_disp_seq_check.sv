// Chain and tree descriptor check: the status of an OP_CHAIN or OP_TREE job before it reads or
// writes anything, and its read plan (aclk).
//
// Function: the dispatcher's checks 4, 5 and 8 for the chain and tree modes, then the
// sequencer's checks S1 to S3 of the programming model ("Chain and tree checks"), in that order;
// the first failure is the status. Done in the dispatcher, so that a job that fails them issues
// no read and writes nothing. A chain job that passes them but needs a part not built in this
// release (the XMSS form, the context prefix) ends with ST_BAD_OPCODE, as does every tree job.
// Read plan of a passing chain job: prefix (SEQ_PRE_MEM) and template as one read at tmpl_addr,
// then the first chain value at src_addr; output n bytes.
// Latency: combinational (between the dispatcher's input register and its window).
// Handshakes: none.

`default_nettype none

module hce_disp_seq_check #(
    parameter int unsigned NumCtx = 64  // context slots of the configuration
) (
    input wire hce_pkg::job_t job_i,  // job from the queue manager, OP_CHAIN or OP_TREE
    output hce_pkg::status_e status_o,  // ST_OK or the first failed check
    output logic [16:0] tmpl_rd_len_o,  // prefix and template bytes read at tmpl_addr
    output logic [hce_pkg::LEN_W-1:0] out_len_o  // bytes the job writes: n
);

  import hce_pkg::*;

  localparam int unsigned FieldMaxBytes = 4;  // counter and index fields
  localparam int unsigned KmBytes = 4;  // XMSS form: the key-and-mask word
  localparam logic [7:0] TmplMaxSha256 = 8'd119;  // two blocks less padding and length
  localparam logic [7:0] TmplMaxSha512 = 8'd239;
  localparam logic [7:0] TmplMaxShake256 = 8'd135;  // one rate block less padding

  /* verilator lint_off UNUSEDSIGNAL */  // addresses are not checked here
  desc_t             desc;
  desc_chain_t       chn;
  /* verilator lint_on UNUSEDSIGNAL */
  mode_e             mode;
  logic              sha2;
  logic              mode_ok;
  logic        [7:0] n_min;
  logic        [7:0] n_max;
  logic        [7:0] tmpl_max;
  logic        [7:0] pre_bytes;

  assign desc = job_i.desc;
  assign chn = desc_chain_t'(desc.spec);
  assign mode = mode_e'(desc.mode);

  assign mode_ok = (mode == MODE_SHA256) || (mode == MODE_SHA512) || (mode == MODE_SHAKE256);
  assign sha2 = mode != MODE_SHAKE256;

  // n ranges of the programming model ("n"): plain form, and the XMSS form.
  always_comb begin
    n_min    = 8'd16;
    n_max    = 8'd64;
    tmpl_max = TmplMaxShake256;
    if (mode == MODE_SHA256) begin
      n_min    = chn.ctl.xmss ? 8'd32 : 8'd16;
      n_max    = 8'd32;
      tmpl_max = TmplMaxSha256;
    end else if (mode == MODE_SHA512) begin
      n_min    = chn.ctl.xmss ? 8'd64 : 8'd16;
      tmpl_max = TmplMaxSha512;
    end else if (chn.ctl.xmss) begin
      n_max = 8'd32;
    end
  end

  assign pre_bytes = (chn.ctl.pre_src == SEQ_PRE_MEM) ? mode_block_bytes(mode) : 8'd0;

  // ---------------------------------------------------------------------------------------------
  // Patch fields of a chain job: step counter, chain index, chain value (plain form) or the
  // key-and-mask word (XMSS form). Ends are 9 bits wide: an offset plus a width may pass 255.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumFields = 3;

  logic [NumFields-1:0][8:0] fld_off;
  logic [NumFields-1:0][8:0] fld_end;
  logic [NumFields-1:0]      fld_used;
  logic                      fld_past;  // a field ends after the template
  logic                      fld_overlap;  // two fields share a byte

  always_comb begin : field_build
    fld_off[0]  = 9'(chn.ctr_off);
    fld_end[0]  = 9'(chn.ctr_off) + 9'(chn.widths.ctr_bytes);
    fld_used[0] = chn.widths.ctr_bytes != '0;
    fld_off[1]  = 9'(chn.cidx_off);
    fld_end[1]  = 9'(chn.cidx_off) + 9'(chn.widths.idx_bytes);
    fld_used[1] = chn.widths.idx_bytes != '0;
    if (chn.ctl.xmss) begin
      fld_off[2] = 9'(chn.tmpl_len) - 9'(KmBytes);
      fld_end[2] = 9'(chn.tmpl_len);
    end else begin
      fld_off[2] = 9'(chn.cv_off);
      fld_end[2] = 9'(chn.cv_off) + 9'(chn.n_bytes);
    end
    fld_used[2] = 1'b1;
  end

  always_comb begin : field_compare
    fld_past    = 1'b0;
    fld_overlap = 1'b0;
    for (int unsigned a = 0; a < NumFields; a++) begin
      if (fld_used[a] && (fld_end[a] > 9'(chn.tmpl_len))) begin
        fld_past = 1'b1;
      end
      for (int unsigned b = a + 1; b < NumFields; b++) begin
        if (fld_used[a] && fld_used[b] && (fld_off[a] < fld_end[b]) &&
            (fld_off[b] < fld_end[a])) begin
          fld_overlap = 1'b1;
        end
      end
    end
  end

  // Counter and chain index fit their widths (widths above 4 fail before these are used).
  logic [17:0] ctr_last;  // start_ctr + step_count - 1
  logic        ctr_fits;
  logic        cidx_fits;

  assign ctr_last = 18'(chn.start_ctr) + 18'(chn.step_count) - 18'd1;

  always_comb begin : fit_check
    unique case (chn.widths.ctr_bytes)
      3'd1: ctr_fits = ctr_last < 18'h100;
      3'd2: ctr_fits = ctr_last < 18'h10000;
      default: ctr_fits = 1'b1;
    endcase
    unique case (chn.widths.idx_bytes)
      3'd0: cidx_fits = chn.cidx_val == '0;
      3'd1: cidx_fits = chn.cidx_val < 32'h100;
      3'd2: cidx_fits = chn.cidx_val < 32'h10000;
      3'd3: cidx_fits = chn.cidx_val < 32'h1000000;
      default: cidx_fits = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Checks in the order of the programming model; the first failure decides.
  // ---------------------------------------------------------------------------------------------
  logic s1_field;  // S1
  logic s2_length;  // S2
  logic s3_field;  // S3
  logic ctx_bad;

  assign ctx_bad = (chn.ctl.pre_src == SEQ_PRE_CTX) ? (32'(desc.ctx_slot) >= NumCtx) :
                                                      (desc.ctx_slot != '0);

  assign s1_field = (desc.key_slot != '0) || desc.flags[FLAG_KEEP_CTX] ||
                    (chn.ctl.rsvd != '0) || chn.widths.rsvd3 || chn.widths.rsvd7 ||
                    (2'(chn.ctl.pre_src) == 2'd3) || (chn.rsvd40 != '0) || (chn.rsvd54 != '0) ||
                    chn.ctl.hgt_child || ctx_bad || (!sha2 && (chn.ctl.pre_src != SEQ_PRE_NONE)) ||
                    (sha2 && chn.ctl.xmss && (chn.ctl.pre_src == SEQ_PRE_NONE)) ||
                    (chn.step_count == '0);

  assign s2_length = (chn.n_bytes < n_min) || (chn.n_bytes > n_max) ||
                     (desc.src_len != LEN_W'(chn.n_bytes)) ||
                     ((desc.out_len != '0) && (desc.out_len != LEN_W'(chn.n_bytes)));

  assign s3_field = (chn.tmpl_len == '0) || (chn.tmpl_len > tmpl_max) ||
                    (chn.ctl.xmss && (chn.tmpl_len < 8'(KmBytes))) ||
                    (chn.widths.ctr_bytes == '0) ||
                    (32'(chn.widths.ctr_bytes) > FieldMaxBytes) ||
                    (32'(chn.widths.idx_bytes) > FieldMaxBytes) ||
                    ((chn.widths.idx_bytes == '0) && (chn.cidx_off != '0)) ||
                    (chn.ctl.xmss && (chn.cv_off != '0)) || fld_past || fld_overlap ||
                    !ctr_fits || !cidx_fits;

  always_comb begin : check_order
    status_o = ST_OK;
    if (job_i.status != ST_OK) begin
      status_o = job_i.status;
    end else if (opcode_e'(desc.opcode) != OP_CHAIN) begin
      status_o = ST_BAD_OPCODE;  // tree jobs: not built in this release
    end else if (!mode_ok) begin
      status_o = ST_BAD_MODE;
    end else if ((desc.rsvd4 != '0) || (desc.flags[7:4] != '0)) begin
      status_o = ST_BAD_FIELD;
    end else if (sha2 && (desc.out_len > LEN_W'(mode_digest_bytes(mode)))) begin
      status_o = ST_BAD_LENGTH;
    end else if (s1_field) begin
      status_o = ST_BAD_FIELD;
    end else if (s2_length) begin
      status_o = ST_BAD_LENGTH;
    end else if (s3_field) begin
      status_o = ST_BAD_FIELD;
    end else if (chn.ctl.xmss || (chn.ctl.pre_src == SEQ_PRE_CTX)) begin
      status_o = ST_BAD_OPCODE;  // XMSS form and context prefix: not built in this release
    end
  end

  // The identity is not checked here.
  logic unused_id;

  assign unused_id     = ^job_i.id;

  assign tmpl_rd_len_o = 17'(pre_bytes) + 17'(chn.tmpl_len);
  assign out_len_o     = LEN_W'(chn.n_bytes);

endmodule

`default_nettype wire
