// Asynchronous FIFO between two clock domains, each with its own reset.
//
// Function: Depth-word FIFO (Depth a power of two >= 4), Gray-coded pointers through
// hce_sync_2ff, a flop array written in the write domain and read in the read domain. Either
// reset alone empties it by a four-phase clear over level signals (no reset crosses a domain):
// (1) the write side, after its reset or on the read side's rd_req, holds wr_ready_o low and
// raises wr_req with a tag bit new for each request; (2) the read side, while it sees wr_req,
// holds rd_valid_o low, clears its pointer, copies the tag and then raises rd_ack; (3) the
// write side, on rd_ack with its own tag (never an acknowledge left from an earlier request),
// clears its pointer and drops wr_req; (4) the read side, one cycle after it sees wr_req low,
// drops rd_ack and runs, and the write side runs two cycles after it sees rd_ack low. rd_req
// is 1 during the read reset and until step 2. The write pointer is used one read cycle after
// wr_req, so the read side sees wr_req before any pointer a write reset disturbed. Words in
// the FIFO when a reset starts are dropped; words written just before a write reset may still
// be read. OutReg = 1: rd_data_o and rd_valid_o come from an output register (Depth + 1
// words, full throughput: the register reloads in the cycle it is read).
// Latency: a word written on a wr_clk edge is readable 4 to 5 rd_clk edges later (5 to 6 with
// OutReg); a clear takes about 3 cycles of each clock per phase. Handshakes: valid/ready on
// both sides; wr_req/rd_ack four-phase with a tag, rd_req held until the read side acknowledges.

