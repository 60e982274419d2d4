// RAS scrub sequencer: the walk pointer and interval counter of one scrubbed RAM.
//
// Function: while enable_i is 1 and interval_i is not 0, the walk pointer steps through the
// word addresses 0 to Depth - 1 in order, one step per cycle. A word whose eligibility flag
// (elig_i, registers of the RAM's owner) is 0 is skipped in its cycle with no access; at an
// eligible word req_o is raised with addr_o until gnt_i (the owner grants only a cycle that
// no job request uses), then the sequencer waits INTERVAL cycles (values 1 to 15 count as 16)
// before it steps on; a wait under way when INTERVAL is lowered (or the walk enabled after the
// reset value's long wait began) ends within the new INTERVAL, so that a pass takes at most
// Depth x INTERVAL cycles from the register's update. pass_o pulses when the pointer wraps
// from the last word to 0. The
// owner's decoder reports the word read and writes a corrected word back.
// Latency: req_o in the cycle after the pointer reaches an eligible word; one access per
// INTERVAL cycles at most.
// Handshakes: req_o/gnt_i (request held, with a stable address, until the grant).

`default_nettype none

module hce_ras_scrub #(
    parameter int unsigned Depth = 32,  // words of the scrubbed RAM, 2 or more
    // Derived: word address width
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  wire logic             clk_i,       // the RAM's clock
    input  wire logic             rst_ni,      // the RAM's domain reset
    // SCRUB_CTRL of this RAM (levels, stable for many cycles)
    input  wire logic             enable_i,    // ENABLE bit
    input  wire logic [     15:0] interval_i,  // INTERVAL
    // Eligibility flags, one per word
    input  wire logic [Depth-1:0] elig_i,
    // Scrub access request to the RAM's port arbiter
    output logic                  req_o,       // scrub read wanted
    output logic      [AddrW-1:0] addr_o,      // of this word
    input  wire logic             gnt_i,       // granted this cycle
    // Status
    output logic                  pass_o       // pulse: a pass over the RAM completed
);

  localparam logic [15:0] IntervalMin = 16'd16;  // INTERVAL values 1 to 15 count as 16

  if (Depth < 2) begin : gen_bad_depth
    $error("hce_ras_scrub: Depth must be 2 or more");
  end

  typedef enum logic [1:0] {
    SC_WALK,  // at a word: skip it, or request it
    SC_REQ,   // request raised, waiting for the grant
    SC_SPACE  // granted: waiting INTERVAL cycles
  } sc_state_e;

  sc_state_e             state_q;
  sc_state_e             state_d;
  logic      [AddrW-1:0] ptr_q;
  logic      [     15:0] space_q;  // cycles left before the next step
  logic                  run;  // walking is enabled
  logic                  step;  // the pointer moves on now
  logic                  at_last;
  logic      [     15:0] space_load;

  assign run        = enable_i && (interval_i != '0);
  assign at_last    = (ptr_q == AddrW'(Depth - 1));
  assign space_load = (interval_i < IntervalMin) ? IntervalMin : interval_i;

  always_comb begin : state_next
    state_d = state_q;
    step    = 1'b0;
    unique case (state_q)
      SC_WALK: begin
        if (run && elig_i[ptr_q]) begin
          state_d = SC_REQ;
        end else if (run) begin
          step = 1'b1;
        end
      end
      SC_REQ: begin
        if (gnt_i) begin
          state_d = SC_SPACE;
        end else if (!run || !elig_i[ptr_q]) begin
          // Disabled, or the word left its eligibility (read out) while waiting.
          state_d = SC_WALK;
          step    = run;
        end
      end
      SC_SPACE: begin
        if (space_q <= 16'd1) begin
          state_d = SC_WALK;
          step    = 1'b1;
        end
      end
      default: state_d = SC_WALK;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : state_regs
    if (!rst_ni) begin
      state_q <= SC_WALK;
      ptr_q   <= '0;
      space_q <= '0;
      pass_o  <= 1'b0;
    end else begin
      state_q <= state_d;
      pass_o  <= step && at_last;
      if (step) begin
        ptr_q <= at_last ? '0 : ptr_q + AddrW'(1);
      end
      if (state_q == SC_REQ && gnt_i) begin
        space_q <= space_load;
      end else if (state_q == SC_SPACE) begin
        space_q <= (space_q > space_load) ? space_load : space_q - 16'd1;
      end
    end
  end

  assign req_o  = (state_q == SC_REQ) && run && elig_i[ptr_q];
  assign addr_o = ptr_q;

endmodule

`default_nettype wire
