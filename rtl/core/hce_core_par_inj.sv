// Register parity injector of the unified hash core.
//
// Function: takes the RAS unit's injection command (hce_pkg::par_inj_t, a level while armed)
// and hands the chosen group its pending flips (hce_core_pkg::par_arm_t): word0's, and
// word1's for PAR_INJ_TWO. A group applies a flip at the next write of that word whose value
// a job lane reads (for the groups with a parity bit per half: of the half that bit 5 of
// bit_idx names, by the job lane that owns it) and reports it (hit0_i, hit1_i); done_o pulses when
// every flip of the command has been applied. A word outside the group is never written, so that
// command never completes (the RAS unit disarms it). A new command is taken only after ARM has
// fallen.
// Latency: arm_o from the cycle after ARM rises; done_o the cycle after the last flip (a
// register, so that no port input reaches the done output through a group's write enables).
// Handshakes: none (level in, pulse out).

`default_nettype none

module hce_core_par_inj (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // reset, active low
    input wire hce_pkg::par_inj_t inj_i,  // injection command (RAS unit)
    input wire logic [hce_core_pkg::PAR_GROUPS-1:0] hit0_i,  // word0's flip applied, per group
    input wire logic [hce_core_pkg::PAR_GROUPS-1:0] hit1_i,  // word1's flip applied
    output hce_core_pkg::par_arm_t [hce_core_pkg::PAR_GROUPS-1:0] arm_o,  // pending flips
    output logic done_o  // pulse: the command has been applied
);

  import hce_pkg::*;
  import hce_core_pkg::*;

  logic busy_q;  // a command was taken and ARM has not fallen since
  logic pend0_q;  // word0's flip not yet applied
  logic pend1_q;  // word1's flip not yet applied
  logic hit0;
  logic hit1;

  assign hit0 = (hit0_i & (PAR_GROUPS'(6'b1) << inj_i.group)) != '0;
  assign hit1 = (hit1_i & (PAR_GROUPS'(6'b1) << inj_i.group)) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      pend0_q <= 1'b0;
      pend1_q <= 1'b0;
    end else if (!inj_i.armed) begin
      busy_q  <= 1'b0;
      pend0_q <= 1'b0;
      pend1_q <= 1'b0;
    end else if (!busy_q) begin
      busy_q  <= 1'b1;
      pend0_q <= 1'b1;
      pend1_q <= inj_i.kind == PAR_INJ_TWO;
    end else begin
      pend0_q <= pend0_q && !hit0;
      pend1_q <= pend1_q && !hit1;
    end
  end

  logic done_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && inj_i.armed && (pend0_q || pend1_q) && !(pend0_q && !hit0) &&
                !(pend1_q && !hit1);
    end
  end
  assign done_o = done_q;

  for (genvar g = 0; g < PAR_GROUPS; g++) begin : gen_arm
    assign arm_o[g].arm0    = pend0_q && inj_i.armed && (inj_i.group == par_grp_e'(g));
    assign arm_o[g].arm1    = pend1_q && inj_i.armed && (inj_i.group == par_grp_e'(g));
    assign arm_o[g].word0   = inj_i.word0;
    assign arm_o[g].word1   = inj_i.word1;
    assign arm_o[g].check   = inj_i.kind == PAR_INJ_CHECK;
    assign arm_o[g].bit_idx = inj_i.bit_idx;
  end

endmodule

`default_nettype wire
