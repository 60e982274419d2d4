// RAS unit: the scrubbers of the engine-clock RAMs (context store, key store, node stacks).
//
// Function: SCRUB_CTRL's ENABLE bits of these RAMs cross to eclk through hce_sync_2ff (each
// bit a level of its own); the 16-bit INTERVAL crosses through hce_cdc_hold, sent again at
// every round trip, so its eclk register always holds a whole value and takes a new one within
// two round trips, also after an engine-domain reset (the stated pass time counts from the
// register's update). One
// hce_ras_scrub sequencer per RAM (one per core's node stack) walks the words; the RAM's port
// grants a request only in a cycle no job transfer asks for (the RAM owner's rule), reads the
// word, reports it and writes a corrected word back. Each sequencer's pass pulse returns to
// aclk through hce_pulse_sync (one per RAM; the node stacks' passes are ORed, PASS[STACK]
// meaning a pass of any core's stack).
// Latency: ENABLE reaches the sequencers 3 to 4 eclk cycles after it changes in aclk, INTERVAL
// at most two round trips of hce_cdc_hold (about 20 aclk cycles); a pass pulse reaches aclk 2 to 3
// aclk cycles after it happens.
// Handshakes: per RAM, req/gnt as valid/ready (request held with a stable address until the
// grant; a RAM's ready may be high without a request, and counts only with one).

