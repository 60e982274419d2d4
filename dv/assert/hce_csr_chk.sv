// CSR block checker, bound to hce_csr.
//
// Function: AXI4-Lite subordinate rules on hce_csr's port: valid/ready rules on all five
// channels (through hce_hs_chk), a response only for an accepted request (B after both AW and
// W, R after AR), at most one transaction outstanding per direction, OKAY responses, ready
// outputs known, a bounded time from request to response (no deadlock whatever the order of AW
// and W), and one-cycle command pulses, one-hot across queues.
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
    input wire hce_csr_pkg::csr_queue_cmd_t [NumQueues-1:0] cmd_i,
    input wire logic                                        abort_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // ---------------------------------------------------------------------------------------------
  // Channel handshakes (the manager's channels check the environment)
  // ---------------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width(AddrWidth + 3)
  ) u_aw_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(awvalid_i),
      .ready_i(awready_i),
      .data_i ({awaddr_i, awprot_i})
  );

  hce_hs_chk #(
      .Width(36)
  ) u_w_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wvalid_i),
      .ready_i(wready_i),
      .data_i ({wdata_i, wstrb_i})
  );

  hce_hs_chk #(
      .Width(2)
  ) u_b_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bvalid_i),
      .ready_i(bready_i),
      .data_i (bresp_i)
  );

  hce_hs_chk #(
      .Width(AddrWidth + 3)
  ) u_ar_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(arvalid_i),
      .ready_i(arready_i),
      .data_i ({araddr_i, arprot_i})
  );

  hce_hs_chk #(
      .Width(34)
  ) u_r_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rvalid_i),
      .ready_i(rready_i),
      .data_i ({rdata_i, rresp_i})
  );

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awready_i, wready_i, arready_i, bvalid_i, rvalid_i}
  ))
  else $error("AXI4-Lite ready or response valid unknown");
  a_bresp_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> bresp_i == RESP_OKAY)
  else $error("BRESP not OKAY");
  a_rresp_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> rresp_i == RESP_OKAY)
  else $error("RRESP not OKAY");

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid_i |-> (aw_open_q != '0) && (w_open_q != '0))
  else $error("B without an accepted AW and W");
  a_r_after_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> ar_open_q != '0)
  else $error("R without an accepted AR");
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aw_open_q <= 3'd1) && (w_open_q <= 3'd1))
  else $error("more than one write outstanding");
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_open_q <= 3'd1)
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_wait_q) < MaxWait)
  else $error("write not answered: deadlock");
  a_rd_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_wait_q) < MaxWait)
  else $error("read not answered: deadlock");

  // ---------------------------------------------------------------------------------------------
  // Command pulses: one cycle long, at most one queue per write
  // ---------------------------------------------------------------------------------------------
  logic [NumQueues-1:0] restart_vec;
  logic [NumQueues-1:0] head_we_vec;

  always_comb begin : cmd_vectors
    for (int unsigned q = 0; q < NumQueues; q++) begin
      restart_vec[q] = cmd_i[q].restart;
      head_we_vec[q] = cmd_i[q].sq_head_we;
    end
  end

  a_restart_1h :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(restart_vec))
  else $error("RESTART pulse on more than one queue");
  a_head_we_1h :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(head_we_vec))
  else $error("SQ_HEAD write on more than one queue");
  a_restart_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (restart_vec != '0) |=> (restart_vec == '0))
  else $error("RESTART longer than one cycle");
  a_abort_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !abort_i)
  else $error("ABORT longer than one cycle");

endmodule

`default_nettype wire
