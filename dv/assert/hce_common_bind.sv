// Binds the protocol checkers to every common cell (to the module, so to every instance).
// The binds sit at compilation-unit level, so they apply whatever the top module is.
//
// Function: valid/ready checks on every handshake port (hce_hs_chk), occupancy checks on the FIFOs,
// word count and order checks on the synchronous FIFO and the register slice (hce_order_chk),
// credit checks on the credit counter, one-hot and grant checks on the arbiters and a one-hot check
// on the one-port SECDED RAM's port use. A handshake checker is held in reset while the cell
// flushes (clr_i, or an asynchronous FIFO side while its clear sequence runs), because a flush
// drops a valid word on purpose. On the asynchronous FIFO's write side the checker reset is wr_req,
// which a write reset sets at once and which stays set until the clear sequence ends, so a write
// reset pulse shorter than a clock period still disables the check of the producer that it reset.
// Latency and handshakes: none.

`default_nettype none

// -----------------------------------------------------------------------------------------------
// hce_fifo_sync
// -----------------------------------------------------------------------------------------------
bind hce_fifo_sync hce_hs_chk #(
    .Width(Width)
) u_wr_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni && !clr_i),
    .valid_i(wr_valid_i),
    .ready_i(wr_ready_o),
    .data_i (wr_data_i)
);

bind hce_fifo_sync hce_hs_chk #(
    .Width(Width)
) u_rd_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni && !clr_i),
    .valid_i(rd_valid_o),
    .ready_i(rd_ready_i),
    .data_i (rd_data_o)
);

bind hce_fifo_sync hce_fifo_chk #(
    .Depth     (Depth),
    .LevelW    (LevelW),
    .ExactLevel(1'b1)
) u_fifo_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .clr_i     (clr_i),
    .push_i    (fifo_push),
    .pop_i     (fifo_pop),
    .level_i   (level_o),
    .wr_ready_i(wr_ready_o),
    .rd_valid_i(fifo_stored_valid)
);

bind hce_fifo_sync hce_order_chk #(
    .Width     (Width),
    .Depth     (Depth),
    .Bypass    (FallThrough),
    .CheckLevel(1'b1),
    .LevelW    (LevelW)
) u_order_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (clr_i),
    .pick_i     (1'b1),
    .in_valid_i (wr_valid_i),
    .in_ready_i (wr_ready_o),
    .in_data_i  (wr_data_i),
    .out_valid_i(rd_valid_o),
    .out_ready_i(rd_ready_i),
    .out_data_i (rd_data_o),
    .level_i    (level_o)
);

// -----------------------------------------------------------------------------------------------
// hce_fifo_async: each side checked on its own clock, outside its clear sequence
// -----------------------------------------------------------------------------------------------
bind hce_fifo_async hce_hs_chk #(
    .Width(Width)
) u_wr_hs_chk (
    .clk_i  (wr_clk_i),
    .rst_ni (wr_rst_ni && !wr_req_q),
    .valid_i(wr_valid_i),
    .ready_i(wr_ready_o),
    .data_i (wr_data_i)
);

bind hce_fifo_async hce_hs_chk #(
    .Width(Width)
) u_rd_hs_chk (
    .clk_i  (rd_clk_i),
    .rst_ni (rd_rst_ni && !rd_req_q && !rd_wr_req_sync),
    .valid_i(rd_valid_o),
    .ready_i(rd_ready_i),
    .data_i (rd_data_o)
);

bind hce_fifo_async hce_fifo_chk #(
    .Depth     (Depth),
    .LevelW    (PtrW),
    .ExactLevel(1'b0)
) u_wr_fifo_chk (
    .clk_i     (wr_clk_i),
    .rst_ni    (wr_rst_ni),
    .en_i      ((wr_state_q == W_RUN) && !wr_rd_req_sync),
    .clr_i     (1'b0),
    .push_i    (wr_push),
    .pop_i     (1'b0),
    .level_i   (wr_level),
    .wr_ready_i(wr_ready_o),
    .rd_valid_i(1'b0)
);

bind hce_fifo_async hce_fifo_chk #(
    .Depth     (Depth),
    .LevelW    (PtrW),
    .ExactLevel(1'b0)
) u_rd_fifo_chk (
    .clk_i     (rd_clk_i),
    .rst_ni    (rd_rst_ni),
    .en_i      ((rd_state_q == R_RUN) && !rd_wr_req_sync),
    .clr_i     (1'b0),
    .push_i    (1'b0),
    .pop_i     (rd_pop),
    .level_i   (rd_level),
    .wr_ready_i(1'b0),
    .rd_valid_i(rd_head_valid)
);

// -----------------------------------------------------------------------------------------------
// hce_reg_slice
// -----------------------------------------------------------------------------------------------
bind hce_reg_slice hce_hs_chk #(
    .Width(Width)
) u_in_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_valid_i),
    .ready_i(in_ready_o),
    .data_i (in_data_i)
);

bind hce_reg_slice hce_hs_chk #(
    .Width(Width)
) u_out_hs_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .data_i (out_data_o)
);

bind hce_reg_slice hce_order_chk #(
    .Width (Width),
    .Depth (2),
    .LevelW(2)
) u_order_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clr_i      (1'b0),
    .pick_i     (1'b1),
    .in_valid_i (in_valid_i),
    .in_ready_i (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_i(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_i (out_data_o),
    .level_i    (2'd0)
);

// -----------------------------------------------------------------------------------------------
// hce_credit_cnt
// -----------------------------------------------------------------------------------------------
bind hce_credit_cnt hce_credit_chk #(
    .MaxCredits(MaxCredits),
    .CountW    (CountW)
) u_credit_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_i(avail_o),
    .count_i(count_o)
);

// -----------------------------------------------------------------------------------------------
// Arbiters: one-hot grant, only to a requester, index and valid consistent, grant held without
// an ack, turns of the weight (hce_arb_rr: weights of 0, turns of one ack), no starvation
// -----------------------------------------------------------------------------------------------
bind hce_arb_rr hce_onehot_chk #(
    .N(N)
) u_gnt_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i (gnt_o)
);

bind hce_arb_rr hce_arb_chk #(
    .N      (N),
    .IdxW   (IdxW),
    .WeightW(1)
) u_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .ack_i      (ack_i),
    .weight_i   ('0),
    .gnt_i      (gnt_o),
    .gnt_idx_i  (gnt_idx_o),
    .gnt_valid_i(gnt_valid_o)
);

bind hce_arb_wrr hce_onehot_chk #(
    .N(N)
) u_gnt_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i (gnt_o)
);

bind hce_arb_wrr hce_arb_chk #(
    .N      (N),
    .IdxW   (IdxW),
    .WeightW(WeightW)
) u_arb_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .ack_i      (ack_i),
    .weight_i   (weight_i),
    .gnt_i      (gnt_o),
    .gnt_idx_i  (gnt_idx_o),
    .gnt_valid_i(gnt_valid_o)
);

// -----------------------------------------------------------------------------------------------
// hce_secded_ram: with one port, a read and a write never in the same cycle
// -----------------------------------------------------------------------------------------------
bind hce_secded_ram hce_onehot_chk #(
    .N(2)
) u_port_onehot_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sel_i ({rd_en_i && !TwoPort, wr_en_i})
);

`default_nettype wire
