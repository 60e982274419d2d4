// XMSS-form message of the chain and tree sequencer: the key and left-child registers and the
// blocks of the F and H calls (programming model, "Chain and tree jobs", "Forms"; RFC 8391,
// section 5.1), job lane 0.
//
// Function: the key register takes KEY, the first PRF call's result, from the core's captured
// state (digest order, truncated by position as hce_seq_val orders it); the left-child register
// takes a tree node's left child (a leaf from the leaf buffer, or a node popped from the stack
// one word a cycle) and then XORs the second PRF call's result (BM0) into it. The value
// register (hce_seq_val) holds the other masked input: X xor BM of a chain step, or the right
// child xor BM1 of a node. Reads one block of F(KEY, M) = Hash(toByte(0, n) || KEY || M) or
// H(KEY, M) = Hash(toByte(1, n) || KEY || M) with its padding, in the core's block layout:
// SHA-256 (n = 32) and SHA-512 (n = 64) two blocks for F and three for H, toByte || KEY, then
// the masked inputs, then (H) the padding block; SHAKE256 (n = 16 to 32) one rate block with
// the suffix 0x1F and pad10*1 (FIPS 202, sections 5.1 and 6.2), its fields at offsets n, 2n and
// 3n through byte shifters of up to 48 bytes.
// Latency: the register operations take effect at the next edge; the block read is
// combinational.
// Handshakes: none (strobes of the step control, at most one register operation per cycle).

