// Ownership checker of the chain and tree sequencer (hce_seq), bound to every instance.
//
// Function: the open-stream counters (framed headers handed to the framing unit against the
// last beats it took, per lane) never step below zero or past their maximum; a lane's beat
// valid shown to the framing unit is held until taken, also across an ownership change of the
// core (the counters exist to keep a later job's beat off the framing unit); the core passes
// between the framing unit and the step control only while every unit is idle and no framed
// stream is open. Written from the header of hce_seq and the sequencer specification.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_seq_own_chk #(
    parameter int unsigned OpenW = 3  // open-stream counter bits
) (
    input wire logic                  clk_i,            // eclk
    input wire logic                  rst_ni,           // eclk reset, active low
    input wire logic [1:0][OpenW-1:0] open_q,           // open framed streams per lane
    input wire logic                  pad_job_valid_o,  // header to the framing unit
    input wire logic                  pad_job_ready_i,
    input wire logic [1:0]            hdr_lane,         // its stream lane, one-hot
    input wire logic [1:0]            pad_dat_valid_o,  // beats to the framing unit
    input wire logic [1:0]            pad_dat_ready_i,
    input wire logic [1:0]            pad_last,         // a framed stream's last beat taken
    input wire logic                  own_seq_q,        // the step control owns the core
    input wire logic                  pad_idle_i,       // framing unit idle
    input wire logic                  core_idle_i,      // core idle
    input wire logic                  sqz_idle_i,       // squeeze unit idle
    input wire logic                  ctl_idle          // step control idle
);

  // Off at the first clock edge, where a simulator may see the random initial values before
  // the reset and the inputs are driven. The initial value is the point.
  /* verilator lint_off PROCASSINIT */
  bit   chk_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_off;

  always @(posedge clk_i) begin
    chk_armed <= 1'b1;
  end

  assign chk_off = !rst_ni || !chk_armed;

  logic hdr_take;
  logic quiet;  // every unit idle and no framed stream open

  assign hdr_take = pad_job_valid_o && pad_job_ready_i;
  assign quiet    = pad_idle_i && core_idle_i && sqz_idle_i && ctl_idle && (open_q == '0);

  for (genvar l = 0; l < 2; l++) begin : gen_lane
    logic up;
    logic down;

    assign up   = hdr_take && hdr_lane[l] && !pad_last[l];
    assign down = pad_last[l] && !(hdr_take && hdr_lane[l]);

    a_open_range :
    assert property (@(posedge clk_i) disable iff (chk_off)
        !(up && (open_q[l] == '1)) && !(down && (open_q[l] == '0)))
    else
      $error(
          "lane %0d open-stream counter %s (%0d)",
          l,
          (open_q[l] == '0) ? "below zero" : "past its maximum",
          open_q[l]
      );

    a_pad_valid_held :
    assert property (@(posedge clk_i) disable iff (chk_off)
        pad_dat_valid_o[l] && !pad_dat_ready_i[l] |=> pad_dat_valid_o[l])
    else $error("lane %0d beat valid to the framing unit withdrawn before ready", l);
  end

  a_own_change_idle :
  assert property (@(posedge clk_i) disable iff (chk_off) !$stable(own_seq_q) |-> $past(quiet))
  else $error("core ownership changed while a unit was busy or a framed stream open");

  c_own_change :
  cover property (@(posedge clk_i) disable iff (chk_off) !$stable(own_seq_q));

endmodule

`default_nettype wire
