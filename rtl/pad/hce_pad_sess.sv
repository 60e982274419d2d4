// Session control of one engine's framing unit: parts between the job port, the framing unit
// and the context store.
// Function: other jobs pass straight through. A part (OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE,
// OP_CLEAR) waits until the engine is idle, asks the context store for its restore or clear,
// then hands the header to the framing unit with the pass control (sess_cfg_t): the replayed
// partial block ahead of lane 0's message, the length base, no padding and the tail to the save
// buffer for INIT and UPDATE, no core pass when the part fills no block, a pass with no block
// and the slot's squeeze offset for SQUEEZE, a keyed part's key request (FETCH or HOLD; key
// slot and load count from the slot's header). After the pass it asks for the commit (INIT,
// UPDATE, FINAL or SQUEEZE with FLAG_KEEP_CTX), the clear (FINAL, SQUEEZE, a key change) or
// the release (a failed pass), and only then lets the part's engine status go, so that the
// dispatcher frees the slot after the slot is written. A failed restore and a clear run as
// failed or empty jobs of the framing unit and report the response's status.
// Abort: before the hand-over, the header is handed over as aborted (no core pass). A part's
// end is decided in one cycle (the offer of its clear request, its restore's failed response,
// the end of its pass); an abort up to and including it ends the part ST_ABORTED, slot as it
// was; a later one leaves the decided end and status alone (the engine keeps it from the core
// and the context store port while commit_o is high).
// Latency: header offered the cycle after the restore response, status the cycle after the
// commit's. Handshakes: valid/ready (a replayed beat offered at an abort stays offered).

