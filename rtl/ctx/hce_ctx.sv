// Context store: saved sessions of every engine in one SECDED RAM.
//
// Function: NumCtx slots of 64 words of 64 bits (word w of slot s at {s, w}) in one
// hce_secded_ram with one port, a valid flag per slot in flops, one hce_ctx_eng per engine,
// a round-robin arbiter that grants the port for whole transfers, the zero fill after reset
// (at a lower priority) and the scrub port of the RAS unit (lowest). Every corrected or
// uncorrectable read is reported to the RAS unit. Slots are never readable outside eclk.
// Latency: a transfer is granted in the cycle its engine asks, on an idle port; the
// arbiter bounds a transfer's wait to NumEng - 1 others; see hce_ctx_eng per transfer. Zero
// fill: NumCtx x 64 free cycles after reset; a write injection is never applied to a fill write.
// Scrub: 3 cycles, 4 with a write-back.
// Handshakes: per engine as hce_ctx_eng; scrub valid/ready; error reports are pulses.

`default_nettype none

module hce_ctx #(
    parameter int unsigned NumEng = 4,  // engines (cores)
    parameter int unsigned NumCtx = 64,  // context slots
    // Derived: RAM words and address width.
    localparam int unsigned Depth = NumCtx * hce_pkg::CTX_SLOT_WORDS,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset
    // Requests of each engine's framing unit (or sequencer)
    input wire logic [NumEng-1:0] eng_ctx_req_valid_i,
    output logic [NumEng-1:0] eng_ctx_req_ready_o,
    input wire hce_pkg::ctx_req_t [NumEng-1:0] eng_ctx_req_i,
    // Responses
    output logic [NumEng-1:0] ctx_eng_rsp_valid_o,
    input wire logic [NumEng-1:0] ctx_eng_rsp_ready_i,
    output hce_pkg::ctx_rsp_t [NumEng-1:0] ctx_eng_rsp_o,
    // Uncorrectable restore word after the response (pulse) and its word address
    output logic [NumEng-1:0] ctx_eng_ecc_err_o,
    output logic [NumEng-1:0][hce_pkg::CTX_ADDR_W-1:0] ctx_eng_ecc_addr_o,
    // Restore words to each core (prefix reads: to the sequencer)
    output logic [NumEng-1:0] ctx_core_valid_o,
    input wire logic [NumEng-1:0] ctx_core_ready_i,
    output hce_core_pkg::core_state_word_t [NumEng-1:0] ctx_core_word_o,
    // State read port of each core (commit)
    output logic [NumEng-1:0][hce_pkg::LANE_IDX_W-1:0] ctx_core_rd_idx_o,
    input wire logic [NumEng-1:0][hce_pkg::LANE_W-1:0] core_ctx_rd_data_i,
    input wire logic [NumEng-1:0] core_ctx_rd_ok_i,
    // Partial-block words to each framing unit
    output logic [NumEng-1:0] ctx_pad_part_valid_o,
    input wire logic [NumEng-1:0] ctx_pad_part_ready_i,
    output hce_pkg::ebeat_t [NumEng-1:0] ctx_pad_part_o,
    // Tail words from each framing unit into its save buffer
    input wire logic [NumEng-1:0] pad_ctx_tail_valid_i,
    output logic [NumEng-1:0] pad_ctx_tail_ready_o,
    input wire hce_pkg::ebeat_t [NumEng-1:0] pad_ctx_tail_i,
    // Engine control
    input wire logic [NumEng-1:0] eng_ctx_abort_i,
    output logic [NumEng-1:0] ctx_eng_idle_o,
    // Key store: load count of one key slot (combinational)
    output logic [hce_pkg::KEY_SLOT_W-1:0] ctx_key_gen_slot_o,
    input wire hce_pkg::key_gen_t key_ctx_gen_i,
    // RAS unit: scrub requests, error reports, injection levels
    input wire logic ras_ctx_scrub_valid_i,
    output logic ras_ctx_scrub_ready_o,
    output logic ras_ctx_scrub_held_o,  // the presented word's slot is held by an engine
    input wire hce_pkg::ctx_scrub_req_t ras_ctx_scrub_i,
    output logic ctx_ras_err_valid_o,
    output hce_pkg::ctx_err_t ctx_ras_err_o,
    output logic ctx_ras_err_job_o,  // the report's read was an engine transfer's
    output logic [hce_pkg::clog2_min1(NumEng)-1:0] ctx_ras_err_eng_o,  // ... of this engine
    input wire logic ras_ctx_inj_wr_i,  // XOR ras_ctx_inj_wmask_i into written codewords
    input wire logic [hce_pkg::CTX_WORD_W+hce_pkg::secded_check_bits(
hce_pkg::CTX_WORD_W
)-1:0] ras_ctx_inj_wmask_i,
    input wire logic ras_ctx_inj_rd_i,  // XOR ras_ctx_inj_rmask_i into read codewords
    input wire logic [hce_pkg::CTX_WORD_W+hce_pkg::secded_check_bits(
hce_pkg::CTX_WORD_W
)-1:0] ras_ctx_inj_rmask_i,
    output logic ctx_ras_inj_done_o,  // pulse: a masked write or read
    // Status
    output logic ctx_zero_done_o  // fill
);

  import hce_pkg::*;

  logic ctx_inj_wdone;  // the RAM applied an injection mask to a write
  logic ctx_inj_rdone;  // ... to a read

  localparam int unsigned EngW = clog2_min1(NumEng);
  localparam int unsigned SlotW = clog2_min1(NumCtx);
  localparam int unsigned WordW = CTX_WORD_IDX_W;

  if ((NumEng < 1) || (NumEng > MAX_CORES)) begin : gen_eng_check
    $error("hce_ctx: NumEng must be 1 to hce_pkg::MAX_CORES");
  end
  if ((NumCtx < 2) || (NumCtx > MAX_CTX) || ((NumCtx & (NumCtx - 1)) != 0)) begin : gen_ctx_check
    $error("hce_ctx: NumCtx must be a power of two from 2 to hce_pkg::MAX_CTX");
  end
  if (AddrW != SlotW + WordW) begin : gen_addr_check
    $error("hce_ctx: the RAM address must be {slot, word}");
  end
  if ($bits(ctx_hdr_t) != int'(CTX_WORD_W)) begin : gen_hdr_check
    $error("hce_ctx: ctx_hdr_t must be one slot word");
  end

  // RAM address of a {slot, word} address of CTX_ADDR_W bits; slot bits above the
  // configuration's count are zero (the dispatcher's check M1).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrW-1:0] ram_addr(logic [CTX_ADDR_W-1:0] addr);
    return {addr[WordW+:SlotW], addr[WordW-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Engine transfer sequencers
  // ---------------------------------------------------------------------------------------------
  logic [    NumEng-1:0]                 eng_port_req;
  logic [    NumEng-1:0]                 eng_port_gnt;
  logic [    NumEng-1:0]                 eng_port_done;
  logic [    NumEng-1:0]                 eng_port_rd;
  logic [    NumEng-1:0]                 eng_port_wr;
  logic [    NumEng-1:0][CTX_ADDR_W-1:0] eng_port_addr;
  logic [    NumEng-1:0][CTX_WORD_W-1:0] eng_port_wdata;
  logic [    NumEng-1:0]                 eng_hold_valid;
  logic [    NumEng-1:0][     CTX_W-1:0] eng_hold_slot;
  logic [    NumEng-1:0]                 eng_slot_valid;
  logic [    NumEng-1:0]                 eng_slot_range;
  logic [    NumEng-1:0]                 eng_flag_set;
  logic [    NumEng-1:0]                 eng_flag_clr;
  logic [    NumEng-1:0][KEY_SLOT_W-1:0] eng_key_slot;
  logic [    NumEng-1:0]                 eng_other_evt;

  // RAM read response, to every engine (only the port holder has reads in flight).
  logic                                  ram_rd_valid;
  logic [CTX_WORD_W-1:0]                 ram_rd_data;
  logic                                  ram_rd_corr;
  logic                                  ram_rd_uncorr;
  logic [     AddrW-1:0]                 ram_rd_addr;
  logic [CTX_ADDR_W-1:0]                 ram_rd_addr_ext;

  assign ram_rd_addr_ext = CTX_ADDR_W'(ram_rd_addr);

  // Port holder, and the slot event of the engine that raises one (a commit's header write or
  // a clear of the flag). A clear raises it in its grant cycle, before busy_q and owner_q name
  // its engine, so the event is taken from the engines' own pulses: at most one engine raises
  // one in a cycle (the port holder, or the engine granted in that cycle while no one holds).
  logic              busy_q;
  logic [  EngW-1:0] owner_q;
  logic [NumEng-1:0] evt_src;
  logic [ CTX_W-1:0] evt_slot;

  assign evt_src = eng_flag_set | eng_flag_clr;

  always_comb begin : evt_slot_mux
    evt_slot = '0;
    for (int unsigned e = 0; e < NumEng; e++) begin
      evt_slot = evt_slot | (evt_src[e] ? eng_hold_slot[e] : '0);
    end
  end

  // Valid flags, one per slot.
  logic [NumCtx-1:0] flags_q;

  for (genvar e = 0; e < NumEng; e++) begin : gen_eng
    assign eng_slot_range[e] = (32'(eng_hold_slot[e]) < NumCtx);
    assign eng_slot_valid[e] = eng_slot_range[e] && flags_q[SlotW'(eng_hold_slot[e])];
    assign eng_other_evt[e]  = (evt_src & ~(NumEng'(1'b1) << e)) != '0;

    hce_ctx_eng u_eng (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .req_valid_i      (eng_ctx_req_valid_i[e]),
        .req_ready_o      (eng_ctx_req_ready_o[e]),
        .req_i            (eng_ctx_req_i[e]),
        .rsp_valid_o      (ctx_eng_rsp_valid_o[e]),
        .rsp_ready_i      (ctx_eng_rsp_ready_i[e]),
        .rsp_o            (ctx_eng_rsp_o[e]),
        .ecc_err_o        (ctx_eng_ecc_err_o[e]),
        .ecc_addr_o       (ctx_eng_ecc_addr_o[e]),
        .state_valid_o    (ctx_core_valid_o[e]),
        .state_ready_i    (ctx_core_ready_i[e]),
        .state_word_o     (ctx_core_word_o[e]),
        .core_rd_idx_o    (ctx_core_rd_idx_o[e]),
        .core_rd_data_i   (core_ctx_rd_data_i[e]),
        .core_rd_ok_i     (core_ctx_rd_ok_i[e]),
        .part_valid_o     (ctx_pad_part_valid_o[e]),
        .part_ready_i     (ctx_pad_part_ready_i[e]),
        .part_o           (ctx_pad_part_o[e]),
        .tail_valid_i     (pad_ctx_tail_valid_i[e]),
        .tail_ready_o     (pad_ctx_tail_ready_o[e]),
        .tail_i           (pad_ctx_tail_i[e]),
        .abort_i          (eng_ctx_abort_i[e]),
        .idle_o           (ctx_eng_idle_o[e]),
        .hold_valid_o     (eng_hold_valid[e]),
        .hold_slot_o      (eng_hold_slot[e]),
        .port_req_o       (eng_port_req[e]),
        .port_gnt_i       (eng_port_gnt[e]),
        .port_done_o      (eng_port_done[e]),
        .port_rd_o        (eng_port_rd[e]),
        .port_wr_o        (eng_port_wr[e]),
        .port_addr_o      (eng_port_addr[e]),
        .port_wdata_o     (eng_port_wdata[e]),
        .port_rd_valid_i  (ram_rd_valid),
        .port_rd_data_i   (ram_rd_data),
        .port_rd_uncorr_i (ram_rd_uncorr),
        .port_rd_addr_i   (ram_rd_addr_ext),
        .slot_valid_i     (eng_slot_valid[e]),
        .slot_range_i     (eng_slot_range[e]),
        .flag_set_o       (eng_flag_set[e]),
        .flag_clr_o       (eng_flag_clr[e]),
        .key_slot_o       (eng_key_slot[e]),
        .key_gen_i        (key_ctx_gen_i),
        .other_evt_valid_i(eng_other_evt[e]),
        .other_evt_slot_i (evt_slot)
    );
  end

  assign ctx_key_gen_slot_o = eng_key_slot[owner_q];

  // ---------------------------------------------------------------------------------------------
  // Port arbiter: engines (round-robin, whole transfers), then the zero fill, then scrubbing
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCR_IDLE = 2'd0,  // no scrub read
    SCR_RD   = 2'd1,  // read at the RAM
    SCR_DEC  = 2'd2,  // decode; the response is valid in this state
    SCR_WB   = 2'd3   // corrected word written back
  } scr_state_e;

  scr_state_e              scr_state_q;
  scr_state_e              scr_state_d;

  logic                    port_free;
  logic       [NumEng-1:0] arb_gnt;
  logic       [  EngW-1:0] arb_gnt_idx;
  logic                    arb_gnt_valid;

  assign port_free = !busy_q && (scr_state_q == SCR_IDLE);

  hce_arb_rr #(
      .N(NumEng)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eng_port_req & {NumEng{port_free}}),
      .ack_i      (arb_gnt_valid),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign eng_port_gnt = arb_gnt;

  // The holder keeps the port until its done cycle, in which its last operation is at the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin : owner_reg
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      owner_q <= '0;
    end else if (arb_gnt_valid) begin
      busy_q  <= 1'b1;
      owner_q <= arb_gnt_idx;
    end else if (busy_q && eng_port_done[owner_q]) begin
      busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Zero fill after reset: the codeword of zero into every word, one per free cycle. The
  // session words of a valid slot are skipped: a commit wrote them after the reset.
  // ---------------------------------------------------------------------------------------------
  logic             zf_active_q;
  logic [AddrW-1:0] zf_addr_q;
  logic             zf_turn;
  logic             zf_skip;
  logic             zf_wr;

  assign zf_turn = port_free && !arb_gnt_valid && zf_active_q;
  assign zf_skip = flags_q[zf_addr_q[WordW+:SlotW]] &&
      (zf_addr_q[WordW-1:0] < WordW'(CTX_USED_WORDS));
  assign zf_wr = zf_turn && !zf_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin : zf_reg
    if (!rst_ni) begin
      zf_active_q <= 1'b1;
      zf_addr_q   <= '0;
    end else if (zf_turn) begin
      zf_addr_q <= zf_addr_q + 1'b1;
      if (zf_addr_q == AddrW'(Depth - 1)) begin
        zf_active_q <= 1'b0;
      end
    end
  end

  assign ctx_zero_done_o = !zf_active_q;

  // ---------------------------------------------------------------------------------------------
  // Scrub port: one word when the port is free, the fill has finished and no engine holds the
  // word's slot; a corrected word is written back while the scrub still holds the port.
  // ---------------------------------------------------------------------------------------------
  logic [    NumEng-1:0] scr_held;
  logic                  scr_take;
  logic [     AddrW-1:0] scr_addr_q;
  logic [CTX_WORD_W-1:0] scr_data_q;
  logic                  scr_corr_q;

  for (genvar e = 0; e < NumEng; e++) begin : gen_scr_held
    assign scr_held[e] = eng_hold_valid[e] &&
        (eng_hold_slot[e] == ras_ctx_scrub_i.addr[WordW+:CTX_W]);
  end

  assign scr_take = port_free && !arb_gnt_valid && !zf_active_q && ras_ctx_scrub_valid_i &&
      (scr_held == '0);
  assign ras_ctx_scrub_ready_o = scr_take;
  assign ras_ctx_scrub_held_o = scr_held != '0;

  always_comb begin : scr_next
    scr_state_d = scr_state_q;
    unique case (scr_state_q)
      SCR_IDLE: if (scr_take) scr_state_d = SCR_RD;
      SCR_RD:   scr_state_d = SCR_DEC;
      SCR_DEC:  scr_state_d = (ram_rd_valid && ram_rd_corr) ? SCR_WB : SCR_IDLE;
      SCR_WB:   scr_state_d = SCR_IDLE;
      default:  scr_state_d = SCR_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : scr_state_reg
    if (!rst_ni) begin
      scr_state_q <= SCR_IDLE;
    end else begin
      scr_state_q <= scr_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : scr_data_reg
    if (!rst_ni) begin
      scr_addr_q <= '0;
      scr_data_q <= '0;
      scr_corr_q <= 1'b0;
    end else begin
      if (scr_take) begin
        scr_addr_q <= ram_addr(ras_ctx_scrub_i.addr);
      end
      if (scr_state_q == SCR_DEC) begin
        scr_data_q <= ram_rd_data;
        scr_corr_q <= ram_rd_valid && ram_rd_corr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Valid flags
  // ---------------------------------------------------------------------------------------------
  logic [NumCtx-1:0] flag_set;
  logic [NumCtx-1:0] flag_clr;

  always_comb begin : flag_decode
    flag_set = '0;
    flag_clr = '0;
    for (int unsigned e = 0; e < NumEng; e++) begin
      for (int unsigned s = 0; s < NumCtx; s++) begin
        if (32'(eng_hold_slot[e]) == s) begin
          flag_set[s] = flag_set[s] | eng_flag_set[e];
          flag_clr[s] = flag_clr[s] | eng_flag_clr[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : flags_reg
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q <= (flags_q | flag_set) & ~flag_clr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAM port: at most one source has an operation in a cycle (the bound checker asserts it)
  // ---------------------------------------------------------------------------------------------
  logic                  ram_rd_en;
  logic                  ram_wr_en;
  logic [     AddrW-1:0] ram_addr_mux;
  logic [CTX_WORD_W-1:0] ram_wdata;
  logic                  scr_rd;
  logic                  scr_wb;
  logic                  zf_only;  // the fill is the only source that can write this cycle
  logic                  ctx_inj_wr;  // write injection level at the RAM

  assign scr_rd = scr_take;
  assign scr_wb = (scr_state_q == SCR_WB) && scr_corr_q;

  // A write injection is taken only by a functional write (an engine's commit or slot clear, or
  // a scrub write-back), never by the zero fill, so a command armed during the fill stays armed
  // until a session writes. The fill writes only on a free port, where no engine holds it and
  // no scrub runs; engine operations start the cycle after their grant. The qualifier is
  // therefore taken from registers only (fill active, holder, scrub state), off the arbiter.
  assign zf_only = zf_active_q && port_free;
  assign ctx_inj_wr = ras_ctx_inj_wr_i && !zf_only;

  always_comb begin : ram_port_mux
    ram_rd_en    = scr_rd;
    ram_wr_en    = zf_wr || scr_wb;
    ram_addr_mux = '0;
    ram_wdata    = '0;
    if (scr_rd) begin
      ram_addr_mux = ram_addr(ras_ctx_scrub_i.addr);
    end else if (scr_wb) begin
      ram_addr_mux = scr_addr_q;
      ram_wdata    = scr_data_q;
    end else if (zf_wr) begin
      ram_addr_mux = zf_addr_q;
    end
    // Engine operations are registered and zero outside their transfer.
    for (int unsigned e = 0; e < NumEng; e++) begin
      ram_rd_en    = ram_rd_en | eng_port_rd[e];
      ram_wr_en    = ram_wr_en | eng_port_wr[e];
      ram_addr_mux = ram_addr_mux | ram_addr(eng_port_addr[e]);
      ram_wdata    = ram_wdata | eng_port_wdata[e];
    end
  end

  hce_secded_ram #(
      .Depth    (Depth),
      .DataWidth(CTX_WORD_W),
      .TwoPort  (1'b0)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_en_i    (ram_wr_en),
      .wr_addr_i  (ram_addr_mux),
      .wr_data_i  (ram_wdata),
      .rd_en_i    (ram_rd_en),
      .rd_addr_i  (ram_addr_mux),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .rd_corr_o  (ram_rd_corr),
      .rd_uncorr_o(ram_rd_uncorr),
      .err_addr_o (ram_rd_addr),
      .inj_wr_i   (ctx_inj_wr),
      .inj_wmask_i(ras_ctx_inj_wmask_i),
      .inj_rd_i   (ras_ctx_inj_rd_i),
      .inj_rmask_i(ras_ctx_inj_rmask_i),
      .inj_wdone_o(ctx_inj_wdone),
      .inj_rdone_o(ctx_inj_rdone)
  );

  assign ctx_ras_inj_done_o = ctx_inj_wdone || ctx_inj_rdone;

  // ---------------------------------------------------------------------------------------------
  // Error reports to the RAS unit, one per corrected or uncorrectable read
  // ---------------------------------------------------------------------------------------------
  // The engine of each read, delayed by the RAM's two-cycle read latency, so that a report
  // names the engine whose transfer read the word even when the port changes hands meanwhile.
  logic [     1:0] rd_eng_q;
  logic [EngW-1:0] rd_owner_s1_q;
  logic [EngW-1:0] rd_owner_s2_q;
  logic            rd_by_eng;

  assign rd_by_eng = busy_q && (eng_port_rd != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : rd_eng_regs
    if (!rst_ni) begin
      rd_eng_q      <= '0;
      rd_owner_s1_q <= '0;
      rd_owner_s2_q <= '0;
    end else begin
      rd_eng_q <= {rd_eng_q[0], rd_by_eng};
      if (rd_by_eng) begin
        rd_owner_s1_q <= owner_q;
      end
      if (rd_eng_q[0]) begin
        rd_owner_s2_q <= rd_owner_s1_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : ras_err_reg
    if (!rst_ni) begin
      ctx_ras_err_valid_o <= 1'b0;
      ctx_ras_err_o       <= '0;
      ctx_ras_err_job_o   <= 1'b0;
      ctx_ras_err_eng_o   <= '0;
    end else begin
      ctx_ras_err_valid_o <= ram_rd_valid && (ram_rd_corr || ram_rd_uncorr);
      if (ram_rd_valid) begin
        ctx_ras_err_o.corr   <= ram_rd_corr;
        ctx_ras_err_o.uncorr <= ram_rd_uncorr;
        ctx_ras_err_o.scrub  <= (scr_state_q == SCR_DEC);
        ctx_ras_err_o.addr   <= ram_rd_addr_ext;
        ctx_ras_err_job_o    <= rd_eng_q[1];
        ctx_ras_err_eng_o    <= rd_owner_s2_q;
      end
    end
  end

endmodule

`default_nettype wire
