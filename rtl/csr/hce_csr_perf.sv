// Performance counters and PERF_CTRL (range 0x300 to 0x3FF of the CSR map).
//
// Function: registers the counter events of the dispatcher, the AXI4 manager ports, the queue
// manager's record reports and the engines' idle levels, and counts them in 48-bit saturating
// counters (hce_csr_perf_cnt) while PERF_CTRL.ENABLE is 1; PERF_CTRL.CLEAR clears them all.
// Counters: STALL_DISP, PAIR_ELIG, PAIRED, STALL_RD, STALL_WR, JOBS[q] and BUSY[c]; BYTES[q] is
// not built (its offsets are unmapped in hce_csr_rule). A read of a counter's LO word copies
// its bits 47:32 into the shadow register, which every HI word reads until the next LO read.
// CTX_MULTI and CTX_RESIDENT read the dispatcher's two 32-bit context affinity counters,
// which PERF_CTRL neither stops nor clears.
// Latency: an event counts 2 cycles after it (event register, counter register). The read
// view is combinational from the registers and the read offset; the CSR block registers it.
// Handshakes: none; wr_ctrl_i is the CSR block's write enable (one per transaction), rd_take_i
// marks the cycle in which a mapped read of this range is answered.

`default_nettype none

module hce_csr_perf #(
    parameter int unsigned NumQueues = 8,  // queues, 1 to 8
    parameter int unsigned NumCores  = 4   // cores, 1 to 4
) (
    input  wire logic                 clk_i,             // aclk
    input  wire logic                 rst_ni,            // aclk reset
    // PERF_CTRL write (performed, after the access rules)
    input  wire logic                 wr_ctrl_i,         // write enable
    input  wire logic [         31:0] wr_data_i,         // write data
    input  wire logic [          3:0] wr_strb_i,         // byte enables
    // Read of the range: byte offset bits 7:2, and the cycle it is answered
    input  wire logic [          7:2] rd_off_i,          // offset inside 0x300 to 0x3FF
    input  wire logic                 rd_take_i,         // mapped read answered this cycle
    output logic      [         31:0] rd_value_o,        // PERF_CTRL or a counter word
    // Events (levels sampled each cycle, or pulses)
    input  wire logic                 disp_stall_i,      // a checked job waits at the dispatcher
    input  wire logic [          1:0] disp_pair_elig_i,  // pairable jobs issued, 0 to 2
    input  wire logic [          1:0] disp_paired_i,     // jobs issued as a pair, 0 or 2
    input  wire logic [         31:0] disp_ctx_multi_i,  // affinity: multi-part jobs
    input  wire logic [         31:0] disp_ctx_res_i,    // ... on their resident core
    input  wire logic                 axi_rd_stall_i,    // ARVALID and not ARREADY
    input  wire logic                 axi_wr_stall_i,    // AWVALID or WVALID waiting
    input  wire logic [NumQueues-1:0] rec_done_i,        // record written, any status
    input  wire logic [ NumCores-1:0] core_busy_i        // engine not idle (synchronized)
);

  import hce_pkg::*;

  localparam int unsigned CNT_W = 48;  // counter bits
  localparam int unsigned HI_W = CNT_W - 32;  // bits 47:32, read through the HI word
  localparam int unsigned NumGlb = 5;  // STALL_DISP, PAIR_ELIG, PAIRED, STALL_RD, STALL_WR
  localparam int unsigned NumCnt = NumGlb + NumQueues + NumCores;
  localparam int unsigned CTRL_ENABLE_BIT = 0;  // PERF_CTRL.ENABLE
  localparam int unsigned CTRL_CLEAR_BIT = 1;  // PERF_CTRL.CLEAR (write 1, pulse)
  // Counter offsets (bits 7:3 of the byte offset; bit 2 selects HI).
  localparam logic [7:0] OFF_CTRL = 8'h00;
  localparam logic [7:0] OFF_CTX_MULTI = 8'h30;  // CTX_MULTI, the dispatcher's counter
  localparam logic [7:0] OFF_CTX_RES = 8'h38;  // CTX_RESIDENT
  localparam logic [1:0] OFF_QUEUE_SEL = 2'b01;  // 0x340 + 8q: JOBS[q]
  localparam logic [1:0] OFF_CORE_SEL = 2'b11;  // 0x3C0 + 8c: BUSY[c]
  localparam int unsigned IDX_JOBS = NumGlb;
  localparam int unsigned IDX_BUSY = NumGlb + NumQueues;

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_perf: NumQueues must be 1 to 8");
  end
  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_nc_check
    $error("hce_csr_perf: NumCores must be 1 to 4");
  end

  // ---------------------------------------------------------------------------------------------
  // PERF_CTRL
  // ---------------------------------------------------------------------------------------------
  logic enable_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : ctrl_regs
    if (!rst_ni) begin
      enable_q <= 1'b1;
      clear_q  <= 1'b0;
    end else begin
      if (wr_ctrl_i && wr_strb_i[0]) begin
        enable_q <= wr_data_i[CTRL_ENABLE_BIT];
      end
      clear_q <= wr_ctrl_i && wr_strb_i[0] && wr_data_i[CTRL_CLEAR_BIT];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Event registers: the sources are far apart, so every event is registered once here
  // ---------------------------------------------------------------------------------------------
  logic [NumCnt-1:0][1:0] inc_q;
  logic [NumCnt-1:0][1:0] inc_d;

  // The engines' synchronized idle levels leave reset low (not idle) and are valid only after
  // the synchronizer has filled: BUSY ignores them for BUSY_SETTLE cycles after the reset.
  localparam int unsigned BUSY_SETTLE = 3;
  logic [BUSY_SETTLE-1:0] busy_settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : settle_regs
    if (!rst_ni) begin
      busy_settle_q <= '0;
    end else begin
      busy_settle_q <= {busy_settle_q[BUSY_SETTLE-2:0], 1'b1};
    end
  end

  always_comb begin : inc_pack
    inc_d    = '0;
    inc_d[0] = {1'b0, disp_stall_i};
    inc_d[1] = disp_pair_elig_i;
    inc_d[2] = disp_paired_i;
    inc_d[3] = {1'b0, axi_rd_stall_i};
    inc_d[4] = {1'b0, axi_wr_stall_i};
    for (int unsigned q = 0; q < NumQueues; q++) begin
      inc_d[IDX_JOBS+q] = {1'b0, rec_done_i[q]};
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      inc_d[IDX_BUSY+c] = {1'b0, core_busy_i[c] && busy_settle_q[BUSY_SETTLE-1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : inc_regs
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCnt; i++) begin
        inc_q[i] <= enable_q ? inc_d[i] : 2'd0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------
  logic [NumCnt-1:0][CNT_W-1:0] cnt_value;

  for (genvar i = 0; i < NumCnt; i++) begin : gen_cnt
    hce_csr_perf_cnt #(
        .Width(CNT_W)
    ) u_cnt (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear_q),
        .inc_i  (inc_q[i]),
        .value_o(cnt_value[i])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Read view: counter select from the offset, LO word direct, HI word from the shadow
  // ---------------------------------------------------------------------------------------------
  logic [NumCnt-1:0] rd_sel;  // one-hot or zero
  logic [ CNT_W-1:0] rd_cnt;
  logic [  HI_W-1:0] shadow_q;
  logic              rd_is_ctrl;
  logic              rd_is_hi;
  logic [       7:0] rd_byte;

  assign rd_byte    = {rd_off_i, 2'b00};
  assign rd_is_ctrl = (rd_byte == OFF_CTRL);
  assign rd_is_hi   = rd_byte[2];

  always_comb begin : rd_decode
    rd_sel = '0;
    for (int unsigned g = 0; g < NumGlb; g++) begin
      rd_sel[g] = (rd_byte[7:3] == 5'(g + 1));  // 0x308 + 8g
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      rd_sel[IDX_JOBS+q] = (rd_byte[7:6] == OFF_QUEUE_SEL) && (rd_byte[5:3] == 3'(q));
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      rd_sel[IDX_BUSY+c] = (rd_byte[7:6] == OFF_CORE_SEL) && (rd_byte[5:3] == 3'(c));
    end
  end

  always_comb begin : rd_mux
    rd_cnt = '0;
    for (int unsigned i = 0; i < NumCnt; i++) begin
      rd_cnt |= rd_sel[i] ? cnt_value[i] : '0;
    end
  end

  // A LO read captures the HI bits of the same value, so LO then HI reads one count.
  always_ff @(posedge clk_i or negedge rst_ni) begin : shadow_regs
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (rd_take_i && !rd_is_hi && (rd_sel != '0)) begin
      shadow_q <= rd_cnt[CNT_W-1:32];
    end
  end

  always_comb begin : rd_value
    if (rd_is_ctrl) begin
      rd_value_o = 32'(enable_q);
    end else if (rd_byte == OFF_CTX_MULTI) begin
      rd_value_o = disp_ctx_multi_i;
    end else if (rd_byte == OFF_CTX_RES) begin
      rd_value_o = disp_ctx_res_i;
    end else if (rd_is_hi) begin
      rd_value_o = 32'(shadow_q);
    end else begin
      rd_value_o = rd_cnt[31:0];
    end
  end

  // PERF_CTRL has its fields in byte 0.
  logic unused_perf;

  assign unused_perf = ^{wr_data_i[31:2], wr_strb_i[3:1]};

endmodule

`default_nettype wire
