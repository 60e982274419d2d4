// Checker of the RAS unit's engine-side crossings, bound to hce_ras_cdc and hce_ras_ram_cdc.
//
// Function: eclk side: the injection command held by the crossing does not change while it is
// armed; at most one of the write and read injection enables is high; an enable falls the
// cycle after the access it injected and no two RAMs take one command in one cycle (one access
// per command). aclk side: every event is of the crossing's sources and classes (PARITY of a
// register group, or the RAM's source with CORR or UNCORR).
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_ras_cdc_chk #(
    parameter bit IsRam = 1'b0,  // 1: a SECDED RAM's crossing; 0: a core's parity
    parameter hce_pkg::ras_src_e Src = hce_pkg::RAS_SRC_KEY  // the RAM's source (IsRam)
) (
    input wire logic                       aclk_i,
    input wire logic                       arst_ni,
    input wire logic                       a_ev_valid_i,  // event pulse
    input wire hce_pkg::ras_event_t        a_ev_i,        // its event
    input wire logic                       eclk_i,
    input wire logic                       erst_ni,
    input wire logic                       e_armed_i,     // command held armed
    input wire logic                [31:0] e_cmd_i,       // command fields held (zero-extended)
    input wire logic                       e_inj_wr_i,    // write injection enable
    input wire logic                       e_inj_rd_i,    // read injection enable
    input wire logic                       e_inj_done_i,  // the injected access
    input wire logic                       e_inj_many_i   // two or more RAMs injected at once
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

  if (IsRam) begin : gen_ram
    a_ev_kind :
    assert property (@(posedge aclk_i) disable iff (a_off) a_ev_valid_i |->
        a_ev_i.err.src == Src &&
        (a_ev_i.err.cls == RAS_CLASS_CORR || a_ev_i.err.cls == RAS_CLASS_UNCORR))
    else $error("RAM crossing event of source %0d class %0d", a_ev_i.err.src, a_ev_i.err.cls);
  end else begin : gen_par
    a_ev_kind :
    assert property (@(posedge aclk_i) disable iff (a_off) a_ev_valid_i |->
        a_ev_i.err.src inside {[RAS_SRC_BANK : RAS_SRC_CAPTURE]} &&
        a_ev_i.err.cls == RAS_CLASS_PARITY)
    else $error("parity crossing event of source %0d class %0d", a_ev_i.err.src, a_ev_i.err.cls);
  end

endmodule

`default_nettype wire
