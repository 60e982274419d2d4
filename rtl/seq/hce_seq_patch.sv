// Patch logic of one job lane's share of the template image (hce_seq_img): the next value of
// the share's bytes, and the share's block read.
//
// Function: computes the share's next bytes from the present ones for one operation of the
// lane's step control: a stream write (one whole 64-bit word; the prefix block of SEQ_PRE_MEM
// first, then the template from byte 0), the finalize (the padding and length of FIPS 180-4
// section 5.1, or the SHAKE256 suffix and pad10*1 of FIPS 202 sections 5.1 and 6.2), a patch
// (two number fields, step counter or height and chain or node index, big-endian, 0 to 4 bytes,
// through 4:1 byte selects; one n-byte value, chain value or left or right child, from the
// source bytes through a byte rotator, its amount and its field given per patch; in the XMSS
// form the key-and-mask word, the template's last four bytes, instead of the value), a word patch
// (word k of a value, in source bytes 0 to 7, rotated by 8k more into bytes 8k to 8k + 7 of the
// value field: a node popped from the stack, one word a cycle) or a load of
// a whole share (lane 1 of a tree split over both lanes takes lane 0's). Reads one whole block
// in the layout of the core's one-cycle block load. A wide share (Wide = 1: 256 bytes, lane 0)
// serves every function; a narrow one (128 bytes, lane 1) SHA-256 only.
// Latency: combinational (the register is hce_seq_img's).
// Handshakes: none (the step control sends at most one operation per cycle).

