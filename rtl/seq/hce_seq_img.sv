// Template image of the chain and tree sequencer: the padded block or blocks of every step or
// node, one image per core.
//
// Function: a 256-byte register image in two shares. A SHA-512 or SHAKE256 job of lane 0 owns
// all of it (two SHA-512 blocks, or one SHAKE256 rate block); otherwise bytes 0 to 127 are
// lane 0's share and bytes 128 to 255 lane 1's (two SHA-256 blocks each). Each share follows
// its lane's step control through hce_seq_patch (stream writes, finalize, patches, for lane 0
// the word patches of a node popped from the stack, and for lane 1 a copy of lane 0's share: a
// tree split over both lanes) and is read one whole block at
// a time in the layout of the core's one-cycle block load. Lane 1 runs SHA-256 jobs only, and
// only while lane 0 runs none of another function (hce_seq's header routing), so the two
// shares never overlap.
// Latency: a write, finalize, patch or copy takes effect at the next edge; reads are
// combinational.
// Handshakes: none (each step control sends at most one operation per cycle).

`default_nettype none

module hce_seq_img (
    input wire logic clk_i,  // eclk
    input wire logic whole_i,  // lane 0 runs a SHA-512 or SHAKE256 job: it owns the image
    // Per lane: job fields (stable for the job)
    input wire hce_seq_pkg::seq_job_t [1:0] job_i,
    // Per lane: stream write of one whole word
    input wire logic [1:0] wr_i,
    input wire logic [1:0][hce_seq_pkg::IMG_WORD_W-1:0] wr_word_i,
    input wire logic [1:0][hce_pkg::EBEAT_W-1:0] wr_data_i,  // byte 0 in bits 7:0
    // Per lane: finalize, with the message bits of the padding's length field
    input wire logic [1:0] fin_i,
    input wire logic [1:0][hce_seq_pkg::LEN_FIELD_W-1:0] len_i,
    // Per lane: patch of the two number fields and one value field
    input wire logic [1:0] patch_i,
    input wire logic [1:0][31:0] ctr_i,  // step counter or height, at ctr_off
    input wire logic [1:0][31:0] idx_i,  // chain or node index, at cidx_off
    input wire logic [1:0][1:0] km_i,  // XMSS form: key-and-mask word
    input wire logic [1:0][7:0] val_off_i,  // value field: n bytes from here
    input wire logic [1:0][7:0] rot_i,  // brings the value's first byte to val_off_i
    input wire logic [1:0][hce_seq_pkg::IMG_BYTES-1:0][7:0] val_i,  // value source bytes
    // Lane 0: word patch of a node popped from the stack (the word repeated in val_i[0])
    input wire logic wpatch_i,
    input wire logic [2:0] wpatch_idx_i,
    // Lane 1: copy of lane 0's share (lane 1 of a split tree)
    input wire logic copy_i,
    // Per lane: one whole block in the core's block buffer layout (hce_pkg::core_blk_t data)
    input wire logic [1:0] blk_idx_i,  // block 0 or 1 of a two-block template
    output logic [1:0][hce_pkg::MAX_RATE_LANES-1:0][hce_pkg::LANE_W-1:0] blk_o
);

  import hce_pkg::*;
  import hce_seq_pkg::*;

  localparam int unsigned ShareBytes = IMG_BYTES / 2;  // a SHA-256 lane's share
  localparam int unsigned ShareWordW = IMG_WORD_W - 1;
  localparam int unsigned ShareRotW = 7;

  if (IMG_BYTES != 256) begin : gen_bytes_check
    $error("hce_seq_img: the image is two shares of 128 bytes (hce_seq_pkg::IMG_BYTES)");
  end

  typedef logic [ShareBytes-1:0][7:0] share_t;  // the bytes of one share

  logic [IMG_BYTES-1:0][7:0] img_q;
  logic [IMG_BYTES-1:0][7:0] img0_d;  // lane 0's next image (its share, or all of it)
  share_t img1_d;  // lane 1's next share
  logic img0_en;
  logic img1_en;
  logic lo_en;
  logic hi_en;
  share_t hi_d;
  logic wr1;

  // Lane 0's share: all of the image, so that a SHA-512 or SHAKE256 job reaches every byte;
  // its bytes above 127 are used only while it owns the image.
  hce_seq_patch #(
      .Wide(1'b1)
  ) u_patch0 (
      .job_i       (job_i[0]),
      .img_i       (img_q),
      .img_d_o     (img0_d),
      .en_o        (img0_en),
      .wr_i        (wr_i[0]),
      .wr_word_i   (wr_word_i[0]),
      .wr_data_i   (wr_data_i[0]),
      .fin_i       (fin_i[0]),
      .len_i       (len_i[0]),
      .patch_i     (patch_i[0]),
      .ctr_i       (ctr_i[0]),
      .idx_i       (idx_i[0]),
      .km_i        (km_i[0]),
      .val_off_i   (val_off_i[0]),
      .rot_i       (rot_i[0]),
      .val_i       (val_i[0]),
      .wpatch_i    (wpatch_i),
      .wpatch_idx_i(wpatch_idx_i),
      .load_i      (1'b0),
      .load_img_i  ('0),
      .blk_idx_i   (blk_idx_i[0]),
      .blk_o       (blk_o[0])
  );

  // Lane 1's share: stream bytes past it (a chain's first value beyond byte 127) are not
  // written; a SHA-256 template and its padding end by byte 127.
  assign wr1 = wr_i[1] && !wr_word_i[1][IMG_WORD_W-1];

  hce_seq_patch #(
      .Wide(1'b0)
  ) u_patch1 (
      .job_i       (job_i[1]),
      .img_i       (img_q[IMG_BYTES-1:ShareBytes]),
      .img_d_o     (img1_d),
      .en_o        (img1_en),
      .wr_i        (wr1),
      .wr_word_i   (wr_word_i[1][ShareWordW-1:0]),
      .wr_data_i   (wr_data_i[1]),
      .fin_i       (fin_i[1]),
      .len_i       (len_i[1]),
      .patch_i     (patch_i[1]),
      .ctr_i       (ctr_i[1]),
      .idx_i       (idx_i[1]),
      .km_i        (km_i[1]),
      .val_off_i   (val_off_i[1]),
      .rot_i       (rot_i[1][ShareRotW-1:0]),
      .val_i       (val_i[1][ShareBytes-1:0]),
      .wpatch_i    (1'b0),
      .wpatch_idx_i(3'd0),
      .load_i      (copy_i),
      .load_img_i  (img_q[ShareBytes-1:0]),
      .blk_idx_i   (blk_idx_i[1]),
      .blk_o       (blk_o[1])
  );

  // ---------------------------------------------------------------------------------------------
  // Register: the lower share follows lane 0, the upper share lane 0 while it owns the image
  // and lane 1 otherwise.
  // ---------------------------------------------------------------------------------------------
  assign lo_en = img0_en;
  assign hi_en = whole_i ? img0_en : img1_en;
  assign hi_d  = whole_i ? share_t'(img0_d[IMG_BYTES-1:ShareBytes]) : img1_d;

  always_ff @(posedge clk_i) begin : image_lo_reg
    if (lo_en) begin
      img_q[ShareBytes-1:0] <= img0_d[ShareBytes-1:0];
    end
  end

  always_ff @(posedge clk_i) begin : image_hi_reg
    if (hi_en) begin
      img_q[IMG_BYTES-1:ShareBytes] <= hi_d;
    end
  end

  // Rotation bits above the share's and lane 1's value bytes past its share are not used: a
  // SHA-256 value or leaf pair is at most 64 bytes and lands within the share.
  logic unused_img;

  assign unused_img = ^{rot_i[1][7], val_i[1][IMG_BYTES-1:ShareBytes]};

endmodule

`default_nettype wire
