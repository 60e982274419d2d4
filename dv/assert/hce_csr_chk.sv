// CSR block checker, bound to hce_csr.
//
// Function: AXI4-Lite subordinate rules on hce_csr's port: valid/ready rules on all five
// channels (through hce_hs_chk), a response only for an accepted request (B after both AW and
// W, R after AR), at most one transaction outstanding per direction, OKAY or SLVERR responses
// (a refused read returns 0), a bounded time from request to response (no
// deadlock whatever the order of AW and W), one-cycle command pulses, one-hot across queues
// and one command per write, and every SQ_TAIL doorbell in the queue configuration by the time
// its B response is valid.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_csr_chk #(
    parameter int unsigned NumQueues = 8,
    parameter int unsigned AddrWidth = 12,
    parameter int unsigned MaxWait   = 8    // cycles from a complete request to its response
) (
    input wire logic                                        clk_i,
    input wire logic                                        rst_ni,
    input wire logic                                        awvalid_i,
    input wire logic                                        awready_i,
    input wire logic                        [AddrWidth-1:0] awaddr_i,
    input wire logic                        [          2:0] awprot_i,
    input wire logic                                        wvalid_i,
    input wire logic                                        wready_i,
    input wire logic                        [         31:0] wdata_i,
    input wire logic                        [          3:0] wstrb_i,
    input wire logic                                        bvalid_i,
    input wire logic                                        bready_i,
    input wire logic                        [          1:0] bresp_i,
    input wire logic                                        arvalid_i,
    input wire logic                                        arready_i,
    input wire logic                        [AddrWidth-1:0] araddr_i,
    input wire logic                        [          2:0] arprot_i,
    input wire logic                                        rvalid_i,
    input wire logic                                        rready_i,
    input wire logic                        [         31:0] rdata_i,
    input wire logic                        [          1:0] rresp_i,
    input wire hce_csr_pkg::csr_queue_cfg_t [NumQueues-1:0] cfg_i,
    input wire hce_csr_pkg::csr_queue_cmd_t [NumQueues-1:0] cmd_i,
    input wire logic                                        abort_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Armed at a clock edge inside the first reset: the simulator's random initial values can
  // give clock edges before it with rst_ni high and the state at random values.
  // The initial value is the point: no reset can be trusted before the first one.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    if (!rst_ni) chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  // ---------------------------------------------------------------------------------------------
  // Channel handshakes (the manager's channels check the environment)
  // ---------------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width(AddrWidth + 3)
  ) u_aw_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(awvalid_i),
      .ready_i(awready_i),
      .data_i ({awaddr_i, awprot_i})
  );

  hce_hs_chk #(
      .Width(36)
  ) u_w_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(wvalid_i),
      .ready_i(wready_i),
      .data_i ({wdata_i, wstrb_i})
  );

  hce_hs_chk #(
      .Width(2)
  ) u_b_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(bvalid_i),
      .ready_i(bready_i),
      .data_i (bresp_i)
  );

  hce_hs_chk #(
      .Width(AddrWidth + 3)
  ) u_ar_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(arvalid_i),
      .ready_i(arready_i),
      .data_i ({araddr_i, arprot_i})
  );

  hce_hs_chk #(
      .Width(34)
  ) u_r_hs (
      .clk_i  (clk_i),
      .rst_ni (!chk_off),
      .valid_i(rvalid_i),
      .ready_i(rready_i),
      .data_i ({rdata_i, rresp_i})
  );

  // Responses are OKAY or SLVERR; a refused read returns 0.
  a_bresp_okay :
  assert property (@(posedge clk_i) disable iff (chk_off)
      bvalid_i |-> bresp_i inside {RESP_OKAY, RESP_SLVERR})
  else $error("BRESP neither OKAY nor SLVERR");
  a_rresp_okay :
  assert property (@(posedge clk_i) disable iff (chk_off)
      rvalid_i |-> rresp_i inside {RESP_OKAY, RESP_SLVERR})
  else $error("RRESP neither OKAY nor SLVERR");
  a_refused_read_zero :
  assert property (@(posedge clk_i) disable iff (chk_off)
      rvalid_i && (rresp_i == RESP_SLVERR) |-> rdata_i == '0)
  else $error("a refused read returned data other than 0");

  // ---------------------------------------------------------------------------------------------
  // Requests outstanding: AW, W and AR accepted and not yet answered
  // ---------------------------------------------------------------------------------------------
  logic [2:0] aw_open_q;
  logic [2:0] w_open_q;
  logic [2:0] ar_open_q;
  logic       aw_take;
  logic       w_take;
  logic       b_take;
  logic       ar_take;
  logic       r_take;

  assign aw_take = awvalid_i && awready_i;
  assign w_take  = wvalid_i && wready_i;
  assign b_take  = bvalid_i && bready_i;
  assign ar_take = arvalid_i && arready_i;
  assign r_take  = rvalid_i && rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : open_count
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 3'(aw_take) - 3'(b_take);
      w_open_q  <= w_open_q + 3'(w_take) - 3'(b_take);
      ar_open_q <= ar_open_q + 3'(ar_take) - 3'(r_take);
    end
  end

  a_b_after_aw_w :
  assert property (@(posedge clk_i) disable iff (chk_off)
    bvalid_i |-> (aw_open_q != '0) && (w_open_q != '0))
  else $error("B without an accepted AW and W");
  a_r_after_ar :
  assert property (@(posedge clk_i) disable iff (chk_off) rvalid_i |-> ar_open_q != '0)
  else $error("R without an accepted AR");
  a_one_write :
  assert property (@(posedge clk_i) disable iff (chk_off) (aw_open_q <= 3'd1) && (w_open_q <= 3'd1))
  else $error("more than one write outstanding");
  a_one_read :
  assert property (@(posedge clk_i) disable iff (chk_off) ar_open_q <= 3'd1)
  else $error("more than one read outstanding");

  // ---------------------------------------------------------------------------------------------
  // Bounded response time (no deadlock): a complete request is answered within MaxWait cycles
  // ---------------------------------------------------------------------------------------------
  logic [7:0] wr_wait_q;
  logic [7:0] rd_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : wait_count
    if (!rst_ni) begin
      wr_wait_q <= '0;
      rd_wait_q <= '0;
    end else begin
      wr_wait_q <= ((aw_open_q != '0) && (w_open_q != '0) && !bvalid_i) ? wr_wait_q + 8'd1 : '0;
      rd_wait_q <= ((ar_open_q != '0) && !rvalid_i) ? rd_wait_q + 8'd1 : '0;
    end
  end

  a_wr_live :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(wr_wait_q) < MaxWait)
  else $error("write not answered: deadlock");
  a_rd_live :
  assert property (@(posedge clk_i) disable iff (chk_off) 32'(rd_wait_q) < MaxWait)
  else $error("read not answered: deadlock");

  // ---------------------------------------------------------------------------------------------
  // Command pulses: one cycle long, at most one queue per write
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] restart_vec;
  logic [NumQueues-1:0] head_we_vec;
  logic [NumQueues-1:0] cq_reset_vec;

  always_comb begin : cmd_vectors
    for (int unsigned q = 0; q < NumQueues; q++) begin
      restart_vec[q]  = cmd_i[q].restart;
      head_we_vec[q]  = cmd_i[q].sq_head_we;
      cq_reset_vec[q] = cmd_i[q].cq_reset;
    end
  end

  a_cq_reset_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(cq_reset_vec))
  else $error("completion ring reset on more than one queue");
  a_one_cmd :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(
      {restart_vec != '0, head_we_vec != '0, cq_reset_vec != '0, abort_i}
  ))
  else $error("one write gave more than one command pulse");
  a_head_we_pulse :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (head_we_vec != '0) |=> (head_we_vec == '0))
  else $error("SQ_HEAD write pulse longer than one cycle");
  a_cq_reset_pulse :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (cq_reset_vec != '0) |=> (cq_reset_vec == '0))
  else $error("completion ring reset pulse longer than one cycle");

  a_restart_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(restart_vec))
  else $error("RESTART pulse on more than one queue");
  a_head_we_1h :
  assert property (@(posedge clk_i) disable iff (chk_off) $onehot0(head_we_vec))
  else $error("SQ_HEAD write on more than one queue");
  a_restart_pulse :
  assert property (@(posedge clk_i) disable iff (chk_off)
    (restart_vec != '0) |=> (restart_vec == '0))
  else $error("RESTART longer than one cycle");
  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (chk_off) abort_i |=> !abort_i)
  else $error("ABORT longer than one cycle");

  // ---------------------------------------------------------------------------------------------
  // Doorbells: a full-word SQ_TAIL write of queue q is in the queue configuration by the time
  // its B response is valid
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] QUEUE_BASE = 12'h400;
  localparam logic [5:0] QOFF_SQ_TAIL = 6'h18;

  logic [ AddrWidth-1:0] db_addr_q;
  logic [          31:0] db_data_q;
  logic [           3:0] db_strb_q;
  logic                  b_first_q;  // B valid in the previous cycle
  logic [AddrWidth+11:0] db_addr_ext;  // zero-extended, so that the shift below is defined
  logic [          11:0] db_addr12;
  logic [           3:0] db_queue;
  logic                  db_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin : db_capture
    if (!rst_ni) begin
      b_first_q <= 1'b0;
    end else begin
      b_first_q <= bvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin : db_capture_data
    if (aw_take) begin
      db_addr_q <= awaddr_i;
    end
    if (w_take) begin
      db_data_q <= wdata_i;
      db_strb_q <= wstrb_i;
    end
  end

  assign db_addr_ext = {12'd0, db_addr_q};
  assign db_addr12 = db_addr_q[11:0];
  assign db_queue = db_addr12[9:6];
  assign db_hit    = ((db_addr_ext >> 12) == '0) && (db_addr12[11:10] == QUEUE_BASE[11:10]) &&
                     (db_addr12[5:0] == QOFF_SQ_TAIL) && (32'(db_queue) < NumQueues) &&
                     (db_strb_q[1:0] == 2'b11);

  for (genvar q = 0; q < NumQueues; q++) begin : gen_doorbell
    localparam logic [3:0] QIdx = 4'(q);

    a_doorbell :
    assert property (@(posedge clk_i) disable iff (chk_off)
      bvalid_i && !b_first_q && db_hit && (db_queue == QIdx) |->
      cfg_i[q].sq_tail == db_data_q[15:0])
    else $error("SQ_TAIL doorbell of queue %0d not in the queue configuration at B", q);
  end

  // The doorbell index is the low 16 bits of the write.
  logic unused_db;

  assign unused_db = ^{db_data_q[31:16], db_strb_q[3:2]};


  // Cover point (collected with --coverage-user): a CTRL.ABORT pulse.
  c_abort :
  cover property (@(posedge clk_i) disable iff (chk_off) abort_i);

endmodule

`default_nettype wire