`default_nettype none

module hce_seq_patch #(
    parameter bit Wide = 1'b1,  // 256-byte share for every function; 0: 128 bytes, SHA-256
    localparam int unsigned Bytes = Wide ? 256 : 128,  // bytes of the share
    localparam int unsigned RotStages = Wide ? 8 : 7,  // rotator stages: log2(Bytes)
    localparam int unsigned WordW = Wide ? 5 : 4  // width of a 64-bit word index in the share
) (
    // Job fields (stable for the job)
    /* verilator lint_off UNUSEDSIGNAL */  // identity, counts and start value: step control's
    input wire hce_seq_pkg::seq_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Present bytes of the share, and the next ones with their enable
    input wire logic [Bytes-1:0][7:0] img_i,
    output logic [Bytes-1:0][7:0] img_d_o,
    output logic en_o,
    // Stream write: one whole word
    input wire logic wr_i,
    input wire logic [WordW-1:0] wr_word_i,
    input wire logic [hce_pkg::EBEAT_W-1:0] wr_data_i,  // byte 0 in bits 7:0
    // Finalize: padding and length
    input wire logic fin_i,
    input wire logic [hce_seq_pkg::LEN_FIELD_W-1:0] len_i,  // message bits: prefix and template
    // Patch: the two number fields and one value field
    input wire logic patch_i,
    input wire logic [31:0] ctr_i,  // step counter or height, at ctr_off
    input wire logic [31:0] idx_i,  // chain or node index, at cidx_off
    input wire logic [1:0] km_i,  // XMSS form: key-and-mask word, the template's last 4 bytes
    input wire logic [7:0] val_off_i,  // value field: n bytes from here
    input wire logic [RotStages-1:0] rot_i,  // brings the value's first byte to val_off_i
    input wire logic [Bytes-1:0][7:0] val_i,  // value source bytes
    // Word patch: word wpatch_idx_i of the value (in val_i bytes 0 to 7), with val_off_i and rot_i
    input wire logic wpatch_i,
    input wire logic [2:0] wpatch_idx_i,
    // Load of a whole share
    input wire logic load_i,
    input wire logic [Bytes-1:0][7:0] load_img_i,
    // Read of one whole block in the core's block buffer layout (hce_pkg::core_blk_t data)
    input wire logic blk_idx_i,  // block 0 or 1 of a two-block template
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] blk_o
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  if (Bytes > IMG_BYTES) begin : gen_bytes_check
    $error("hce_seq_patch: a share is at most the image (hce_seq_pkg::IMG_BYTES)");
  end

  // ---------------------------------------------------------------------------------------------
  // Finalize values. SHA-2: 0x80 after the template, zeros, and the message length in bits
  // (prefix plus template, len_i) in the last 8 (SHA-256) or 16 (SHA-512) bytes of the last
  // block, big-endian. SHAKE256: the suffix byte 0x1F after the template and 0x80 in the rate
  // block's last byte (0x9F if the two coincide).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ShakeLastByte = KECCAK_RATE_SHAKE256 * 8 - 1;

  logic [8:0] len_beg;  // the length field's first byte (SHA-2)
  logic [8:0] end_byte;  // one past the last byte of the last block (SHA-2)
  logic [8:0] tmpl_end;  // one past the template
  logic [8:0] cidx_end;
  logic [8:0] ctr_end;
  logic [8:0] val_end;
  logic [8:0] val_beg;
  logic [8:0] win_beg;  // word patch: the word's first byte
  logic [8:0] win_end;
  logic       shake;  // the share holds a SHAKE256 rate block

  always_comb begin
    unique case (job_i.fn)
      SFN_SHA512: end_byte = job_i.two_blocks ? 9'd256 : 9'd128;
      default: end_byte = job_i.two_blocks ? 9'd128 : 9'd64;
    endcase
  end
  assign len_beg  = end_byte - ((job_i.fn == SFN_SHA512) ? 9'd16 : 9'd8);
  assign shake    = Wide && (job_i.fn == SFN_SHAKE256);
  assign tmpl_end = 9'(job_i.tmpl_len);
  assign cidx_end = 9'(job_i.cidx_off) + 9'(job_i.cidx_bytes);
  assign ctr_end  = 9'(job_i.ctr_off) + 9'(job_i.ctr_bytes);
  assign val_beg  = 9'(val_off_i);
  assign val_end  = 9'(val_off_i) + 9'(job_i.n_bytes);
  assign win_beg  = val_beg + {3'b000, wpatch_idx_i, 3'b000};
  assign win_end  = win_beg + 9'd8;

  // Byte masks of the fields: bit i is set where byte i is at or past x (a thermometer code,
  // one shifter per bound instead of a compare per byte).
  function automatic logic [Bytes-1:0] from_byte(logic [8:0] x);
    return {Bytes{1'b1}} << x;
  endfunction

  logic [Bytes-1:0] tmpl_at;  // the byte after the template
  logic [Bytes-1:0] tmpl_past;  // the bytes past that one
  logic [Bytes-1:0] ctr_in;  // the counter or height field
  logic [Bytes-1:0] cidx_in;  // the chain or node index field
  logic [Bytes-1:0] val_in;  // the value field
  logic [Bytes-1:0] win_in;  // the word patch's bytes of the value field
  logic [Bytes-1:0] len_in;  // the length field
  logic [Bytes-1:0] km_in;  // XMSS form: the key-and-mask word
  logic [Bytes-1:0] km_last;  // ... its last byte
  logic [Bytes-1:0] pval_in;  // the patched value field (none in the XMSS form)

  assign tmpl_past = from_byte(tmpl_end + 9'd1);
  assign tmpl_at   = from_byte(tmpl_end) & ~tmpl_past;
  assign ctr_in    = from_byte(9'(job_i.ctr_off)) & ~from_byte(ctr_end);
  assign cidx_in   = from_byte(9'(job_i.cidx_off)) & ~from_byte(cidx_end);
  assign val_in    = from_byte(val_beg) & ~from_byte(val_end);
  assign win_in    = from_byte(win_beg) & ~from_byte(win_end) & val_in;
  assign len_in    = from_byte(len_beg) & ~from_byte(end_byte);
  assign km_in     = job_i.xmss ? (from_byte(tmpl_end - 9'd4) & ~from_byte(tmpl_end)) : '0;
  assign km_last   = from_byte(tmpl_end - 9'd1) & ~from_byte(tmpl_end);
  assign pval_in   = job_i.xmss ? '0 : val_in;

  // Byte of the length field that lands at byte i: counted from the field's end.
  function automatic logic [7:0] len_byte(logic [hce_seq_pkg::LEN_FIELD_W-1:0] len,
                                          logic [3:0] from_end);
    return len[8*from_end+:8];
  endfunction

  // Big-endian byte of a 1- to 4-byte field: byte d of the field (d = i - off) is value byte
  // width - 1 - d, counted from the least significant.
  function automatic logic [7:0] field_byte(logic [31:0] value, logic [2:0] width, logic [1:0] d);
    logic [1:0] sel;
    sel = 2'(width - 3'd1) - d;
    return value[8*sel+:8];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Value rotator: the source bytes rotated up by rot_amt, in stages of byte moves of 1, 2,
  // ..., Bytes / 2.
  // ---------------------------------------------------------------------------------------------
  logic [RotStages:0][Bytes-1:0][7:0] rot_stage;
  logic [RotStages-1:0] rot_amt;  // rot_i, plus 8k for word k of a word patch

  assign rot_amt = wpatch_i ? (rot_i + RotStages'({wpatch_idx_i, 3'b000})) : rot_i;
  assign rot_stage[0] = val_i;

  for (genvar s = 0; s < RotStages; s++) begin : gen_rot
    for (genvar i = 0; i < Bytes; i++) begin : gen_byte
      localparam int unsigned From = (i + Bytes - (1 << s)) % Bytes;  // elaboration constant

      assign rot_stage[s+1][i] = rot_amt[s] ? rot_stage[s][From] : rot_stage[s][i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next share: per byte, the loaded share, the stream word, the finalize value or the patch
  // merge.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : image_next
    img_d_o = img_i;
    for (int unsigned i = 0; i < Bytes; i++) begin
      if (load_i) begin
        img_d_o[i] = load_img_i[i];
      end else if (wr_i) begin
        if (WordW'(i / 8) == wr_word_i) begin
          img_d_o[i] = wr_data_i[8*(i%8)+:8];
        end
      end else if (fin_i) begin
        if (shake) begin
          if (tmpl_at[i]) begin
            img_d_o[i] = (i == ShakeLastByte) ? 8'h9f : 8'h1f;
          end else if (tmpl_past[i]) begin
            img_d_o[i] = (i == ShakeLastByte) ? 8'h80 : 8'h00;
          end
        end else begin
          if (tmpl_at[i]) begin
            img_d_o[i] = 8'h80;
          end else if (len_in[i]) begin
            img_d_o[i] = len_byte(len_i, 4'(end_byte - 9'd1 - 9'(i)));
          end else if (tmpl_past[i]) begin
            img_d_o[i] = 8'h00;
          end
        end
      end else if (patch_i) begin
        if (ctr_in[i]) begin
          img_d_o[i] = field_byte(ctr_i, job_i.ctr_bytes, 2'(i) - job_i.ctr_off[1:0]);
        end else if (cidx_in[i]) begin
          img_d_o[i] = field_byte(idx_i, job_i.cidx_bytes, 2'(i) - job_i.cidx_off[1:0]);
        end else if (km_in[i]) begin
          img_d_o[i] = km_last[i] ? {6'd0, km_i} : 8'h00;
        end else if (pval_in[i]) begin
          img_d_o[i] = rot_stage[RotStages][i];
        end
      end else if (wpatch_i) begin
        if (win_in[i]) begin
          img_d_o[i] = rot_stage[RotStages][i];
        end
      end
    end
  end

  assign en_o = load_i || wr_i || fin_i || patch_i || wpatch_i;

  // ---------------------------------------------------------------------------------------------
  // Block read for the core's one-cycle block load: SHA-256 entry i holds big-endian W[i] of
  // the block in bits 31:0 (the other half zero), SHA-512 entry i big-endian W[i], SHAKE256
  // entry i rate lane i little-endian; the entries past the block are zero. The selects are
  // wiring over the share plus one 3:1 multiplexer per entry bit (a 2:1 one in a narrow share).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Sha256BlkBytes = 64;
  localparam int unsigned BlkWords = 16;  // SHA-2 message words of a block
  localparam int unsigned W32Bytes = 4;

  logic [MAX_RATE_LANES-1:0][LANE_W-1:0] blk_sha256;

  always_comb begin : block_read_sha256
    blk_sha256 = '0;
    for (int unsigned e = 0; e < BlkWords; e++) begin
      for (int unsigned b = 0; b < W32Bytes; b++) begin
        blk_sha256[e][8*b+:8] = blk_idx_i ? img_i[Sha256BlkBytes+W32Bytes*e+3-b] :
                                            img_i[W32Bytes*e+3-b];
      end
    end
  end

  if (Wide) begin : gen_wide_read
    localparam int unsigned Sha512BlkBytes = 128;

    always_comb begin : block_read
      blk_o = '0;
      for (int unsigned e = 0; e < MAX_RATE_LANES; e++) begin
        unique case (job_i.fn)
          SFN_SHA512: begin
            if (e < BlkWords) begin
              for (int unsigned b = 0; b < 8; b++) begin
                blk_o[e][8*b+:8] = blk_idx_i ? img_i[Sha512BlkBytes+8*e+7-b] : img_i[8*e+7-b];
              end
            end
          end
          SFN_SHAKE256: begin
            if (e < KECCAK_RATE_SHAKE256) begin
              for (int unsigned b = 0; b < 8; b++) begin
                blk_o[e][8*b+:8] = img_i[8*e+b];
              end
            end
          end
          default: blk_o[e] = blk_sha256[e];
        endcase
      end
    end
  end else begin : gen_narrow_read
    assign blk_o = blk_sha256;
  end

endmodule

`default_nettype wire
