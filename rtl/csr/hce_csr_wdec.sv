// Write decode of the CSR block: access rules, CFG_LOCK and the refusal of a write.
//
// Function: checks the write performed against its access rule (hce_csr_rule) and CFG_LOCK
// (CSR periphery specification, "Responses" and "Locks"): under CFG_LOCK.QCFG the ring bases,
// SIZE, SQ_HEAD, IRQ_COAL and COAL_CTRL refuse writes and a queue CTRL write is refused only
// if it tried to change HALT_ON_ERR or WEIGHT; under CFG_LOCK.RAS_INJ the RAS injection
// registers refuse writes; a key-range write is refused where the key range refuses it. A
// refused write answers SLVERR and writes nothing; a refused SIZE or ring-base write of a busy
// queue (from the queue registers) answers SLVERR too. Holds CFG_LOCK (write 1 to set, cleared
// only by the bus-domain reset). Gives the allowed write's target: the global block, an
// existing queue block, the key range or the counter range.
// Latency: combinational from the write to its refusal and targets; CFG_LOCK one cycle later.
// Handshakes: none.

`default_nettype none

module hce_csr_wdec #(
    parameter int unsigned NumQueues = 8,  // queue blocks present, 1 to 8
    parameter int unsigned NumCores  = 4   // BUSY counters present, 1 to 4
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // reset
    // Front end: the write performed
    input wire hce_csr_map_pkg::csr_wr_t wr_i,  // write
    // Register groups: refusals they decide from the raw write
    input wire logic key_refused_i,  // keys
    input wire logic [NumQueues-1:0] qctrl_locked_i,  // QCTRL
    input wire logic cfg_refused_i,  // ring
    // Refusal of the write (SLVERR) by cause, and CFG_LOCK
    output hce_csr_map_pkg::csr_refuse_t refuse_o,  // cause
    output logic [hce_csr_map_pkg::CFG_LOCK_W-1:0] cfg_lock_o,
    // Targets of the allowed write (pulses)
    output logic ok_o,  // any
    output logic glb_o,  // global
    output logic queue_o,  // queue
    output logic key_o,  // keys
    output logic perf_o  // perf
);

  import hce_pkg::*;
  import hce_csr_map_pkg::*;

  logic                  rule_decode;
  logic                  rule_prot;
  logic                  rule_key;
  logic                  rule_queue;
  logic                  rule_ras_inj;  // a RAS injection register (CFG_LOCK.RAS_INJ)
  logic                  rule_perf;
  logic                  locked;  // refused by CFG_LOCK or by the key path
  logic [           5:0] qoff;  // register offset inside the queue block
  logic [    QSEL_W-1:0] qsel;  // its queue
  logic [          31:0] ones;  // bits written with 1
  logic [CFG_LOCK_W-1:0] cfg_lock_q;  // CFG_LOCK: QCFG, KEY_CSR, RAS_INJ

  assign qsel = wr_i.addr[9:QUEUE_STRIDE_LOG2];
  assign qoff = {wr_i.addr[5:2], 2'b00};
  assign ones = strb_ones(wr_i.data, wr_i.strb);
  assign cfg_lock_o = cfg_lock_q;

  hce_csr_rule #(
      .NumQueues(NumQueues),
      .NumCores (NumCores)
  ) u_wr_rule (
      .addr_i   (wr_i.addr),
      .high_i   (wr_i.high),
      .write_i  (1'b1),
      .prot_i   (wr_i.prot),
      .decode_o (rule_decode),
      .prot_o   (rule_prot),
      .key_o    (rule_key),
      .ras_inj_o(rule_ras_inj),
      .queue_o  (rule_queue),
      .perf_o   (rule_perf)
  );

  // Queue configuration locked: ring bases, SIZE and SQ_HEAD refuse writes; QCTRL keeps
  // HALT_ON_ERR and WEIGHT and is refused only if it tried to change them.
  always_comb begin : lock_check
    locked = (rule_key && key_refused_i) || (rule_ras_inj && cfg_lock_q[CFG_LOCK_RAS_INJ]);
    if (rule_queue && cfg_lock_q[CFG_LOCK_QCFG]) begin
      unique case (qoff)
        QOFF_SQ_BASE_LO, QOFF_SQ_BASE_HI, QOFF_CQ_BASE_LO, QOFF_CQ_BASE_HI, QOFF_SIZE, QOFF_SQ_HEAD,
            QOFF_IRQ_COAL:
        locked = 1'b1;
        QOFF_CTRL: locked = |qctrl_locked_i;
        default: ;
      endcase
    end
    // COAL_CTRL is queue configuration too.
    if (!wr_i.high && (wr_i.addr[11:2] == ADDR_COAL_CTRL[11:2]) && cfg_lock_q[CFG_LOCK_QCFG]) begin
      locked = 1'b1;
    end
  end

  // Refusal causes in ERR_CAUSE priority: DECODE, then PROT, then LOCKED.
  always_comb begin : refuse_sel
    refuse_o.decode = wr_i.fire && rule_decode;
    refuse_o.prot   = wr_i.fire && !rule_decode && rule_prot;
    refuse_o.locked = wr_i.fire && !rule_decode && !rule_prot && (locked || cfg_refused_i);
  end

  // The key block refuses some of the writes that its rule allows, from this raw strobe; it is
  // apart from the targets below, which depend on the key block's refusal.
  assign key_o = wr_i.fire && rule_key && !rule_decode && !rule_prot;

  // Targets of the write that its rules allow.
  always_comb begin : target_decode
    ok_o = wr_i.fire && !rule_decode && !rule_prot && !locked;
    glb_o = ok_o && !wr_i.high && (wr_i.addr[11:8] == GLB_RANGE);
    queue_o = ok_o && !wr_i.high && (wr_i.addr[11:10] == ADDR_QUEUE_BASE[11:10]) &&
              (32'(qsel) < NumQueues);
    perf_o = ok_o && rule_perf;
  end

  // CFG_LOCK: write 1 to set; cleared only by the bus-domain reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_lock_regs
    if (!rst_ni) begin
      cfg_lock_q <= '0;
    end else if (glb_o && (wr_i.addr[9:2] == ADDR_CFG_LOCK[9:2])) begin
      cfg_lock_q <= cfg_lock_q | ones[CFG_LOCK_W-1:0];
    end
  end

  logic unused_wdec;

  assign unused_wdec = ^{ones[31:CFG_LOCK_W]};

endmodule

`default_nettype wire
