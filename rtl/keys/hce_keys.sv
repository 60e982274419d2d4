// Key store: write-only key slots in SECDED RAM, their policy, loads, locks and zeroization, and
// the key requests of the engines.
//
// Function: the aclk intake (hce_keys_intake) takes one operation at a time from the load port
// or the CSR path and hands it to the engine domain through hce_cdc_hold; hce_keys_op runs it
// against the slot state flops and the key RAM (hce_secded_ram, one port, words {slot, word}),
// draining the slot's users; hce_keys_use answers the engines' key requests. After the engine
// reset the RAM is zero-filled (one word a cycle) before the first operation; requests in that
// time find every slot empty, and a write injection is not applied to a fill write. A reset
// of the bus domain alone wipes every slot and refills. The slot bit maps (valid, locked)
// reach aclk through hce_sync_2ff. Each completion the queue manager accepts reaches eclk
// numbered in record order, and so does the count of done records, so that a retiring
// register is freed by its own job's record. The scrub port reads one word at the lowest
// priority of the RAM port and reports its SECDED result; a corrected word is written back
// from a register at the same priority, unless an operation on its slot started or wrote it.
// Latency: see hce_keys_op (operations) and hce_keys_use (requests); the port's done report
// about 4 aclk cycles after the operation's end in eclk.
// Handshakes: key_valid_i/key_ready_o, csr_key_valid_i/csr_key_ready_o, eng_key_req and
// ras_key_scrub valid/ready; cpl_accept_i a pulse only while cpl_accept_ready_o is high (no
// acceptance is lost); responses, done reports and error reports are pulses.

