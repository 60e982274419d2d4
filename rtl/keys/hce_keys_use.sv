// Key store requests (eclk): engine arbiter, policy check, key word reads, the response
// register, and each engine's user register and retiring registers.
// Function: grants one engine's key request at a time (hce_arb_rr; an engine waits while its
// user register is valid or all its retiring registers are taken), checks it against the slot
// state flops in one registered stage (a session part's request: closing ST_KEY_ZEROIZED,
// another load count ST_KEY_CHANGED; empty or closing: ST_KEY_EMPTY; a FETCH whose mode or
// queue bit of the policy is 0: ST_KEY_POLICY), reads the ceil(len / 8) words of a FETCH that
// passed into the response register (an uncorrectable word: ST_ECC_KEY, a zero key) and
// answers with one rsp_valid_o pulse; a refused request reads no word. A ST_OK answer makes
// the engine a user: its user register holds the slot and job until the job's end (end_i with
// its identity), then a retiring register until its record is written (the first accepted
// completion, acc_*_i, with its identity after its end names the record; done_cnt_i frees it).
// The release (release_i) ends the framing unit's zeroize notice, the release point (out_i)
// the squeeze unit's; a notice is high while the slot is closing and the user not released.
// Latency: request handshake to response: check 1, then per word one read (when the RAM port is
// free) and 2 cycles of RAM and decode, response 1: at most 12 cycles on a free port.
// Handshakes: req_valid_i/req_ready_o valid/ready per engine; rsp_valid_o a pulse, key_rsp_o
// zero outside it; rd_req_o is held until rd_gnt_i.

