// Key store operations (eclk): slot state flops, refusal checks, key word writes, the drain of a
// slot's users and the slot update, one operation at a time.
//
// Function: an operation captured from the intake (start_i, key_load_t) is checked (slot index,
// length, lock; the CSR path's BUSY and CSR_OFF refusals are made in aclk). A refused one and a
// LOCK go straight to their report. LOAD, LOAD_LOCK and ZEROIZE set the slot's closing bit (no
// new user from the next cycle; the users not yet released see their notice), wait until a key
// fetch already reading the slot has finished, write the eight words of the slot (ZEROIZE: the
// codeword of zero; LOAD: the key, bytes at and above the length zero), wait until no user or
// retiring register holds the slot (no job that used the key is left in the block, its record
// written) and no fetch of it is in flight, then update the slot state (load count + 1,
// closing 0) and offer the done report (done_valid_o until done_ready_i).
// wipe_i (a reset of the bus domain) clears every slot and ends the operation unreported.
// Latency: LOCK or a refusal 3 cycles to the report; ZEROIZE and LOAD of a slot with no user
// 12 cycles plus the wait for a fetch in progress (at most 12).
// Handshakes: start_i is taken only while idle_o; done_valid_o/done_ready_i valid/ready; the RAM
// writes are never refused (the port arbiter gives them priority after the zero fill).

