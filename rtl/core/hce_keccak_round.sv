// One round of Keccak-f[1600] (FIPS 202, section 3.3, Rnd = iota o chi o pi o rho o theta).
//
// Function: state_o = Rnd(state_i, rc_i). Lane i of the state is A[x, y] with i = x + 5y
// (FIPS 202, section 3.1.4). The rho offsets are computed at elaboration from the walk of
// FIPS 202, section 3.2.2, Algorithm 2; the round constant comes from the constant ROM.
// Latency: combinational (about 0.65 ns at the ASAP7 slow corner: two xor levels for theta,
// one and-xor level for chi). Handshakes: none.

`default_nettype none

module hce_keccak_round (
    input  wire logic [ hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] state_i,  // state before the round
    input  wire logic [hce_pkg::LANE_W-1:0]                      rc_i,     // round constant
    output logic      [ hce_pkg::LANES-1:0][hce_pkg::LANE_W-1:0] state_o   // state after the round
);

  typedef int unsigned index_t;  // type of the index arithmetic; genvars are cast to it

  localparam int unsigned Dim = 5;  // lanes per row and per column
  localparam int unsigned W = hce_pkg::LANE_W;

  typedef int unsigned offset_table_t[hce_pkg::LANES];

  // rho offsets r[x, y] at index x + 5y (FIPS 202, section 3.2.2, Algorithm 2).
  function automatic offset_table_t rho_offsets();
    offset_table_t table_out;
    int unsigned   x;
    int unsigned   y;
    int unsigned   next_y;
    table_out[0] = 0;
    x = 1;
    y = 0;
    for (int unsigned t = 0; t < 24; t++) begin
      table_out[x+Dim*y] = (((t + 1) * (t + 2)) / 2) % W;
      next_y = (2 * x + 3 * y) % Dim;
      x = y;
      y = next_y;
    end
    return table_out;
  endfunction

  localparam offset_table_t RHO = rho_offsets();

  function automatic logic [W-1:0] rotl(logic [W-1:0] value, int unsigned amount);
    return (amount == 0) ? value : ((value << amount) | (value >> (W - amount)));
  endfunction

  logic [           Dim-1:0][W-1:0] col_parity;  // C[x]
  logic [           Dim-1:0][W-1:0] theta_d;  // D[x]
  logic [hce_pkg::LANES-1:0][W-1:0] after_theta;  // A after theta
  logic [hce_pkg::LANES-1:0][W-1:0] after_pi;  // A after rho and pi
  logic [hce_pkg::LANES-1:0][W-1:0] after_chi;  // A after chi

  // theta: column parities and the two-column correction. The genvars are cast once to the
  // index type of the tables.
  for (genvar gx = 0; gx < Dim; gx++) begin : gen_theta_col
    localparam int unsigned X = index_t'(gx);
    always_comb begin
      col_parity[X] = '0;
      for (int unsigned y = 0; y < Dim; y++) begin
        col_parity[X] = col_parity[X] ^ state_i[X+Dim*y];
      end
    end
    assign theta_d[X] = col_parity[(X+Dim-1)%Dim] ^ rotl(col_parity[(X+1)%Dim], 1);
  end

  for (genvar gx = 0; gx < Dim; gx++) begin : gen_x
    for (genvar gy = 0; gy < Dim; gy++) begin : gen_y
      localparam int unsigned X = index_t'(gx);
      localparam int unsigned Y = index_t'(gy);
      assign after_theta[X+Dim*Y] = state_i[X+Dim*Y] ^ theta_d[X];
      // rho and pi: A'[y, 2x + 3y] = rotl(A[x, y], r[x, y]).
      assign after_pi[Y+Dim*((2*X+3*Y)%Dim)] = rotl(after_theta[X+Dim*Y], RHO[X+Dim*Y]);
      // chi: A'[x, y] = A[x, y] xor (not A[x+1, y] and A[x+2, y]).
      assign after_chi[X+Dim*Y] = after_pi[X+Dim*Y] ^
                                  (~after_pi[((X+1)%Dim)+Dim*Y] & after_pi[((X+2)%Dim)+Dim*Y]);
    end
  end

  // iota on lane A[0, 0].
  always_comb begin
    state_o    = after_chi;
    state_o[0] = after_chi[0] ^ rc_i;
  end

endmodule

`default_nettype wire