`default_nettype none

module hce_keys_use #(
    parameter int unsigned NumKeys = 16,  // key slots, 1 to 16
    parameter int unsigned NumCores = 4,  // engines
    parameter int unsigned RetPerEng = 2,  // retiring registers per engine, 1 to 3
    parameter int unsigned RecTagW = 6,  // record number bits
    // Derived: retiring registers, engine e's at e * RetPerEng to e * RetPerEng + RetPerEng - 1
    localparam int unsigned NumRet = NumCores * RetPerEng
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset
    input wire logic wipe_i,  // bus-domain reset: a fetch being checked or read answers empty
    // Key requests and responses, per engine
    input wire logic [NumCores-1:0] req_valid_i,
    output logic [NumCores-1:0] req_ready_o,
    input wire hce_pkg::key_req_t [NumCores-1:0] req_i,
    output logic [NumCores-1:0] rsp_valid_o,
    output hce_pkg::key_rsp_t rsp_o,  // shared
    output logic [hce_pkg::KEY_ADDR_W-1:0] rsp_err_addr_o,  // with ST_ECC_KEY: first bad word
    output logic [NumCores-1:0] zeroize_o,  // notice to the framing unit
    output logic [NumCores-1:0] zeroize_sqz_o,  // notice to the squeeze unit
    output hce_pkg::job_id_t [NumCores-1:0] zeroize_id_o,  // the job of the notice
    input wire logic [NumCores-1:0] release_i,  // pulses
    input wire hce_pkg::job_id_t [NumCores-1:0] release_id_i,
    input wire logic [NumCores-1:0] out_i,  // pulses: first output beat
    input wire hce_pkg::job_id_t [NumCores-1:0] out_id_i,
    input wire logic [NumCores-1:0] end_i,  // pulses
    input wire hce_pkg::job_id_t [NumCores-1:0] end_id_i,
    // Records, numbered in record order: a completion accepted by the queue manager (pulse
    // with its job's identity and number) and the count of records done (modulo 2^RecTagW)
    input wire logic acc_valid_i,
    input wire hce_pkg::job_id_t acc_id_i,
    input wire logic [RecTagW-1:0] acc_num_i,
    input wire logic [RecTagW-1:0] done_cnt_i,
    // Slot state
    input wire hce_pkg::key_meta_t [NumKeys-1:0] meta_i,
    // RAM reads
    output logic rd_req_o,
    output logic [hce_pkg::KEY_ADDR_W-1:0] rd_addr_o,
    input wire logic rd_gnt_i,
    input wire logic rd_valid_i,  // a fetch word
    input wire logic [hce_pkg::KEY_WORD_W-1:0] rd_data_i,
    input wire logic rd_corr_i,
    input wire logic rd_uncorr_i,
    input wire logic [hce_pkg::KEY_ADDR_W-1:0] rd_addr_ret_i,
    // Fetch in progress, for the operations
    output logic busy_o,
    output logic [hce_pkg::KEY_SLOT_W-1:0] slot_o,
    // User registers
    output logic [NumCores-1:0] user_valid_o,
    output logic [NumCores-1:0][hce_pkg::KEY_SLOT_W-1:0] user_slot_o,
    output logic [NumRet-1:0] retire_valid_o,  // retiring registers: ended, record not yet
    output logic [NumRet-1:0][hce_pkg::KEY_SLOT_W-1:0] retire_slot_o,
    output hce_pkg::job_id_t [NumRet-1:0] retire_id_o,  // for the bound checker
    output logic [NumRet-1:0] retire_match_o,  // its record's number is known
    output logic [NumRet-1:0][RecTagW-1:0] retire_num_o,  // that number
    output hce_pkg::job_id_t [NumCores-1:0] user_id_o,  // for the bound checker
    // Error report of a fetch read
    output logic err_valid_o,  // pulse
    output hce_pkg::key_err_t err_o,
    output logic [hce_pkg::QUEUE_W-1:0] err_queue_o,
    output logic [hce_pkg::RING_IDX_W-1:0] err_index_o  // the job's submission index
);

  import hce_pkg::*;

  localparam int unsigned ENG_W = clog2_min1(NumCores);
  localparam int unsigned WCNT_W = KEY_WORD_IDX_W + 1;

  if (NumKeys < 1 || NumKeys > MAX_KEYS) begin : gen_keys_check
    $error("hce_keys_use: NumKeys must be 1 to 16");
  end
  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_keys_use: NumCores must be 1 to 4");
  end
  if (RetPerEng < 1 || RetPerEng > 3) begin : gen_ret_check
    $error("hce_keys_use: RetPerEng must be 1 to 3, got %0d", RetPerEng);
  end
  if (RecTagW < 2) begin : gen_tag_check
    $error("hce_keys_use: RecTagW must be at least 2");
  end

  // Request states.
  typedef enum logic [1:0] {
    US_IDLE  = 2'd0,  // waiting for a request
    US_CHECK = 2'd1,  // request registered, checks
    US_READ  = 2'd2,  // key words read
    US_RSP   = 2'd3   // response out
  } us_state_e;

  us_state_e us_state_q;
  us_state_e us_state_d;
  key_req_t us_req_q;
  logic [ENG_W-1:0] us_eng_q;
  status_e us_status_q;
  status_e us_status_d;
  logic [KEY_LEN_W-1:0] us_len_q;
  logic [WCNT_W-1:0] us_words_q;  // words to read
  logic [WCNT_W-1:0] us_issue_q;  // reads issued
  logic [WCNT_W-1:0] us_ret_q;  // words returned
  logic [KEY_W-1:0] us_key_q;  // response register: reset, cleared after the pulse
  logic us_uncorr_q;
  key_meta_t us_meta;
  logic [NumCores-1:0] us_req_elig;
  logic [NumCores-1:0] us_gnt;
  logic [ENG_W-1:0] us_gnt_idx;
  logic us_gnt_valid;
  logic us_take;
  logic us_rd_fire;
  logic [KEY_MODE_BITS-1:0] us_mode_bits;
  logic [7:0] us_mode_raw;  // the request's mode_e value: its policy bit

  // User registers.
  logic [NumCores-1:0] user_valid_q;
  logic [NumCores-1:0] user_rel_q;  // the framing unit released the job
  logic [NumCores-1:0] user_out_q;  // past its release point: its first output beat
  logic [NumCores-1:0][KEY_SLOT_W-1:0] user_slot_q;
  job_id_t [NumCores-1:0] user_id_q;
  // Retiring registers: a user whose job has left the engine and whose record is not yet
  // written (the job may still be draining its source stream in the bus side).
  logic [NumRet-1:0] ret_valid_q;
  logic [NumRet-1:0][KEY_SLOT_W-1:0] ret_slot_q;
  job_id_t [NumRet-1:0] ret_id_q;
  logic [NumRet-1:0] ret_match_q;  // the job's completion was accepted: its number is known
  logic [NumRet-1:0][RecTagW-1:0] ret_num_q;  // the number of the job's record
  logic [NumCores-1:0] ret_room;  // the engine has a free retiring register
  logic [NumRet-1:0] ret_fill;  // the register takes its engine's user as that job ends
  logic [NumCores-1:0] user_end;  // the user's job ends: its status leaves the engine

  // A retiring register is freed once the count of records done has passed its record's
  // number: the count less one less the number, modulo 2^RecTagW, is below half the range
  // (records are done in number order, at most half the range behind the accepted ones). A
  // count that passes the number before the acceptance is seen is caught up by the same
  // compare.

  // ---------------------------------------------------------------------------------------------
  // Arbiter: an engine whose user register is valid waits for that job's end, and one whose
  // retiring registers are all taken waits for a record, so that the user always finds a free
  // retiring register at its end (only that user fills one of its engine's)
  // ---------------------------------------------------------------------------------------------
  assign us_req_elig = req_valid_i & ~user_valid_q & ret_room;

  hce_arb_rr #(
      .N(NumCores)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (us_req_elig),
      .ack_i      (us_take),
      .gnt_o      (us_gnt),
      .gnt_idx_o  (us_gnt_idx),
      .gnt_valid_o(us_gnt_valid)
  );

  assign us_take      = (us_state_q == US_IDLE) && us_gnt_valid;
  assign req_ready_o  = (us_state_q == US_IDLE) ? us_gnt : '0;

  // ---------------------------------------------------------------------------------------------
  // Checks, from the slot state flops
  // ---------------------------------------------------------------------------------------------
  assign us_meta      = (32'(us_req_q.slot) < NumKeys) ? meta_i[us_req_q.slot] : '0;
  assign us_mode_raw  = us_req_q.mode;
  assign us_mode_bits = {us_meta.policy.kmac, us_meta.policy.rsvd6, us_meta.policy.hmac};

  // The lock bit is the operations' concern only.
  logic unused_us_meta;
  assign unused_us_meta = us_meta.locked;

  // A part of a keyed session after its OP_INIT (sess) is bound to the load count of its OP_INIT:
  // a slot loaded or zeroized since then is ST_KEY_CHANGED (check C3 again, for a change after
  // the context store's check), one whose zeroization is under way ST_KEY_ZEROIZED; both end
  // the session. A HOLD is checked for this only: the policy cannot change without a load.
  always_comb begin
    us_status_d = ST_OK;
    if (us_req_q.sess && us_meta.closing) begin
      us_status_d = ST_KEY_ZEROIZED;
    end else if (us_req_q.sess && (!us_meta.valid || (us_req_q.gen != us_meta.gen))) begin
      us_status_d = ST_KEY_CHANGED;
    end else if (!us_meta.valid || us_meta.closing) begin
      us_status_d = ST_KEY_EMPTY;
    end else if (us_req_q.kind == KEY_USE_HOLD) begin
      us_status_d = ST_OK;
    end else if ((us_mode_raw >= 8'(KEY_MODE_BITS)) || !us_mode_bits[us_mode_raw[4:0]]) begin
      us_status_d = ST_KEY_POLICY;
    end else if (!us_meta.policy.queues[us_req_q.id.queue]) begin
      us_status_d = ST_KEY_POLICY;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    us_state_d = us_state_q;
    unique case (us_state_q)
      US_IDLE: begin
        if (us_take) begin
          us_state_d = US_CHECK;
        end
      end
      US_CHECK: begin
        if ((us_status_d == ST_OK) && (us_req_q.kind == KEY_USE_FETCH) && (us_meta.len != '0)) begin
          us_state_d = US_READ;
        end else begin
          us_state_d = US_RSP;
        end
      end
      US_READ: begin
        if (rd_valid_i && (us_ret_q + 1'b1 == us_words_q)) begin
          us_state_d = US_RSP;
        end
      end
      US_RSP: begin
        us_state_d = US_IDLE;
      end
      default: begin
        us_state_d = US_IDLE;
      end
    endcase
  end

  assign rd_req_o   = (us_state_q == US_READ) && (us_issue_q != us_words_q);
  assign rd_addr_o  = {us_req_q.slot, us_issue_q[KEY_WORD_IDX_W-1:0]};
  assign us_rd_fire = rd_req_o && rd_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_state_q  <= US_IDLE;
      us_req_q    <= '0;
      us_eng_q    <= '0;
      us_status_q <= ST_OK;
      us_len_q    <= '0;
      us_words_q  <= '0;
      us_issue_q  <= '0;
      us_ret_q    <= '0;
      us_uncorr_q <= 1'b0;
    end else begin
      us_state_q <= us_state_d;
      if (us_take) begin
        us_req_q <= req_i[us_gnt_idx];
        us_eng_q <= us_gnt_idx;
      end
      if (us_state_q == US_CHECK) begin
        us_status_q <= wipe_i ? ST_KEY_EMPTY : us_status_d;
        us_len_q    <= ((us_status_d == ST_OK) && !wipe_i) ? us_meta.len : '0;
        us_words_q  <= WCNT_W'((us_meta.len + KEY_LEN_W'(7)) >> 3);
        us_issue_q  <= '0;
        us_ret_q    <= '0;
        us_uncorr_q <= 1'b0;
      end else begin
        if (wipe_i && (us_state_q == US_READ)) begin
          us_status_q <= ST_KEY_EMPTY;
        end
        if (us_rd_fire) begin
          us_issue_q <= us_issue_q + 1'b1;
        end
        if (rd_valid_i && (us_state_q == US_READ)) begin
          us_ret_q    <= us_ret_q + 1'b1;
          us_uncorr_q <= us_uncorr_q || rd_uncorr_i;
        end
      end
    end
  end

  // Response register: key material, reset and cleared in the cycle after the response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_key_q <= '0;
    end else if (us_state_q == US_RSP) begin
      us_key_q <= '0;
    end else if (rd_valid_i && (us_state_q == US_READ)) begin
      us_key_q[KEY_WORD_W*rd_addr_ret_i[KEY_WORD_IDX_W-1:0]+:KEY_WORD_W] <= rd_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rsp_valid_o = '0;
    rsp_o       = '0;
    if (us_state_q == US_RSP) begin
      rsp_valid_o[us_eng_q] = 1'b1;
      rsp_o.lane            = us_req_q.lane;
      if (us_uncorr_q) begin
        rsp_o.status = ST_ECC_KEY;
      end else if (us_status_q == ST_OK) begin
        rsp_o.status = us_status_q;
        rsp_o.len    = us_len_q;
        rsp_o.key    = us_key_q;
      end else begin
        rsp_o.status = us_status_q;
      end
    end
  end

  // First uncorrectable word of the fetch ({slot, word}), for the response's detail address.
  logic [KEY_ADDR_W-1:0] us_uncorr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_uncorr_addr_q <= '0;
    end else if (us_state_q == US_CHECK) begin
      us_uncorr_addr_q <= '0;
    end else if (rd_valid_i && (us_state_q == US_READ) && rd_uncorr_i && !us_uncorr_q) begin
      us_uncorr_addr_q <= rd_addr_ret_i;
    end
  end

  assign rsp_err_addr_o = us_uncorr_addr_q;

  // Fetch error words to the RAS unit (the job's queue with an uncorrectable one).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      err_queue_o <= '0;
      err_index_o <= '0;
    end else begin
      err_valid_o  <= rd_valid_i && (us_state_q == US_READ) && (rd_corr_i || rd_uncorr_i);
      err_o.corr   <= rd_corr_i;
      err_o.uncorr <= rd_uncorr_i;
      err_o.scrub  <= 1'b0;
      err_o.addr   <= rd_addr_ret_i;
      err_queue_o  <= us_req_q.id.queue;
      err_index_o  <= us_req_q.id.sq_index;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // User registers: set by a ST_OK response, released by the job's final squeeze command, ended
  // by the job's status leaving the engine
  // ---------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NumCores; e++) begin : gen_user
    localparam logic [ENG_W-1:0] EngIdx = ENG_W'(e);
    logic set_user;
    logic rel_user;
    logic out_user;
    logic end_user;
    logic closing;

    assign set_user = (us_state_q == US_RSP) && (us_eng_q == EngIdx) && !us_uncorr_q &&
                      (us_status_q == ST_OK);
    assign rel_user = user_valid_q[e] && release_i[e] && (release_id_i[e] == user_id_q[e]);
    assign out_user = user_valid_q[e] && out_i[e] && (out_id_i[e] == user_id_q[e]);
    assign end_user = user_valid_q[e] && end_i[e] && (end_id_i[e] == user_id_q[e]);
    assign user_end[e] = end_user;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        user_valid_q[e] <= 1'b0;
        user_rel_q[e]   <= 1'b0;
        user_out_q[e]   <= 1'b0;
        user_slot_q[e]  <= '0;
        user_id_q[e]    <= '0;
      end else if (wipe_i) begin
        // A bus-domain reset also resets the engines (their reset is the AND of both
        // domains'), so their jobs end without a status: no user is left.
        user_valid_q[e] <= 1'b0;
        user_rel_q[e]   <= 1'b0;
        user_out_q[e]   <= 1'b0;
      end else if (set_user) begin
        user_valid_q[e] <= 1'b1;
        user_rel_q[e]   <= 1'b0;
        user_out_q[e]   <= 1'b0;
        user_slot_q[e]  <= us_req_q.slot;
        user_id_q[e]    <= us_req_q.id;
      end else begin
        if (end_user) begin
          user_valid_q[e] <= 1'b0;
        end
        if (rel_user) begin
          user_rel_q[e] <= 1'b1;
        end
        if (out_user) begin
          user_out_q[e] <= 1'b1;
        end
      end
    end

    // The framing unit's notice lasts until its release of the job (the final squeeze
    // command), the squeeze unit's until the job's release point (its first output beat).
    assign closing = user_valid_q[e] && (32'(user_slot_q[e]) < NumKeys) &&
                     meta_i[user_slot_q[e]].closing;
    assign zeroize_o[e] = closing && !user_rel_q[e];
    assign zeroize_sqz_o[e] = closing && !user_out_q[e];
    assign zeroize_id_o[e] = user_id_q[e];
  end

  // ---------------------------------------------------------------------------------------------
  // Retiring registers: from a user's end in its engine until its record is written. The job's
  // completion is accepted after its status has crossed to the bus side, so after its end; an
  // earlier job with the same identity had its completion accepted before this job was handed
  // on, and that acceptance arrived here before this job became a user. So the first acceptance
  // with the job's identity after its end is its own record's (identities are unique among the
  // jobs in flight: at most one register matches).
  // ---------------------------------------------------------------------------------------------
  always_comb begin : ret_fill_pick
    ret_fill = '0;
    ret_room = '0;
    for (int unsigned e = 0; e < NumCores; e++) begin
      for (int unsigned k = 0; k < RetPerEng; k++) begin
        if (!ret_valid_q[e*RetPerEng+k]) begin
          ret_fill[e*RetPerEng+k] = user_end[e] && !ret_room[e];
          ret_room[e] = 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < NumRet; r++) begin : gen_ret
    localparam int unsigned Eng = r / RetPerEng;
    logic               ret_acc;  // this cycle's acceptance is the job's
    logic [RecTagW-1:0] ret_lag;  // records done past the job's record, less one, modulo
    logic               ret_done;

    assign ret_acc  = ret_valid_q[r] && !ret_match_q[r] && acc_valid_i && (acc_id_i == ret_id_q[r]);
    assign ret_lag  = done_cnt_i - ret_num_q[r] - 1'b1;
    assign ret_done = ret_valid_q[r] && ret_match_q[r] && !ret_lag[RecTagW-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_valid_q[r] <= 1'b0;
        ret_match_q[r] <= 1'b0;
      end else if (wipe_i) begin
        ret_valid_q[r] <= 1'b0;
        ret_match_q[r] <= 1'b0;
      end else if (ret_fill[r]) begin
        ret_valid_q[r] <= 1'b1;
        ret_match_q[r] <= 1'b0;
      end else if (ret_acc) begin
        ret_match_q[r] <= 1'b1;
      end else if (ret_done) begin
        ret_valid_q[r] <= 1'b0;
        ret_match_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_slot_q[r] <= '0;
        ret_id_q[r]   <= '0;
      end else if (ret_fill[r]) begin
        ret_slot_q[r] <= user_slot_q[Eng];
        ret_id_q[r]   <= user_id_q[Eng];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_num_q[r] <= '0;
      end else if (ret_acc) begin
        ret_num_q[r] <= acc_num_i;
      end
    end
  end

  assign busy_o         = (us_state_q != US_IDLE);
  assign slot_o         = us_req_q.slot;
  assign user_valid_o   = user_valid_q;
  assign user_slot_o    = user_slot_q;
  assign retire_valid_o = ret_valid_q;
  assign retire_slot_o  = ret_slot_q;
  assign retire_id_o    = ret_id_q;
  assign retire_match_o = ret_match_q;
  assign retire_num_o   = ret_num_q;
  assign user_id_o      = user_id_q;

endmodule

`default_nettype wire
