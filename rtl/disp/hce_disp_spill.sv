// Node stack spill and refill paths of one core between its engine (eclk) and the dispatcher's
// retire path and the read DMA (aclk).
// Function: the spill area's base (spill_addr) of the core's tree job, taken from its header at
// the bridge. Spill words cross eclk to aclk and leave to the retire path with their write
// address base + offset; spill write responses cross back in issue order. Refill requests cross
// eclk to aclk and become read commands of 8W bytes at base + offset, last set, on the core's
// lane 1 read client; while a refill read is outstanding that client's stream is this unit's
// (a_rd_mode_o: hce_top steers it), cut into 64-bit words that cross to the engine with the
// read DMA's poison and status. The dispatcher issues no other job to the core of a tree job
// that may spill until it ends (hce_disp_win). A reset of the eclk side alone (erst_ni) is
// seen in aclk as a level, as in hce_eng_bridge_rst; at its edge a node sent in part is
// completed with zero words, the responses of every spill write issued before it and the
// streams of every refill read issued or queued before it are taken and dropped, and
// a_busy_o holds the tree job's status in the retire path until they are.
// Latency: each crossing about 2 cycles of the writing clock plus 3 of the reading clock; one
// aclk register for the spill write address and one for the refill read command.
// Handshakes: valid/ready on every stream; the engine takes every spill done at once.