`default_nettype none

module hce_keys #(
    parameter int unsigned NumKeys   = 16,  // key slots, 1 to 16
    parameter int unsigned NumCores  = 4,   // engines
    parameter int unsigned NumQueues = 8,   // queues
    parameter int unsigned RetPerEng = 2,   // retiring registers per engine, 1 to 3
    parameter int unsigned RecPend   = 13   // records between acceptance and done report, at most
) (
    input wire logic aclk_i,  // bus clock
    input wire logic arst_ni,  // synchronized
    input wire logic eclk_i,  // engine clock
    input wire logic erst_ni,  // synchronized
    // Load port (aclk)
    input wire logic key_valid_i,
    output logic key_ready_o,
    input wire hce_pkg::key_op_e key_op_i,
    input wire logic [hce_pkg::KEY_SLOT_W-1:0] key_slot_i,
    input wire logic [hce_pkg::KEY_W-1:0] key_data_i,
    input wire logic [hce_pkg::KEY_LEN_W-1:0] key_len_i,
    input wire hce_pkg::key_policy_t key_policy_i,
    output logic key_done_o,  // pulse
    output hce_pkg::key_refuse_e key_done_code_o,
    output logic [hce_pkg::KEY_SLOT_W-1:0] key_done_slot_o,
    // CSR path (aclk)
    input wire logic csr_key_valid_i,
    output logic csr_key_ready_o,
    input wire hce_pkg::key_load_t csr_key_i,
    output logic key_csr_done_o,  // pulse
    output hce_pkg::key_done_t key_csr_done_rpt_o,
    output logic [hce_pkg::MAX_KEYS-1:0] key_slot_valid_o,
    output logic [hce_pkg::MAX_KEYS-1:0] key_slot_locked_o,
    // Completion records (aclk): a job's completion accepted by the queue manager with its job,
    // and each record's done report (after its write response), in the same order. The queue
    // manager accepts only while cpl_accept_ready_o is high: a register that falls only in the
    // cycle after an acceptance.
    input wire logic cpl_accept_i,  // pulse
    input wire hce_pkg::job_id_t cpl_accept_id_i,
    output logic cpl_accept_ready_o,  // the acceptance crossing has room
    input wire logic rec_done_i,  // pulse
    // Engines (eclk)
    input wire logic [NumCores-1:0] eng_key_req_valid_i,
    output logic [NumCores-1:0] key_eng_req_ready_o,
    input wire hce_pkg::key_req_t [NumCores-1:0] eng_key_req_i,
    output logic [NumCores-1:0] key_eng_rsp_valid_o,
    output hce_pkg::key_rsp_t key_eng_rsp_o,
    // with a response of ST_ECC_KEY: the first uncorrectable word {slot, word} (shared)
    output logic [hce_pkg::KEY_ADDR_W-1:0] key_eng_err_addr_o,
    output logic [NumCores-1:0] key_eng_zeroize_o,
    output logic [NumCores-1:0] key_eng_zero_sqz_o,
    output hce_pkg::job_id_t [NumCores-1:0] key_eng_zero_id_o,
    input wire logic [NumCores-1:0] eng_key_out_i,
    input wire hce_pkg::job_id_t [NumCores-1:0] eng_key_out_id_i,
    input wire logic [NumCores-1:0] eng_key_release_i,
    input wire hce_pkg::job_id_t [NumCores-1:0] eng_key_release_id_i,
    input wire logic [NumCores-1:0] eng_key_end_i,
    input wire hce_pkg::job_id_t [NumCores-1:0] eng_key_end_id_i,
    // Context store (eclk): load count of one slot
    input wire logic [hce_pkg::KEY_SLOT_W-1:0] ctx_key_gen_slot_i,
    output hce_pkg::key_gen_t key_ctx_gen_o,
    // RAS unit (eclk): scrub reads, error reports, injection
    input wire logic ras_key_scrub_valid_i,
    output logic ras_key_scrub_ready_o,
    input wire logic [hce_pkg::KEY_ADDR_W-1:0] ras_key_scrub_addr_i,
    output logic key_ras_err_valid_o,
    output hce_pkg::key_err_t key_ras_err_o,
    output logic [hce_pkg::QUEUE_W-1:0] key_ras_err_queue_o,
    output logic [hce_pkg::RING_IDX_W-1:0] key_ras_err_index_o,  // fetch's submission index
    input wire logic ras_key_inj_wr_i,  // XOR ras_key_inj_wmask_i into written codewords
    input wire logic [hce_pkg::KEY_WORD_W+hce_pkg::secded_check_bits(
hce_pkg::KEY_WORD_W
)-1:0] ras_key_inj_wmask_i,
    input wire logic ras_key_inj_rd_i,  // XOR ras_key_inj_rmask_i into read codewords
    input wire logic [hce_pkg::KEY_WORD_W+hce_pkg::secded_check_bits(
hce_pkg::KEY_WORD_W
)-1:0] ras_key_inj_rmask_i,
    output logic key_ras_inj_done_o  // pulse: a masked write or read
);

  import hce_pkg::*;

  localparam int unsigned Depth = NumKeys * KEY_SLOT_WORDS;
  logic key_inj_wdone;  // the RAM applied an injection mask to a write
  logic key_inj_rdone;  // ... to a read
  localparam int unsigned RamAddrW = $clog2(Depth);

  if (NumKeys < 1 || NumKeys > MAX_KEYS) begin : gen_keys_check
    $error("hce_keys: NumKeys must be 1 to 16");
  end
  if (RecPend < 2 || RecPend > 64) begin : gen_rec_pend_check
    $error("hce_keys: RecPend must be 2 to 64, got %0d", RecPend);
  end

  // Record numbers: twice the records between a completion's acceptance and its done report,
  // so that the numbers of the records in flight and of the last one done are told apart
  // modulo 2^RecTagW.
  localparam int unsigned RecTagW = $clog2(RecPend) + 2;
  localparam int unsigned NumRet = NumCores * RetPerEng;  // retiring registers

  // ---------------------------------------------------------------------------------------------
  // aclk: intake and the crossing's bus side
  // ---------------------------------------------------------------------------------------------
  key_load_t a_port_load;
  logic      a_op_valid;
  logic      a_op_ready;
  key_load_t a_op;
  logic      a_done_valid;
  key_done_t a_done;
  key_done_t a_done_rpt;
  logic      e_op_valid;  // pulse: an operation arrived in e_op
  key_load_t e_op;  // the operation crossing's destination register
  logic      e_op_clr;
  logic      e_done_valid;
  logic      e_done_ready;
  key_done_t e_done;
  logic      e_ready_q;  // zero fill done

  always_comb begin
    a_port_load          = '0;
    a_port_load.op       = key_op_i;
    a_port_load.slot     = key_slot_i;
    a_port_load.len      = key_len_i;
    a_port_load.policy   = key_policy_i;
    a_port_load.key      = key_data_i;
    a_port_load.from_csr = 1'b0;
  end

  hce_keys_intake u_intake (
      .clk_i         (aclk_i),
      .rst_ni        (arst_ni),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready_o),
      .key_i         (a_port_load),
      .key_done_o    (key_done_o),
      .key_done_rpt_o(a_done_rpt),
      .csr_valid_i   (csr_key_valid_i),
      .csr_ready_o   (csr_key_ready_o),
      .csr_i         (csr_key_i),
      .csr_done_o    (key_csr_done_o),
      .csr_done_rpt_o(key_csr_done_rpt_o),
      .op_valid_o    (a_op_valid),
      .op_ready_i    (a_op_ready),
      .op_o          (a_op),
      .done_valid_i  (a_done_valid),
      .done_i        (a_done),
      .e_ready_i     (e_ready_q)
  );

  assign key_done_code_o = a_done_rpt.reason;
  assign key_done_slot_o = a_done_rpt.slot;

  // The port's report names the reason and the slot; its path and operation are the sender's.
  logic unused_done_rpt;
  assign unused_done_rpt = ^{a_done_rpt.from_csr, a_done_rpt.op};

  // Slot bit maps: each bit a level, synchronized on its own.
  logic [MAX_KEYS-1:0] e_valid_map;
  logic [MAX_KEYS-1:0] e_locked_map;

  hce_sync_2ff #(
      .Width(2 * MAX_KEYS)
  ) u_map_sync (
      .clk_i (aclk_i),
      .rst_ni(arst_ni),
      .d_i   ({e_valid_map, e_locked_map}),
      .q_o   ({key_slot_valid_o, key_slot_locked_o})
  );

  // ---------------------------------------------------------------------------------------------
  // The crossings: the operation (the key in its hold register until the engine side has it,
  // then zeroed) and the done report, each through hce_cdc_hold
  // ---------------------------------------------------------------------------------------------
  logic e_op_idle;
  logic e_op_drain;
  logic e_start;

  hce_cdc_hold #(
      .Width     ($bits(key_load_t)),
      .ClearOnAck(1'b1)
  ) u_op_hold (
      .src_clk_i  (aclk_i),
      .src_rst_ni (arst_ni),
      .src_valid_i(a_op_valid),
      .src_ready_o(a_op_ready),
      .src_data_i (a_op),
      .src_ack_o  (),
      .dst_clk_i  (eclk_i),
      .dst_rst_ni (erst_ni),
      .dst_clr_i  (e_op_clr),
      .dst_valid_o(e_op_valid),
      .dst_data_o (e_op)
  );

  hce_cdc_hold #(
      .Width     ($bits(key_done_t)),
      .ClearOnAck(1'b0)
  ) u_done_hold (
      .src_clk_i  (eclk_i),
      .src_rst_ni (erst_ni),
      .src_valid_i(e_done_valid),
      .src_ready_o(e_done_ready),
      .src_data_i (e_done),
      .src_ack_o  (),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (arst_ni),
      .dst_clr_i  (1'b0),
      .dst_valid_o(a_done_valid),
      .dst_data_o (a_done)
  );

  // An operation that arrives during the zero fill is dropped: the bus side, seeing the engine
  // side not ready, has reported it refused (KEY_REF_RESET). The intake sends an operation only
  // after the report of the one before, so the operation unit is idle whenever one arrives.
  assign e_start = e_op_valid && e_ready_q && e_op_idle;

  // ---------------------------------------------------------------------------------------------
  // Reset of the bus domain alone: seen in eclk as the fall of a bus-domain flop that its reset
  // clears (a level through hce_sync_2ff); it wipes every slot (each load count advances,
  // every lock clears) and restarts the zero fill
  // ---------------------------------------------------------------------------------------------
  logic a_alive_q;  // aclk: 0 in the bus reset, 1 after it
  logic e_bus_alive;
  logic e_bus_alive_q;
  logic e_wipe;

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_alive_q <= 1'b0;
    end else begin
      a_alive_q <= 1'b1;
    end
  end

  hce_sync_2ff #(
      .Width(1)
  ) u_bus_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_alive_q),
      .q_o   (e_bus_alive)
  );

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      e_bus_alive_q <= 1'b0;
    end else begin
      e_bus_alive_q <= e_bus_alive;
    end
  end

  assign e_wipe = e_bus_alive_q && !e_bus_alive;

  // ---------------------------------------------------------------------------------------------
  // Zero fill after reset: every word written with the codeword of zero
  // ---------------------------------------------------------------------------------------------
  logic [RamAddrW-1:0] e_fill_q;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      e_fill_q  <= '0;
      e_ready_q <= 1'b0;
    end else if (e_wipe) begin
      e_fill_q  <= '0;
      e_ready_q <= 1'b0;
    end else if (!e_ready_q) begin
      e_fill_q <= e_fill_q + 1'b1;
      if (e_fill_q == RamAddrW'(Depth - 1)) begin
        e_ready_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Records: every completion the queue manager accepts gets the next record number, in the
  // order of the records (the queue manager writes one record per accepted completion, in
  // acceptance order, and the completion writer reports them done in that order). The
  // acceptance, with its job's identity and number, enters a register slice and crosses to
  // eclk through hce_fifo_async, read every eclk cycle; the count of done reports crosses
  // Gray-coded through hce_sync_2ff (one bit changes per aclk cycle, as a FIFO pointer). In
  // eclk a retiring register takes the number of the first accepted completion with its job's
  // identity after the job's end and is freed once the done count has passed that number.
  // Backpressure: the slice's ready (its skid register empty, a flop) is cpl_accept_ready_o,
  // and the queue manager accepts only while it is high. It falls only in the cycle after an
  // acceptance that the slice could not pass on, and the slice holds its words until the FIFO
  // takes them, so no acceptance is lost whatever the clock ratio, and none while the FIFO is
  // in its clear after a reset (the slice then holds two and the queue manager waits). The
  // clear drops the words already in the FIFO, together with the retiring registers that the
  // same reset empties. Records are taken at most one every two aclk cycles (the completion
  // writer): with eclk at half of aclk or above, the 8 words cover the pointer round trip and
  // ready stays high; below that, acceptances follow the eclk rate.
  // Ordering: a job is handed on only after the completion of the earlier job at its ring
  // position has been accepted (the queue manager's job window), so every earlier record with
  // the same identity was accepted before the job's header left the bus side. At most
  // RecAccDepth + 1 words are ahead of that acceptance in the crossing, read one per eclk
  // cycle, while the job's header crosses a FIFO of the same cell and the job then fetches its
  // key and runs its passes, so the acceptance arrives in eclk before the job's end (a job
  // aborted right after its key response, with the crossing full and eclk far below aclk, is
  // the exception: see the key store document). The first acceptance with that identity seen
  // after the job's end is therefore the job's own.
  // The done count lags acceptances by at most RecPend and, when an acceptance is read in eclk,
  // leads it by at most the words held behind it: both within half the range of the numbers.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RecAccDepth = 8;
  localparam int unsigned RecAccSlice = 2;  // words of the register slice ahead of the FIFO

  if (RecAccDepth + RecAccSlice > 2 ** (RecTagW - 1)) begin : gen_rec_lead_check
    $error("hce_keys: the acceptances held in the crossing exceed half the record numbers");
  end

  typedef struct packed {
    job_id_t            id;
    logic [RecTagW-1:0] num;
  } rec_acc_t;

  logic                   a_done_valid_q;  // registered done report
  logic     [RecTagW-1:0] a_acc_num_q;  // number of the next accepted completion
  logic     [RecTagW-1:0] a_done_cnt_q;  // done reports, modulo 2^RecTagW
  logic     [RecTagW-1:0] a_done_cnt_d;
  logic     [RecTagW-1:0] a_done_gray_q;  // the same count, Gray-coded, for the crossing
  rec_acc_t               a_acc_in;  // the acceptance with its number, into the slice
  logic                   a_acc_valid;  // the slice's oldest word, to the FIFO
  rec_acc_t               a_acc;
  logic                   a_acc_cdc_ready;
  logic                   e_acc_valid;
  rec_acc_t               e_acc;
  logic     [RecTagW-1:0] e_done_gray;
  logic     [RecTagW-1:0] e_done_cnt;  // records done, as far as eclk has seen

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_done_valid_q <= 1'b0;
    end else begin
      a_done_valid_q <= rec_done_i;
    end
  end

  assign a_done_cnt_d = a_done_cnt_q + RecTagW'(a_done_valid_q);

  always_ff @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_acc_num_q   <= '0;
      a_done_cnt_q  <= '0;
      a_done_gray_q <= '0;
    end else begin
      if (cpl_accept_i) begin
        a_acc_num_q <= a_acc_num_q + 1'b1;
      end
      a_done_cnt_q  <= a_done_cnt_d;
      a_done_gray_q <= a_done_cnt_d ^ (a_done_cnt_d >> 1);
    end
  end

  assign a_acc_in.id  = cpl_accept_id_i;
  assign a_acc_in.num = a_acc_num_q;

  hce_reg_slice #(
      .Width($bits(rec_acc_t))
  ) u_acc_slice (
      .clk_i      (aclk_i),
      .rst_ni     (arst_ni),
      .in_valid_i (cpl_accept_i),
      .in_ready_o (cpl_accept_ready_o),
      .in_data_i  (a_acc_in),
      .out_valid_o(a_acc_valid),
      .out_ready_i(a_acc_cdc_ready),
      .out_data_o (a_acc)
  );

  hce_fifo_async #(
      .Width ($bits(rec_acc_t)),
      .Depth (RecAccDepth),
      .OutReg(1'b0)
  ) u_acc_cdc (
      .wr_clk_i  (aclk_i),
      .wr_rst_ni (arst_ni),
      .wr_valid_i(a_acc_valid),
      .wr_ready_o(a_acc_cdc_ready),
      .wr_data_i (a_acc),
      .rd_clk_i  (eclk_i),
      .rd_rst_ni (erst_ni),
      .rd_valid_o(e_acc_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (e_acc)
  );

  hce_sync_2ff #(
      .Width(RecTagW)
  ) u_done_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_done_gray_q),
      .q_o   (e_done_gray)
  );

  always_comb begin : done_gray2bin
    e_done_cnt[RecTagW-1] = e_done_gray[RecTagW-1];
    for (int i = int'(RecTagW) - 2; i >= 0; i--) begin
      e_done_cnt[i] = e_done_cnt[i+1] ^ e_done_gray[i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operations and requests
  // ---------------------------------------------------------------------------------------------
  key_meta_t [        NumKeys-1:0]                 e_meta;
  logic                                            op_wr_en;
  logic      [     KEY_ADDR_W-1:0]                 op_wr_addr;
  logic      [     KEY_WORD_W-1:0]                 op_wr_data;
  logic                                            use_busy;
  logic      [         NumRet-1:0]                 use_ret_valid;
  logic      [         NumRet-1:0][KEY_SLOT_W-1:0] use_ret_slot;
  job_id_t   [         NumRet-1:0]                 use_ret_id;
  logic      [         NumRet-1:0]                 use_ret_match;
  logic      [         NumRet-1:0][   RecTagW-1:0] use_ret_num;
  job_id_t   [       NumCores-1:0]                 use_user_id;
  // User registers, then retiring registers.
  logic      [NumCores+NumRet-1:0]                 op_user_valid;
  logic      [NumCores+NumRet-1:0][KEY_SLOT_W-1:0] op_user_slot;
  logic      [     KEY_SLOT_W-1:0]                 use_slot;
  logic      [       NumCores-1:0]                 use_user_valid;
  logic      [       NumCores-1:0][KEY_SLOT_W-1:0] use_user_slot;
  logic                                            use_rd_req;
  logic      [     KEY_ADDR_W-1:0]                 use_rd_addr;
  logic                                            use_rd_gnt;
  logic                                            ram_rd_valid;
  logic      [     KEY_WORD_W-1:0]                 ram_rd_data;
  logic                                            ram_rd_corr;
  logic                                            ram_rd_uncorr;
  logic      [       RamAddrW-1:0]                 ram_rd_addr_ret;
  logic                                            use_err_valid;
  key_err_t                                        use_err;
  logic      [        QUEUE_W-1:0]                 use_err_queue;
  logic      [     RING_IDX_W-1:0]                 use_err_index;

  always_comb begin : op_user_regs
    for (int unsigned e = 0; e < NumCores; e++) begin
      op_user_valid[e] = use_user_valid[e];
      op_user_slot[e]  = use_user_slot[e];
    end
    for (int unsigned r = 0; r < NumRet; r++) begin
      op_user_valid[NumCores+r] = use_ret_valid[r];
      op_user_slot[NumCores+r]  = use_ret_slot[r];
    end
  end

  hce_keys_op #(
      .NumKeys  (NumKeys),
      .NumUsers (NumCores + NumRet),
      .NumQueues(NumQueues)
  ) u_op (
      .clk_i       (eclk_i),
      .rst_ni      (erst_ni),
      .start_i     (e_start),
      .wipe_i      (e_wipe),
      .op_i        (e_op),
      .op_clr_o    (e_op_clr),
      .idle_o      (e_op_idle),
      .drain_o     (e_op_drain),
      .meta_o      (e_meta),
      .wr_en_o     (op_wr_en),
      .wr_addr_o   (op_wr_addr),
      .wr_data_o   (op_wr_data),
      .fetch_busy_i(use_busy),
      .fetch_slot_i(use_slot),
      .user_valid_i(op_user_valid),
      .user_slot_i (op_user_slot),
      .done_valid_o(e_done_valid),
      .done_ready_i(e_done_ready),
      .done_o      (e_done)
  );

  // Read results: a two-stage tag tells a fetch word from a scrub word.
  logic [           1:0] tag_scrub_q;  // stage 1 and stage 2 of the RAM read: a scrub read
  logic                  scrub_fire;
  logic                  ram_wr_en;
  logic                  ram_rd_en;
  logic [  RamAddrW-1:0] ram_wr_addr;
  logic [  RamAddrW-1:0] ram_rd_addr;
  logic [KEY_WORD_W-1:0] ram_wr_data;

  hce_keys_use #(
      .NumKeys  (NumKeys),
      .NumCores (NumCores),
      .RetPerEng(RetPerEng),
      .RecTagW  (RecTagW)
  ) u_use (
      .clk_i         (eclk_i),
      .rst_ni        (erst_ni),
      .wipe_i        (e_wipe),
      .req_valid_i   (eng_key_req_valid_i),
      .req_ready_o   (key_eng_req_ready_o),
      .req_i         (eng_key_req_i),
      .rsp_valid_o   (key_eng_rsp_valid_o),
      .rsp_o         (key_eng_rsp_o),
      .rsp_err_addr_o(key_eng_err_addr_o),
      .zeroize_o     (key_eng_zeroize_o),
      .zeroize_sqz_o (key_eng_zero_sqz_o),
      .zeroize_id_o  (key_eng_zero_id_o),
      .out_i         (eng_key_out_i),
      .out_id_i      (eng_key_out_id_i),
      .release_i     (eng_key_release_i),
      .release_id_i  (eng_key_release_id_i),
      .end_i         (eng_key_end_i),
      .end_id_i      (eng_key_end_id_i),
      .acc_valid_i   (e_acc_valid),
      .acc_id_i      (e_acc.id),
      .acc_num_i     (e_acc.num),
      .done_cnt_i    (e_done_cnt),
      .meta_i        (e_meta),
      .rd_req_o      (use_rd_req),
      .rd_addr_o     (use_rd_addr),
      .rd_gnt_i      (use_rd_gnt),
      .rd_valid_i    (ram_rd_valid && !tag_scrub_q[1]),
      .rd_data_i     (ram_rd_data),
      .rd_corr_i     (ram_rd_corr),
      .rd_uncorr_i   (ram_rd_uncorr),
      .rd_addr_ret_i (KEY_ADDR_W'(ram_rd_addr_ret)),
      .busy_o        (use_busy),
      .slot_o        (use_slot),
      .user_valid_o  (use_user_valid),
      .user_slot_o   (use_user_slot),
      .retire_valid_o(use_ret_valid),
      .retire_slot_o (use_ret_slot),
      .retire_id_o   (use_ret_id),
      .retire_match_o(use_ret_match),
      .retire_num_o  (use_ret_num),
      .user_id_o     (use_user_id),
      .err_valid_o   (use_err_valid),
      .err_o         (use_err),
      .err_queue_o   (use_err_queue),
      .err_index_o   (use_err_index)
  );

  // ---------------------------------------------------------------------------------------------
  // RAM port: the zero fill, then an operation's writes, then fetches, then the scrubber
  // ---------------------------------------------------------------------------------------------
  logic                  wb_fire;  // the scrub write-back takes the port
  logic                  scrub_busy;  // a scrub read in flight or its write-back waiting
  logic [  RamAddrW-1:0] wb_addr_q;
  logic [KEY_WORD_W-1:0] wb_data_q;

  assign ram_wr_en = !e_ready_q || op_wr_en || wb_fire;
  assign ram_wr_addr = !e_ready_q ? e_fill_q : (op_wr_en ? RamAddrW'(op_wr_addr) : wb_addr_q);
  assign ram_wr_data = !e_ready_q ? '0 : (op_wr_en ? op_wr_data : wb_data_q);
  assign use_rd_gnt = !ram_wr_en;
  assign ras_key_scrub_ready_o = !ram_wr_en && !use_rd_req && !scrub_busy;
  assign scrub_fire = ras_key_scrub_valid_i && ras_key_scrub_ready_o;
  assign ram_rd_en = (use_rd_req && use_rd_gnt) || scrub_fire;
  assign ram_rd_addr = RamAddrW'(use_rd_req ? use_rd_addr : ras_key_scrub_addr_i);

  // A write injection is taken only by a functional write (a load, a zeroization or a scrub
  // write-back), never by the zero fill: the command stays armed through the fill. The fill
  // flag is a register, so the qualifier adds one gate to the injection path.
  logic key_inj_wr;  // write injection level at the RAM

  assign key_inj_wr = ras_key_inj_wr_i && e_ready_q;

  // Word addresses {slot, word} are below Depth, so their bits above the RAM address are zero.
  logic unused_addr_high;
  assign unused_addr_high = ^{op_wr_addr, use_rd_addr, ras_key_scrub_addr_i};

  hce_secded_ram #(
      .Depth    (Depth),
      .DataWidth(KEY_WORD_W),
      .TwoPort  (1'b0)
  ) u_ram (
      .clk_i      (eclk_i),
      .rst_ni     (erst_ni),
      .wr_en_i    (ram_wr_en),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (ram_wr_data),
      .rd_en_i    (ram_rd_en),
      .rd_addr_i  (ram_rd_addr),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .rd_corr_o  (ram_rd_corr),
      .rd_uncorr_o(ram_rd_uncorr),
      .err_addr_o (ram_rd_addr_ret),
      .inj_wr_i   (key_inj_wr),
      .inj_wmask_i(ras_key_inj_wmask_i),
      .inj_rd_i   (ras_key_inj_rd_i),
      .inj_rmask_i(ras_key_inj_rmask_i),
      .inj_wdone_o(key_inj_wdone),
      .inj_rdone_o(key_inj_rdone)
  );

  assign key_ras_inj_done_o = key_inj_wdone || key_inj_rdone;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      tag_scrub_q <= '0;
    end else begin
      tag_scrub_q <= {tag_scrub_q[0], scrub_fire};
    end
  end

  // Error reports: a fetch word's (with its job's queue) or a scrub word's.
  logic     scrub_err;
  key_err_t scrub_err_word;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      scrub_err      <= 1'b0;
      scrub_err_word <= '0;
    end else begin
      scrub_err             <= ram_rd_valid && tag_scrub_q[1] && (ram_rd_corr || ram_rd_uncorr);
      scrub_err_word.corr   <= ram_rd_corr;
      scrub_err_word.uncorr <= ram_rd_uncorr;
      scrub_err_word.scrub  <= 1'b1;
      scrub_err_word.addr   <= KEY_ADDR_W'(ram_rd_addr_ret);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scrub write-back. One scrub word at a time: no scrub read is taken while one is in flight
  // (two cycles) or its write-back waits. The word's address is registered at the read and its
  // corrected data at the result; the write-back then takes the port in a cycle in which no
  // operation write or fetch asks for it (the lowest priority, one cycle).
  // Hazard: a load or zeroization of the slot replaces the word between the scrub read and the
  // write-back; writing the old word then would restore a replaced key. An operation start on
  // the word's slot (compared in the read cycle too) or an operation write to that slot from
  // the read on drops the write-back, and so do the wipe and the zero fill. A write-back that
  // comes before such an operation's writes is overwritten by them. A fetch of the word in
  // between reads it corrected on the fly and reports it again.
  // ---------------------------------------------------------------------------------------------
  logic                  wb_pend_q;  // a corrected word waits for the port
  logic                  wb_stale_q;  // the word in flight was replaced since its read
  logic [KEY_SLOT_W-1:0] wb_slot;  // slot of the word in flight or waiting
  logic [KEY_SLOT_W-1:0] rd_slot;  // slot of the scrub read taken now
  logic                  wb_kill;  // this cycle replaces the word in flight or waiting
  // The word read now: a scrub read is taken only in a cycle with no operation write, so only
  // an operation start can replace it in its read cycle.
  logic                  rd_kill;
  logic                  wb_stale;
  logic                  wb_ret;  // the scrub read's result is on the RAM output

  assign scrub_busy = (tag_scrub_q != '0) || wb_pend_q;
  assign wb_ret = ram_rd_valid && tag_scrub_q[1];
  assign wb_slot = KEY_SLOT_W'(wb_addr_q >> KEY_WORD_IDX_W);
  assign rd_slot = KEY_SLOT_W'(ras_key_scrub_addr_i >> KEY_WORD_IDX_W);

  always_comb begin : wb_kill_logic
    wb_kill = e_wipe || !e_ready_q;
    if (e_start && (e_op.slot == wb_slot)) begin
      wb_kill = 1'b1;
    end
    if (op_wr_en && (op_wr_addr[KEY_WORD_IDX_W+:KEY_SLOT_W] == wb_slot)) begin
      wb_kill = 1'b1;
    end
  end

  assign rd_kill  = e_wipe || (e_start && (e_op.slot == rd_slot));
  assign wb_stale = scrub_fire ? rd_kill : (wb_stale_q || wb_kill);
  assign wb_fire  = wb_pend_q && e_ready_q && !op_wr_en && !use_rd_req && !wb_kill;

  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      wb_pend_q  <= 1'b0;
      wb_stale_q <= 1'b0;
    end else begin
      wb_stale_q <= wb_stale;
      if (wb_ret) begin
        wb_pend_q <= ram_rd_corr && !wb_stale;
      end else if (wb_fire || wb_kill) begin
        wb_pend_q <= 1'b0;
      end
    end
  end

  // The address at the read, the corrected word at the result.
  always_ff @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      wb_addr_q <= '0;
      wb_data_q <= '0;
    end else begin
      if (scrub_fire) begin
        wb_addr_q <= RamAddrW'(ras_key_scrub_addr_i);
      end
      if (wb_ret) begin
        wb_data_q <= ram_rd_data;
      end
    end
  end

  // A fetch and a scrub read are never in the same RAM cycle, so their reports never collide.
  assign key_ras_err_valid_o = use_err_valid || scrub_err;
  assign key_ras_err_o       = use_err_valid ? use_err : scrub_err_word;
  assign key_ras_err_queue_o = use_err_valid ? use_err_queue : '0;
  assign key_ras_err_index_o = use_err_valid ? use_err_index : '0;

  // ---------------------------------------------------------------------------------------------
  // Slot bit maps and the context store's load count read
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    e_valid_map  = '0;
    e_locked_map = '0;
    for (int unsigned s = 0; s < NumKeys; s++) begin
      e_valid_map[s]  = e_meta[s].valid;
      e_locked_map[s] = e_meta[s].locked;
    end
  end

  // The drain state, the job identities and the record numbers of the user and retiring
  // registers are read by the bound checker only.
  logic unused_op_drain;
  assign unused_op_drain = ^{e_op_drain, use_ret_id, use_ret_match, use_ret_num, use_user_id};

  assign key_ctx_gen_o = (32'(ctx_key_gen_slot_i) < NumKeys) ? e_meta[ctx_key_gen_slot_i].gen : '0;

endmodule

`default_nettype wire