`default_nettype none

module hce_fifo_async #(
    parameter int unsigned Width = 32,  // bits per word
    parameter int unsigned Depth = 8,  // words, a power of two >= 4
    parameter bit OutReg = 1'b0,  // 1: registered read data and valid, one more rd_clk cycle
    // Derived: storage index and pointer widths (the pointer has one wrap bit).
    localparam int unsigned AddrW = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    localparam int unsigned PtrW = AddrW + 1
) (
    // Write side (wr_clk_i domain)
    input  wire logic             wr_clk_i,    // write clock
    input  wire logic             wr_rst_ni,   // write reset, active low, asynchronous
    input  wire logic             wr_valid_i,  // word offered
    output logic                  wr_ready_o,  // space for a word
    input  wire logic [Width-1:0] wr_data_i,   // word written
    // Read side (rd_clk_i domain)
    input  wire logic             rd_clk_i,    // read clock
    input  wire logic             rd_rst_ni,   // read reset, active low, asynchronous
    output logic                  rd_valid_o,  // word available
    input  wire logic             rd_ready_i,  // word taken
    output logic      [Width-1:0] rd_data_o    // oldest word
);

  if ((Depth < 4) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $error("hce_fifo_async: Depth must be a power of two and at least 4");
  end
  if (Width < 1) begin : gen_width_check
    $error("hce_fifo_async: Width must be at least 1");
  end

  localparam logic [PtrW-1:0] FullLevel = PtrW'(Depth);

  // Binary to Gray and Gray to binary pointer conversion.
  function automatic logic [PtrW-1:0] bin2gray(logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrW-1:0] gray2bin(logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = int'(PtrW) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Clear sequence states of the write side.
  typedef enum logic [1:0] {
    W_REQ    = 2'd0,  // request a clear, wait for rd_ack with this request's tag
    W_REL    = 2'd1,  // pointer cleared, wr_req low, wait for rd_ack low
    W_SETTLE = 2'd2,  // one cycle for a read reset that dropped rd_ack to show on rd_req
    W_RUN    = 2'd3   // normal operation
  } wr_state_e;

  // Clear sequence states of the read side.
  typedef enum logic [1:0] {
    R_WAIT  = 2'd0,  // after the read reset: rd_req high, wait for wr_req
    R_ACK   = 2'd1,  // pointer cleared, rd_ack high (a cycle after entry), wait for wr_req low
    R_RUN   = 2'd2,  // normal operation
    R_DRAIN = 2'd3   // wr_req seen low: one cycle for the pointer sampled with it to arrive
  } rd_state_e;

  // ---------------------------------------------------------------------------------------------
  // Crossing signals (each a flop output in its source domain)
  // ---------------------------------------------------------------------------------------------
  logic      [PtrW-1:0] wr_gray_q;  // write pointer, Gray code
  logic                 wr_req_q;  // write side requests a clear
  logic                 wr_tag_q;  // names the write side's current request
  logic      [PtrW-1:0] rd_gray_q;  // read pointer, Gray code
  logic                 rd_req_q;  // read side requests a clear
  logic                 rd_ack_q;  // read side has cleared its pointer
  logic                 rd_tag_q;  // tag of the request that rd_ack answers

  // ---------------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------------
  wr_state_e            wr_state_q;
  wr_state_e            wr_state_d;
  logic      [PtrW-1:0] wr_bin_q;
  logic      [PtrW-1:0] wr_rd_gray_sync;  // read pointer in the write domain
  logic                 wr_rd_req_sync;  // rd_req in the write domain
  logic                 wr_rd_ack_sync;  // rd_ack in the write domain
  logic                 wr_rd_tag_sync;  // rd_tag in the write domain
  logic      [     2:0] wr_init_q;  // cycles since the write reset, saturating (thermometer)
  logic                 wr_tag_load;  // first tag after the write reset
  logic                 wr_tag_flip;  // a new request after a finished one
  logic                 wr_ack_ok;  // rd_ack answers the current request
  logic      [PtrW-1:0] wr_level;  // words held, as the write side sees it
  logic                 wr_push;
  logic                 wr_clear;

  hce_sync_2ff #(
      .Width     (PtrW),
      .ResetValue('0)
  ) u_wr_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_rd_gray_sync)
  );

  hce_sync_2ff #(
      .Width     (3),
      .ResetValue('0)
  ) u_wr_ctrl_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   ({rd_req_q, rd_ack_q, rd_tag_q}),
      .q_o   ({wr_rd_req_sync, wr_rd_ack_sync, wr_rd_tag_sync})
  );

  // An acknowledge counts only with the current request's tag: an rd_ack still high for an
  // earlier request (a read reset forced rd_ack low before the write side saw it drop, or a
  // write reset came while the read side acknowledged) carries an older tag. After a write
  // reset the tag is chosen once the synchronizer holds a sample taken after the reset: the
  // inverse of the tag the read side shows then, so no acknowledge raised before it matches.
  assign wr_tag_load = wr_init_q[1] && !wr_init_q[2];
  assign wr_tag_flip = (wr_state_q != W_REQ) && (wr_state_d == W_REQ);
  assign wr_ack_ok   = wr_init_q[2] && wr_rd_ack_sync && (wr_rd_tag_sync == wr_tag_q);

  // Clear sequence, write side.
  always_comb begin : wr_state_next
    wr_state_d = wr_state_q;
    case (wr_state_q)
      W_REQ: begin
        if (wr_ack_ok) begin
          wr_state_d = W_REL;
        end
      end
      W_REL: begin
        if (!wr_rd_ack_sync) begin
          wr_state_d = W_SETTLE;
        end
      end
      W_SETTLE: begin
        wr_state_d = wr_rd_req_sync ? W_REQ : W_RUN;
      end
      W_RUN: begin
        if (wr_rd_req_sync) begin
          wr_state_d = W_REQ;
        end
      end
      default: wr_state_d = W_REQ;
    endcase
  end

  assign wr_clear   = (wr_state_q == W_REQ) && wr_ack_ok;
  assign wr_level   = wr_bin_q - gray2bin(wr_rd_gray_sync);
  assign wr_ready_o = (wr_state_q == W_RUN) && !wr_rd_req_sync && (wr_level != FullLevel);
  assign wr_push    = wr_valid_i && wr_ready_o;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin : wr_ctrl_regs
    if (!wr_rst_ni) begin
      wr_state_q <= W_REQ;
      wr_req_q   <= 1'b1;
      wr_init_q  <= '0;
    end else begin
      wr_state_q <= wr_state_d;
      wr_req_q   <= (wr_state_d == W_REQ);
      wr_init_q  <= {wr_init_q[1:0], 1'b1};
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin : wr_tag_reg
    if (!wr_rst_ni) begin
      wr_tag_q <= 1'b0;
    end else if (wr_tag_load) begin
      wr_tag_q <= !wr_rd_tag_sync;
    end else if (wr_tag_flip) begin
      wr_tag_q <= !wr_tag_q;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin : wr_ptr_regs
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_clear) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_q + 1'b1;
      wr_gray_q <= bin2gray(wr_bin_q + 1'b1);
    end
  end

  // Storage: one enabled register per word, written in the write domain, no reset. A word
  // is read only after its pointer update has crossed, so it is stable when read.
  logic [Depth-1:0][Width-1:0] cdc_mem_q;

  for (genvar i = 0; i < Depth; i++) begin : gen_word
    localparam logic [AddrW-1:0] WordIdx = AddrW'(i);
    always_ff @(posedge wr_clk_i) begin : word_reg
      if (wr_push && (wr_bin_q[AddrW-1:0] == WordIdx)) begin
        cdc_mem_q[i] <= wr_data_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------------
  rd_state_e             rd_state_q;
  rd_state_e             rd_state_d;
  logic      [ PtrW-1:0] rd_bin_q;
  logic      [ PtrW-1:0] rd_wr_gray_sync;  // write pointer after the two-flop synchronizer
  logic      [ PtrW-1:0] rd_wr_gray_q;  // write pointer one cycle later, used by the read side
  logic                  rd_wr_req_sync;  // wr_req in the read domain
  logic                  rd_wr_tag_sync;  // wr_tag in the read domain
  logic      [ PtrW-1:0] rd_level;  // words held, as the read side sees it
  logic                  rd_head_valid;  // a word is at the read pointer
  logic      [Width-1:0] rd_head_data;  // that word
  logic                  rd_pop;
  logic                  rd_clear;

  hce_sync_2ff #(
      .Width     (PtrW),
      .ResetValue('0)
  ) u_rd_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_wr_gray_sync)
  );

  hce_sync_2ff #(
      .Width     (2),
      .ResetValue('0)
  ) u_rd_ctrl_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   ({wr_req_q, wr_tag_q}),
      .q_o   ({rd_wr_req_sync, rd_wr_tag_sync})
  );

  // The extra stage orders the pointer behind wr_req (see the header).
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : rd_wr_ptr_reg
    if (!rd_rst_ni) begin
      rd_wr_gray_q <= '0;
    end else begin
      rd_wr_gray_q <= rd_wr_gray_sync;
    end
  end

  // Clear sequence, read side.
  always_comb begin : rd_state_next
    rd_state_d = rd_state_q;
    case (rd_state_q)
      R_WAIT, R_RUN: begin
        if (rd_wr_req_sync) begin
          rd_state_d = R_ACK;
        end
      end
      R_ACK: begin
        if (!rd_wr_req_sync) begin
          rd_state_d = R_DRAIN;
        end
      end
      R_DRAIN: begin
        rd_state_d = rd_wr_req_sync ? R_ACK : R_RUN;
      end
      default: rd_state_d = R_WAIT;
    endcase
  end

  assign rd_clear = rd_wr_req_sync;
  assign rd_level = gray2bin(rd_wr_gray_q) - rd_bin_q;
  assign rd_head_valid = (rd_state_q == R_RUN) && !rd_wr_req_sync && (rd_level != '0);
  assign rd_head_data = cdc_mem_q[rd_bin_q[AddrW-1:0]];

  // Read port: the word at the read pointer directly, or through the output register. The
  // register is emptied as soon as the write side asks for a clear, like the storage.
  if (OutReg) begin : gen_out_reg
    logic             rd_out_valid_q;
    logic [Width-1:0] rd_out_data_q;
    logic             rd_out_load;  // register empty or being read

    assign rd_out_load = !rd_out_valid_q || rd_ready_i;
    assign rd_pop      = rd_head_valid && rd_out_load;

    always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : out_valid_reg
      if (!rd_rst_ni) begin
        rd_out_valid_q <= 1'b0;
      end else if (rd_wr_req_sync) begin
        rd_out_valid_q <= 1'b0;
      end else if (rd_out_load) begin
        rd_out_valid_q <= rd_head_valid;
      end
    end

    always_ff @(posedge rd_clk_i) begin : out_data_reg
      if (rd_pop) begin
        rd_out_data_q <= rd_head_data;
      end
    end

    assign rd_valid_o = rd_out_valid_q && !rd_wr_req_sync;
    assign rd_data_o  = rd_out_data_q;
  end else begin : gen_no_out_reg
    assign rd_pop     = rd_head_valid && rd_ready_i;
    assign rd_valid_o = rd_head_valid;
    assign rd_data_o  = rd_head_data;
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : rd_ctrl_regs
    if (!rd_rst_ni) begin
      rd_state_q <= R_WAIT;
      rd_req_q   <= 1'b1;
      rd_ack_q   <= 1'b0;
    end else begin
      rd_state_q <= rd_state_d;
      rd_req_q   <= (rd_state_d == R_WAIT);
      rd_ack_q   <= (rd_state_q == R_ACK);
    end
  end

  // The tag follows wr_tag while wr_req is seen high, and rd_ack rises one cycle after
  // R_ACK is entered: the write side never samples a new rd_ack with the tag from before.
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : rd_tag_reg
    if (!rd_rst_ni) begin
      rd_tag_q <= 1'b0;
    end else if (rd_wr_req_sync) begin
      rd_tag_q <= rd_wr_tag_sync;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin : rd_ptr_regs
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_clear) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_q + 1'b1;
      rd_gray_q <= bin2gray(rd_bin_q + 1'b1);
    end
  end

endmodule

`default_nettype wire
