// Context store: transfer sequencer of one engine.
//
// Function: turns each request of the engine's framing unit (or sequencer) into one transfer
// on the context store's RAM port: a restore or prefix read (header, checks C1 to C3 in
// hce_ctx_check, byte count, state words, partial-block words), a commit (state words from the
// core's state read port, byte count, partial block from the save buffer hce_ctx_sbuf, header
// last; word order in hce_ctx_order), a clear (valid flag, then the 49 session words zeroed)
// or a release (no RAM cycle); restore words leave through hce_ctx_out. Keeps the engine's
// resident slot, which lets a restore skip the state words the core still holds. A restore
// whose words are not taken frees the port after PauseCycles stalled cycles (buffer full, no
// read in flight) and asks for it again once the buffer has room. An abort that finds a
// restore or prefix request waiting (or taken in its cycle) applies to it.
// Latency (idle port, eclk cycles from the request handshake, measured by the unit bench):
// restore response 11, last of 8 SHA-256 state words 19; commit response 2 + the words written
// (3 + S + P; all 49 for an OP_INIT); clear response 2, the port held 49 cycles more; a
// restore holds the port with no read in flight for at most PauseCycles cycles.
// Handshakes: req, rsp, state, part valid/ready; tail always ready; the port is held from
// port_gnt_i to port_done_o; ecc_err_o and abort_i are pulses.

