// Session test wrapper: one engine with its context store.
//
// Function: hce_engine (core 0) with an hce_ctx of one engine and NumCtx slots attached to its
// session control, core restore and state read, partial-block and tail ports; the engine's
// job, stream, key, output, status and control ports (abort and queue abort) are the
// wrapper's. The key store's load counts read 0 and the scrub and injection inputs are idle.
// Latency and handshakes: as hce_engine.

`default_nettype none

module hce_sess_tb #(
    parameter int unsigned NumCtx = 4  // context slots
) (
    input  wire logic                                        clk_i,
    input  wire logic                                        rst_ni,
    input  wire logic                                        job_valid_i,
    output logic                                             job_ready_o,
    input  wire hce_pkg::eng_job_t                           job_i,
    input  wire logic              [                    1:0] dat_valid_i,
    output logic                   [                    1:0] dat_ready_o,
    input  wire hce_pkg::ebeat_t   [                    1:0] dat_i,
    output logic                                             key_req_valid_o,
    input  wire logic                                        key_req_ready_i,
    output hce_pkg::key_req_t                                key_req_o,
    input  wire logic                                        key_rsp_valid_i,
    input  wire hce_pkg::key_rsp_t                           key_rsp_i,
    input  wire logic                                        key_zeroize_i,
    output logic                                             out_valid_o,
    input  wire logic                                        out_ready_i,
    output hce_pkg::ebeat_t                                  out_o,
    output logic                                             sts_valid_o,
    input  wire logic                                        sts_ready_i,
    output hce_pkg::eng_sts_t                                sts_o,
    input  wire logic              [                    1:0] abort_i,
    input  wire logic              [hce_pkg::MAX_QUEUES-1:0] qabort_i,
    output logic                                             idle_o,
    input  wire logic                                        ras_inj_valid_i,
    input  wire logic              [hce_pkg::LANE_IDX_W-1:0] ras_inj_lane_i,
    output logic                                             ras_parity_err_o
);

  logic                                                     ctx_req_valid;
  logic                                                     ctx_req_ready;
  hce_pkg::ctx_req_t                                        ctx_req;
  logic                                                     ctx_rsp_valid;
  logic                                                     ctx_rsp_ready;
  hce_pkg::ctx_rsp_t                                        ctx_rsp;
  logic                                                     ctx_ecc;
  logic                           [hce_pkg::CTX_ADDR_W-1:0] ctx_ecc_addr;
  logic                                                     ctx_core_valid;
  logic                                                     ctx_core_ready;
  hce_core_pkg::core_state_word_t                           ctx_core_word;
  logic                           [hce_pkg::LANE_IDX_W-1:0] ctx_rd_idx;
  logic                           [    hce_pkg::LANE_W-1:0] ctx_rd_data;
  logic                                                     ctx_rd_ok;
  logic                                                     ctx_part_valid;
  logic                                                     ctx_part_ready;
  hce_pkg::ebeat_t                                          ctx_part;
  logic                                                     ctx_tail_valid;
  hce_pkg::ebeat_t                                          ctx_tail;
  logic                                                     ctx_abort;
  logic                                                     unused_tb;
  logic                                                     ctx_tail_ready;
  logic                                                     ctx_idle;
  logic                           [hce_pkg::KEY_SLOT_W-1:0] ctx_gen_slot;
  logic                                                     ctx_scrub_ready;
  logic                                                     ctx_err_valid;
  hce_pkg::ctx_err_t                                        ctx_err;
  logic                                                     ctx_zero_done;

  hce_engine #(
      .CoreIndex(0)
  ) u_engine (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_valid_i          (job_valid_i),
      .job_ready_o          (job_ready_o),
      .job_i                (job_i),
      .dat_valid_i          (dat_valid_i),
      .dat_ready_o          (dat_ready_o),
      .dat_i                (dat_i),
      .key_req_valid_o      (key_req_valid_o),
      .key_req_ready_i      (key_req_ready_i),
      .key_req_o            (key_req_o),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp_i),
      .key_zeroize_i        (key_zeroize_i),
      .out_valid_o          (out_valid_o),
      .out_ready_i          (out_ready_i),
      .out_o                (out_o),
      .sts_valid_o          (sts_valid_o),
      .sts_ready_i          (sts_ready_i),
      .sts_o                (sts_o),
      .abort_i              (abort_i),
      .idle_o               (idle_o),
      .ras_inj_valid_i      (ras_inj_valid_i),
      .ras_inj_lane_i       (ras_inj_lane_i),
      .ras_parity_err_o     (ras_parity_err_o),
      .qabort_i             (qabort_i),
      // Idle in this bench: the core's zeroization, register parity injection and the key
      // store's zeroize notice and release points (no key store here).
      .ctx_zeroize_i        (1'b0),
      .par_inj_i            ('0),
      .par_done_o           (),
      .par_err_valid_o      (),
      .par_err_o            (),
      .par_err_lost_o       (),
      .key_zero_sqz_i       (1'b0),
      .key_zero_id_i        ('0),
      .key_out_o            (),
      .key_out_id_o         (),
      .key_release_o        (),
      .key_release_id_o     (),
      .ctx_req_valid_o      (ctx_req_valid),
      .ctx_req_ready_i      (ctx_req_ready),
      .ctx_req_o            (ctx_req),
      .ctx_rsp_valid_i      (ctx_rsp_valid),
      .ctx_rsp_ready_o      (ctx_rsp_ready),
      .ctx_rsp_i            (ctx_rsp),
      .ctx_ecc_i            (ctx_ecc),
      .ctx_core_valid_i     (ctx_core_valid),
      .ctx_core_ready_o     (ctx_core_ready),
      .ctx_core_word_i      (ctx_core_word),
      .ctx_rd_idx_i         (ctx_rd_idx),
      .ctx_rd_data_o        (ctx_rd_data),
      .ctx_rd_ok_o          (ctx_rd_ok),
      .ctx_part_valid_i     (ctx_part_valid),
      .ctx_part_ready_o     (ctx_part_ready),
      .ctx_part_i           (ctx_part),
      .ctx_tail_valid_o     (ctx_tail_valid),
      .ctx_tail_o           (ctx_tail),
      .ctx_abort_o          (ctx_abort),
      // The node stack's RAS ports are idle: this bench runs no tree job.
      .ras_stk_inj_wr_i     (1'b0),
      .ras_stk_inj_wmask_i  ('0),
      .ras_stk_inj_rd_i     (1'b0),
      .ras_stk_inj_rmask_i  ('0),
      .stk_ras_inj_done_o   (),
      .ras_stk_scrub_valid_i(1'b0),
      .ras_stk_scrub_ready_o(),
      .ras_stk_scrub_addr_i ('0),
      .stk_ras_err_valid_o  (),
      .stk_ras_err_o        ()
  );

  hce_ctx #(
      .NumEng(1),
      .NumCtx(NumCtx)
  ) u_ctx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .eng_ctx_req_valid_i  (ctx_req_valid),
      .eng_ctx_req_ready_o  (ctx_req_ready),
      .eng_ctx_req_i        (ctx_req),
      .ctx_eng_rsp_valid_o  (ctx_rsp_valid),
      .ctx_eng_rsp_ready_i  (ctx_rsp_ready),
      .ctx_eng_rsp_o        (ctx_rsp),
      .ctx_eng_ecc_err_o    (ctx_ecc),
      .ctx_eng_ecc_addr_o   (ctx_ecc_addr),
      .ctx_core_valid_o     (ctx_core_valid),
      .ctx_core_ready_i     (ctx_core_ready),
      .ctx_core_word_o      (ctx_core_word),
      .ctx_core_rd_idx_o    (ctx_rd_idx),
      .core_ctx_rd_data_i   (ctx_rd_data),
      .core_ctx_rd_ok_i     (ctx_rd_ok),
      .ctx_pad_part_valid_o (ctx_part_valid),
      .ctx_pad_part_ready_i (ctx_part_ready),
      .ctx_pad_part_o       (ctx_part),
      .pad_ctx_tail_valid_i (ctx_tail_valid),
      .pad_ctx_tail_ready_o (ctx_tail_ready),
      .pad_ctx_tail_i       (ctx_tail),
      .eng_ctx_abort_i      (ctx_abort),
      .ctx_eng_idle_o       (ctx_idle),
      .ctx_key_gen_slot_o   (ctx_gen_slot),
      .key_ctx_gen_i        ('0),
      .ras_ctx_scrub_valid_i(1'b0),
      .ras_ctx_scrub_ready_o(ctx_scrub_ready),
      .ras_ctx_scrub_i      ('0),
      .ctx_ras_err_valid_o  (ctx_err_valid),
      .ctx_ras_err_o        (ctx_err),
      .ctx_ras_err_job_o    (),
      .ras_ctx_scrub_held_o (),
      .ctx_ras_err_eng_o    (),
      .ras_ctx_inj_wr_i     (1'b0),
      .ras_ctx_inj_wmask_i  ('0),
      .ras_ctx_inj_rd_i     (1'b0),
      .ras_ctx_inj_rmask_i  ('0),
      .ctx_ras_inj_done_o   (),
      .ctx_zero_done_o      (ctx_zero_done)
  );

  assign unused_tb = ^{ctx_ecc_addr, ctx_tail_ready, ctx_idle, ctx_gen_slot, ctx_scrub_ready,
                       ctx_err_valid, ctx_err, ctx_zero_done};

endmodule

`default_nettype wire