`default_nettype none

module hce_pad_sess
  import hce_pad_pkg::*;
(
    input  wire logic              clk_i,             // eclk
    input  wire logic              rst_ni,            // eclk reset, active low
    // Job headers from the engine bridge
    input  wire logic              job_valid_i,
    output logic                   job_ready_o,
    input  wire hce_pkg::eng_job_t job_i,
    // Job headers to the framing unit, with the pass control of a part
    output logic                   pad_job_valid_o,
    input  wire logic              pad_job_ready_i,
    output hce_pkg::eng_job_t      pad_job_o,
    output sess_cfg_t              sess_o,
    output logic                   sess_ecc_o,        // end lane 0: ST_ECC_CTX
    input  wire hce_pkg::status_e  pad_status_i,      // lane 0 status
    input  wire logic              pad_tail_valid_i,  // tail word to the save buffer
    input  wire hce_pkg::ebeat_t   pad_tail_i,
    // Lane 0 stream: the bridge's, then the replayed partial block ahead of a part's message
    input  wire logic              dat_valid_i,
    output logic                   dat_ready_o,
    input  wire hce_pkg::ebeat_t   dat_i,
    input  wire logic              part_valid_i,
    output logic                   part_ready_o,
    input  wire hce_pkg::ebeat_t   part_i,
    output logic                   pad_dat_valid_o,
    input  wire logic              pad_dat_ready_i,
    output hce_pkg::ebeat_t        pad_dat_o,
    // Engine status: from the squeeze unit, to the engine bridge
    input  wire logic              sqz_sts_valid_i,
    output logic                   sqz_sts_ready_o,
    input  wire hce_pkg::eng_sts_t sqz_sts_i,
    input  wire hce_pkg::sqz_pos_t sqz_pos_i,         // end offset, with the status
    output logic                   sts_valid_o,
    input  wire logic              sts_ready_i,
    output hce_pkg::eng_sts_t      sts_o,
    // Engine state
    input  wire logic              eng_idle_i,        // framing, core, squeeze idle
    input  wire logic              abort_i,           // lane 0 (whole-core) abort
    input  wire logic              core_cmd_fire_i,   // the core took a pass command (any owner)
    // Context store
    output logic                   ctx_req_valid_o,
    input  wire logic              ctx_req_ready_i,
    output hce_pkg::ctx_req_t      ctx_req_o,
    input  wire logic              ctx_rsp_valid_i,
    output logic                   ctx_rsp_ready_o,
    input  wire hce_pkg::ctx_rsp_t ctx_rsp_i,
    input  wire logic              ctx_ecc_i,         // uncorrectable restore word
    output logic                   commit_o,          // the part's pass has ended: its commit,
                                                      // clear or release runs
    output logic                   idle_o
);

  import hce_pkg::*;

  // Session control states.
  typedef enum logic [3:0] {
    P_IDLE = 4'd0,  // other jobs pass; a part is taken
    P_WAIT = 4'd1,  // the engine finishes the jobs before the part
    P_REQ  = 4'd2,  // restore or clear request out
    P_RSP  = 4'd3,  // waiting for its response
    P_HAND = 4'd4,  // header to the framing unit
    P_RUN  = 4'd5,  // the pass runs: partial block replayed, tail to the save buffer
    P_CREQ = 4'd6,  // commit, clear or release request out
    P_CRSP = 4'd7,  // waiting for its response
    P_STS  = 4'd8   // the part's engine status out
  } sess_state_e;

  sess_state_e st_q;
  sess_state_e st_d;
  eng_job_t job_q;  // the part's header
  logic job_part;  // the offered header is a part
  ctx_hdr_t hdr_q;  // the slot's header (restore), or the new session's
  logic [CTX_CNT_W-1:0] cnt_q;  // the slot's byte count
  sess_cfg_t cfg_q;  // pass control handed with the header
  logic [BASE_W-1:0] hand_len_base;  // its length base, composed at the hand-over
  logic own_q;  // the part keeps its status (commit, clear or release after the pass)
  status_e fail_q;  // status of a part whose end its response decided (else ST_OK)
  logic ecc_q;  // an uncorrectable restore word was passed on
  logic kept_q;  // the core has run no pass since this engine's last commit
  logic [EKEEP_CNT_W+4:0] tail_bytes_q;  // tail bytes of the pass (under a block)
  logic [EKEEP_CNT_W+4:0] tail_bytes_d;  // with this cycle's tail word
  logic replay;  // lane 0's stream is the replayed partial block
  logic req_valid_q;  // a context store request is offered
  ctx_req_t req_q;  // the request
  logic [4:0] replay_q;  // partial-block words still to replay
  logic sts_take;  // the held squeeze status has arrived
  status_e end_st;  // the part's status after its pass
  ctx_op_e end_op;  // commit, clear or release

  assign job_part = ((job_i.opcode == OP_INIT) || (job_i.opcode == OP_UPDATE) ||
      (job_i.opcode == OP_FINAL) || (job_i.opcode == OP_SQUEEZE) || (job_i.opcode == OP_CLEAR));

  // The part writes output (FINAL, SQUEEZE): it ends the session, or keeps it in the squeeze
  // state with FLAG_KEEP_CTX.
  logic part_out;

  assign part_out = (job_q.opcode == OP_FINAL) || (job_q.opcode == OP_SQUEEZE);

  // The part asks the context store for a restore or a clear before its pass.
  logic part_restore;

  assign part_restore = (job_q.opcode == OP_UPDATE) || (job_q.opcode == OP_FINAL) ||
      (job_q.opcode == OP_SQUEEZE) || (job_q.opcode == OP_CLEAR);

  // ---------------------------------------------------------------------------------------------
  // Job port: other jobs straight through while no part is in the engine
  // ---------------------------------------------------------------------------------------------
  always_comb begin : job_port
    pad_job_valid_o = 1'b0;
    pad_job_o       = job_i;
    sess_o          = '0;
    job_ready_o     = 1'b0;
    if (st_q == P_IDLE) begin
      pad_job_valid_o = job_valid_i && !job_part;
      job_ready_o     = job_part || pad_job_ready_i;
    end else if (st_q == P_HAND) begin
      pad_job_valid_o = 1'b1;
      pad_job_o       = job_q;
      sess_o          = cfg_q;
      sess_o.len_base = hand_len_base;
      // A part after its OP_INIT uses the key slot its session is bound to.
      if (part_restore) begin
        pad_job_o.key_slot = hdr_q.key_slot;
      end
      // A clear runs as an empty job of the framing unit, whose stream it consumes.
      if (job_q.opcode == OP_CLEAR) begin
        pad_job_o.opcode = OP_NOP;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Restore response: the pass control of the part
  // ---------------------------------------------------------------------------------------------
  // The response comes from the context store's register, and no carry from it runs wider than
  // a byte and a bit in the response cycle: the flat synthesis may map a wide increment,
  // decrement or compare as a chain, whatever structure the source gives it.
  localparam int unsigned CNT_HI_W = CTX_CNT_W - CTX_OFF_W;  // count bits above the partial block
  localparam int unsigned BASE_CHUNK_W = 30;  // bits per chunk of the base's decrement
  localparam int unsigned BASE_CHUNKS = CNT_HI_W / BASE_CHUNK_W;
  localparam int unsigned MSG_HI_W = hce_pkg::LEN_W - CTX_OFF_W;  // length bits above a byte

  sess_cfg_t rsp_cfg;

  if ((BASE_CHUNKS < 2) || (BASE_CHUNKS * BASE_CHUNK_W != CNT_HI_W)) begin : gen_base_check
    $error("hce_pad_sess: the count bits above the partial block must be whole chunks");
  end

  // The pass's message length, part_bytes + msg_len: the low byte's add from the response, whose
  // carry selects the upper bits of msg_len incremented (from job_q, stable since the take) or
  // not.
  logic [ CTX_OFF_W:0] rsp_len_lo;  // low byte of the length, with its carry
  logic [MSG_HI_W-1:0] job_len_hi_inc;  // msg_len's upper bits plus one

  assign rsp_len_lo = {1'b0, job_q.msg_len[CTX_OFF_W-1:0]} + {1'b0, ctx_rsp_i.hdr.part_bytes};

  hce_inc_prefix #(
      .Width(MSG_HI_W)
  ) u_len_inc (
      .a_i    (job_q.msg_len[hce_pkg::LEN_W-1:CTX_OFF_W]),
      .sum_o  (job_len_hi_inc),
      // verilator lint_off PINCONNECTEMPTY
      // carry out: the length wraps as the 32-bit field does
      .carry_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // No core pass: part_bytes + msg_len under the block, that is msg_len under the block less
  // part_bytes (a 10-bit subtract from the response; none when part_bytes is a block or more).
  logic [CTX_OFF_W+1:0] job_blk;  // block bytes of the part's mode
  logic [CTX_OFF_W+1:0] rsp_room;  // block bytes less part_bytes, negative in the top bit
  logic                 job_len_hi_zero;  // msg_len is under 2^(CTX_OFF_W + 1)

  assign job_blk = (CTX_OFF_W + 2)'(mode_block_bytes(job_q.mode));
  assign rsp_room = job_blk - (CTX_OFF_W + 2)'(ctx_rsp_i.hdr.part_bytes);
  assign job_len_hi_zero = (job_q.msg_len[hce_pkg::LEN_W-1:CTX_OFF_W+1] == '0);

  // The length base is the count less part_bytes (under 256), over 8. In the response cycle the
  // low byte's subtract with its borrow and the all-zero flag of each BASE_CHUNK_W-bit chunk of
  // the count's upper bits are registered (the count itself is cnt_q); after the registers the
  // borrow into a chunk (the borrow and the flags of the chunks below it) selects the chunk's
  // decrement (x - 1 = ~(~x + 1), the common cells' parallel-prefix incrementer) or the chunk.
  // So no path crosses more than one chunk in a cycle. cnt_q, base_lo_q and base_zero_q are
  // loaded together and held until the hand-over, where the framing unit registers the base.
  logic [    CTX_OFF_W:0]                   base_lo_q;  // low byte less part_bytes, borrow on top
  logic [BASE_CHUNKS-2:0]                   base_zero_q;  // count chunks below the top all zero
  logic                                     base_en_q;  // the base is the restore's (else 0)
  logic [BASE_CHUNKS-1:0][BASE_CHUNK_W-1:0] base_chunk;  // cnt_q's upper bits, per chunk
  logic [BASE_CHUNKS-1:0][BASE_CHUNK_W-1:0] base_chunk_inv_inc;
  logic [BASE_CHUNKS-1:0]                   base_chunk_bw;  // borrow into each chunk
  logic [   CNT_HI_W-1:0]                   base_hi;
  logic [  CTX_CNT_W-1:0]                   hand_base;  // the count less part_bytes

  for (genvar k = 0; k < BASE_CHUNKS; k++) begin : gen_base_chunk
    assign base_chunk[k] = cnt_q[CTX_OFF_W+k*BASE_CHUNK_W+:BASE_CHUNK_W];

    hce_inc_prefix #(
        .Width(BASE_CHUNK_W)
    ) u_base_dec (
        .a_i    (~base_chunk[k]),
        .sum_o  (base_chunk_inv_inc[k]),
        // verilator lint_off PINCONNECTEMPTY
        // carry out: the registered all-zero flag stands in for it
        .carry_o()
        // verilator lint_on PINCONNECTEMPTY
    );

    if (k == 0) begin : gen_bw_first
      assign base_chunk_bw[k] = base_lo_q[CTX_OFF_W];
    end else begin : gen_bw_next
      assign base_chunk_bw[k] = base_chunk_bw[k-1] && base_zero_q[k-1];
    end

    assign base_hi[k*BASE_CHUNK_W+:BASE_CHUNK_W] = base_chunk_bw[k] ? ~base_chunk_inv_inc[k] :
        base_chunk[k];
  end

  assign hand_base = {base_hi, base_lo_q[CTX_OFF_W-1:0]};
  assign hand_len_base = base_en_q ? hand_base[BASE_W+2:3] : '0;

  // The top chunk's bits above the base and the low byte's three bits below a word never reach
  // the length field.
  logic unused_base;

  assign unused_base = ^{hand_base[CTX_CNT_W-1:BASE_W+3], hand_base[2:0]};

  // The modes this engine runs sessions of (the framing unit's check for parts): a part of
  // another mode runs its failed empty pass there, so it is never planned without one.
  logic mode_ok;

  assign mode_ok = mode_is_valid(job_q.mode) && !job_q.paired;

  // Keyed sessions: an OP_INIT of HMAC (FLAG_HMAC with a SHA-2 mode) or of a KMAC mode fetches
  // its key; its HMAC key block is one whole block of the inner hash, counted in the session's
  // byte count (FIPS 198-1, section 4), so such a part always has a core pass.
  logic init_hmac;
  logic init_keyed;

  assign init_hmac  = job_q.hmac && mode_is_sha2(job_q.mode);
  assign init_keyed = init_hmac || mode_is_kmac(job_q.mode);

  // An OP_INIT of cSHAKE with N or S (or of KMAC) absorbs its bytepad prefix first, in whole
  // blocks: such a part always has a core pass. cSHAKE with N and S empty is SHAKE (NIST SP
  // 800-185, section 3.3): the header's no_cust bit keeps that for the FINAL's padding.
  logic init_prefix;

  assign init_prefix = mode_has_cust(
      job_q.mode
  ) && (mode_is_kmac(
      job_q.mode
  ) || (job_q.n_len != '0) || (job_q.s_len != '0));

  always_comb begin : rsp_pass
    rsp_cfg = '0;
    rsp_cfg.sess = 1'b1;
    rsp_cfg.nopad = (job_q.opcode != OP_FINAL);
    rsp_cfg.sqz = (job_q.opcode == OP_SQUEEZE);
    rsp_cfg.sqz_off = ctx_rsp_i.hdr.sqz_off;
    rsp_cfg.cust = mode_has_cust(job_q.mode) && !ctx_rsp_i.hdr.no_cust;
    rsp_cfg.nocore = (job_q.opcode == OP_UPDATE) && (ctx_rsp_i.status == ST_OK) && mode_ok &&
        !rsp_room[CTX_OFF_W+1] && job_len_hi_zero &&
        (job_q.msg_len[CTX_OFF_W:0] < rsp_room[CTX_OFF_W:0]);
    rsp_cfg.msg_len = {
      rsp_len_lo[CTX_OFF_W] ? job_len_hi_inc : job_q.msg_len[hce_pkg::LEN_W-1:CTX_OFF_W],
      rsp_len_lo[CTX_OFF_W-1:0]
    };
    // len_base stays zero here: the hand-over composes it (hand_len_base).
    rsp_cfg.err = ctx_rsp_i.status;
    // A part of a keyed session registers as a user of its key slot (a HOLD, bound to the
    // session's load count) before its pass; an HMAC OP_FINAL fetches the key for the outer
    // pass instead.
    rsp_cfg.key = ctx_rsp_i.hdr.keyed && (ctx_rsp_i.status == ST_OK);
    rsp_cfg.key_hold = !((job_q.opcode == OP_FINAL) && mode_is_sha2(job_q.mode));
    rsp_cfg.key_sess = 1'b1;
    rsp_cfg.key_gen = ctx_rsp_i.hdr.key_gen;
    rsp_cfg.hmac = ctx_rsp_i.hdr.keyed && mode_is_sha2(job_q.mode);
    if (!ctx_rsp_i.state_skip) begin
      rsp_cfg.init = CINIT_RESTORE;
    end else if (ctx_rsp_i.hdr.at_iv) begin
      rsp_cfg.init = CINIT_IV;
    end else begin
      rsp_cfg.init = CINIT_KEEP;
    end
  end

  // An INIT part: a new session at its IV, its prefix (cSHAKE, KMAC) or HMAC key block, and its
  // message.
  sess_cfg_t init_cfg;

  always_comb begin : init_pass
    init_cfg = '0;
    init_cfg.sess = 1'b1;
    init_cfg.nopad = 1'b1;
    init_cfg.nocore = mode_ok && !init_prefix && !init_hmac &&
        (job_q.msg_len < hce_pkg::LEN_W'(mode_block_bytes(job_q.mode)));
    init_cfg.msg_len = job_q.msg_len;
    init_cfg.init = CINIT_IV;
    init_cfg.key = init_keyed;
    init_cfg.hmac = init_hmac;
  end

  // An aborted part: it ends as an aborted job of the framing unit, with no core pass and no
  // block (the job sequencer treats a decoded ST_ABORTED as its lane's abort).
  sess_cfg_t abort_cfg;

  always_comb begin : abort_pass
    abort_cfg      = '0;
    abort_cfg.sess = 1'b1;
    abort_cfg.err  = ST_ABORTED;
  end

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  logic hand_fire;
  logic req_fire;
  logic rsp_fire;
  logic pass_end;

  assign hand_fire = (st_q == P_HAND) && pad_job_ready_i;
  assign req_fire  = req_valid_q && ctx_req_ready_i;
  assign rsp_fire  = ctx_rsp_valid_i && ctx_rsp_ready_o;
  // A part with no core pass ends when the framing unit is idle again; a part with a pass
  // ends with its squeeze status, held here.
  // (A part whose header check failed in the framing unit runs the empty pass there, so a
  // squeeze status may come for a part planned without a core pass.)
  assign sts_take  = sqz_sts_valid_i && own_q;
  assign pass_end  = sts_take || (cfg_q.nocore && eng_idle_i && (replay_q == '0));

  // CTRL.ABORT from the part's take to its end decision. While the part waits for the engine
  // or its restore request waits for the context store, the part is aborted before its pass
  // (the context store applies an abort that finds a restore request waiting to that request).
  // From the hand-over to the end of the pass it makes the part's end ST_ABORTED with a
  // release: the abort has reached the core and the context store's engine port in its cycle
  // (the engine keeps it from them only from the cycle after the end decision, commit_o), so
  // their state and save buffer are no longer the part's. A clear once asked for takes effect.
  logic ab_q;  // an abort came since the part was taken
  logic ab_any;  // that, or one now
  logic part_clear;  // the part is an OP_CLEAR
  logic end_fixed;  // the restore or clear response decided the part's end (status fail_q)

  assign part_clear = (job_q.opcode == OP_CLEAR);
  assign end_fixed = part_clear || (fail_q != ST_OK);
  assign ab_any = ab_q || abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : abort_reg
    if (!rst_ni) begin
      ab_q <= 1'b0;
    end else if (st_q == P_IDLE) begin
      ab_q <= 1'b0;
    end else if (abort_i && ((st_q == P_WAIT) || (st_q == P_REQ) || (st_q == P_HAND) ||
                             (st_q == P_RUN))) begin
      ab_q <= 1'b1;
    end
  end

  // The part is handed over as aborted: at the end of the wait, at the take of its restore
  // request, or while its restore runs (the context store then drops its response and words).
  // An abort in the hand-over cycle leaves the handed header as it is: the framing unit
  // applies that abort to the header it takes, and ab_q ends the part.
  logic ab_req;
  logic ab_rsp;

  assign ab_req = (st_q == P_REQ) && req_fire && ab_any && !part_clear;
  assign ab_rsp = abort_i && (st_q == P_RSP) && !part_clear;

  always_comb begin : next_state
    st_d = st_q;
    unique case (st_q)
      P_IDLE: begin
        if (job_valid_i && job_part) begin
          st_d = P_WAIT;
        end
      end
      // The jobs ahead of the part have left the engine, their statuses too.
      P_WAIT: begin
        if (eng_idle_i) begin
          st_d = (ab_any || !part_restore) ? P_HAND : P_REQ;
        end
      end
      P_REQ: begin
        if (req_fire) begin
          st_d = ab_req ? P_HAND : P_RSP;
        end
      end
      // An abort while the restore runs: the context store drops its response and words. A
      // clear's response always comes (the clear takes effect).
      P_RSP: begin
        if (rsp_fire || ab_rsp) begin
          st_d = P_HAND;
        end
      end
      // Parts that keep their status wait for the pass; the others are the framing unit's.
      P_HAND: begin
        if (hand_fire) begin
          st_d = own_q ? P_RUN : P_IDLE;
        end
      end
      // A part whose response decided its end has no request after its empty job.
      P_RUN: begin
        if (pass_end) begin
          st_d = end_fixed ? P_STS : P_CREQ;
        end
      end
      P_CREQ: begin
        if (req_fire) begin
          st_d = P_CRSP;
        end
      end
      P_CRSP: begin
        if (rsp_fire) begin
          st_d = P_STS;
        end
      end
      P_STS: begin
        if (sts_valid_o && sts_ready_i) begin
          st_d = P_IDLE;
        end
      end
      default: begin
        st_d = P_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_reg
    if (!rst_ni) begin
      st_q <= P_IDLE;
    end else begin
      st_q <= st_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Part registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : job_reg
    if (!rst_ni) begin
      job_q <= '0;
    end else if ((st_q == P_IDLE) && job_valid_i && job_part) begin
      job_q <= job_i;
    end
  end

  // Pass control: an INIT's at once; an UPDATE's or FINAL's from the restore response; a
  // failed restore, a clear and an unbuilt part run without a session.
  always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_reg
    if (!rst_ni) begin
      cfg_q  <= '0;
      own_q  <= 1'b0;
      hdr_q  <= '0;
      cnt_q  <= '0;
      fail_q <= ST_OK;
    end else if ((st_q == P_WAIT) && eng_idle_i) begin
      cfg_q          <= ab_any ? abort_cfg : init_cfg;
      own_q          <= (job_q.opcode == OP_INIT) && !ab_any;
      hdr_q          <= '0;
      hdr_q.state    <= CTX_ST_ABSORB;
      hdr_q.at_iv    <= 1'b1;
      hdr_q.mode     <= job_q.mode;
      hdr_q.no_cust  <= mode_has_cust(job_q.mode) && !init_prefix;
      hdr_q.keyed    <= init_keyed;
      hdr_q.key_slot <= init_keyed ? job_q.key_slot : '0;
      cnt_q          <= init_hmac ? CTX_CNT_W'(mode_block_bytes(job_q.mode)) : '0;
      fail_q         <= ST_OK;
    end else if (ab_req || ab_rsp) begin
      cfg_q <= abort_cfg;
      own_q <= 1'b0;
    end else if ((st_q == P_RSP) && rsp_fire) begin
      // A clear has taken effect, and a failed restore has opened no part (the context store
      // has emptied the slot where the check says so): their end is decided, and they keep
      // their status (ST_OK, or the check's) whatever their empty job in the framing unit
      // reports.
      own_q <= 1'b1;
      if (job_q.opcode == OP_CLEAR) begin
        cfg_q <= '0;
      end else begin
        cfg_q  <= rsp_cfg;
        hdr_q  <= ctx_rsp_i.hdr;
        cnt_q  <= ctx_rsp_i.byte_cnt;
        fail_q <= ctx_rsp_i.status;
      end
    end
  end

  // The length base's registered parts, loaded with cnt_q from a restore response (an INIT, an
  // aborted part and a clear hand over a zero base).
  always_ff @(posedge clk_i or negedge rst_ni) begin : base_reg
    if (!rst_ni) begin
      base_en_q   <= 1'b0;
      base_lo_q   <= '0;
      base_zero_q <= '0;
    end else if (((st_q == P_WAIT) && eng_idle_i) || ab_req || ab_rsp) begin
      base_en_q <= 1'b0;
    end else if ((st_q == P_RSP) && rsp_fire) begin
      base_en_q <= (job_q.opcode != OP_CLEAR);
      base_lo_q <= {1'b0, ctx_rsp_i.byte_cnt[CTX_OFF_W-1:0]} - {1'b0, ctx_rsp_i.hdr.part_bytes};
      for (int unsigned k = 0; k < BASE_CHUNKS - 1; k++) begin
        base_zero_q[k] <= (ctx_rsp_i.byte_cnt[CTX_OFF_W+k*BASE_CHUNK_W+:BASE_CHUNK_W] == '0);
      end
    end
  end

  // Uncorrectable restore word of the part; tail bytes of the pass; words still to replay.
  always_ff @(posedge clk_i or negedge rst_ni) begin : pass_reg
    if (!rst_ni) begin
      ecc_q        <= 1'b0;
      tail_bytes_q <= '0;
      replay_q     <= '0;
    end else begin
      if (st_q == P_WAIT) begin
        ecc_q        <= 1'b0;
        tail_bytes_q <= '0;
        replay_q     <= '0;
      end else begin
        if (ctx_ecc_i) begin
          ecc_q <= 1'b1;
        end
        tail_bytes_q <= tail_bytes_d;
        // An abort ends the replay, except a beat offered and not taken, which the lane (its
        // job aborted, draining its stream) takes next.
        if (abort_i) begin
          replay_q <= (replay && part_valid_i && !pad_dat_ready_i) ? 5'd1 : 5'd0;
        end else if ((st_q == P_RSP) && rsp_fire && (ctx_rsp_i.status == ST_OK) &&
            (job_q.opcode != OP_CLEAR)) begin
          replay_q <= 5'((9'(ctx_rsp_i.hdr.part_bytes) + 9'd7) >> 3);
        end else if (replay && part_valid_i && pad_dat_ready_i) begin
          replay_q <= replay_q - 1'b1;
        end
      end
    end
  end

  // The core state stays the slot's from a commit until the core runs another pass. Any pass
  // command the core takes ends it, whoever sent it: the chain and tree sequencer drives the
  // core without this unit seeing its jobs. A pass taken in the commit's own cycle belongs to
  // another job, so the clear wins (the next part then restores its state from the slot).
  always_ff @(posedge clk_i or negedge rst_ni) begin : kept_reg
    if (!rst_ni) begin
      kept_q <= 1'b0;
    end else if (abort_i || core_cmd_fire_i) begin
      kept_q <= 1'b0;
    end else if ((st_q == P_CRSP) && rsp_fire && (req_q.op == CTX_OP_COMMIT)) begin
      kept_q <= 1'b1;
    end else if (((st_q == P_IDLE) && pad_job_valid_o && pad_job_ready_i) ||
                 (hand_fire && !cfg_q.nocore)) begin
      kept_q <= 1'b0;
    end
  end

  assign sess_ecc_o = ecc_q && (st_q == P_RUN);

  // ---------------------------------------------------------------------------------------------
  // Context store requests
  // ---------------------------------------------------------------------------------------------
  // The part's result: its lane status (the held squeeze status, or the framing unit's lane
  // status for a part with no core pass), ST_ABORTED after an abort up to this cycle, ST_ECC_CTX
  // after an uncorrectable restore word (the context store has emptied the slot), and the
  // response's status where that decided the end.
  always_comb begin : part_end
    end_st = sqz_sts_valid_i ? sqz_sts_i.status : pad_status_i;
    if (ab_any) begin
      end_st = ST_ABORTED;
    end
    if (ecc_q) begin
      end_st = ST_ECC_CTX;
    end
    if (end_fixed) begin
      end_st = fail_q;
    end
    // The bound key slot changed or was zeroized while a part after the OP_INIT ran: the
    // session ends and its slot is zeroized, so that no state derived from the key outlives it.
    if (((end_st == ST_KEY_CHANGED) || (end_st == ST_KEY_ZEROIZED)) && part_restore) begin
      end_op = CTX_OP_CLEAR;
    end else if (end_st != ST_OK) begin
      end_op = CTX_OP_RELEASE;
    end else if (part_out && !job_q.keep_ctx) begin
      end_op = CTX_OP_CLEAR;
    end else begin
      end_op = CTX_OP_COMMIT;
    end
  end

  // The end status and request, registered when the pass ends, with the squeeze unit's end
  // offset (the bytes of the present rate block written, 1 to the rate) of an output part.
  status_e end_st_q;
  logic    end_sqz_q;  // the part's status is the squeeze unit's, held

  always_ff @(posedge clk_i or negedge rst_ni) begin : end_reg
    if (!rst_ni) begin
      end_st_q  <= ST_OK;
      end_sqz_q <= 1'b0;
    end else if ((st_q == P_RUN) && pass_end) begin
      end_st_q  <= end_st;
      end_sqz_q <= sts_take;
    end
  end

  // The commit's byte count, cnt_q + msg_len, its carry split into chunks (hce_pad_sess_cnt):
  // the partial sums are registered while the header is handed over.
  logic [CTX_CNT_W-1:0] sum_cnt;

  hce_pad_sess_cnt u_cnt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(st_q == P_HAND),
      .cnt_i (cnt_q),
      .len_i (job_q.msg_len),
      .sum_o (sum_cnt)
  );

  // Request register: loaded as the state machine enters P_REQ (from the part's header) or
  // P_CREQ (from the pass's result in the cycle the pass ends, the tail bytes of that cycle
  // included), offered until taken.
  logic     req_load;
  ctx_req_t req_d;

  assign tail_bytes_d = pad_tail_valid_i ?
      (tail_bytes_q + (EKEEP_CNT_W + 5)'(pad_tail_i.keep)) : tail_bytes_q;
  assign req_load = ((st_q == P_WAIT) && (st_d == P_REQ)) || ((st_q == P_RUN) && (st_d == P_CREQ));

  always_comb begin : ctx_req
    req_d            = '0;
    req_d.slot       = job_q.ctx_slot;
    req_d.opcode     = job_q.opcode;
    req_d.mode       = job_q.mode;
    req_d.msg_len    = job_q.msg_len;
    req_d.state_kept = kept_q;
    if (st_q == P_WAIT) begin
      req_d.op = part_clear ? CTX_OP_CLEAR : CTX_OP_RESTORE;
    end else begin
      req_d.op             = end_op;
      req_d.state_wr       = !cfg_q.nocore;
      req_d.hdr            = hdr_q;
      req_d.hdr.state      = CTX_ST_ABSORB;
      req_d.hdr.at_iv      = hdr_q.at_iv && cfg_q.nocore;
      req_d.hdr.part_bytes = CTX_OFF_W'(tail_bytes_d);
      req_d.byte_cnt       = sum_cnt;
      // An output part kept with FLAG_KEEP_CTX: the state after its last output block and
      // the position in that block; no partial block.
      if (part_out) begin
        req_d.hdr.state      = CTX_ST_SQUEEZE;
        req_d.hdr.part_bytes = '0;
        req_d.hdr.sqz_off    = CTX_OFF_W'(sqz_pos_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : req_valid_reg
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (ctx_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : req_reg
    if (!rst_ni) begin
      req_q <= '0;
    end else if (req_load) begin
      req_q <= req_d;
    end
  end

  assign ctx_req_valid_o = req_valid_q;
  assign ctx_req_o       = req_q;

  assign ctx_rsp_ready_o = (st_q == P_RSP) || (st_q == P_CRSP);

  // ---------------------------------------------------------------------------------------------
  // Lane 0 stream: the partial block first, without its last flag (the message's last beat
  // ends the stream)
  // ---------------------------------------------------------------------------------------------
  // The bridge's beats belong to the headers in order: a beat is shown to the framing unit only
  // once its header has been handed over (headers handed against last beats passed), so that
  // a beat of a waiting part is never offered and then withdrawn.
  logic [2:0] hand_cnt_q;
  logic [2:0] last_cnt_q;
  logic       strm_own;

  // The replay is offered once the header is handed over, never before (an abort in P_HAND
  // would otherwise withdraw it). A partial-block word with no replay to take it (one the
  // context store held at an abort) is taken and dropped.
  logic       part_sink;

  assign replay    = (replay_q != '0) && (st_q != P_HAND);
  assign part_sink = (replay_q == '0) && (st_q != P_RSP);
  assign strm_own = (hand_cnt_q != last_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : strm_reg
    if (!rst_ni) begin
      hand_cnt_q <= '0;
      last_cnt_q <= '0;
    end else begin
      // (A lone lane-1 header of a pair has its stream on lane 1.)
      if (((st_q == P_IDLE) && pad_job_valid_o && pad_job_ready_i &&
           !(job_i.paired && job_i.lane)) || hand_fire) begin
        hand_cnt_q <= hand_cnt_q + 1'b1;
      end
      if (!replay && dat_valid_i && pad_dat_ready_i && strm_own && dat_i.last) begin
        last_cnt_q <= last_cnt_q + 1'b1;
      end
    end
  end

  always_comb begin : lane0_stream
    if (replay) begin
      pad_dat_valid_o = part_valid_i;
      pad_dat_o       = part_i;
      pad_dat_o.last  = 1'b0;
      pad_dat_o.lane  = 1'b0;
      part_ready_o    = pad_dat_ready_i;
      dat_ready_o     = 1'b0;
    end else begin
      pad_dat_valid_o = dat_valid_i && strm_own;
      pad_dat_o       = dat_i;
      part_ready_o    = part_sink;
      dat_ready_o     = pad_dat_ready_i && strm_own;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Engine status: held from the squeeze unit while a part keeps its status; a part with no
  // core pass has none there and sends its own
  // ---------------------------------------------------------------------------------------------
  always_comb begin : status_port
    sts_valid_o     = sqz_sts_valid_i;
    sts_o           = sqz_sts_i;
    sqz_sts_ready_o = sts_ready_i;
    if (own_q && (st_q != P_IDLE) && (st_q != P_WAIT)) begin
      sts_valid_o     = 1'b0;
      sqz_sts_ready_o = 1'b0;
      if (st_q == P_STS) begin
        sts_valid_o     = end_sqz_q ? sqz_sts_valid_i : 1'b1;
        sqz_sts_ready_o = end_sqz_q && sts_ready_i;
        if (!end_sqz_q) begin
          sts_o           = '0;
          sts_o.core      = job_q.core;
          sts_o.id        = job_q.id;
          sts_o.lane      = 1'b0;
          sts_o.out_bytes = '0;
        end
        sts_o.status = end_st_q;
      end
    end
  end

  assign idle_o   = (st_q == P_IDLE);
  assign commit_o = (st_q == P_CREQ) || (st_q == P_CRSP);

  logic unused_sess;

  assign unused_sess = ^{pad_tail_i.data, pad_tail_i.last, pad_tail_i.poison, pad_tail_i.lane};

endmodule

`default_nettype wire