`default_nettype none

module hce_keys_op #(
    parameter int unsigned NumKeys   = 16,  // key slots, 1 to 16
    parameter int unsigned NumUsers  = 12,  // user and retiring registers of every engine
    parameter int unsigned NumQueues = 8    // queues: policy bits of absent queues stored as 0
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset
    // Operation from the intake crossing, held in the crossing's destination register
    input wire logic start_i,  // start the operation in op_i
    input wire logic wipe_i,  // bus-domain reset: clear every slot, end the operation
    input wire hce_pkg::key_load_t op_i,  // stable from start_i until op_clr_o
    output logic op_clr_o,  // zero the crossing's register: the operation has ended
    output logic idle_o,
    output logic drain_o,  // waiting for the slot's users to end
    // Slot state, read by the key requests and the CSR bit maps
    output hce_pkg::key_meta_t [NumKeys-1:0] meta_o,
    // RAM writes
    output logic wr_en_o,
    output logic [hce_pkg::KEY_ADDR_W-1:0] wr_addr_o,
    output logic [hce_pkg::KEY_WORD_W-1:0] wr_data_o,
    // Key fetch in progress (checked, reading, or answering) and its slot
    input wire logic fetch_busy_i,
    input wire logic [hce_pkg::KEY_SLOT_W-1:0] fetch_slot_i,
    // User and retiring registers of the engines (a job that holds or held a key and has no
    // record yet)
    input wire logic [NumUsers-1:0] user_valid_i,
    input wire logic [NumUsers-1:0][hce_pkg::KEY_SLOT_W-1:0] user_slot_i,
    // Done report to aclk, through the report crossing
    output logic done_valid_o,
    input wire logic done_ready_i,
    output hce_pkg::key_done_t done_o
);

  import hce_pkg::*;

  if (NumKeys < 1 || NumKeys > MAX_KEYS) begin : gen_keys_check
    $error("hce_keys_op: NumKeys must be 1 to 16");
  end
  if (NumUsers < 1 || NumUsers > 4 * MAX_CORES) begin : gen_users_check
    $error("hce_keys_op: NumUsers must be 1 to %0d, got %0d", 4 * MAX_CORES, NumUsers);
  end
  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_queues_check
    $error("hce_keys_op: NumQueues must be 1 to 8");
  end

  localparam int unsigned WCNT_W = KEY_WORD_IDX_W + 1;
  localparam logic [WCNT_W-1:0] LAST_WORD = WCNT_W'(KEY_SLOT_WORDS - 1);
  localparam logic [KEY_LEN_W-1:0] MAX_LEN = KEY_LEN_W'(KEY_MAX_BYTES);
  localparam logic [MAX_QUEUES-1:0] QUEUE_MASK = MAX_QUEUES'((1 << NumQueues) - 1);

  // Operation states.
  typedef enum logic [2:0] {
    KO_IDLE   = 3'd0,  // waiting for an operation
    KO_CHECK  = 3'd1,  // refusal checks registered
    KO_WAIT   = 3'd2,  // slot closing: a fetch reading it finishes first
    KO_WRITE  = 3'd3,  // eight word writes: zero, or the new key
    KO_DRAIN  = 3'd4,  // waiting until no user holds the slot
    KO_UPDATE = 3'd5,  // slot state written
    KO_DONE   = 3'd6   // done report sent, operation register cleared
  } op_state_e;

  op_state_e                   op_state_q;
  op_state_e                   op_state_d;
  key_refuse_e                 op_reason_q;
  key_refuse_e                 op_reason_d;
  logic        [   WCNT_W-1:0] op_word_q;
  logic        [   WCNT_W-1:0] op_word_d;
  key_meta_t   [  NumKeys-1:0] meta_q;
  key_meta_t                   op_meta;  // state of the operation's slot
  logic                        op_slot_ok;  // slot index below NumKeys
  logic                        op_load;  // LOAD or LOAD_LOCK
  logic                        op_users;  // a user register or a fetch holds the slot
  logic                        op_fetching;  // a fetch of the slot is checked or reading
  logic        [KEY_LEN_W-1:0] op_len;  // length stored: zero for ZEROIZE
  logic        [    KEY_W-1:0] op_key_masked;

  assign op_slot_ok = (32'(op_i.slot) < NumKeys);
  assign op_meta = op_slot_ok ? meta_q[op_i.slot] : '0;
  assign op_load = (op_i.op == KEY_OP_LOAD) || (op_i.op == KEY_OP_LOAD_LOCK);
  assign op_fetching = fetch_busy_i && (fetch_slot_i == op_i.slot);
  assign op_len = op_load ? op_i.len : '0;

  // Of the slot state, the operation checks the lock only.
  logic unused_op_meta;
  assign unused_op_meta = ^{op_meta.gen, op_meta.policy, op_meta.len, op_meta.closing,
                            op_meta.valid};

  // The users of the slot: a compare of the NumUsers registers, never a search.
  always_comb begin
    op_users = op_fetching;
    for (int unsigned e = 0; e < NumUsers; e++) begin
      if (user_valid_i[e] && (user_slot_i[e] == op_i.slot)) begin
        op_users = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Refusal checks, in the specification's order (the CSR path's own are made in aclk)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    op_reason_d = KEY_REF_NONE;
    if (!op_slot_ok) begin
      op_reason_d = KEY_REF_SLOT;
    end else if (op_load && (op_i.len > MAX_LEN)) begin
      op_reason_d = KEY_REF_LENGTH;
    end else if (op_load && op_meta.locked) begin
      op_reason_d = KEY_REF_LOCKED;
    end else if ((op_i.op == KEY_OP_ZEROIZE) && op_meta.locked && op_i.from_csr) begin
      op_reason_d = KEY_REF_LOCKED;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    op_state_d = op_state_q;
    unique case (op_state_q)
      KO_IDLE: begin
        if (start_i) begin
          op_state_d = KO_CHECK;
        end
      end
      KO_CHECK: begin
        if ((op_reason_d != KEY_REF_NONE) || (op_i.op == KEY_OP_LOCK)) begin
          op_state_d = (op_reason_d != KEY_REF_NONE) ? KO_DONE : KO_UPDATE;
        end else begin
          op_state_d = KO_WAIT;
        end
      end
      KO_WAIT: begin
        if (!op_fetching) begin
          op_state_d = KO_WRITE;
        end
      end
      KO_WRITE: begin
        if (op_word_q == LAST_WORD) begin
          op_state_d = KO_DRAIN;
        end
      end
      KO_DRAIN: begin
        if (!op_users) begin
          op_state_d = KO_UPDATE;
        end
      end
      KO_UPDATE: begin
        op_state_d = KO_DONE;
      end
      KO_DONE: begin
        if (done_ready_i) begin
          op_state_d = KO_IDLE;
        end
      end
      default: begin
        op_state_d = KO_IDLE;
      end
    endcase
  end

  // Word counter of the writes.
  always_comb begin
    op_word_d = '0;
    if (op_state_q == KO_WRITE) begin
      op_word_d = op_word_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RAM writes: word w of the slot, the key's bytes at and above its length zero
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < KEY_W / 8; b++) begin
      op_key_masked[8*b+:8] = (KEY_LEN_W'(b) < op_len) ? op_i.key[8*b+:8] : 8'h00;
    end
  end

  assign wr_en_o   = (op_state_q == KO_WRITE);
  assign wr_addr_o = {op_i.slot, op_word_q[KEY_WORD_IDX_W-1:0]};
  assign wr_data_o = op_key_masked[KEY_WORD_W*op_word_q[KEY_WORD_IDX_W-1:0]+:KEY_WORD_W];

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_state_q  <= KO_IDLE;
      op_reason_q <= KEY_REF_NONE;
      op_word_q   <= '0;
    end else begin
      // A report already offered is sent even at a wipe, so the report crossing's valid is held
      // until taken; the intake, reset or waiting for the zero fill, discards it.
      op_state_q <= (wipe_i && (op_state_q != KO_DONE)) ? KO_IDLE : op_state_d;
      op_word_q  <= wipe_i ? '0 : op_word_d;
      if (op_state_q == KO_CHECK) begin
        op_reason_q <= op_reason_d;
      end
    end
  end

  // The operation is held in the crossing's destination register (op_i), which a new operation
  // loads only while this unit is idle (the intake sends the next one after this one's report);
  // it holds a key during a LOAD and is zeroed when the report is taken or the slots are wiped.
  assign op_clr_o = ((op_state_q == KO_DONE) && done_ready_i) || wipe_i;

  // The done report, offered until the report crossing takes it (it is idle except just after a
  // reset of the bus domain alone).
  always_comb begin
    done_o          = '0;
    done_o.from_csr = op_i.from_csr;
    done_o.op       = op_i.op;
    done_o.slot     = op_i.slot;
    done_o.reason   = op_reason_q;
  end

  assign done_valid_o = (op_state_q == KO_DONE);

  // Slot state: closing from the check to the update; the update writes the new state.
  for (genvar s = 0; s < NumKeys; s++) begin : gen_meta
    localparam logic [KEY_SLOT_W-1:0] SlotIdx = KEY_SLOT_W'(s);
    logic this_slot;

    assign this_slot = op_slot_ok && (op_i.slot == SlotIdx);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q[s] <= '0;
      end else if (wipe_i) begin
        meta_q[s]     <= '0;
        meta_q[s].gen <= meta_q[s].gen + 1'b1;
      end else if (this_slot && (op_state_q == KO_CHECK) && (op_reason_d == KEY_REF_NONE) &&
                   (op_i.op != KEY_OP_LOCK)) begin
        meta_q[s].closing <= 1'b1;
      end else if (this_slot && (op_state_q == KO_UPDATE)) begin
        meta_q[s].closing <= 1'b0;
        if (op_i.op == KEY_OP_LOCK) begin
          meta_q[s].locked <= 1'b1;
        end else begin
          meta_q[s].gen    <= meta_q[s].gen + 1'b1;
          meta_q[s].valid  <= op_load;
          meta_q[s].len    <= op_len;
          meta_q[s].policy <= '0;
          meta_q[s].locked <= meta_q[s].locked || (op_i.op == KEY_OP_LOAD_LOCK);
          if (op_load) begin
            meta_q[s].policy.queues <= op_i.policy.queues & QUEUE_MASK;
            meta_q[s].policy.kmac   <= op_i.policy.kmac;
            meta_q[s].policy.hmac   <= op_i.policy.hmac;
          end
        end
      end
    end
  end

  assign meta_o  = meta_q;
  assign idle_o  = (op_state_q == KO_IDLE);
  assign drain_o = (op_state_q == KO_DRAIN);

endmodule

`default_nettype wire
