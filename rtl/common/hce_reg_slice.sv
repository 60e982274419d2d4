// Register slice: two-entry skid buffer on a valid/ready interface.
//
// Function: breaks every combinational path between the two sides. out_valid_o, out_data_o
// and in_ready_o all come from flops; a word accepted while the output is stalled waits in
// the skid register, so the slice takes a word every cycle while the output drains.
// Latency: one cycle from in_valid_i && in_ready_o to out_valid_o.
// Handshakes: valid/ready on both sides; a word moves when valid and ready are both high.
// Reset: empty. The data registers have no reset; out_data_o is defined while out_valid_o.

`default_nettype none

module hce_reg_slice #(
    parameter int unsigned Width = 32  // payload bits
) (
    input  wire logic             clk_i,        // clock
    input  wire logic             rst_ni,       // reset, active low, asynchronous
    // Input side
    input  wire logic             in_valid_i,   // word offered
    output logic                  in_ready_o,   // word accepted
    input  wire logic [Width-1:0] in_data_i,    // payload in
    // Output side
    output logic                  out_valid_o,  // word available
    input  wire logic             out_ready_i,  // word taken
    output logic      [Width-1:0] out_data_o    // payload out
);

  if (Width < 1) begin : gen_width_check
    $error("hce_reg_slice: Width must be at least 1");
  end

  logic             slice_out_valid_q;
  logic [Width-1:0] slice_out_data_q;
  logic             slice_skid_valid_q;
  logic [Width-1:0] slice_skid_data_q;

  // The output register loads when it is empty or being emptied.
  logic             slice_out_load;
  logic             slice_push;
  logic             slice_out_fill;
  logic             slice_skid_fill;

  assign slice_out_load  = out_ready_i || !slice_out_valid_q;
  assign slice_push      = in_valid_i && !slice_skid_valid_q;
  // Output register takes the skid word first, else the input word.
  assign slice_out_fill  = slice_out_load && (slice_skid_valid_q || in_valid_i);
  // Skid register takes the input word when the output register cannot.
  assign slice_skid_fill = slice_push && !slice_out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin : valid_regs
    if (!rst_ni) begin
      slice_out_valid_q  <= 1'b0;
      slice_skid_valid_q <= 1'b0;
    end else begin
      if (slice_out_load) begin
        slice_out_valid_q <= slice_skid_valid_q || in_valid_i;
      end
      if (slice_skid_fill) begin
        slice_skid_valid_q <= 1'b1;
      end else if (slice_out_load) begin
        slice_skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : out_data_reg
    if (slice_out_fill) begin
      slice_out_data_q <= slice_skid_valid_q ? slice_skid_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin : skid_data_reg
    if (slice_skid_fill) begin
      slice_skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = !slice_skid_valid_q;
  assign out_valid_o = slice_out_valid_q;
  assign out_data_o  = slice_out_data_q;

endmodule

`default_nettype wire