`default_nettype none

module hce_ras_escrub #(
    parameter int unsigned NumCtx = 64,  // context slots
    parameter int unsigned NumKeys = 16,  // key slots
    parameter int unsigned NumCores = 4,  // node stacks
    // Derived: RAM words of the context store and the key store.
    localparam int unsigned CtxDepth = NumCtx * hce_pkg::CTX_SLOT_WORDS,
    localparam int unsigned KeyDepth = NumKeys * hce_pkg::KEY_SLOT_WORDS
) (
    // Bus domain: SCRUB_CTRL and SCRUB_STATUS.PASS of the three RAMs
    input wire logic aclk_i,
    input wire logic arst_ni,
    input wire logic [2:0] a_enable_i,  // CTX, KEY, STACK
    input wire logic [15:0] a_interval_i,  // INTERVAL
    output logic [2:0] a_pass_o,  // pulses, same order
    // Engine domain
    input wire logic eclk_i,
    input wire logic erst_ni,
    output logic e_ctx_req_o,  // context store
    output logic [hce_pkg::CTX_ADDR_W-1:0] e_ctx_addr_o,  // {slot, word}
    input wire logic e_ctx_gnt_i,
    input wire logic e_ctx_held_i,  // the presented word's slot is held by an engine
    output logic e_key_req_o,  // key store
    output logic [hce_pkg::KEY_ADDR_W-1:0] e_key_addr_o,  // {slot, word}
    input wire logic e_key_gnt_i,
    output logic [NumCores-1:0] e_stk_req_o,  // node stacks
    output logic [NumCores-1:0][hce_pkg::STK_ADDR_W-1:0] e_stk_addr_o,
    input wire logic [NumCores-1:0] e_stk_gnt_i
);

  import hce_pkg::*;

  localparam int unsigned CtxAddrW = $clog2(CtxDepth);
  localparam int unsigned KeyAddrW = $clog2(KeyDepth);
  localparam int unsigned CtxSlotW = CtxAddrW - CTX_WORD_IDX_W;

  if (NumCtx < 1 || (NumCtx & (NumCtx - 1)) != 0) begin : gen_ctx_check
    $error("hce_ras_escrub: NumCtx must be a power of two, got %0d", NumCtx);
  end
  if (NumKeys < 1 || NumKeys > MAX_KEYS || (NumKeys & (NumKeys - 1)) != 0) begin : gen_keys_check
    $error(
        "hce_ras_escrub: NumKeys must be a power of two of 1 to %0d, got %0d", MAX_KEYS, NumKeys
    );
  end
  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_cores_check
    $error("hce_ras_escrub: NumCores must be 1 to %0d, got %0d", MAX_CORES, NumCores);
  end

  // ---------------------------------------------------------------------------------------------
  // SCRUB_CTRL into eclk
  // ---------------------------------------------------------------------------------------------
  logic [ 2:0] e_enable;
  logic [15:0] e_interval_q;  // the crossing's destination register

  hce_sync_2ff #(
      .Width(3)
  ) u_enable_sync (
      .clk_i (eclk_i),
      .rst_ni(erst_ni),
      .d_i   (a_enable_i),
      .q_o   (e_enable)
  );

  // Reset value 0: no walk until the first INTERVAL word has arrived.
  hce_cdc_hold #(
      .Width     (16),
      .ClearOnAck(1'b0)
  ) u_interval_hold (
      .src_clk_i  (aclk_i),
      .src_rst_ni (arst_ni),
      .src_valid_i(1'b1),
      .src_ready_o(),
      .src_data_i (a_interval_i),
      .src_ack_o  (),
      .dst_clk_i  (eclk_i),
      .dst_rst_ni (erst_ni),
      .dst_clr_i  (1'b0),
      .dst_valid_o(),
      .dst_data_o (e_interval_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Sequencers
  // ---------------------------------------------------------------------------------------------
  // Context store: the words a slot uses (0 to CTX_USED_WORDS - 1); the rest of each slot's
  // address stride holds the zero fill and is never read by a job.
  logic [CtxDepth-1:0] ctx_elig;
  logic [CtxAddrW-1:0] ctx_walk;
  logic                e_ctx_pass;

  // A word of a slot that an engine holds (a resident session) is not eligible: the store
  // reports it for the presented address, which is the walk pointer's word, so the sequencer
  // skips it (or leaves its request) instead of waiting for the engine to let the slot go.
  for (genvar w = 0; w < CtxDepth; w++) begin : gen_ctx_elig
    assign ctx_elig[w] = ((w % CTX_SLOT_WORDS) < CTX_USED_WORDS) && !e_ctx_held_i;
  end

  hce_ras_scrub #(
      .Depth(CtxDepth)
  ) u_ctx_scrub (
      .clk_i     (eclk_i),
      .rst_ni    (erst_ni),
      .enable_i  (e_enable[0]),
      .interval_i(e_interval_q),
      .elig_i    (ctx_elig),
      .req_o     (e_ctx_req_o),
      .addr_o    (ctx_walk),
      .gnt_i     (e_ctx_req_o && e_ctx_gnt_i),
      .pass_o    (e_ctx_pass)
  );

  assign e_ctx_addr_o = {CTX_W'(ctx_walk[CTX_WORD_IDX_W+:CtxSlotW]), ctx_walk[CTX_WORD_IDX_W-1:0]};

  // Key store: every word; the store itself gives the port to a scrub read only when no
  // operation or fetch uses it.
  logic [KeyAddrW-1:0] key_walk;
  logic                e_key_pass;

  hce_ras_scrub #(
      .Depth(KeyDepth)
  ) u_key_scrub (
      .clk_i     (eclk_i),
      .rst_ni    (erst_ni),
      .enable_i  (e_enable[1]),
      .interval_i(e_interval_q),
      .elig_i    ('1),
      .req_o     (e_key_req_o),
      .addr_o    (key_walk),
      .gnt_i     (e_key_req_o && e_key_gnt_i),
      .pass_o    (e_key_pass)
  );

  assign e_key_addr_o = KEY_ADDR_W'(key_walk);

  // Node stacks: every word of each core's stack; the sequencer's stack decides which words
  // are live and grants only those (a dead word's request waits for the next tree job).
  logic [NumCores-1:0] e_stk_pass;

  for (genvar c = 0; c < NumCores; c++) begin : gen_stk
    hce_ras_scrub #(
        .Depth(STK_WORDS)
    ) u_stk_scrub (
        .clk_i     (eclk_i),
        .rst_ni    (erst_ni),
        .enable_i  (e_enable[2]),
        .interval_i(e_interval_q),
        .elig_i    ('1),
        .req_o     (e_stk_req_o[c]),
        .addr_o    (e_stk_addr_o[c]),
        .gnt_i     (e_stk_req_o[c] && e_stk_gnt_i[c]),
        .pass_o    (e_stk_pass[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Pass pulses back to aclk
  // ---------------------------------------------------------------------------------------------
  logic [2:0] e_pass;

  assign e_pass = {e_stk_pass != '0, e_key_pass, e_ctx_pass};

  for (genvar r = 0; r < 3; r++) begin : gen_pass_sync
    hce_pulse_sync u_pass_sync (
        .src_clk_i  (eclk_i),
        .src_rst_ni (erst_ni),
        .src_pulse_i(e_pass[r]),
        .dst_clk_i  (aclk_i),
        .dst_rst_ni (arst_ni),
        .dst_pulse_o(a_pass_o[r])
    );
  end

endmodule

`default_nettype wire