`default_nettype none

module hce_seq_xmsg (
    input wire logic clk_i,  // eclk
    /* verilator lint_off UNUSEDSIGNAL */  // the function, n and the job kind are read
    input wire hce_seq_pkg::seq_job_t job_i,  // lane 0's job (stable for the job)
    /* verilator lint_on UNUSEDSIGNAL */
    // Register operations
    input wire logic key_cap_i,  // KEY: the captured state into the key register
    input wire logic lft_load_i,  // a leaf (load_i) into the left-child register
    input wire logic lft_wr_i,  // one word of a popped node into the left-child register
    input wire logic [2:0] lft_wr_idx_i,
    input wire logic [hce_pkg::LANE_W-1:0] lft_wr_word_i,  // node bytes in memory order
    input wire logic lft_xor_i,  // BM0: the captured state XORed into the left child
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] cap_i,  // captured state, digest order
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] load_i,  // the leaf buffer's first leaf
    input wire logic [hce_seq_pkg::VAL_BYTES-1:0][7:0] val_i,  // the value register
    // Block read of the F or H call
    input wire logic [1:0] blk_idx_i,  // block 0, 1 or 2 (SHA-2 H)
    output logic [hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] blk_o
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  localparam int unsigned N256 = 32;  // n of the SHA-256 XMSS form: half a block
  localparam int unsigned N512 = 64;  // n of the SHA-512 XMSS form: half a block
  localparam int unsigned ShakeBytes = KECCAK_RATE_SHAKE256 * 8;  // SHAKE256 rate block
  localparam int unsigned BlkWords = 16;  // SHA-2 message words of a block
  localparam logic [7:0] PadFirst = 8'h80;  // SHA-2 padding's first byte, pad10*1's last
  localparam logic [7:0] ShakeSuffix = 8'h1f;  // SHAKE256 domain suffix and pad10*1's first bit

  if (VAL_BYTES != N512) begin : gen_bytes_check
    $error("hce_seq_xmsg: the registers hold one SHA-512 XMSS value (hce_seq_pkg::VAL_BYTES)");
  end

  typedef logic [VAL_BYTES-1:0][7:0] val_bytes_t;

  val_bytes_t key_q;
  val_bytes_t lft_q;
  val_bytes_t lft_d;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : key_reg
    if (key_cap_i) begin
      key_q <= cap_i;
    end
  end

  always_comb begin : left_next
    lft_d = lft_q;
    if (lft_xor_i) begin
      lft_d = lft_q ^ cap_i;
    end else if (lft_load_i) begin
      lft_d = load_i;
    end else if (lft_wr_i) begin
      for (int unsigned b = 0; b < 8; b++) begin
        lft_d[8*lft_wr_idx_i+b] = lft_wr_word_i[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk_i) begin : left_reg
    if (lft_xor_i || lft_load_i || lft_wr_i) begin
      lft_q <= lft_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // SHA-2 blocks, n half a block: toByte(t, n) || KEY; then M || 0x80 .. length (F), or the
  // left and right masked children (H); then 0x80 .. length (H). Lengths in bits: 3n x 8 (F)
  // and 4n x 8 (H), in the block's last two bytes.
  // ---------------------------------------------------------------------------------------------
  function automatic logic [15:0] msg_bits(int unsigned n, logic tree);
    return tree ? 16'(32 * n) : 16'(24 * n);
  endfunction

  logic [2*N256-1:0][7:0] b256;
  logic [2*N512-1:0][7:0] b512;

  always_comb begin : block_sha256
    logic [15:0] bits;
    bits = msg_bits(N256, job_i.tree);
    b256 = '0;
    unique case (blk_idx_i)
      2'd0: begin
        b256[N256-1] = {7'd0, job_i.tree};
        b256[2*N256-1:N256] = key_q[N256-1:0];
      end
      2'd1: begin
        if (job_i.tree) begin
          b256[N256-1:0] = lft_q[N256-1:0];
          b256[2*N256-1:N256] = val_i[N256-1:0];
        end else begin
          b256[N256-1:0] = val_i[N256-1:0];
          b256[N256] = PadFirst;
          b256[2*N256-2] = bits[15:8];
          b256[2*N256-1] = bits[7:0];
        end
      end
      default: begin
        b256[0] = PadFirst;
        b256[2*N256-2] = bits[15:8];
        b256[2*N256-1] = bits[7:0];
      end
    endcase
  end

  always_comb begin : block_sha512
    logic [15:0] bits;
    bits = msg_bits(N512, job_i.tree);
    b512 = '0;
    unique case (blk_idx_i)
      2'd0: begin
        b512[N512-1] = {7'd0, job_i.tree};
        b512[2*N512-1:N512] = key_q;
      end
      2'd1: begin
        if (job_i.tree) begin
          b512[N512-1:0] = lft_q;
          b512[2*N512-1:N512] = val_i;
        end else begin
          b512[N512-1:0] = val_i;
          b512[N512] = PadFirst;
          b512[2*N512-2] = bits[15:8];
          b512[2*N512-1] = bits[7:0];
        end
      end
      default: begin
        b512[0] = PadFirst;
        b512[2*N512-2] = bits[15:8];
        b512[2*N512-1] = bits[7:0];
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // SHAKE256 block: toByte(t, n) || KEY || A || B (H) || 0x1F || 0 .. || 0x80, n of 16 to 32,
  // so the fields end by byte 128 and the suffix never meets the rate block's last byte. Each
  // field, masked to its n bytes, starts at n, 2n or 3n = 16m + m(n - 16) for m = 1, 2, 3: the
  // 16m bytes are wiring, and a byte shifter of the field's 32 bytes by m(n - 16) (0 to 16,
  // 32 or 48 bytes) places it within a window of 48, 64 or 80 bytes.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ShakeMinN = 16;  // n of the SHAKE256 XMSS form: 16 to 32
  localparam int unsigned ShakeMaxN = 32;
  localparam int unsigned WinBytes = ShakeMaxN + 3 * ShakeMinN;  // the widest window: B's

  typedef logic [ShakeBytes-1:0][7:0] shake_bytes_t;
  typedef logic [ShakeMaxN-1:0][7:0] field_t;
  typedef logic [WinBytes-1:0][7:0] win_t;

  shake_bytes_t bshake;
  shake_bytes_t p_key;  // the fields in place
  shake_bytes_t p_a;
  shake_bytes_t p_b;
  field_t n_mask;  // bytes below n
  field_t f_key;
  field_t f_a;  // M (F) or the left child (H)
  field_t f_b;  // the right child (H)
  win_t w_key;
  win_t w_a;
  win_t w_b;
  logic [4:0] d1;  // n - 16
  logic [5:0] d2;  // 2(n - 16)
  logic [5:0] d3;  // 3(n - 16)
  logic [8:0] sfx_at;  // the suffix byte: 3n (F) or 4n (H)

  assign d1 = 5'(job_i.n_bytes - 8'(ShakeMinN));
  assign d2 = {d1, 1'b0};
  assign d3 = {1'b0, d1} + d2;
  assign sfx_at = job_i.tree ? {job_i.n_bytes[6:0], 2'b00} :
                  (9'(job_i.n_bytes) + {job_i.n_bytes, 1'b0});

  always_comb begin : n_bytes_mask
    for (int unsigned i = 0; i < ShakeMaxN; i++) begin
      n_mask[i] = (8'(i) < job_i.n_bytes) ? 8'hff : 8'h00;
    end
  end

  assign f_key = key_q[ShakeMaxN-1:0] & n_mask;
  assign f_a   = (job_i.tree ? lft_q[ShakeMaxN-1:0] : val_i[ShakeMaxN-1:0]) & n_mask;
  assign f_b   = (job_i.tree ? val_i[ShakeMaxN-1:0] : field_t'(0)) & n_mask;

  // A field moved up by amt bytes within its window.
  function automatic win_t slide(field_t f, logic [5:0] amt);
    return win_t'(f) << (8 * amt);
  endfunction

  assign w_key = slide(f_key, {1'b0, d1});
  assign w_a   = slide(f_a, d2);
  assign w_b   = slide(f_b, d3);

  always_comb begin : fields_placed
    p_key = '0;
    p_a = '0;
    p_b = '0;
    p_key[ShakeMinN+:ShakeMaxN+ShakeMinN] = w_key[ShakeMaxN+ShakeMinN-1:0];
    p_a[2*ShakeMinN+:ShakeMaxN+2*ShakeMinN] = w_a[ShakeMaxN+2*ShakeMinN-1:0];
    p_b[3*ShakeMinN+:WinBytes] = w_b;
  end

  always_comb begin : block_shake
    bshake = p_key | p_a | p_b;
    for (int unsigned i = 0; i < ShakeBytes; i++) begin
      if (9'(i) == 9'(job_i.n_bytes) - 9'd1) begin
        bshake[i] = {7'd0, job_i.tree};
      end else if (9'(i) == sfx_at) begin
        bshake[i] = ShakeSuffix;
      end
    end
    bshake[ShakeBytes-1] = PadFirst;
  end

  // The key's and A's windows end below B's: their top bytes are always zero.
  logic unused_win;

  assign unused_win = ^{w_key[WinBytes-1:ShakeMaxN+ShakeMinN],
                        w_a[WinBytes-1:ShakeMaxN+2*ShakeMinN]};

  // ---------------------------------------------------------------------------------------------
  // Block read in the core's block layout (as hce_seq_patch reads the image): SHA-256 entry e
  // big-endian W[e] in bits 31:0, SHA-512 entry e big-endian W[e], SHAKE256 entry e lane e
  // little-endian.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : block_read
    blk_o = '0;
    for (int unsigned e = 0; e < MAX_RATE_LANES; e++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        unique case (job_i.fn)
          SFN_SHA512: begin
            if (e < BlkWords) begin
              blk_o[e][8*b+:8] = b512[8*e+7-b];
            end
          end
          SFN_SHAKE256: begin
            if (e < KECCAK_RATE_SHAKE256) begin
              blk_o[e][8*b+:8] = bshake[8*e+b];
            end
          end
          default: begin
            if ((e < BlkWords) && (b < 4)) begin
              blk_o[e][8*b+:8] = b256[4*e+3-b];
            end
          end
        endcase
      end
    end
  end

endmodule

`default_nettype wire
