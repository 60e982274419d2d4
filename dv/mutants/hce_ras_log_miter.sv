// Equivalence miter of the error log and its mutant c05 (make mutants, dv/mutants/mutants.tsv).
//
// Function: hce_ras_log and hce_ras_log_mutant (the same file with the row's faulty line,
// written by the mutants script) side by side on the same free inputs, from the same power-up
// state (every register and RAM word equal, values free), reset in the first cycle and free
// after it. Asserted in every later cycle, reset cycles included: every output equal (the
// claim), and the state that the induction needs: every register equal except the head
// record, which is equal whenever the head register is full. Formal proofs only
// (dv/mutants/ras_log_c05.sby: k-induction, and a cover of a loaded head record).
// Latency: none. Handshakes: none (every input free).

`default_nettype none

module hce_ras_log_miter #(
    parameter int unsigned ExtDropW = 4,  // drop count width, as Secure-boot (14 events)
    parameter bit RamMacro = 1'b1,  // as Secure-boot (behavioural RAM without the macro flow)
    // Derived: codeword width of one record
    localparam int unsigned CodeW = $bits(
        hce_pkg::ras_log_rec_t
    ) + hce_pkg::secded_check_bits(
        $bits(hce_pkg::ras_log_rec_t)
    )
) (
    input wire logic                                        clk_i,        // aclk
    input wire logic                                        rst_ni,       // reset, low in cycle 0
    input wire logic                                        ev_valid_i,   // an event this cycle
    input wire hce_pkg::ras_event_t                         ev_i,         // the event
    input wire logic                [hce_pkg::RAS_TS_W-1:0] time_i,       // RAS_TIME
    input wire logic                [         ExtDropW-1:0] ext_drops_i,  // source-FIFO drops
    input wire logic                                        pop_i,        // ERRLOG_POP
    input wire logic                                        clear_i,      // RAS_CTRL.LOG_CLEAR
    input wire logic                                        ovf_clr_i,    // OVERFLOW write 1
    input wire logic                                        inj_wr_i,     // write injection
    input wire logic                [            CodeW-1:0] inj_wmask_i,  // write flip mask
    input wire logic                                        inj_rd_i,     // read injection
    input wire logic                [            CodeW-1:0] inj_rmask_i   // read flip mask
);

  localparam int unsigned Depth = hce_pkg::RAS_LOG_DEPTH;
  localparam int unsigned LvlW = $clog2(Depth + 1);

  // Outputs of one copy, packed so that the two copies compare in one expression.
  typedef struct packed {
    logic [LvlW-1:0]               level;
    logic                          valid;
    logic                          head_uncorr;
    logic                          overflow;
    logic [hce_pkg::RAS_CNT_W-1:0] ovf_count;
    hce_pkg::ras_log_rec_t         head;
    logic                          drop;
    logic                          head_corr;
    logic                          head_err;
    logic                          inj_done;
  } log_out_t;

  log_out_t out_gold;
  log_out_t out_mut;

  hce_ras_log #(
      .ExtDropW(ExtDropW),
      .RamMacro(RamMacro)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_valid_i   (ev_valid_i),
      .ev_i         (ev_i),
      .time_i       (time_i),
      .ext_drops_i  (ext_drops_i),
      .pop_i        (pop_i),
      .clear_i      (clear_i),
      .ovf_clr_i    (ovf_clr_i),
      .level_o      (out_gold.level),
      .valid_o      (out_gold.valid),
      .head_uncorr_o(out_gold.head_uncorr),
      .overflow_o   (out_gold.overflow),
      .ovf_count_o  (out_gold.ovf_count),
      .head_o       (out_gold.head),
      .drop_o       (out_gold.drop),
      .head_corr_o  (out_gold.head_corr),
      .head_err_o   (out_gold.head_err),
      .inj_wr_i     (inj_wr_i),
      .inj_wmask_i  (inj_wmask_i),
      .inj_rd_i     (inj_rd_i),
      .inj_rmask_i  (inj_rmask_i),
      .inj_done_o   (out_gold.inj_done)
  );

  hce_ras_log_mutant #(
      .ExtDropW(ExtDropW),
      .RamMacro(RamMacro)
  ) u_mut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_valid_i   (ev_valid_i),
      .ev_i         (ev_i),
      .time_i       (time_i),
      .ext_drops_i  (ext_drops_i),
      .pop_i        (pop_i),
      .clear_i      (clear_i),
      .ovf_clr_i    (ovf_clr_i),
      .level_o      (out_mut.level),
      .valid_o      (out_mut.valid),
      .head_uncorr_o(out_mut.head_uncorr),
      .overflow_o   (out_mut.overflow),
      .ovf_count_o  (out_mut.ovf_count),
      .head_o       (out_mut.head),
      .drop_o       (out_mut.drop),
      .head_corr_o  (out_mut.head_corr),
      .head_err_o   (out_mut.head_err),
      .inj_wr_i     (inj_wr_i),
      .inj_wmask_i  (inj_wmask_i),
      .inj_rd_i     (inj_rd_i),
      .inj_rmask_i  (inj_rmask_i),
      .inj_done_o   (out_mut.inj_done)
  );

  // The first cycle of the trace (an initial value: formal proofs only).
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : init_reg
    init_q <= 1'b0;
  end

  // Registers of the two copies other than the head record and the RAM array, equal or not
  // (each side a self-determined concatenation, so that no width is assumed).
  logic regs_equal;

  assign regs_equal = ({
      u_gold.wr_ptr_q,
      u_gold.rd_ptr_q,
      u_gold.level_q,
      u_gold.seq_q,
      u_gold.rd_busy_q,
      u_gold.rd_drop_q,
      u_gold.head_valid_q,
      u_gold.head_uncorr_q,
      u_gold.ovf_q,
      u_gold.ovf_cnt_q,
      u_gold.u_ram.rd_valid_s1_q,
      u_gold.u_ram.rd_inj_s1_q,
      u_gold.u_ram.rd_addr_s1_q,
      u_gold.u_ram.rd_mask_s1_q,
      u_gold.u_ram.rd_valid_s2_q,
      u_gold.u_ram.rd_corr_s2_q,
      u_gold.u_ram.rd_uncorr_s2_q,
      u_gold.u_ram.rd_data_s2_q,
      u_gold.u_ram.rd_addr_s2_q,
      u_gold.u_ram.gen_two_port.u_ram.gen_behavioural.ram_rdata_q
  } == {
      u_mut.wr_ptr_q,
      u_mut.rd_ptr_q,
      u_mut.level_q,
      u_mut.seq_q,
      u_mut.rd_busy_q,
      u_mut.rd_drop_q,
      u_mut.head_valid_q,
      u_mut.head_uncorr_q,
      u_mut.ovf_q,
      u_mut.ovf_cnt_q,
      u_mut.u_ram.rd_valid_s1_q,
      u_mut.u_ram.rd_inj_s1_q,
      u_mut.u_ram.rd_addr_s1_q,
      u_mut.u_ram.rd_mask_s1_q,
      u_mut.u_ram.rd_valid_s2_q,
      u_mut.u_ram.rd_corr_s2_q,
      u_mut.u_ram.rd_uncorr_s2_q,
      u_mut.u_ram.rd_data_s2_q,
      u_mut.u_ram.rd_addr_s2_q,
      u_mut.u_ram.gen_two_port.u_ram.gen_behavioural.ram_rdata_q
  });

  // The same power-up state in both copies; the head record alone may differ (it is the
  // register whose reset value the mutant changes).
  always_comb begin : same_start
    if (init_q) begin
      assume (!rst_ni);
      assume (regs_equal);
    end
  end

  for (genvar w = 0; w < Depth; w++) begin : gen_word
    always_comb begin : same_word
      if (init_q) begin
        assume (u_gold.u_ram.gen_two_port.u_ram.gen_behavioural.ram_mem_q[w] ==
                u_mut.u_ram.gen_two_port.u_ram.gen_behavioural.ram_mem_q[w]);
      end else begin
        assert (u_gold.u_ram.gen_two_port.u_ram.gen_behavioural.ram_mem_q[w] ==
                u_mut.u_ram.gen_two_port.u_ram.gen_behavioural.ram_mem_q[w]);
      end
    end
  end

  // The claim (every output equal) and the induction's state relation.
  always_comb begin : equal_after
    if (!init_q) begin
      assert (out_gold == out_mut);
      assert (regs_equal);
      assert (!u_gold.head_valid_q || (u_gold.head_q == u_mut.head_q));
      // Not vacuous: a record reaches the head register under these assumptions.
      cover (u_gold.head_load);
    end
  end

endmodule

`default_nettype wire
