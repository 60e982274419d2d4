// Protocol checker of the hce_engine ports, bound to every instance of hce_engine.
//
// Function: a valid/ready handshake check (hce_hs_chk) on the job, both message lanes, the key
// request, the output and the status ports; lane fields of message beats and job headers (lane
// 1 only for a pair, pairs only of SHA-224/256); keep ranges (message beats 0..8 with 0 only on
// a last beat, output beats 1..8, never poison on output); output of one job lane never
// interleaved with another before its last beat; output and status only for a job lane the
// engine accepted and that has no status yet (one status per accepted job lane); a status for
// a lane never inside that lane's output; status core field equal to CoreIndex; key requests
// only for accepted OP_MAC job lanes and, at most one each, for accepted session parts (a keyed
// session's OP_INIT and later parts) until their status, and key responses only for accepted
// requests; idle_o low
// while a job lane has been open for three cycles, and never with an output beat, a status or
// a key request offered.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_engine_port_chk #(
    parameter int unsigned CoreIndex = 0  // the engine's CoreIndex
) (
    input wire logic clk_i,  // eclk
    input wire logic rst_ni,  // eclk reset, active low
    // Job headers
    input wire logic job_valid_i,  // job header valid
    input wire logic job_ready_o,  // job header ready
    input wire hce_pkg::eng_job_t job_i,  // job header
    // Message streams
    input wire logic [1:0] dat_valid_i,  // message beat valid per lane
    input wire logic [1:0] dat_ready_o,  // message beat ready per lane
    input wire hce_pkg::ebeat_t [1:0] dat_i,  // message beat per lane
    // Key store
    input wire logic key_req_valid_o,  // key request valid
    input wire logic key_req_ready_i,  // key request ready
    input wire hce_pkg::key_req_t key_req_o,  // key request
    input wire logic key_rsp_valid_i,  // key response valid
    input wire hce_pkg::key_rsp_t key_rsp_i,  // key response
    input wire logic key_zeroize_i,  // held slot zeroized
    // Output stream
    input wire logic out_valid_o,  // output beat valid
    input wire logic out_ready_i,  // output beat ready
    input wire hce_pkg::ebeat_t out_o,  // output beat
    // Completion status
    input wire logic sts_valid_o,  // status valid
    input wire logic sts_ready_i,  // status ready
    input wire hce_pkg::eng_sts_t sts_o,  // status
    // Control
    input wire logic [1:0] abort_i,  // abort pulse per lane
    input wire logic idle_o,  // engine idle
    // RAS
    input wire logic ras_inj_valid_i,  // parity injection pulse
    input wire logic [hce_pkg::LANE_IDX_W-1:0] ras_inj_lane_i,  // parity injection lane
    input wire logic ras_parity_err_o,  // parity error pulse
    // Internal (bound by name): a job cut short by a key zeroization hands on its squeeze
    // command, after which the engine zeroizes the core
    input wire logic zero_cut_i
);

  import hce_pkg::*;

  // The simulation starts from random state, and a first clock edge can come before the
  // testbench drives reset: no property is checked until rst_ni has been low once. This flag is
  // testbench state, the only one here with an initial value.
  // Testbench-only flag: its initial value is what marks "before the first reset".
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic chk_rst_n;  // checker reset: the engine's, and low until the first reset

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign chk_rst_n = rst_ni && reset_seen;

  localparam int unsigned NumLanes = 2;  // job lanes of one engine
  localparam int unsigned OpenW = 8;  // width of the open job lane counters
  localparam int unsigned IdleLagCycles = 3;  // cycles an open job lane may show idle_o
  localparam logic [EKEEP_CNT_W-1:0] KeepFull = EKEEP_CNT_W'(EBEAT_BYTES);  // 8 bytes

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  hce_hs_chk #(
      .Width($bits(eng_job_t))
  ) u_job_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(job_valid_i),
      .ready_i(job_ready_o),
      .data_i (job_i)
  );

  for (genvar l = 0; l < NumLanes; l++) begin : gen_dat_chk
    hce_hs_chk #(
        .Width($bits(ebeat_t))
    ) u_dat_hs_chk (
        .clk_i  (clk_i),
        .rst_ni (chk_rst_n),
        .valid_i(dat_valid_i[l]),
        .ready_i(dat_ready_o[l]),
        .data_i (dat_i[l])
    );

    a_dat_keep_range :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n)
        dat_valid_i[l] |-> dat_i[l].keep <= KeepFull)
    else $error("lane %0d message beat keep %0d above 8", l, dat_i[l].keep);

    a_dat_lane_field :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n)
        dat_valid_i[l] |-> dat_i[l].lane == l[0])
    else $error("lane %0d message beat carries lane %0d", l, dat_i[l].lane);

    a_dat_keep_zero_last :
    assert property (@(posedge clk_i) disable iff (!chk_rst_n)
        dat_valid_i[l] && dat_i[l].keep == '0 |-> dat_i[l].last)
    else $error("lane %0d message beat with keep 0 is not a last beat", l);
  end : gen_dat_chk

  hce_hs_chk #(
      .Width($bits(key_req_t))
  ) u_key_req_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(key_req_valid_o),
      .ready_i(key_req_ready_i),
      .data_i (key_req_o)
  );

  hce_hs_chk #(
      .Width($bits(ebeat_t))
  ) u_out_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(out_valid_o),
      .ready_i(out_ready_i),
      .data_i (out_o)
  );

  hce_hs_chk #(
      .Width($bits(eng_sts_t))
  ) u_sts_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (chk_rst_n),
      .valid_i(sts_valid_o),
      .ready_i(sts_ready_i),
      .data_i (sts_o)
  );

  a_job_unpaired_lane0 :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      job_valid_i && !job_i.paired |-> !job_i.lane)
  else $error("job header for lane 1 that is not paired");

  a_job_paired_mode :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      job_valid_i && job_i.paired |-> job_i.mode inside {MODE_SHA224, MODE_SHA256})
  else $error("paired job header with mode %0d (pairs are SHA-224/256 only)", job_i.mode);

  // -----------------------------------------------------------------------------------------
  // Bookkeeping: job lanes open (accepted, no status yet), key requests and responses owed,
  // and the output packet in progress.
  // -----------------------------------------------------------------------------------------
  logic                     job_acc;
  logic                     sts_acc;
  logic                     out_acc;
  logic                     key_req_acc;
  logic                     job_lane;
  logic                     job_is_mac;
  logic [        OpenW-1:0] open_q      [NumLanes];
  logic [        OpenW-1:0] key_owed_q;
  logic [        OpenW-1:0] rsp_owed_q;
  logic                     out_open_q;
  logic                     out_lane_q;
  logic                     any_open;
  logic [IdleLagCycles-1:0] open_hist_q;

  assign job_acc     = job_valid_i && job_ready_o;
  assign sts_acc     = sts_valid_o && sts_ready_i;
  assign out_acc     = out_valid_o && out_ready_i;
  assign key_req_acc = key_req_valid_o && key_req_ready_i;
  assign job_lane    = job_i.paired ? job_i.lane : 1'b0;
  assign job_is_mac  = job_i.opcode == OP_MAC;
  assign any_open    = (open_q[0] != '0) || (open_q[1] != '0);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_open
    localparam logic LaneBit = l[0];
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[l] <= '0;
      end else begin
        open_q[l] <= open_q[l] + OpenW'(job_acc && job_lane == LaneBit)
                               - OpenW'(sts_acc && sts_o.lane == LaneBit);
      end
    end
  end : gen_open

  // A session part (one at a time in the engine) may send one key request of its own: whether
  // it is keyed comes from its slot, which the port does not show. The jobs accepted before the
  // part have started before it, so a request while both are owed is the OP_MAC job's.
  logic             job_is_part;
  logic             part_open_q;  // a part is accepted and its status has not left
  logic             part_req_q;  // it has sent its key request
  hce_pkg::job_id_t part_id_q;
  logic             part_req_acc;  // the accepted key request is the part's

  assign job_is_part = (job_i.opcode == OP_INIT) || (job_i.opcode == OP_UPDATE) ||
                       (job_i.opcode == OP_FINAL) || (job_i.opcode == OP_SQUEEZE);
  assign part_req_acc = key_req_acc && (key_owed_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_owed_q <= '0;
    end else begin
      key_owed_q <= key_owed_q + OpenW'(job_acc && job_is_mac) - OpenW'(key_req_acc &&
                                                                         !part_req_acc);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_open_q <= 1'b0;
      part_req_q  <= 1'b0;
      part_id_q   <= '0;
    end else if (job_acc && job_is_part) begin
      part_open_q <= 1'b1;
      part_req_q  <= 1'b0;
      part_id_q   <= job_i.id;
    end else begin
      if (sts_acc && (sts_o.id == part_id_q)) begin
        part_open_q <= 1'b0;
      end
      if (part_req_acc) begin
        part_req_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_owed_q <= '0;
    end else begin
      rsp_owed_q <= rsp_owed_q + OpenW'(key_req_acc) - OpenW'(key_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_lane_q <= 1'b0;
    end else if (out_acc) begin
      out_open_q <= !out_o.last;
      out_lane_q <= out_o.lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_hist_q <= '0;
    end else begin
      open_hist_q <= {open_hist_q[IdleLagCycles-2:0], any_open};
    end
  end

  // -----------------------------------------------------------------------------------------
  // Output stream
  // -----------------------------------------------------------------------------------------
  a_out_keep_range :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      out_valid_o |-> out_o.keep != '0 && out_o.keep <= KeepFull)
  else $error("output keep %0d not in 1..8", out_o.keep);

  a_out_no_poison :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) out_valid_o |-> !out_o.poison)
  else $error("poison set on an output beat");

  a_out_not_interleaved :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      out_valid_o && out_open_q |-> out_o.lane == out_lane_q)
  else $error("output of lane %0d inside the output of lane %0d", out_o.lane, out_lane_q);

  a_out_for_open_lane :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      out_valid_o |-> open_q[out_o.lane] != '0)
  else $error("output on lane %0d with no accepted job lane open", out_o.lane);

  // -----------------------------------------------------------------------------------------
  // Status
  // -----------------------------------------------------------------------------------------
  a_sts_for_open_lane :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sts_valid_o |-> open_q[sts_o.lane] != '0)
  else $error("status on lane %0d with no accepted job lane open", sts_o.lane);

  a_sts_after_output :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sts_valid_o && out_open_q |-> sts_o.lane != out_lane_q)
  else $error("status of lane %0d inside that lane's output", sts_o.lane);

  a_sts_core :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      sts_valid_o |-> sts_o.core == CORE_W'(CoreIndex))
  else $error("status core %0d, CoreIndex %0d", sts_o.core, CoreIndex);

  // -----------------------------------------------------------------------------------------
  // Key store
  // -----------------------------------------------------------------------------------------
  a_key_req_for_mac_job :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      key_req_valid_o |-> (key_owed_q != '0) || (part_open_q && !part_req_q))
  else $error("key request with no accepted OP_MAC job lane or session part waiting for a key");

  a_key_rsp_for_req :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) key_rsp_valid_i |-> rsp_owed_q != '0)
  else $error("key response with no key request outstanding");

  // -----------------------------------------------------------------------------------------
  // Control
  // -----------------------------------------------------------------------------------------
  a_idle_low_while_open :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n) (&open_hist_q) && any_open |-> !idle_o)
  else $error("idle_o high while a job lane is open");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      idle_o |-> !out_valid_o && !sts_valid_o && !key_req_valid_o)
  else $error("idle_o high while an output beat, a status or a key request is offered");

  c_zero_cut :
  cover property (@(posedge clk_i) disable iff (!chk_rst_n) zero_cut_i);

  a_ras_inj_lane_range :
  assert property (@(posedge clk_i) disable iff (!chk_rst_n)
      ras_inj_valid_i |-> ras_inj_lane_i < LANE_IDX_W'(LANES))
  else $error("parity injection lane %0d not in 0..24", ras_inj_lane_i);

endmodule

`default_nettype wire