`default_nettype none

module hce_ctx_eng #(
    parameter int unsigned OutDepth    = 6,  // restore word buffer: covers the 3-cycle read loop
    parameter int unsigned PauseCycles = 8   // stalled restore cycles before the port is freed
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    // Requests of the framing unit (or sequencer), in order
    input wire logic req_valid_i,
    output logic req_ready_o,
    input wire hce_pkg::ctx_req_t req_i,
    // One response per restore, prefix read, commit, clear and release
    output logic rsp_valid_o,
    input wire logic rsp_ready_i,
    output hce_pkg::ctx_rsp_t rsp_o,
    // Uncorrectable state or partial-block word of a restore, after its response (pulse)
    output logic ecc_err_o,
    output logic [hce_pkg::CTX_ADDR_W-1:0] ecc_addr_o,  // its word address
    // State words of a restore (to the core) or a prefix read (to the sequencer)
    output logic state_valid_o,
    input wire logic state_ready_i,
    output hce_core_pkg::core_state_word_t state_word_o,
    // Core state read port (commit): combinational data while core_rd_ok_i
    output logic [hce_pkg::LANE_IDX_W-1:0] core_rd_idx_o,
    input wire logic [hce_pkg::LANE_W-1:0] core_rd_data_i,
    input wire logic core_rd_ok_i,
    // Partial-block words of a restore, after the state words
    output logic part_valid_o,
    input wire logic part_ready_i,
    output hce_pkg::ebeat_t part_o,
    // Tail words of the running part into the save buffer (always taken)
    input wire logic tail_valid_i,
    output logic tail_ready_o,
    input wire hce_pkg::ebeat_t tail_i,
    // Control
    input wire logic abort_i,  // end the open part
    output logic idle_o,  // nothing pending
    // Slot held by a transfer or an open part (for the scrubber and the checker)
    output logic hold_valid_o,
    output logic [hce_pkg::CTX_W-1:0] hold_slot_o,
    // RAM port of the context store
    output logic port_req_o,  // a transfer waits
    input wire logic port_gnt_i,  // pulse: port taken
    output logic port_done_o,  // last cycle held
    output logic port_rd_o,  // registered ops
    output logic port_wr_o,
    output logic [hce_pkg::CTX_ADDR_W-1:0] port_addr_o,
    output logic [hce_pkg::CTX_WORD_W-1:0] port_wdata_o,
    input wire logic port_rd_valid_i,  // read response
    input wire logic [hce_pkg::CTX_WORD_W-1:0] port_rd_data_i,
    input wire logic port_rd_uncorr_i,
    input wire logic [hce_pkg::CTX_ADDR_W-1:0] port_rd_addr_i,
    input wire logic slot_valid_i,  // flag of hold_slot_o
    input wire logic slot_range_i,  // slot below NumCtx
    output logic flag_set_o,  // with header write
    output logic flag_clr_o,  // of hold_slot_o
    // Key store load count of one key slot (C3, keyed OP_INIT header)
    output logic [hce_pkg::KEY_SLOT_W-1:0] key_slot_o,
    input wire hce_pkg::key_gen_t key_gen_i,
    // Commit or clear of a slot by another engine (invalidates the resident slot)
    input wire logic other_evt_valid_i,
    input wire logic [hce_pkg::CTX_W-1:0] other_evt_slot_i
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  if (OutDepth < 4) begin : gen_depth_check
    $error("hce_ctx_eng: OutDepth must be at least 4 to stream one word per cycle");
  end
  if ((PauseCycles < 2) || (PauseCycles > 64)) begin : gen_pause_check
    $error("hce_ctx_eng: PauseCycles must be 2 to 64, got %0d", PauseCycles);
  end

  localparam int unsigned WordW = CTX_WORD_IDX_W;
  localparam int unsigned CntW = 5;  // state or partial word count, 0 to 25
  localparam int unsigned LevelW = $clog2(OutDepth + 1);
  localparam logic [WordW-1:0] WordHdr = WordW'(CTX_WORD_HDR);
  localparam logic [WordW-1:0] WordCntLo = WordW'(CTX_WORD_CNT);
  localparam logic [WordW-1:0] WordCntHi = WordW'(CTX_WORD_CNT + 1);
  localparam logic [WordW-1:0] WordState = WordW'(CTX_WORD_STATE);
  localparam logic [WordW-1:0] WordLastUsed = WordW'(CTX_USED_WORDS - 1);

  // Transfer states.
  typedef enum logic [3:0] {
    E_IDLE  = 4'd0,  // takes the next request
    E_ARB   = 4'd1,  // waits for the port
    E_HDR   = 4'd2,  // header read in flight
    E_CHECK = 4'd3,  // C1 to C3 on the registered header
    E_READ  = 4'd4,  // count, state and partial reads; responses returning
    E_WRITE = 4'd5,  // commit writes, header last
    E_ZERO  = 4'd6,  // zero writes of the session words (clear, or after C1, C3, C4)
    E_DONE  = 4'd7,  // last registered operation at the RAM; port released
    E_PAUSE = 4'd8   // a stalled restore without the port, until its buffer has room
  } eng_state_e;

  localparam int unsigned StallW = $clog2(PauseCycles + 1);

  eng_state_e                 state_q;
  eng_state_e                 state_d;

  ctx_req_t                   req_q;
  ctx_hdr_t                   hdr_q;
  logic                       hdr_uncorr_q;
  logic       [    WordW-1:0] word_q;  // next word to issue
  logic       [    WordW-1:0] word_d;
  logic                       issue_done_q;  // every read of the transfer issued
  logic       [          2:0] inflight_q;  // reads issued, response not yet back
  logic       [     CntW-1:0] nstate_q;  // state words of this restore (0 when skipped)
  logic       [     CntW-1:0] npart_q;  // partial words of this restore
  logic                       skip_q;
  logic       [CTX_CNT_W-1:0] cnt_q;
  logic                       cnt_err_q;
  logic                       discard_q;  // returning words are dropped (count error, abort)
  logic                       ecc_seen_q;  // uncorrectable word in this transfer: zero the slot
  logic                       abort_seen_q;  // abort during the transfer
  logic                       abort_drops;  // the transfer is a read to the engine: no response
  logic                       part_open_q;
  logic                       pause_q;  // the restore gave the port up: resume where it was
  logic       [   StallW-1:0] stall_q;  // cycles the restore has held the port with no read
  logic                       stall_now;  // this cycle: buffer full, nothing in flight
  logic                       abort_req_q;  // an abort came while a request waited
  logic                       resident_valid_q;
  logic       [    CTX_W-1:0] resident_slot_q;
  logic                       rsp_valid_q;
  ctx_rsp_t                   rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Request intake and decode
  // ---------------------------------------------------------------------------------------------
  logic                       req_fire;
  logic                       req_release;
  logic                       abort_now;

  assign abort_now   = abort_i;
  assign req_ready_o = (state_q == E_IDLE) && !rsp_valid_q;
  assign req_fire    = req_valid_i && req_ready_o;
  assign req_release = req_fire && (req_i.op == CTX_OP_RELEASE);

  always_ff @(posedge clk_i or negedge rst_ni) begin : req_reg
    if (!rst_ni) begin
      req_q <= '0;
    end else if (req_fire) begin
      req_q <= req_i;
    end
  end

  // Checks C1 to C3 on the registered header (E_CHECK), the state-word skip and the word
  // counts of the restore.
  status_e            chk_status;
  logic               chk_skip;
  logic               chk_clear;  // C1 or C3: the store ends the session itself
  logic    [CntW-1:0] hdr_nstate;
  logic    [CntW-1:0] hdr_npart;

  hce_ctx_check u_check (
      .req_i           (req_q),
      .hdr_i           (hdr_q),
      .hdr_uncorr_i    (hdr_uncorr_q),
      .key_gen_i       (key_gen_i),
      .resident_valid_i(resident_valid_q),
      .resident_slot_i (resident_slot_q),
      .status_o        (chk_status),
      .clear_o         (chk_clear),
      .skip_o          (chk_skip),
      .nstate_o        (hdr_nstate),
      .npart_o         (hdr_npart)
  );

  // Word order of a transfer: the next read of a restore (count, state, partial words) and
  // the next write of a commit (count, state, partial, header last) with its data.
  logic                  rd_last;
  logic [     WordW-1:0] rd_next;
  logic [     WordW-1:0] wr_next;
  logic                  wr_hdr;
  logic                  wr_need_core;
  logic [      CntW-1:0] wr_part_idx;
  logic [CTX_WORD_W-1:0] wr_data;
  logic [CTX_WORD_W-1:0] sbuf_rd_data;  // save buffer word wr_part_idx

  hce_ctx_order u_order (
      .word_i        (word_q),
      .nstate_i      (nstate_q),
      .npart_i       (npart_q),
      .req_i         (req_q),
      .key_gen_i     (key_gen_i),
      .rd_next_o     (rd_next),
      .rd_last_o     (rd_last),
      .wr_next_o     (wr_next),
      .wr_hdr_o      (wr_hdr),
      .wr_need_core_o(wr_need_core),
      .wr_part_idx_o (wr_part_idx),
      .core_rd_idx_o (core_rd_idx_o),
      .core_rd_data_i(core_rd_data_i),
      .sbuf_rd_data_i(sbuf_rd_data),
      .wr_data_o     (wr_data)
  );

  assign key_slot_o = (state_q == E_WRITE) ? req_q.hdr.key_slot : hdr_q.key_slot;

  // ---------------------------------------------------------------------------------------------
  // Read responses: header, count, restore words
  // ---------------------------------------------------------------------------------------------
  logic              ret_valid;
  logic [ WordW-1:0] ret_word;
  logic              ret_hdr;
  logic              ret_cnt_lo;
  logic              ret_cnt_hi;
  logic              ret_out;  // a state or partial word
  logic              ret_uncorr_out;
  logic              out_push;
  logic              out_head_valid;
  logic [LevelW-1:0] out_level;
  logic              out_room;

  assign ret_valid      = port_rd_valid_i && (inflight_q != '0);
  assign ret_word       = port_rd_addr_i[WordW-1:0];
  assign ret_hdr        = ret_valid && (ret_word == WordHdr);
  assign ret_cnt_lo     = ret_valid && (ret_word == WordCntLo);
  assign ret_cnt_hi     = ret_valid && (ret_word == WordCntHi);
  assign ret_out        = ret_valid && (ret_word >= WordState);
  assign ret_uncorr_out = ret_out && port_rd_uncorr_i && !discard_q;
  assign out_push       = ret_out && !discard_q && !abort_seen_q && !abort_now;

  hce_ctx_out #(
      .OutDepth(OutDepth)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (out_push),
      .word_i       (ret_word),
      .data_i       (port_rd_data_i),
      .uncorr_i     (port_rd_uncorr_i),
      .nstate_i     (nstate_q),
      .npart_i      (npart_q),
      .part_tail_i  (hdr_q.part_bytes[2:0]),
      .clr_i        (abort_now),
      .level_o      (out_level),
      .valid_o      (out_head_valid),
      .state_valid_o(state_valid_o),
      .state_ready_i(state_ready_i),
      .state_word_o (state_word_o),
      .part_valid_o (part_valid_o),
      .part_ready_i (part_ready_i),
      .part_o       (part_o)
  );

  // A read is issued only when its response has a place: the buffer's free entries cover
  // the reads in flight (3 cycles from issue to response).
  assign out_room = (32'(out_level) + 32'(inflight_q)) < OutDepth;

  // ---------------------------------------------------------------------------------------------
  // Transfer state machine
  // ---------------------------------------------------------------------------------------------
  logic issue_rd;  // a read issued this cycle (registered to the port)
  logic issue_wr;  // a write issued this cycle
  logic issue_last;  // the transfer's last read or write
  logic e_read_end;

  assign e_read_end = issue_done_q && (inflight_q == '0);

  always_comb begin : issue_logic
    issue_rd   = 1'b0;
    issue_wr   = 1'b0;
    issue_last = 1'b0;
    unique case (state_q)
      E_ARB: begin
        issue_rd = port_gnt_i && slot_valid_i && slot_range_i && !pause_q &&
            ((req_q.op == CTX_OP_RESTORE) || (req_q.op == CTX_OP_PREFIX));
      end
      E_READ: begin
        issue_rd   = !issue_done_q && !discard_q && !abort_seen_q && out_room;
        issue_last = rd_last;
      end
      E_WRITE: begin
        issue_wr   = !wr_need_core || core_rd_ok_i;
        issue_last = wr_hdr;
      end
      E_ZERO: begin
        issue_wr   = 1'b1;
        issue_last = (word_q == WordLastUsed);
      end
      default: begin
      end
    endcase
  end

  always_comb begin : next_state
    state_d = state_q;
    word_d  = word_q;
    unique case (state_q)
      // Next request; a release needs no port.
      E_IDLE: begin
        if (req_fire && !req_release) begin
          state_d = E_ARB;
        end
      end
      // Grant: clear and commit start writing; a restore of an empty slot ends at once.
      E_ARB: begin
        if (port_gnt_i && pause_q) begin
          state_d = E_READ;
        end else if (port_gnt_i && !slot_range_i) begin
          state_d = E_DONE;
        end else if (port_gnt_i) begin
          unique case (req_q.op)
            CTX_OP_COMMIT: begin
              state_d = E_WRITE;
              word_d  = WordCntLo;
            end
            CTX_OP_CLEAR: begin
              state_d = E_ZERO;
              word_d  = WordHdr;
            end
            default: begin
              state_d = slot_valid_i ? E_HDR : E_DONE;
            end
          endcase
        end
      end
      E_HDR: begin
        if (ret_hdr) begin
          state_d = E_CHECK;
        end
      end
      // A failed check ends the transfer; C1 and C3 empty the slot first.
      E_CHECK: begin
        if (chk_status != ST_OK) begin
          state_d = chk_clear ? E_ZERO : E_DONE;
          word_d  = WordHdr;
        end else begin
          state_d = E_READ;
          word_d  = WordCntLo;
        end
      end
      E_READ: begin
        if (issue_rd) begin
          word_d = rd_next;
        end
        if (e_read_end) begin
          state_d = ecc_seen_q ? E_ZERO : E_DONE;
          word_d  = WordHdr;
        end else if (stall_now && (32'(stall_q) == (PauseCycles - 1))) begin
          state_d = E_DONE;
        end
      end
      E_WRITE: begin
        if (issue_wr) begin
          word_d = wr_next;
          if (issue_last) begin
            state_d = E_DONE;
          end
        end
      end
      E_ZERO: begin
        word_d = word_q + 1'b1;
        if (issue_last) begin
          state_d = E_DONE;
        end
      end
      E_DONE: begin
        state_d = pause_q ? E_PAUSE : E_IDLE;
      end
      // The port is asked for again once the buffer has room or an abort has come (the read
      // issue then ends as it does for an abort while holding the port, the zero writes
      // after an uncorrectable word included).
      E_PAUSE: begin
        if (out_room || abort_seen_q || abort_now) begin
          state_d = E_ARB;
        end
      end
      default: begin
        state_d = E_IDLE;
      end
    endcase
  end

  // A restore stalls when its buffer is full with no read in flight and reads still to issue.
  assign stall_now = (state_q == E_READ) && !issue_done_q && !discard_q && !abort_seen_q &&
      !out_room && (inflight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : pause_reg
    if (!rst_ni) begin
      stall_q <= '0;
      pause_q <= 1'b0;
    end else begin
      stall_q <= stall_now ? (stall_q + 1'b1) : '0;
      if ((state_q == E_READ) && (state_d == E_DONE) && !e_read_end) begin
        pause_q <= 1'b1;
      end else if ((state_q == E_ARB) && port_gnt_i) begin
        pause_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      state_q <= E_IDLE;
      word_q  <= '0;
    end else begin
      state_q <= state_d;
      word_q  <= word_d;
    end
  end

  // Reads in flight and the end of the read issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin : inflight_reg
    if (!rst_ni) begin
      inflight_q   <= '0;
      issue_done_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q + 3'(issue_rd) - 3'(ret_valid);
      if (state_q == E_CHECK) begin
        issue_done_q <= 1'b0;
      end else if ((state_q == E_READ) &&
                   ((issue_rd && issue_last) || discard_q || abort_seen_q)) begin
        issue_done_q <= 1'b1;
      end
    end
  end

  // Registered port operations: only the port holder drives them (the store ORs the engines).
  always_ff @(posedge clk_i or negedge rst_ni) begin : port_reg
    if (!rst_ni) begin
      port_rd_o    <= 1'b0;
      port_wr_o    <= 1'b0;
      port_addr_o  <= '0;
      port_wdata_o <= '0;
      flag_set_o   <= 1'b0;
    end else begin
      port_rd_o    <= issue_rd;
      port_wr_o    <= issue_wr;
      flag_set_o   <= issue_wr && (state_q == E_WRITE) && wr_hdr;
      port_addr_o  <= '0;
      port_wdata_o <= '0;
      if (issue_rd) begin
        port_addr_o <= {req_q.slot, (state_q == E_ARB) ? WordHdr : word_q};
      end else if (issue_wr) begin
        port_addr_o  <= {req_q.slot, word_q};
        port_wdata_o <= (state_q == E_WRITE) ? wr_data : '0;
      end
    end
  end

  assign port_req_o = (state_q == E_ARB);
  assign port_done_o = (state_q == E_DONE);

  // The valid flag is cleared at the grant of a clear, at a failed C1 or C3, and at the first
  // uncorrectable word of a restore, so that no later transfer uses the slot's words.
  assign flag_clr_o = ((state_q == E_ARB) && port_gnt_i && slot_range_i &&
      (req_q.op == CTX_OP_CLEAR)) ||
      ((state_q == E_CHECK) && chk_clear) ||
      (((state_q == E_READ) && ret_valid) && port_rd_uncorr_i && !ecc_seen_q && (ret_word != '0));

  // ---------------------------------------------------------------------------------------------
  // Header, count, error and abort registers of the transfer
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : hdr_reg
    if (!rst_ni) begin
      hdr_q        <= '0;
      hdr_uncorr_q <= 1'b0;
    end else if (ret_hdr) begin
      hdr_q        <= port_rd_data_i;
      hdr_uncorr_q <= port_rd_uncorr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : check_reg
    if (!rst_ni) begin
      nstate_q <= '0;
      npart_q  <= '0;
      skip_q   <= 1'b0;
    end else if (state_q == E_CHECK) begin
      skip_q   <= chk_skip;
      nstate_q <= chk_skip ? '0 : hdr_nstate;
      npart_q  <= (req_q.op == CTX_OP_PREFIX) ? '0 : hdr_npart;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : cnt_reg
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (ret_cnt_lo) begin
      cnt_q[CTX_WORD_W-1:0] <= port_rd_data_i;
    end else if (ret_cnt_hi) begin
      cnt_q[CTX_CNT_W-1:CTX_WORD_W] <= port_rd_data_i;
    end
  end

  logic cnt_err_now;  // uncorrectable count word: the response says ST_ECC_CTX

  assign cnt_err_now = (ret_cnt_lo || ret_cnt_hi) && port_rd_uncorr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : err_reg
    if (!rst_ni) begin
      cnt_err_q  <= 1'b0;
      discard_q  <= 1'b0;
      ecc_seen_q <= 1'b0;
    end else if (state_q == E_CHECK) begin
      cnt_err_q  <= 1'b0;
      discard_q  <= 1'b0;
      ecc_seen_q <= 1'b0;
    end else if (state_q == E_READ) begin
      cnt_err_q  <= cnt_err_q || cnt_err_now;
      discard_q  <= discard_q || (ret_cnt_hi && (cnt_err_q || cnt_err_now));
      ecc_seen_q <= ecc_seen_q || (ret_valid && port_rd_uncorr_i);
    end
  end

  // An abort that finds a restore or prefix request offered and not yet taken, or taken in its
  // cycle, applies to that request: the session control then takes no response for it.
  logic req_drops;  // the offered request is a restore or prefix read

  assign req_drops = (req_i.op == CTX_OP_RESTORE) || (req_i.op == CTX_OP_PREFIX);

  always_ff @(posedge clk_i or negedge rst_ni) begin : abort_reg
    if (!rst_ni) begin
      abort_seen_q <= 1'b0;
      abort_req_q  <= 1'b0;
    end else begin
      if (state_q == E_IDLE) begin
        abort_seen_q <= req_fire && req_drops && (abort_now || abort_req_q);
      end else if (abort_now) begin
        abort_seen_q <= 1'b1;
      end
      if (req_fire || !req_valid_i) begin
        abort_req_q <= 1'b0;
      end else if (abort_now) begin
        abort_req_q <= 1'b1;
      end
    end
  end

  assign ecc_err_o  = ret_uncorr_out && !abort_seen_q;
  assign ecc_addr_o = port_rd_addr_i;

  // ---------------------------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------------------------
  logic     rsp_load;
  ctx_rsp_t rsp_d;

  always_comb begin : rsp_next
    rsp_load         = 1'b0;
    rsp_d            = '0;
    rsp_d.hdr        = hdr_q;
    rsp_d.byte_cnt   = cnt_q;
    rsp_d.state_skip = skip_q;
    rsp_d.status     = ST_OK;
    unique case (state_q)
      E_IDLE: begin
        rsp_load = req_release;
      end
      E_ARB: begin
        // A slot past the configuration's count (the dispatcher's check M1 keeps it from the
        // engines) is refused without a RAM operation, so that it never aliases another slot.
        // An empty slot: nothing is read. A clear answers once its flag is cleared.
        if (port_gnt_i && pause_q) begin
          rsp_load = 1'b0;
        end else if (port_gnt_i && !slot_range_i) begin
          rsp_load     = 1'b1;
          rsp_d.status = ST_CTX_INVALID;
        end else if (port_gnt_i && (req_q.op != CTX_OP_COMMIT)) begin
          if (req_q.op == CTX_OP_CLEAR) begin
            rsp_load = 1'b1;
          end else if (!slot_valid_i) begin
            rsp_load     = 1'b1;
            rsp_d.status = ST_CTX_INVALID;
          end
        end
      end
      E_CHECK: begin
        rsp_load     = (chk_status != ST_OK);
        rsp_d.status = chk_status;
      end
      E_READ: begin
        rsp_load                               = ret_cnt_hi;
        rsp_d.byte_cnt[CTX_CNT_W-1:CTX_WORD_W] = port_rd_data_i;
        if (cnt_err_q || cnt_err_now) begin
          rsp_d.status = ST_ECC_CTX;
        end
      end
      E_WRITE: begin
        rsp_load = issue_wr && wr_hdr;
      end
      default: begin
      end
    endcase
  end

  // An abort drops the response of a restore or prefix read, whose words the engine no longer
  // takes. A commit, clear or release that has been asked for takes effect whatever comes
  // after it, and the session control waits for its response to send the part's status. A
  // release is answered in its request cycle in E_IDLE, while req_q and abort_seen_q still
  // describe the transfer before it (an aborted restore, when the part's pass was aborted a
  // few cycles after it): that response is never dropped.
  assign abort_drops = (req_q.op == CTX_OP_RESTORE) || (req_q.op == CTX_OP_PREFIX);

  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_valid_reg
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (abort_now && abort_drops) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_load && !(abort_seen_q && abort_drops && !req_release)) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : rsp_reg
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (rsp_load) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Open part and resident slot
  // ---------------------------------------------------------------------------------------------
  logic part_open_set;
  logic part_end;

  // A part is open from a restore answered with ST_OK to its commit, clear or release.
  assign part_open_set = (state_q == E_READ) && ret_cnt_hi && !cnt_err_q && !cnt_err_now &&
      !abort_seen_q && !abort_now && (req_q.op == CTX_OP_RESTORE);
  assign part_end = req_fire || abort_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin : part_open_reg
    if (!rst_ni) begin
      part_open_q <= 1'b0;
    end else if (part_open_set) begin
      part_open_q <= 1'b1;
    end else if (part_end) begin
      part_open_q <= 1'b0;
    end
  end

  logic resident_set;
  logic resident_clr;

  // Only a commit that writes the state words makes the slot resident: after one that does
  // not (the part absorbed no block), the core still holds whatever it held before, which is
  // the slot's state only if the slot was resident already (the register is then unchanged).
  assign resident_set = (state_q == E_WRITE) && issue_wr && wr_hdr && req_q.state_wr;
  // Cleared by an abort, by this engine's clear of the slot or an error that empties it, by a
  // commit or clear of the slot from another engine, by a restore or prefix read of another
  // slot, and by any request whose state_kept is 0: the core has run a pass since this
  // engine's last commit (the session control sees every pass command the core takes, the
  // chain and tree sequencer's included). The last matters for a commit that writes no state
  // words: after it the session control reports the state kept again, although the pass
  // before it (a failed part of another slot, say) has overwritten the core's state.
  assign resident_clr = abort_now || (req_fire && !req_i.state_kept) ||
      (flag_clr_o && (req_q.slot == resident_slot_q)) ||
      (other_evt_valid_i && (other_evt_slot_i == resident_slot_q)) ||
      ((state_q == E_ARB) && port_gnt_i && (req_q.slot != resident_slot_q) &&
       ((req_q.op == CTX_OP_RESTORE) || (req_q.op == CTX_OP_PREFIX)));

  always_ff @(posedge clk_i or negedge rst_ni) begin : resident_reg
    if (!rst_ni) begin
      resident_valid_q <= 1'b0;
      resident_slot_q  <= '0;
    end else if (resident_set) begin
      resident_valid_q <= 1'b1;
      resident_slot_q  <= req_q.slot;
    end else if (resident_clr) begin
      resident_valid_q <= 1'b0;
    end
  end

  // The zero writes after a response (clear, C1, C3, C4) keep the port but no longer hold the
  // slot: a later transfer of it waits for the port and finds the flag cleared.
  assign hold_valid_o = part_open_q || ((state_q != E_IDLE) && (state_q != E_ZERO) &&
                                        (state_q != E_DONE));
  assign hold_slot_o = req_q.slot;
  assign idle_o = (state_q == E_IDLE) && !part_open_q && !rsp_valid_q && !out_head_valid;

  // ---------------------------------------------------------------------------------------------
  // Save buffer: tail words of the part, zeroized at the end of every part and on abort
  // (a commit in progress keeps it until its last partial word is written)
  // ---------------------------------------------------------------------------------------------
  logic sbuf_zero;

  assign tail_ready_o = 1'b1;
  // A commit that has been asked for takes effect whatever comes after it, so an abort does
  // not zero the buffer under it; the commit's end does.
  logic commit_pending;

  assign commit_pending = ((state_q == E_ARB) || (state_q == E_WRITE)) &&
      (req_q.op == CTX_OP_COMMIT);
  assign sbuf_zero = ((state_q == E_DONE) && (req_q.op == CTX_OP_COMMIT)) || req_release ||
      (req_fire && (req_i.op == CTX_OP_CLEAR)) || (abort_now && !commit_pending);

  hce_ctx_sbuf u_sbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tail_valid_i(tail_valid_i),
      .tail_i      (tail_i),
      .rd_idx_i    (wr_part_idx),
      .rd_data_o   (sbuf_rd_data),
      .zero_i      (sbuf_zero)
  );

endmodule

`default_nettype wire
