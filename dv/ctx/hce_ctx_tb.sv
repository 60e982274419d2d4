// Context store test wrapper: hce_ctx with a state register file per engine standing in for
// the cores' state read ports, and a load count register per key slot standing in for the
// key store.
//
// Function: tb_state_we_i writes word tb_state_idx_i of engine tb_state_eng_i's state file,
// which answers ctx_core_rd_idx_o combinationally with core_ctx_rd_ok_i = tb_rd_ok_i;
// tb_gen_we_i writes key slot tb_gen_slot_i's load count, read at ctx_key_gen_slot_o. Every
// other port of hce_ctx is a port of the wrapper. Latency and handshakes: as hce_ctx.

`default_nettype none

module hce_ctx_tb #(
    parameter int unsigned NumEng = 4,  // engines
    parameter int unsigned NumCtx = 64  // slots
) (
    input wire logic clk_i,
    input wire logic rst_ni,
    // Engines
    input wire logic [NumEng-1:0] eng_ctx_req_valid_i,
    output logic [NumEng-1:0] eng_ctx_req_ready_o,
    input wire hce_pkg::ctx_req_t [NumEng-1:0] eng_ctx_req_i,
    output logic [NumEng-1:0] ctx_eng_rsp_valid_o,
    input wire logic [NumEng-1:0] ctx_eng_rsp_ready_i,
    output hce_pkg::ctx_rsp_t [NumEng-1:0] ctx_eng_rsp_o,
    output logic [NumEng-1:0] ctx_eng_ecc_err_o,
    output logic [NumEng-1:0][hce_pkg::CTX_ADDR_W-1:0] ctx_eng_ecc_addr_o,
    output logic [NumEng-1:0] ctx_core_valid_o,
    input wire logic [NumEng-1:0] ctx_core_ready_i,
    output hce_core_pkg::core_state_word_t [NumEng-1:0] ctx_core_word_o,
    output logic [NumEng-1:0] ctx_pad_part_valid_o,
    input wire logic [NumEng-1:0] ctx_pad_part_ready_i,
    output hce_pkg::ebeat_t [NumEng-1:0] ctx_pad_part_o,
    input wire logic [NumEng-1:0] pad_ctx_tail_valid_i,
    input wire hce_pkg::ebeat_t [NumEng-1:0] pad_ctx_tail_i,
    input wire logic [NumEng-1:0] eng_ctx_abort_i,
    output logic [NumEng-1:0] ctx_eng_idle_o,
    // Stand-in core state files and key load counts
    input wire logic [NumEng-1:0] tb_rd_ok_i,
    input wire logic tb_state_we_i,
    input wire logic [1:0] tb_state_eng_i,
    input wire logic [hce_pkg::LANE_IDX_W-1:0] tb_state_idx_i,
    input wire logic [hce_pkg::LANE_W-1:0] tb_state_data_i,
    input wire logic tb_gen_we_i,
    input wire logic [hce_pkg::KEY_SLOT_W-1:0] tb_gen_slot_i,
    input wire hce_pkg::key_gen_t tb_gen_i,
    // RAS unit
    input wire logic ras_ctx_scrub_valid_i,
    output logic ras_ctx_scrub_ready_o,
    input wire hce_pkg::ctx_scrub_req_t ras_ctx_scrub_i,
    output logic ctx_ras_err_valid_o,
    output hce_pkg::ctx_err_t ctx_ras_err_o,
    input wire logic ras_ctx_inj_single_i,
    input wire logic ras_ctx_inj_double_i,
    output logic ctx_zero_done_o
);

  // The bench's injection levels as the RAM's write masks: codeword bit 0, or bits 0 and 1.
  localparam int unsigned InjCodeW = hce_pkg::CTX_WORD_W + hce_pkg::secded_check_bits(
      hce_pkg::CTX_WORD_W
  );
  localparam logic [InjCodeW-1:0] InjMaskSingle = InjCodeW'(1);
  localparam logic [InjCodeW-1:0] InjMaskDouble = InjCodeW'(3);


  logic [NumEng-1:0][hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] tb_state_q;
  logic [NumEng-1:0][hce_pkg::LANE_IDX_W-1:0] ctx_core_rd_idx;
  logic [NumEng-1:0][hce_pkg::LANE_W-1:0] core_ctx_rd_data;
  hce_pkg::key_gen_t [hce_pkg::MAX_KEYS-1:0] tb_gen_q;
  logic [hce_pkg::KEY_SLOT_W-1:0] ctx_key_gen_slot;
  logic [NumEng-1:0] tail_ready_unused;

  always_ff @(posedge clk_i) begin : tb_state_reg
    if (tb_state_we_i) begin
      tb_state_q[tb_state_eng_i][tb_state_idx_i] <= tb_state_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : tb_gen_reg
    if (!rst_ni) begin
      tb_gen_q <= '0;
    end else if (tb_gen_we_i) begin
      tb_gen_q[tb_gen_slot_i] <= tb_gen_i;
    end
  end

  for (genvar e = 0; e < NumEng; e++) begin : gen_rd
    assign core_ctx_rd_data[e] = (ctx_core_rd_idx[e] < hce_pkg::LANE_IDX_W'(hce_pkg::LANES)) ?
        tb_state_q[e][ctx_core_rd_idx[e]] : '0;
  end

  hce_ctx #(
      .NumEng(NumEng),
      .NumCtx(NumCtx)
  ) u_ctx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .eng_ctx_req_valid_i  (eng_ctx_req_valid_i),
      .eng_ctx_req_ready_o  (eng_ctx_req_ready_o),
      .eng_ctx_req_i        (eng_ctx_req_i),
      .ctx_eng_rsp_valid_o  (ctx_eng_rsp_valid_o),
      .ctx_eng_rsp_ready_i  (ctx_eng_rsp_ready_i),
      .ctx_eng_rsp_o        (ctx_eng_rsp_o),
      .ctx_eng_ecc_err_o    (ctx_eng_ecc_err_o),
      .ctx_eng_ecc_addr_o   (ctx_eng_ecc_addr_o),
      .ctx_core_valid_o     (ctx_core_valid_o),
      .ctx_core_ready_i     (ctx_core_ready_i),
      .ctx_core_word_o      (ctx_core_word_o),
      .ctx_core_rd_idx_o    (ctx_core_rd_idx),
      .core_ctx_rd_data_i   (core_ctx_rd_data),
      .core_ctx_rd_ok_i     (tb_rd_ok_i),
      .ctx_pad_part_valid_o (ctx_pad_part_valid_o),
      .ctx_pad_part_ready_i (ctx_pad_part_ready_i),
      .ctx_pad_part_o       (ctx_pad_part_o),
      .pad_ctx_tail_valid_i (pad_ctx_tail_valid_i),
      .pad_ctx_tail_ready_o (tail_ready_unused),
      .pad_ctx_tail_i       (pad_ctx_tail_i),
      .eng_ctx_abort_i      (eng_ctx_abort_i),
      .ctx_eng_idle_o       (ctx_eng_idle_o),
      .ctx_key_gen_slot_o   (ctx_key_gen_slot),
      .key_ctx_gen_i        (tb_gen_q[ctx_key_gen_slot]),
      .ras_ctx_scrub_valid_i(ras_ctx_scrub_valid_i),
      .ras_ctx_scrub_ready_o(ras_ctx_scrub_ready_o),
      .ras_ctx_scrub_i      (ras_ctx_scrub_i),
      .ctx_ras_err_valid_o  (ctx_ras_err_valid_o),
      .ctx_ras_err_o        (ctx_ras_err_o),
      .ras_ctx_inj_wr_i     (ras_ctx_inj_single_i || ras_ctx_inj_double_i),
      .ras_ctx_inj_wmask_i  (ras_ctx_inj_double_i ? InjMaskDouble : InjMaskSingle),
      .ras_ctx_inj_rd_i     (1'b0),
      .ras_ctx_inj_rmask_i  ('0),
      .ctx_ras_inj_done_o   (),
      .ctx_zero_done_o      (ctx_zero_done_o)
  );

  logic unused_tb;

  assign unused_tb = ^tail_ready_unused;

endmodule

`default_nettype wire
