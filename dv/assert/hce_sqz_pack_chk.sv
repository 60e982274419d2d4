// Checker of a packed engine beat stream (the squeeze unit's output or feedback).
//
// Function: every beat that is not the last of its job lane carries 8 bytes, so that a
// consumer may count a stream's bytes as 8 per beat until its last beat (the dispatcher's
// retire path and the write DMA do). Written from the engine's output port rule in
// doc/squeeze.rst ("Output"). Input-only; bound by dv/assert/hce_engine_bind.sv. Latency,
// handshakes: none.

`default_nettype none

module hce_sqz_pack_chk (
    input wire logic            clk_i,    // eclk
    input wire logic            rst_ni,   // reset, active low
    input wire logic            valid_i,  // beat offered
    input wire hce_pkg::ebeat_t beat_i    // the beat
);

  import hce_pkg::*;

  localparam logic [EKEEP_CNT_W-1:0] KeepFull = EKEEP_CNT_W'(EBEAT_BYTES);

  // Armed from the first clock edge after reset, so that no time check runs per evaluation.
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  a_beat_packed :
  assert property (@(posedge clk_i) disable iff (!armed_q)
      valid_i && !beat_i.last |-> beat_i.keep == KeepFull)
  else $error("beat of %0d bytes that is not the last of lane %0d", beat_i.keep, beat_i.lane);

endmodule

`default_nettype wire
