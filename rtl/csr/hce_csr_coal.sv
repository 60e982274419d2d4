// Interrupt coalescing per completion queue: COAL_CTRL, IRQ_COAL and the set of IRQ_STATUS.CQ.
//
// Function: holds COAL_CTRL.PRESCALE and each queue's IRQ_COAL (COUNT, TIMEOUT), a free-running
// tick of 2^PRESCALE aclk cycles, and per queue a count of pending records (FLAG_IRQ, ST_OK)
// and a timer in ticks from the first pending record. IRQ_STATUS.CQ[q] is set when the pending
// records reach COUNT (0 and 1: every record), when TIMEOUT is not 0 and the timer has seen
// TIMEOUT + 1 ticks (so at least TIMEOUT whole ticks have passed), or at once for a record with
// a status other than ST_OK. A set clears the pending count and stops the timer; a record in
// the cycle of a set belongs to that set.
// Latency: record report (rec_*_i) to set_o 0 cycles, so the queue manager's IRQ_STATUS is
// set at the next edge, as without coalescing; the count compare is between registers, so
// only an AND and an OR follow the report. A time-out sets set_o in the cycle of its tick.
// Handshakes: none; wr_*_i are the CSR block's register write enables (one per transaction),
// rec_*_i one-cycle pulses from the queue manager's record reports.

`default_nettype none

module hce_csr_coal #(
    parameter int unsigned NumQueues = 8  // completion queues, 1 to 8
) (
    input  wire logic                       clk_i,          // aclk
    input  wire logic                       rst_ni,         // aclk reset
    // Register writes (performed, after the access rules and locks)
    input  wire logic                       wr_ctrl_i,      // COAL_CTRL write
    input  wire logic [NumQueues-1:0]       wr_queue_i,     // IRQ_COAL write of queue q
    input  wire logic [         31:0]       wr_data_i,      // write data
    input  wire logic [          3:0]       wr_strb_i,      // byte enables
    // Register read views
    output logic      [         31:0]       ctrl_value_o,   // COAL_CTRL
    output logic      [NumQueues-1:0][31:0] queue_value_o,  // IRQ_COAL of queue q
    // Record reports from the queue manager (pulses)
    input  wire logic [NumQueues-1:0]       rec_irq_i,      // record with FLAG_IRQ and ST_OK
    input  wire logic [NumQueues-1:0]       rec_err_i,      // record with another status
    // IRQ_STATUS.CQ set (pulse) to the queue manager
    output logic      [NumQueues-1:0]       set_o
);

  import hce_pkg::*;

  localparam int unsigned PRESCALE_W = 4;  // COAL_CTRL.PRESCALE
  localparam logic [PRESCALE_W-1:0] PRESCALE_RESET = 4'd8;
  localparam int unsigned DIV_W = (1 << PRESCALE_W) - 1;  // tick divider, 2^15 cycles at most
  localparam int unsigned COUNT_W = 8;  // IRQ_COAL.COUNT, bits 7:0
  localparam int unsigned TIMEOUT_W = 16;  // IRQ_COAL.TIMEOUT, bits 31:16
  localparam int unsigned TIMEOUT_LSB = 16;
  localparam logic [COUNT_W-1:0] COUNT_RESET = 8'd1;
  localparam logic [COUNT_W-1:0] PEND_MAX = '1;
  localparam logic [COUNT_W-1:0] COUNT_ONE = 8'd1;

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_coal: NumQueues must be 1 to 8");
  end

  // ---------------------------------------------------------------------------------------------
  // COAL_CTRL and the tick: the divider runs free, so the first tick after a record comes at a
  // random phase; the timer therefore waits TIMEOUT + 1 ticks.
  // ---------------------------------------------------------------------------------------------
  logic [PRESCALE_W-1:0] prescale_q;
  logic [     DIV_W-1:0] div_q;
  logic [     DIV_W-1:0] div_mask;  // 2^PRESCALE - 1
  logic                  tick_q;

  always_comb begin : div_mask_dec
    div_mask = '0;
    for (int unsigned b = 0; b < DIV_W; b++) begin
      div_mask[b] = (b < 32'(prescale_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : tick_regs
    if (!rst_ni) begin
      prescale_q <= PRESCALE_RESET;
      div_q      <= '0;
      tick_q     <= 1'b0;
    end else begin
      if (wr_ctrl_i && wr_strb_i[0]) begin
        prescale_q <= wr_data_i[PRESCALE_W-1:0];
      end
      div_q  <= div_q + 1'b1;
      tick_q <= ((div_q & div_mask) == div_mask);
    end
  end

  assign ctrl_value_o = 32'(prescale_q);

  // ---------------------------------------------------------------------------------------------
  // Per queue: IRQ_COAL, pending count and timer
  // ---------------------------------------------------------------------------------------------
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic [  COUNT_W-1:0] count_q;  // IRQ_COAL.COUNT
    logic [TIMEOUT_W-1:0] timeout_q;  // IRQ_COAL.TIMEOUT
    logic [  COUNT_W-1:0] pend_q;  // pending records
    logic                 run_q;  // the timer runs: a record is pending
    logic [TIMEOUT_W-1:0] timer_q;  // ticks seen since the first pending record
    logic                 count_hit;
    logic                 time_hit;
    logic                 set_d;

    always_ff @(posedge clk_i or negedge rst_ni) begin : cfg_regs
      if (!rst_ni) begin
        count_q   <= COUNT_RESET;
        timeout_q <= '0;
      end else if (wr_queue_i[q]) begin
        if (wr_strb_i[0]) begin
          count_q <= wr_data_i[COUNT_W-1:0];
        end
        if (wr_strb_i[2]) begin
          timeout_q[7:0] <= wr_data_i[TIMEOUT_LSB+:8];
        end
        if (wr_strb_i[3]) begin
          timeout_q[15:8] <= wr_data_i[TIMEOUT_LSB+8+:8];
        end
      end
    end

    // This record reaches COUNT: pend_q + 1 >= COUNT, and COUNT of 0 or 1 means every record.
    assign count_hit = rec_irq_i[q] && ((count_q <= COUNT_ONE) ||
                                        (pend_q >= (count_q - COUNT_ONE)));
    // TIMEOUT + 1 ticks seen: the timer holds the ticks before this one.
    assign time_hit = run_q && tick_q && (timeout_q != '0) && (timer_q >= timeout_q);
    assign set_d = rec_err_i[q] || count_hit || time_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin : pend_regs
      if (!rst_ni) begin
        pend_q <= '0;
        run_q  <= 1'b0;
      end else begin
        if (set_d) begin
          pend_q <= '0;
          run_q  <= 1'b0;
        end else if (rec_irq_i[q]) begin
          pend_q <= (pend_q == PEND_MAX) ? PEND_MAX : pend_q + 1'b1;
          run_q  <= 1'b1;
        end
      end
    end

    // The timer restarts with the first pending record and counts ticks while one is pending.
    always_ff @(posedge clk_i or negedge rst_ni) begin : timer_regs
      if (!rst_ni) begin
        timer_q <= '0;
      end else if (rec_irq_i[q] && !run_q) begin
        timer_q <= '0;
      end else if (run_q && tick_q && (timer_q != '1)) begin
        timer_q <= timer_q + 1'b1;
      end
    end

    assign set_o[q] = set_d;
    assign queue_value_o[q] = {timeout_q, 8'd0, count_q};
  end

  // Bits 15:8 of IRQ_COAL hold no field.
  logic unused_coal;

  assign unused_coal = ^{wr_data_i[15:8], wr_strb_i[1]};

endmodule

`default_nettype wire
