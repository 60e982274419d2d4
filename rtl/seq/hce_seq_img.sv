// Template image of the chain and tree sequencer: the padded block or blocks of every step.
//
// Function: a 256-byte register image. Written by the template stream (whole 64-bit words;
// the prefix block of SEQ_PRE_MEM first, then the template from byte 0), then finalized once per
// job (the padding and length of FIPS 180-4 section 5.1, or the SHAKE256 suffix and pad10*1 of
// FIPS 202 sections 5.1 and 6.2), then patched before every step or node: two number fields
// (step counter or height, and chain or node index; big-endian, 0 to 4 bytes, through 4:1 byte
// selects) and one n-byte value (chain value, left or right child) from a 256-byte source
// through an eight-stage byte rotator, its amount and its field given per patch. Read one whole
// block in the layout of the core's one-cycle block load (SHA-2 words big-endian, Keccak lanes
// little-endian). A load copies another image whole (lane 1 of a tree split over both lanes).
// Latency: a load, write, finalize or patch takes effect at the next edge; reads are
// combinational.
// Handshakes: none (the step control sequences the strobes, at most one per cycle).

`default_nettype none

module hce_seq_img (
    input wire logic clk_i,  // eclk
    // Job fields (stable for the job)
    /* verilator lint_off UNUSEDSIGNAL */  // identity, counts and start value: step control's
    input wire hce_seq_pkg::seq_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Stream write: one whole word
    input wire logic wr_i,
    input wire logic [hce_seq_pkg::IMG_WORD_W-1:0] wr_word_i,
    input wire logic [hce_pkg::EBEAT_W-1:0] wr_data_i,  // byte 0 in bits 7:0
    // Finalize: padding, length and chain index
    input wire logic fin_i,
    // Patch: the two number fields and one value field
    input wire logic patch_i,
    input wire logic [31:0] ctr_i,  // step counter or height, at ctr_off
    input wire logic [31:0] idx_i,  // chain or node index, at cidx_off
    input wire logic [7:0] val_off_i,  // value field: n bytes from here
    input wire logic [7:0] rot_i,  // rotation that brings the value's first byte to val_off_i
    input wire logic [hce_seq_pkg::IMG_BYTES-1:0][7:0] val_i,  // value source bytes
    // Read of one whole block in the core's block buffer layout (hce_pkg::core_blk_t data)
    input wire logic blk_idx_i,  // block 0 or 1 of a two-block template
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] blk_o,
    // Copy of a whole finalized image (lane 1 of a split tree takes lane 0's)
    input wire logic load_i,
    input wire logic [hce_seq_pkg::IMG_BYTES-1:0][7:0] load_img_i,
    output logic [hce_seq_pkg::IMG_BYTES-1:0][7:0] img_o
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  logic [IMG_BYTES-1:0][7:0] img_q;
  logic [IMG_BYTES-1:0][7:0] img_d;
  logic                      img_en;

  // ---------------------------------------------------------------------------------------------
  // Finalize values. SHA-2: 0x80 after the template, zeros, and the message length in bits
  // (prefix plus template, below 2^16) in the last two bytes of the last block. SHAKE256: the
  // suffix byte 0x1F after the template and 0x80 in the rate block's last byte (0x9F if the two
  // coincide).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ShakeLastByte = KECCAK_RATE_SHAKE256 * 8 - 1;

  logic [15:0] len_bits;
  logic [ 8:0] end_byte;  // one past the last byte of the last block (SHA-2)
  logic [ 8:0] tmpl_end;  // one past the template
  logic [ 8:0] cidx_end;
  logic [ 8:0] ctr_end;
  logic [ 8:0] val_end;
  logic [ 8:0] val_beg;

  assign len_bits = {4'b0000, 9'(job_i.pre_bytes) + 9'(job_i.tmpl_len), 3'b000};
  always_comb begin
    unique case (job_i.fn)
      SFN_SHA512: end_byte = job_i.two_blocks ? 9'd256 : 9'd128;
      default: end_byte = job_i.two_blocks ? 9'd128 : 9'd64;
    endcase
  end
  assign tmpl_end = 9'(job_i.tmpl_len);
  assign cidx_end = 9'(job_i.cidx_off) + 9'(job_i.cidx_bytes);
  assign ctr_end  = 9'(job_i.ctr_off) + 9'(job_i.ctr_bytes);
  assign val_beg  = 9'(val_off_i);
  assign val_end  = 9'(val_off_i) + 9'(job_i.n_bytes);

  // Big-endian byte of a 1- to 4-byte field: byte d of the field (d = i - off) is value byte
  // width - 1 - d, counted from the least significant.
  function automatic logic [7:0] field_byte(logic [31:0] value, logic [2:0] width, logic [1:0] d);
    logic [1:0] sel;
    sel = 2'(width - 3'd1) - d;
    return value[8*sel+:8];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Value rotator: the source bytes rotated up by rot_i, in eight stages of byte moves of 1, 2,
  // ..., 128.
  // ---------------------------------------------------------------------------------------------
  logic [8:0][IMG_BYTES-1:0][7:0] rot_stage;

  assign rot_stage[0] = val_i;

  for (genvar s = 0; s < 8; s++) begin : gen_rot
    for (genvar i = 0; i < IMG_BYTES; i++) begin : gen_byte
      assign rot_stage[s+1][i] = rot_i[s] ? rot_stage[s][(i+IMG_BYTES-(1<<s))%IMG_BYTES] :
                                            rot_stage[s][i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next image: per byte, the stream word, the finalize value or the patch merge.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : image_next
    img_d = img_q;
    for (int unsigned i = 0; i < IMG_BYTES; i++) begin
      if (load_i) begin
        img_d[i] = load_img_i[i];
      end else if (wr_i) begin
        if (IMG_WORD_W'(i / 8) == wr_word_i) begin
          img_d[i] = wr_data_i[8*(i%8)+:8];
        end
      end else if (fin_i) begin
        if (job_i.fn == SFN_SHAKE256) begin
          if (9'(i) == tmpl_end) begin
            img_d[i] = (i == ShakeLastByte) ? 8'h9f : 8'h1f;
          end else if (9'(i) > tmpl_end) begin
            img_d[i] = (i == ShakeLastByte) ? 8'h80 : 8'h00;
          end
        end else begin
          if (9'(i) == tmpl_end) begin
            img_d[i] = 8'h80;
          end else if (9'(i) == end_byte - 9'd2) begin
            img_d[i] = len_bits[15:8];
          end else if (9'(i) == end_byte - 9'd1) begin
            img_d[i] = len_bits[7:0];
          end else if (9'(i) > tmpl_end) begin
            img_d[i] = 8'h00;
          end
        end
      end else if (patch_i) begin
        if ((9'(i) >= 9'(job_i.ctr_off)) && (9'(i) < ctr_end)) begin
          img_d[i] = field_byte(ctr_i, job_i.ctr_bytes, 2'(i) - job_i.ctr_off[1:0]);
        end else if ((9'(i) >= 9'(job_i.cidx_off)) && (9'(i) < cidx_end)) begin
          img_d[i] = field_byte(idx_i, job_i.cidx_bytes, 2'(i) - job_i.cidx_off[1:0]);
        end else if ((9'(i) >= val_beg) && (9'(i) < val_end)) begin
          img_d[i] = rot_stage[8][i];
        end
      end
    end
  end

  assign img_en = load_i || wr_i || fin_i || patch_i;
  assign img_o  = img_q;

  always_ff @(posedge clk_i) begin : image_reg
    if (img_en) begin
      img_q <= img_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Block read for the core's one-cycle block load: SHA-256 entry i holds big-endian W[i] of
  // the block in bits 31:0 (lane 0; lane 1's half zero), SHA-512 entry i big-endian W[i],
  // SHAKE256 entry i rate lane i little-endian; the entries past the block are zero. The
  // selects are wiring over the image register plus one 3:1 multiplexer per entry bit.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned Sha256BlkBytes = 64;
  localparam int unsigned Sha512BlkBytes = 128;
  localparam int unsigned BlkWords = 16;  // SHA-2 message words of a block
  localparam int unsigned W32Bytes = 4;

  always_comb begin : block_read
    blk_o = '0;
    for (int unsigned e = 0; e < MAX_RATE_LANES; e++) begin
      unique case (job_i.fn)
        SFN_SHA512: begin
          if (e < BlkWords) begin
            for (int unsigned b = 0; b < 8; b++) begin
              blk_o[e][8*b+:8] = blk_idx_i ? img_q[Sha512BlkBytes+8*e+7-b] : img_q[8*e+7-b];
            end
          end
        end
        SFN_SHAKE256: begin
          if (e < KECCAK_RATE_SHAKE256) begin
            for (int unsigned b = 0; b < 8; b++) begin
              blk_o[e][8*b+:8] = img_q[8*e+b];
            end
          end
        end
        default: begin
          if (e < BlkWords) begin
            for (int unsigned b = 0; b < W32Bytes; b++) begin
              blk_o[e][8*b+:8] = blk_idx_i ? img_q[Sha256BlkBytes+W32Bytes*e+3-b] :
                                             img_q[W32Bytes*e+3-b];
            end
          end
        end
      endcase
    end
  end

endmodule

`default_nettype wire
