// Chain and tree descriptor check: the status of an OP_CHAIN or OP_TREE job before it reads or
// writes anything, and its read plan (aclk).
//
// Function: the dispatcher's checks 4, 5 and 8 for the chain and tree modes, then the
// sequencer's checks S1 to S4 of the programming model ("Chain and tree checks"), in that order;
// the first failure is the status. Done in the dispatcher, so that a job that fails them issues
// no read and writes nothing. A tree whose spill area the programming model asks for (R x
// parts above 0) is marked: its node stack may spill.
// Read plan of a passing job: prefix (SEQ_PRE_MEM) and template as one read at tmpl_addr, then
// the source (the first chain value, or the leaves); output n bytes. ok_o (no failure) is the
// NOR of the failures beside the status's priority choice, and the fit of the counter and node
// index is decided from split sums, so that the deepest path from the descriptor is one short
// carry chain and a few gates.
// Latency: combinational, ahead of the dispatcher's input register, in the cycle in which the
// queue manager offers the job. Handshakes: none.

`default_nettype none

module hce_disp_seq_check #(
    parameter int unsigned NumCtx = 64,  // context slots of the configuration
    parameter int unsigned StackWords = 64  // node stack words per core
) (
    input wire hce_pkg::job_t job_i,  // job from the queue manager, OP_CHAIN or OP_TREE
    output hce_pkg::status_e status_o,  // ST_OK or the first failed check
    output logic ok_o,  // status_o is ST_OK, from the failures in parallel
    output logic [16:0] tmpl_rd_len_o,  // prefix and template bytes read at tmpl_addr
    output logic [hce_pkg::LEN_W-1:0] out_len_o,  // bytes the job writes: n
    output logic spill_o  // a tree that needs a spill area: its stack may spill
);

  import hce_pkg::*;

  localparam int unsigned FieldMaxBytes = 4;  // counter and index fields
  localparam int unsigned KmBytes = 4;  // XMSS form: the key-and-mask word
  localparam logic [7:0] TmplMaxSha256 = 8'd119;  // two blocks less padding and length
  localparam logic [7:0] TmplMaxSha512 = 8'd239;
  localparam logic [7:0] TmplMaxShake256 = 8'd135;  // one rate block less padding
  localparam int unsigned MaxLeaves = 4096;
  localparam int unsigned NumFields = 4;

  /* verilator lint_off UNUSEDSIGNAL */  // addresses are not checked here
  desc_t             desc;
  desc_chain_t       chn;
  desc_tree_t        tre;
  /* verilator lint_on UNUSEDSIGNAL */
  mode_e             mode;
  logic              sha2;
  logic              tree;
  logic              mode_ok;
  logic        [7:0] n_min;
  logic        [7:0] n_max;
  logic        [7:0] tmpl_max;
  logic        [7:0] pre_bytes;

  assign desc = job_i.desc;
  assign chn = desc_chain_t'(desc.spec);
  assign tre = desc_tree_t'(desc.spec);
  assign mode = mode_e'(desc.mode);
  assign tree = opcode_e'(desc.opcode) == OP_TREE;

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
  // Patch fields: counter or height, chain or node index, then the chain value (chain), the
  // left and right children (tree), or the key-and-mask word (XMSS form). Ends are 9 bits wide:
  // an offset plus a width may pass 255.
  // ---------------------------------------------------------------------------------------------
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
    fld_off[3]  = 9'(tre.right_off);
    fld_end[3]  = 9'(tre.right_off) + 9'(tre.n_bytes);
    fld_used[3] = tree && !tre.ctl.xmss;
    if (chn.ctl.xmss) begin
      fld_off[2] = 9'(chn.tmpl_len) - 9'(KmBytes);
      fld_end[2] = 9'(chn.tmpl_len);
    end else begin
      fld_off[2] = 9'(chn.cv_off);  // chain value, or the tree's left child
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

  // Number fields fit their widths (widths above 4 fail before these are used): the chain's
  // last counter start_ctr + step_count - 1 and its chain index, the tree's largest node index
  // (B >> 1) + floor(N / 2) - 1. Each sum is split at a byte or 12-bit boundary, so that the
  // only carry chain is that of the low part: a step count of 1 to 255 (0 fails S1 first)
  // carries at most 1 out of the counter's low byte, and floor(N / 2) of 1 to 2048 (N of 2 to
  // 4096, S1) at most 1 out of the node index base's low 12 bits. The high part fits exactly
  // when it is below its limit less that carry.
  localparam int unsigned IdxLowBits = 12;  // floor(N / 2) of MaxLeaves leaves fits in 12 bits

  logic        ctr_carry;  // start_ctr[7:0] + step_count - 1 carries into start_ctr[15:8]
  logic [30:0] idx_half;  // idx_base >> 1
  /* verilator lint_off UNUSEDSIGNAL */  // its low byte is below every limit
  logic [12:0] idx_low;  // (idx_base >> 1)[11:0] + floor(N / 2) - 1
  /* verilator lint_on UNUSEDSIGNAL */
  logic        idx_carry;  // it carries into (idx_base >> 1)[30:12]
  logic [18:0] idx_high;  // (idx_base >> 1)[30:12]
  logic        ctr_fits;
  logic        idx_fits;

  assign ctr_carry = (9'(chn.start_ctr[7:0]) + 9'(chn.step_count)) > 9'd256;
  assign idx_half  = tre.idx_base[31:1];
  assign idx_low   = 13'(idx_half[IdxLowBits-1:0]) + 13'(tre.leaf_count[12:1]) - 13'd1;
  assign idx_carry = idx_low[IdxLowBits];
  assign idx_high  = idx_half[30:IdxLowBits];

  always_comb begin : fit_check
    unique case (chn.widths.ctr_bytes)
      3'd1: ctr_fits = tree || ((chn.start_ctr[15:8] == '0) && !ctr_carry);
      3'd2: ctr_fits = tree || !((chn.start_ctr[15:8] == '1) && ctr_carry);
      default: ctr_fits = 1'b1;
    endcase
    if (!tree) begin
      unique case (chn.widths.idx_bytes)
        3'd0: idx_fits = chn.cidx_val == '0;
        3'd1: idx_fits = chn.cidx_val[31:8] == '0;
        3'd2: idx_fits = chn.cidx_val[31:16] == '0;
        3'd3: idx_fits = chn.cidx_val[31:24] == '0;
        default: idx_fits = 1'b1;
      endcase
    end else begin
      unique case (chn.widths.idx_bytes)
        3'd0: idx_fits = 1'b1;
        3'd1: idx_fits = (idx_high == '0) && !idx_carry && (idx_low[11:8] == '0);
        3'd2: idx_fits = (idx_high[18:4] == '0) && !((idx_high[3:0] == '1) && idx_carry);
        3'd3: idx_fits = (idx_high[18:12] == '0) && !((idx_high[11:0] == '1) && idx_carry);
        default: idx_fits = 1'b1;  // below 2^31 + 2^11
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tree: height H = ceil(log2 N), the stack depth D and capacity C per part, and the spill area
  // the programming model asks for (S4). H and W are one-hot codes from compares of N and n with
  // constants, and each (H, W, parts) case has its spill size as an elaboration constant, so that
  // no subtract, priority encoder or multiply lies between the descriptor and the status. The
  // codes cover N of 2 to MaxLeaves and n of 1 to 64; any other N or n fails S1 or S2 first.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MaxHeight = $clog2(MaxLeaves);  // H of MaxLeaves leaves
  localparam int unsigned MaxWords = 8;  // W of the longest n, 64 bytes

  logic [MaxHeight:0] leaves_gt;  // leaves_gt[k]: N > 2^k
  // The codes of heights and widths whose cases need no spill area at any parts are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxHeight:1] height_oh;  // H = h
  logic [ MaxWords:1] words_oh;  // W = ceil(n / 8) = w
  /* verilator lint_on UNUSEDSIGNAL */
  logic               split;  // two parts: SHA-256 plain form without FLAG_NO_PAIR
  logic               spill_short;  // the spill area is below the size S4 asks for
  logic               spill_needed;  // the tree's case needs a spill area (R not 0)

  for (genvar k = 0; k <= MaxHeight; k++) begin : gen_leaves_gt
    assign leaves_gt[k] = tre.leaf_count > 16'(unsigned'(2 ** k));
  end

  for (genvar h = 1; h <= MaxHeight; h++) begin : gen_height
    assign height_oh[h] = leaves_gt[h-1] && !leaves_gt[h];
  end

  for (genvar w = 1; w <= MaxWords; w++) begin : gen_words
    assign words_oh[w] = (tre.n_bytes > 8'(unsigned'(8 * (w - 1)))) &&
                         (tre.n_bytes <= 8'(unsigned'(8 * w)));
  end

  assign split = (mode == MODE_SHA256) && !tre.ctl.xmss && !desc.flags[FLAG_NO_PAIR];

  // Per case: D = max(H - 1, 0) with one part, max(H - 2, 0) with two; C = floor(M / W) with
  // M = StackWords, or StackWords / 2 per part; the spill area max(D - C, 0) x W x 8 bytes per
  // part.
  logic [MaxHeight:1][MaxWords:1][1:0] spill_short_case;
  logic [MaxHeight:1][MaxWords:1][1:0] spill_need_case;

  for (genvar h = 1; h <= MaxHeight; h++) begin : gen_case_h
    for (genvar w = 1; w <= MaxWords; w++) begin : gen_case_w
      for (genvar p = 1; p <= 2; p++) begin : gen_case_parts
        localparam int unsigned CaseDepth = (h > p) ? (h - p) : 0;
        localparam int unsigned CaseCap = (StackWords / p) / w;
        localparam int unsigned CaseOver = (CaseDepth > CaseCap) ? (CaseDepth - CaseCap) : 0;
        localparam int unsigned CaseNeed = CaseOver * w * 8 * p;
        if (CaseNeed > 0) begin : gen_need
          assign spill_need_case[h][w][p-1] = height_oh[h] && words_oh[w] && (split == (p == 2));
          assign spill_short_case[h][w][p-1] = spill_need_case[h][w][p-1] &&
              (tre.spill_len < 16'(CaseNeed));
        end else begin : gen_no_need
          assign spill_need_case[h][w][p-1]  = 1'b0;
          assign spill_short_case[h][w][p-1] = 1'b0;
        end
      end
    end
  end

  assign spill_short  = spill_short_case != '0;
  assign spill_needed = spill_need_case != '0;

  // ---------------------------------------------------------------------------------------------
  // Checks in the order of the programming model; the first failure decides.
  // ---------------------------------------------------------------------------------------------
  logic s1_field;  // S1
  logic s2_length;  // S2
  logic s3_field;  // S3
  logic ctx_bad;
  logic rsvd_bad;  // reserved bytes and bits of the view
  logic count_bad;  // step count or leaf count
  logic unused_bad;  // an unused number field's offset (or chain index value) not 0
  logic xmss_off_bad;  // XMSS form: a chain value or child offset not 0
  logic src_len_ok;  // slen is n (chain) or N x n (tree)

  assign ctx_bad = (chn.ctl.pre_src == SEQ_PRE_CTX) ? (32'(desc.ctx_slot) >= NumCtx) :
                                                      (desc.ctx_slot != '0);
  assign rsvd_bad = tree ? (tre.ctl.rsvd != '0) :
                           ((chn.ctl.rsvd != '0) || chn.ctl.hgt_child || (chn.rsvd40 != '0) ||
                            (chn.rsvd54 != '0));
  assign count_bad = tree ? ((tre.leaf_count < 16'd2) || (32'(tre.leaf_count) > MaxLeaves)) :
                            (chn.step_count == '0);

  assign s1_field = (desc.key_slot != '0) || desc.flags[FLAG_KEEP_CTX] || rsvd_bad ||
                    chn.widths.rsvd3 || chn.widths.rsvd7 || (2'(chn.ctl.pre_src) == 2'd3) ||
                    ctx_bad || (!sha2 && (chn.ctl.pre_src != SEQ_PRE_NONE)) ||
                    (sha2 && chn.ctl.xmss && (chn.ctl.pre_src == SEQ_PRE_NONE)) || count_bad;

  // A tree's slen is compared with N x n without a multiplier or a carry chain: the partial
  // products N x 2^i of the bits of n (n below 128: a longer n fails S2 by its range, as does N
  // past MaxLeaves S1) and ~slen are reduced by carry-save adders to two words whose sum is all
  // ones exactly when slen equals the product, that is when one word is the other inverted.
  localparam int unsigned ProdTerms = 7;  // bits of n that can pass S2

  function automatic logic [1:0][LEN_W-1:0] csa(logic [LEN_W-1:0] a, logic [LEN_W-1:0] b,
                                                logic [LEN_W-1:0] c);
    logic [1:0][LEN_W-1:0] r;
    r[0] = a ^ b ^ c;
    r[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  logic [ProdTerms-1:0][LEN_W-1:0] prod_term;  // N x n_i x 2^i
  logic [          1:0][LEN_W-1:0] prod_l1a;  // carry-save levels
  logic [          1:0][LEN_W-1:0] prod_l1b;
  logic [          1:0][LEN_W-1:0] prod_l2a;
  logic [          1:0][LEN_W-1:0] prod_l2b;
  logic [          1:0][LEN_W-1:0] prod_l3;
  logic [          1:0][LEN_W-1:0] prod_l4;
  logic                            tree_len_ok;

  for (genvar i = 0; i < ProdTerms; i++) begin : gen_prod_term
    assign prod_term[i] = tre.n_bytes[i] ? (LEN_W'(tre.leaf_count[12:0]) << i) : '0;
  end

  assign prod_l1a = csa(prod_term[0], prod_term[1], prod_term[2]);
  assign prod_l1b = csa(prod_term[3], prod_term[4], prod_term[5]);
  assign prod_l2a = csa(prod_l1a[0], prod_l1a[1], prod_l1b[0]);
  assign prod_l2b = csa(prod_l1b[1], prod_term[6], ~desc.src_len);
  assign prod_l3 = csa(prod_l2a[0], prod_l2a[1], prod_l2b[0]);
  assign prod_l4 = csa(prod_l3[0], prod_l3[1], prod_l2b[1]);
  assign tree_len_ok = (prod_l4[0] ^ prod_l4[1]) == '1;

  assign src_len_ok = tree ? tree_len_ok : (desc.src_len == LEN_W'(chn.n_bytes));

  assign s2_length = (chn.n_bytes < n_min) || (chn.n_bytes > n_max) || !src_len_ok ||
                     ((desc.out_len != '0) && (desc.out_len != LEN_W'(chn.n_bytes)));

  assign unused_bad = tree ? (((tre.widths.ctr_bytes == '0) && (tre.hgt_off != '0)) ||
                              ((tre.widths.idx_bytes == '0) && (tre.idx_off != '0))) :
                             ((chn.widths.idx_bytes == '0) && (chn.cidx_off != '0));
  assign xmss_off_bad = chn.ctl.xmss && ((chn.cv_off != '0) || (tree && (tre.right_off != '0)));

  assign s3_field = (chn.tmpl_len == '0) || (chn.tmpl_len > tmpl_max) ||
                    (chn.ctl.xmss && (chn.tmpl_len < 8'(KmBytes))) ||
                    (!tree && (chn.widths.ctr_bytes == '0)) ||
                    (32'(chn.widths.ctr_bytes) > FieldMaxBytes) ||
                    (32'(chn.widths.idx_bytes) > FieldMaxBytes) || unused_bad || xmss_off_bad ||
                    fld_past || fld_overlap || !ctr_fits || !idx_fits;

  // Failures in the order of the programming model; the first one decides the status. Whether
  // any failed is their OR, in parallel with the priority choice, for the dispatcher's class
  // bits (core job, pairing, spill), which need no status.
  logic fail_mode;
  logic fail_rsvd;
  logic fail_out_len;
  logic fail_spill;

  assign fail_mode    = !mode_ok;
  assign fail_rsvd    = (desc.rsvd4 != '0) || (desc.flags[7:4] != '0);
  assign fail_out_len = sha2 && (desc.out_len > LEN_W'(mode_digest_bytes(mode)));
  assign fail_spill   = tree && spill_short;

  always_comb begin : check_order
    status_o = ST_OK;
    if (job_i.status != ST_OK) begin
      status_o = job_i.status;
    end else if (fail_mode) begin
      status_o = ST_BAD_MODE;
    end else if (fail_rsvd) begin
      status_o = ST_BAD_FIELD;
    end else if (fail_out_len) begin
      status_o = ST_BAD_LENGTH;
    end else if (s1_field) begin
      status_o = ST_BAD_FIELD;
    end else if (s2_length) begin
      status_o = ST_BAD_LENGTH;
    end else if (s3_field) begin
      status_o = ST_BAD_FIELD;
    end else if (fail_spill) begin
      status_o = ST_BAD_SPILL;
    end
  end

  assign ok_o = (job_i.status == ST_OK) && !(fail_mode || fail_rsvd || fail_out_len || s1_field ||
                                             s2_length || s3_field || fail_spill);

  // The identity is not checked here.
  logic unused_id;

  assign unused_id     = ^job_i.id;

  assign tmpl_rd_len_o = 17'(pre_bytes) + 17'(chn.tmpl_len);
  assign out_len_o     = LEN_W'(chn.n_bytes);
  // The sequencer's stack needs no more than the programming model's area: an unsplit tree's
  // stack is the part stack of the formula, a split tree's lane 0 needs less ("Built in this
  // release" of the sequencer document).
  assign spill_o       = tree && spill_needed;

endmodule

`default_nettype wire