`default_nettype none

module hce_disp_spill #(
    parameter int unsigned DataWidth = 128,  // read DMA stream bits, 64 or 128
    parameter int unsigned CoreIndex = 0  // core behind this unit
) (
    // aclk side
    input wire logic aclk_i,
    input wire logic arst_ni,
    input wire logic a_job_fire_i,  // a header enters the core's bridge
    /* verilator lint_off UNUSEDSIGNAL */  // the opcode and the view's spill_addr are read
    input wire hce_pkg::eng_job_t a_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic a_spill_valid_o,  // spill words to the retire path
    input wire logic a_spill_ready_i,
    output logic [hce_pkg::ADDR_W-1:0] a_spill_addr_o,  // the node's write address
    output hce_pkg::spill_beat_t a_spill_o,
    input wire logic a_spill_done_valid_i,  // a spill write's response, in issue order
    output logic a_spill_done_ready_o,
    input wire hce_pkg::status_e a_spill_done_sts_i,
    output logic a_rd_cmd_valid_o,  // refill read commands, to the lane 1 client
    input wire logic a_rd_cmd_ready_i,
    output hce_pkg::rd_cmd_t a_rd_cmd_o,
    output logic a_rd_mode_o,  // a refill read was issued and its stream has not ended
    input wire logic a_rd_valid_i,  // the lane 1 client's stream
    output logic a_rd_ready_o,
    input wire logic [DataWidth-1:0] a_rd_data_i,
    input wire logic [$clog2(DataWidth/8+1)-1:0] a_rd_keep_i,
    input wire logic a_rd_last_i,
    input wire logic a_rd_poison_i,
    input wire hce_pkg::status_e a_rd_status_i,
    output logic a_busy_o,  // recovery from an eclk reset: spill writes or refill reads left
    // eclk side, to and from the engine's node stack
    input wire logic eclk_i,
    input wire logic erst_ni,
    input wire logic e_spill_valid_i,
    output logic e_spill_ready_o,
    input wire hce_pkg::spill_beat_t e_spill_i,
    output logic e_spill_done_valid_o,  // pulse
    output hce_pkg::status_e e_spill_done_sts_o,
    input wire logic e_rf_req_valid_i,
    output logic e_rf_req_ready_o,
    input wire hce_pkg::rf_req_t e_rf_req_i,
    output logic e_rf_dat_valid_o,
    input wire logic e_rf_dat_ready_i,
    output hce_pkg::rf_beat_t e_rf_dat_o
);

  import hce_pkg::*;

  localparam int unsigned Halves = DataWidth / STK_WORD_W;  // stack words per stream beat
  localparam int unsigned HalfW = (Halves > 1) ? $clog2(Halves) : 1;
  localparam int unsigned OutW = 5;  // refill reads outstanding: at most the stack's queue
  localparam int unsigned Lane1Client = RD_CLIENT_CORE0 + RD_CLIENTS_PER_CORE * CoreIndex + 1;
  localparam int unsigned CrossDepth = 4;  // hce_fifo_async's smallest depth
  // Spill nodes without a response: at most the retire path's write commands in flight (8)
  // and the node in the write address register.
  localparam int unsigned NodeW = 4;
  localparam int unsigned WordW = 3;  // word of a node: at most 8 words (64 bytes)
  localparam int unsigned CmdW = 2;  // refill commands in the read command register: 0 to 2

  if (DataWidth != 64 && DataWidth != 128) begin : gen_width_check
    $error("hce_disp_spill: DataWidth must be 64 or 128, got %0d", DataWidth);
  end
  if (CoreIndex >= MAX_CORES) begin : gen_core_check
    $error("hce_disp_spill: CoreIndex out of range");
  end
  if ((1 << WordW) * STK_WORD_W / 8 < (1 << SPILL_LEN_W) / 2) begin : gen_word_check
    $error("hce_disp_spill: WordW does not count the words of the largest node");
  end

  // ---------------------------------------------------------------------------------------------
  // Spill area base: the tree header's spill_addr. Only the core's one tree job at a time uses
  // it: a header of another opcode may follow it into the bridge only after it ends, and after
  // an eclk reset only once a_busy_o is low (the zero words below still use it).
  // ---------------------------------------------------------------------------------------------
  logic       [ADDR_W-1:0] base_q;
  /* verilator lint_off UNUSEDSIGNAL */  // spill_addr alone
  desc_tree_t              job_tree;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_tree = desc_tree_t'(a_job_i.view);

  always_ff @(posedge aclk_i) begin : base_reg
    if (a_job_fire_i && (a_job_i.opcode == OP_TREE)) begin
      base_q <= job_tree.spill_addr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reset level of the eclk side, crossed to aclk and acknowledged (hce_rst_seen_cdc, as in
  // hce_eng_bridge_rst). While the level is high nothing is read from or written into a
  // crossing FIFO, so that the FIFOs' own clear sequences (hce_fifo_async, which see the reset
  // through synchronizers from flops reset together with this level) and this unit's counts
  // see the same boundary: what left a FIFO before the level is of the job before the reset.
  // ---------------------------------------------------------------------------------------------
  logic a_hold;  // aclk: nothing crosses
  logic a_lost;  // aclk: rising edge of the level: everything in flight is of a lost job

  hce_rst_seen_cdc u_rst_seen (
      .aclk_i  (aclk_i),
      .arst_ni (arst_ni),
      .a_hold_o(a_hold),
      .a_lost_o(a_lost),
      .eclk_i  (eclk_i),
      .erst_ni (erst_ni)
  );

  // ---------------------------------------------------------------------------------------------
  // Spill words, eclk to aclk, then the write address register. Towards the register, valid is
  // offered only with its ready (a flop), so no word is left offered when the level rises.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    spill_beat_t       beat;
  } spill_out_t;

  logic                    a_sfifo_valid;
  logic                    a_sfifo_ready;
  spill_beat_t             a_sfifo;
  logic                    a_sreg_in_valid;
  logic                    a_sreg_in_ready;
  spill_beat_t             a_sreg_beat;  // the word into the register: the FIFO's or a zero word
  spill_out_t              a_sreg_in;
  spill_out_t              a_sreg_out;
  logic                    a_sword_fire;  // a word enters the register
  logic                    a_node_start;  // ... and it is a node's first
  logic                    node_open_q;  // a node's first word went in and its last has not
  logic        [WordW-1:0] node_word_q;  // words of the open node that went in
  spill_beat_t             node_q;  // the open node's last word in: its offset and size
  logic                    fill_q;  // completing the open node with zero words
  spill_beat_t             fill_beat;

  hce_fifo_async #(
      .Width($bits(spill_beat_t)),
      .Depth(CrossDepth)
  ) u_spill_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_spill_valid_i),
      .wr_ready_o(e_spill_ready_o),
      .wr_data_i (e_spill_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_sfifo_valid),
      .rd_ready_i(a_sfifo_ready),
      .rd_data_o (a_sfifo)
  );

  // A zero word of the open node: its offset and size, last on word W - 1 (W = len / 8).
  always_comb begin : fill_build
    fill_beat      = node_q;
    fill_beat.data = '0;
    fill_beat.last = (SPILL_LEN_W'(node_word_q) + SPILL_LEN_W'(1)) == (node_q.len >> 3);
  end

  assign a_sfifo_ready   = a_sreg_in_ready && !a_hold && !fill_q;
  assign a_sreg_in_valid = a_sreg_in_ready && (fill_q || (a_sfifo_valid && !a_hold));
  assign a_sreg_beat     = fill_q ? fill_beat : a_sfifo;
  assign a_sreg_in.addr  = base_q + ADDR_W'(a_sreg_beat.off);
  assign a_sreg_in.beat  = a_sreg_beat;
  assign a_sword_fire    = a_sreg_in_valid;  // valid only with ready
  assign a_node_start    = a_sword_fire && !node_open_q;

  // The node at the register's input: a node that was part way in at the reset edge is
  // completed, so the retire path's write command gets its 8W bytes and WLAST.
  always_ff @(posedge aclk_i or negedge arst_ni) begin : node_reg
    if (!arst_ni) begin
      node_open_q <= 1'b0;
      node_word_q <= '0;
      fill_q      <= 1'b0;
    end else begin
      if (a_sword_fire) begin
        node_open_q <= !a_sreg_beat.last;
        node_word_q <= a_sreg_beat.last ? '0 : node_word_q + WordW'(1);
      end
      if (a_sword_fire && a_sreg_beat.last) begin
        fill_q <= 1'b0;
      end else if (a_lost && node_open_q) begin
        fill_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge aclk_i) begin : node_data_reg
    if (a_sword_fire) begin
      node_q <= a_sreg_beat;
    end
  end

  hce_reg_slice #(
      .Width($bits(spill_out_t))
  ) u_spill_slice (
      .clk_i      (aclk_i),
      .rst_ni     (arst_ni),
      .in_valid_i (a_sreg_in_valid),
      .in_ready_o (a_sreg_in_ready),
      .in_data_i  (a_sreg_in),
      .out_valid_o(a_spill_valid_o),
      .out_ready_i(a_spill_ready_i),
      .out_data_o (a_sreg_out)
  );

  assign a_spill_addr_o = a_sreg_out.addr;
  assign a_spill_o      = a_sreg_out.beat;

  // ---------------------------------------------------------------------------------------------
  // Spill write responses, aclk to eclk: the engine takes each at once. Nodes that went to the
  // retire path are counted until their response; at the reset edge all of them are of the
  // lost job, and their responses (in issue order, before any later node's) are dropped.
  // ---------------------------------------------------------------------------------------------
  logic                       a_dfifo_valid;
  logic                       a_dfifo_ready;
  logic                       e_done_valid;
  logic [$bits(status_e)-1:0] e_done_sts;
  logic [          NodeW-1:0] nodes_q;  // nodes without a response taken
  logic [          NodeW-1:0] nodes_d;
  logic [          NodeW-1:0] stale_q;  // of those, the oldest ones: a lost job's
  logic                       a_done_drop;  // the response is a lost job's
  logic                       a_done_take;

  assign a_done_drop          = stale_q != '0;
  assign a_spill_done_ready_o = a_done_drop || (a_dfifo_ready && !a_hold);
  assign a_dfifo_valid        = a_spill_done_valid_i && !a_done_drop && !a_hold && a_dfifo_ready;
  assign a_done_take          = a_spill_done_valid_i && a_spill_done_ready_o;
  assign nodes_d              = nodes_q + NodeW'(a_node_start) - NodeW'(a_done_take);

  always_ff @(posedge aclk_i or negedge arst_ni) begin : done_count_reg
    if (!arst_ni) begin
      nodes_q <= '0;
      stale_q <= '0;
    end else begin
      nodes_q <= nodes_d;
      if (a_lost) begin
        stale_q <= nodes_d;
      end else if (a_done_take && a_done_drop) begin
        stale_q <= stale_q - NodeW'(1);
      end
    end
  end

  hce_fifo_async #(
      .Width($bits(status_e)),
      .Depth(CrossDepth)
  ) u_done_fifo (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_dfifo_valid),
      .wr_ready_o(a_dfifo_ready),
      .wr_data_i (a_spill_done_sts_i),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_done_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (e_done_sts)
  );

  assign e_spill_done_valid_o = e_done_valid;
  assign e_spill_done_sts_o   = status_e'(e_done_sts);

  // ---------------------------------------------------------------------------------------------
  // Refill requests, eclk to aclk, then the read command register (which issues whatever it
  // holds: a command is never withdrawn; the stream of one queued before the reset is dropped)
  // ---------------------------------------------------------------------------------------------
  logic               a_req_valid;
  logic               a_req_ready;
  rf_req_t            a_req;
  rd_cmd_t            a_cmd_in;
  logic               a_cmd_in_valid;
  logic               a_cmd_in_ready;
  logic               a_cmd_fire;
  logic    [CmdW-1:0] cmd_q;  // commands in the register

  hce_fifo_async #(
      .Width($bits(rf_req_t)),
      .Depth(CrossDepth)
  ) u_req_fifo (
      .wr_clk_i  (eclk_i),
      .wr_rst_ni (erst_ni),
      .wr_valid_i(e_rf_req_valid_i),
      .wr_ready_o(e_rf_req_ready_o),
      .wr_data_i (e_rf_req_i),
      .rd_clk_i  (aclk_i),
      .rd_rst_ni (arst_ni),
      .rd_valid_o(a_req_valid),
      .rd_ready_i(a_req_ready),
      .rd_data_o (a_req)
  );

  always_comb begin : cmd_build
    a_cmd_in        = '0;
    a_cmd_in.addr   = base_q + ADDR_W'(a_req.off);
    a_cmd_in.len    = LEN_W'(a_req.len);
    a_cmd_in.client = 4'(Lane1Client);
    a_cmd_in.last   = 1'b1;
  end

  assign a_req_ready    = a_cmd_in_ready && !a_hold;
  assign a_cmd_in_valid = a_req_valid && a_req_ready;

  hce_reg_slice #(
      .Width($bits(rd_cmd_t))
  ) u_cmd_slice (
      .clk_i      (aclk_i),
      .rst_ni     (arst_ni),
      .in_valid_i (a_cmd_in_valid),
      .in_ready_o (a_cmd_in_ready),
      .in_data_i  (a_cmd_in),
      .out_valid_o(a_rd_cmd_valid_o),
      .out_ready_i(a_rd_cmd_ready_i),
      .out_data_o (a_rd_cmd_o)
  );

  assign a_cmd_fire = a_rd_cmd_valid_o && a_rd_cmd_ready_i;

  always_ff @(posedge aclk_i or negedge arst_ni) begin : cmd_count_reg
    if (!arst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_q + CmdW'(a_cmd_in_valid) - CmdW'(a_cmd_fire);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refill streams: outstanding from the command to its last beat; each beat cut into words.
  // At the reset edge every read issued or queued is a lost job's: its stream (the oldest on
  // the client, in command order) is taken whole and dropped, beat by beat.
  // ---------------------------------------------------------------------------------------------
  logic     [ OutW-1:0] out_q;  // refill reads whose last beat has not been taken
  logic     [ OutW-1:0] drop_q;  // of those and of the queued commands, the lost job's
  logic                 a_wfifo_valid;
  logic                 a_wfifo_ready;
  logic                 a_word_valid;
  logic                 a_word_last;  // the beat's last word
  logic     [HalfW-1:0] half_q;  // word of the beat being sent
  rf_beat_t             a_word;
  logic                 a_rd_drop;  // the stream at the head is a lost job's
  logic                 a_beat_end;  // the stream's last beat is taken

  assign a_rd_mode_o = out_q != '0;

  // A beat of 128 bits holds two words, or one where it is a last beat of 8 bytes.
  if (Halves > 1) begin : gen_halves
    assign a_word_last = (half_q == HalfW'(Halves - 1)) ||
                         (32'(a_rd_keep_i) <= 32'(STK_WORD_W / 8) * (32'(half_q) + 1));
  end else begin : gen_whole
    logic unused_keep;  // a 64-bit beat is one word: the refill's beats are all full

    assign a_word_last = 1'b1;
    assign unused_keep = ^a_rd_keep_i;
  end

  assign a_rd_drop = drop_q != '0;
  assign a_word_valid = a_rd_valid_i && (out_q != '0) && !a_rd_drop && !a_hold;
  assign a_wfifo_valid = a_word_valid && a_wfifo_ready;
  assign a_rd_ready_o  = a_rd_drop ? (a_rd_valid_i && (out_q != '0)) :
                                     (a_wfifo_valid && a_word_last);
  assign a_beat_end = a_rd_ready_o && a_rd_last_i;

  always_comb begin : word_build
    a_word        = '0;
    a_word.data   = a_rd_data_i[STK_WORD_W*half_q+:STK_WORD_W];
    a_word.last   = a_rd_last_i && a_word_last;
    a_word.poison = a_rd_poison_i;
    a_word.status = a_rd_status_i;
  end

  always_ff @(posedge aclk_i or negedge arst_ni) begin : refill_reg
    if (!arst_ni) begin
      out_q  <= '0;
      drop_q <= '0;
      half_q <= '0;
    end else begin
      out_q <= out_q + OutW'(a_cmd_fire) - OutW'(a_beat_end);
      if (a_lost) begin
        drop_q <= out_q + OutW'(cmd_q) - OutW'(a_beat_end);
      end else if (a_beat_end && a_rd_drop) begin
        drop_q <= drop_q - OutW'(1);
      end
      if (a_lost) begin
        half_q <= '0;
      end else if (a_wfifo_valid) begin
        half_q <= a_word_last ? '0 : half_q + HalfW'(1);
      end
    end
  end

  hce_fifo_async #(
      .Width($bits(rf_beat_t)),
      .Depth(CrossDepth)
  ) u_word_fifo (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_wfifo_valid),
      .wr_ready_o(a_wfifo_ready),
      .wr_data_i (a_word),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_rf_dat_valid_o),
      .rd_ready_i(e_rf_dat_ready_i),
      .rd_data_o (e_rf_dat_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Recovery in progress: a node being completed, responses or streams to drop. All three are
  // set at the reset edge, at most one cycle after the bridge's (its synchronizer samples the
  // same reset), and its ST_ABORTED status reaches the retire path two cycles after its edge.
  // The recovery does not wait for the level to fall: zero words, dropped responses and
  // dropped beats go on while the reset is held.
  // ---------------------------------------------------------------------------------------------
  assign a_busy_o = fill_q || (stale_q != '0) || (drop_q != '0);

endmodule

`default_nettype wire
