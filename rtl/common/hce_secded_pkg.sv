// SECDED code construction shared by hce_secded_enc and hce_secded_dec.
//
// Function: elaboration-time functions that build a Hsiao code (odd-weight columns) for any
// data width, and the mask of inverted check bits that makes the all-zero and the all-one
// words uncorrectable. Data column i of the parity-check matrix is the i-th vector of weight
// three or more and odd weight over the check bits, in order of weight, then of value; check
// bit j has the unit column. The codeword is {check, data} with check = H * data ^ InvMask.
// Latency and handshakes: none (definitions only).

`default_nettype none

package hce_secded_pkg;

  // Largest data width and check width the functions handle.
  localparam int unsigned MaxDataW = 1024;
  localparam int unsigned MaxCheckW = 12;

  typedef logic [MaxCheckW-1:0] col_t;
  typedef logic [MaxDataW-1:0][MaxCheckW-1:0] col_tab_t;

  // Ones in a check-width vector.
  function automatic int unsigned weight_of(col_t v);
    int unsigned n;
    n = 0;
    for (int unsigned b = 0; b < MaxCheckW; b++) begin
      if (v[b]) begin
        n++;
      end
    end
    return n;
  endfunction

  // Data columns 0 .. data_w-1 for check_w check bits.
  function automatic col_tab_t data_cols(int unsigned data_w, int unsigned check_w);
    col_tab_t    cols;
    int unsigned n;
    for (int unsigned i = 0; i < MaxDataW; i++) begin
      cols[i] = '0;
    end
    n = 0;
    for (int unsigned w = 3; w <= check_w; w += 2) begin
      for (int unsigned v = 0; (v < (1 << check_w)) && (n < data_w); v++) begin
        if (weight_of(col_t'(v)) == w) begin
          cols[n] = col_t'(v);
          n++;
        end
      end
    end
    return cols;
  endfunction

  // 1 when syndrome s matches a column (a single-bit error), data or check. Data columns are
  // taken in order of weight, then value, so s is one exactly when it has odd weight of three
  // or more and does not come after the last data column in that order.
  function automatic bit is_column(col_t s, col_t last);
    int unsigned ws;
    int unsigned wl;
    ws = weight_of(s);
    wl = weight_of(last);
    if (ws == 1) begin
      return 1'b1;
    end
    if ((ws < 3) || ((ws & 1) == 0)) begin
      return 1'b0;
    end
    return (ws < wl) || ((ws == wl) && (s <= last));
  endfunction

  // 1 when syndrome s reports an uncorrectable error.
  function automatic bit is_uncorrectable(col_t s, col_t last);
    return (s != '0) && !is_column(s, last);
  endfunction

  // Inverted check bits: the lowest-weight, then lowest, mask for which both the all-zero
  // word (syndrome = mask) and the all-one word (syndrome = ~(P ^ mask), P the parity of every
  // row over all data bits) are uncorrectable. Zero if none exists.
  function automatic col_t inv_mask(int unsigned data_w, int unsigned check_w);
    col_tab_t cols;
    col_t     row_par;
    col_t     all_ones;
    col_t     cand;
    col_t     last;
    cols = data_cols(data_w, check_w);
    last = cols[data_w-1];
    row_par = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      row_par ^= cols[i];
    end
    all_ones = col_t'((1 << check_w) - 1);
    for (int unsigned w = 1; w <= check_w; w++) begin
      for (int unsigned v = 1; v < (1 << check_w); v++) begin
        cand = col_t'(v);
        if ((weight_of(
                cand
            ) == w) && is_uncorrectable(
                cand, last
            ) && is_uncorrectable(
                ~(row_par ^ cand) & all_ones, last
            )) begin
          return cand;
        end
      end
    end
    return '0;
  endfunction

endpackage

`default_nettype wire
