// Checker of the RAS unit's engine-side crossings, bound to hce_ras_cdc and hce_ras_ram_cdc.
//
// Function: eclk side: the injection command held by the crossing does not change while it is
// armed; at most one of the write and read injection enables is high; an enable falls the
// cycle after the access it injected and no two RAMs take one command in one cycle (one access
// per command). aclk side: every event is of the crossing's sources and classes (PARITY of a
// register group, or the RAM's source with CORR or UNCORR). Drop counts (hce_ras_drop_cdc):
// each eclk counter steps by one on its drop strobe and by nothing else, its Gray flop is the
// code of its value and changes in at most one bit per cycle; aclk takes no count in the two
// cycles after it sees the eclk side down or while it does, never counts more drops
// than eclk made, and, after a reset of both sides with no reset of the eclk side alone since,
// counts every drop within 8 aclk cycles of the last one. A RAM crossing counts a dropped
// report exactly when its event would be logged (UNCORR, or CORR with LOG_CORR seen in eclk),
// and its eclk copy of LOG_CORR equals the register once that has been stable 4 eclk cycles.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_ras_cdc_chk #(
    parameter bit IsRam = 1'b0,  // 1: a SECDED RAM's crossing; 0: a core's parity
    parameter hce_pkg::ras_src_e Src = hce_pkg::RAS_SRC_KEY,  // the RAM's source (IsRam)
    parameter int unsigned NumDrop = 1,  // drop counters of the crossing
    // Derived: drop counter bits
    localparam int unsigned CntW = hce_pkg::RAS_DROP_CNT_W
) (
    input wire logic aclk_i,
    input wire logic arst_ni,
    input wire logic a_ev_valid_i,  // event pulse
    input wire hce_pkg::ras_event_t a_ev_i,  // its event
    input wire logic eclk_i,
    input wire logic erst_ni,
    input wire logic e_armed_i,  // command held armed
    input wire logic [31:0] e_cmd_i,  // command fields held (zero-extended)
    input wire logic e_inj_wr_i,  // write injection enable
    input wire logic e_inj_rd_i,  // read injection enable
    input wire logic e_inj_done_i,  // the injected access
    input wire logic e_inj_many_i,  // two or more RAMs injected at once
    // Drop counts
    input wire logic a_e_up_i,  // aclk sees the eclk side up
    input wire hce_pkg::ras_drops_t a_drops_i,  // drops given to aclk this cycle
    input wire logic [NumDrop-1:0] e_drop_i,  // drop strobes
    input wire logic [NumDrop-1:0][CntW-1:0] e_cnt_i,  // counters
    input wire logic [NumDrop-1:0][CntW-1:0] e_gray_i,  // their Gray flops
    // Drop classes (RAM crossings; a core's parity crossing ties them off)
    input wire logic a_log_corr_i,  // RAS_CTRL.LOG_CORR, aclk level
    input wire logic e_log_corr_i,  // its eclk copy
    input wire logic [NumDrop-1:0] e_rep_lost_i,  // reports that found the port register full
    input wire logic [NumDrop-1:0] e_rep_uncorr_i  // their class: UNCORR (else CORR)
);

  import hce_pkg::*;

  // The checks start with the first reset of each domain: its falling edge, or a clock edge
  // while it is low (a reset held low from time 0 has no falling edge).
  logic a_rst_seen;
  logic e_rst_seen;
  logic a_off;
  logic e_off;

  initial a_rst_seen = 1'b0;
  initial e_rst_seen = 1'b0;
  always @(posedge aclk_i or negedge arst_ni) if (!arst_ni) a_rst_seen <= 1'b1;
  always @(posedge eclk_i or negedge erst_ni) if (!erst_ni) e_rst_seen <= 1'b1;
  assign a_off = !arst_ni || !a_rst_seen;
  assign e_off = !erst_ni || !e_rst_seen;

  a_cmd_stable :
  assert property (@(posedge eclk_i) disable iff (e_off) e_armed_i && $past(
      e_armed_i
  ) |-> $stable(
      e_cmd_i
  ))
  else $error("injection command changed while armed");

  a_one_enable :
  assert property (@(posedge eclk_i) disable iff (e_off) !(e_inj_wr_i && e_inj_rd_i))
  else $error("write and read injection enabled together");

  a_one_access :
  assert property (@(posedge eclk_i) disable iff (e_off)
      (e_inj_wr_i || e_inj_rd_i) && e_inj_done_i |=> !e_inj_wr_i && !e_inj_rd_i)
  else $error("injection enable still high after its access");

  a_one_ram :
  assert property (@(posedge eclk_i) disable iff (e_off) !e_inj_many_i)
  else $error("one injection command taken by two RAMs in one cycle");

  // ---------------------------------------------------------------------------------------------
  // Drop counts, eclk: one step per drop, the Gray flop one bit per step
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QuietCycles = 8;  // aclk cycles after a drop until it is counted

  logic [NumDrop-1:0][CntW-1:0] e_cnt_prev;
  logic [NumDrop-1:0][CntW-1:0] e_gray_prev;
  logic [NumDrop-1:0]           e_drop_prev;
  logic                         e_prev_valid;  // the previous-cycle copies are after the reset
  logic                         e_cnt_ok;

  always @(posedge eclk_i or negedge erst_ni) begin
    if (!erst_ni) begin
      e_prev_valid <= 1'b0;
    end else begin
      e_prev_valid <= 1'b1;
      e_cnt_prev   <= e_cnt_i;
      e_gray_prev  <= e_gray_i;
      e_drop_prev  <= e_drop_i;
    end
  end

  always_comb begin
    e_cnt_ok = 1'b1;
    for (int unsigned i = 0; i < NumDrop; i++) begin
      if (e_gray_i[i] != (e_cnt_i[i] ^ (e_cnt_i[i] >> 1)) ||
          e_cnt_i[i] != CntW'(e_cnt_prev[i] + CntW'(e_drop_prev[i])) ||
          !$onehot0(
              e_gray_i[i] ^ e_gray_prev[i]
          )) begin
        e_cnt_ok = 1'b0;
      end
    end
  end

  a_drop_cnt_step :
  assert property (@(posedge eclk_i) disable iff (e_off) e_prev_valid |-> e_cnt_ok)
  else $error("drop counter: not one step per drop, or its Gray flop not one bit per step");

  // ---------------------------------------------------------------------------------------------
  // Drop counts, end to end: totals of both sides since the aclk reset
  // ---------------------------------------------------------------------------------------------
  int unsigned e_total;  // drops made in eclk
  int unsigned a_total;  // drops counted in aclk
  int unsigned a_e_total_q;  // e_total as aclk saw it in the previous cycle
  int unsigned a_quiet;  // aclk cycles with e_total unchanged
  logic        e_inexact;  // a reset of the eclk side alone after drops

  always @(posedge eclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      e_total <= 0;
    end else begin
      e_total <= e_total + $countones(e_drop_i);
    end
  end

  always @(posedge eclk_i or negedge erst_ni or negedge arst_ni) begin
    if (!arst_ni) begin
      e_inexact <= 1'b0;
    end else if (!erst_ni) begin
      e_inexact <= e_inexact || (a_rst_seen && e_total != 0);
    end
  end

  always @(posedge aclk_i or negedge arst_ni) begin
    if (!arst_ni) begin
      a_total     <= 0;
      a_e_total_q <= 0;
      a_quiet     <= 0;
    end else begin
      a_total     <= a_total + a_drops_i;
      a_e_total_q <= e_total;
      if (e_total != a_e_total_q) begin
        a_quiet <= 0;
      end else if (a_quiet < QuietCycles) begin
        a_quiet <= a_quiet + 1;
      end
    end
  end

  a_drop_only_up :
  assert property (@(posedge aclk_i) disable iff (a_off) a_drops_i != '0 |-> $past(
      a_e_up_i
  ) && $past(
      a_e_up_i, 2
  ))
  else $error("drop count given while the eclk side was not seen up");

  a_drop_no_extra :
  assert property (@(posedge aclk_i) disable iff (a_off) a_total <= e_total)
  else $error("drop count: %0d counted in aclk, %0d made in eclk", a_total, e_total);

  a_drop_all_counted :
  assert property (@(posedge aclk_i) disable iff (a_off)
      a_quiet >= QuietCycles && e_total == a_e_total_q && !e_inexact && erst_ni |->
      a_total == e_total)
  else $error("drop count: %0d counted in aclk, %0d made in eclk", a_total, e_total);

  if (IsRam) begin : gen_ram
    // Drop classes: OVF_COUNT counts only the drops of events that would be logged.
    localparam int unsigned StableCycles = 4;  // eclk cycles: 2 synchronizer stages, margin

    logic [2:0] e_lc_stable;  // eclk cycles with LOG_CORR unchanged, saturating
    logic       e_lc_prev;  // LOG_CORR at the previous eclk edge

    always @(posedge eclk_i or negedge erst_ni) begin
      if (!erst_ni) begin
        e_lc_stable <= '0;
        e_lc_prev   <= 1'b0;
      end else begin
        e_lc_prev <= a_log_corr_i;
        if (a_log_corr_i != e_lc_prev) begin
          e_lc_stable <= '0;
        end else if (e_lc_stable < 3'(StableCycles)) begin
          e_lc_stable <= e_lc_stable + 3'd1;
        end
      end
    end

    a_drop_logged :
    assert property (@(posedge eclk_i) disable iff (e_off)
        e_drop_i == (e_rep_lost_i & (e_rep_uncorr_i | {NumDrop{e_log_corr_i}})))
    else
      $error(
          "drop strobes 0b%b for lost reports 0b%b, UNCORR 0b%b, LOG_CORR %0d",
          e_drop_i,
          e_rep_lost_i,
          e_rep_uncorr_i,
          e_log_corr_i
      );

    a_log_corr_follows :
    assert property (@(posedge eclk_i) disable iff (e_off)
        e_lc_stable >= 3'(StableCycles) |-> e_log_corr_i == e_lc_prev)
    else $error("eclk copy of LOG_CORR %0d, register %0d", e_log_corr_i, e_lc_prev);

    a_ev_kind :
    assert property (@(posedge aclk_i) disable iff (a_off) a_ev_valid_i |->
        a_ev_i.err.src == Src &&
        (a_ev_i.err.cls == RAS_CLASS_CORR || a_ev_i.err.cls == RAS_CLASS_UNCORR))
    else $error("RAM crossing event of source %0d class %0d", a_ev_i.err.src, a_ev_i.err.cls);
  end else begin : gen_par
    // A parity report is always logged: every drop counts, and these inputs are tied off.
    logic unused_class;
    assign unused_class = ^{a_log_corr_i, e_log_corr_i, e_rep_lost_i, e_rep_uncorr_i};

    a_ev_kind :
    assert property (@(posedge aclk_i) disable iff (a_off) a_ev_valid_i |->
        a_ev_i.err.src inside {[RAS_SRC_BANK : RAS_SRC_CAPTURE]} &&
        a_ev_i.err.cls == RAS_CLASS_PARITY)
    else $error("parity crossing event of source %0d class %0d", a_ev_i.err.src, a_ev_i.err.cls);
  end

endmodule

`default_nettype wire
