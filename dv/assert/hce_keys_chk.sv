// Key store checker, bound to hce_keys.
//
// Function: valid/ready rules on the load port and the CSR path (aclk) and on each engine's key
// request (eclk, through hce_hs_chk); at most one engine granted and one response per cycle;
// the response bus zero outside its pulse and its key zero on every status but ST_OK; no RAM
// read in a cycle with a RAM write; a key word read only for a fetch that passed its checks;
// an operation started only while none is in flight; no write injection mask at the RAM on a
// zero fill write; a user register holds its job from its ST_OK response to its end (the
// zeroize notice only for a user); no completion accepted while the acceptance crossing has
// no room, and every acceptance reaches eclk, in order (its number follows the last one read
// since the engine-domain reset); no accepted completion names a job that is still a user
// (job identities unique among the jobs in flight, and the acceptance stream ahead of them); a
// retiring register is freed only by the record of the job that filled it: the record
// numbered in it carries the job's identity, was accepted after the job's end and has had its
// done report (a model of the record numbers kept here from the aclk ports). Cover points: a
// ST_OK key, a refused request, a zeroize notice, an operation waiting for a user to end, a
// retiring register freed, the acceptance crossing holding the queue manager back.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_keys_chk #(
    parameter int unsigned NumCores = 4,  // engines
    parameter int unsigned RetPerEng = 2,  // retiring registers per engine
    parameter int unsigned RecTagW = 6,  // record number bits
    localparam int unsigned NumRet = NumCores * RetPerEng
) (
    input wire logic aclk_i,  // bus clock
    input wire logic arst_ni,  // bus reset
    input wire logic eclk_i,  // engine clock
    input wire logic erst_ni,  // engine reset
    // Load port and CSR path
    input wire logic key_valid_i,  // port valid
    input wire logic key_ready_o,  // port ready
    input wire hce_pkg::key_load_t a_port_load,  // port payload
    input wire logic csr_key_valid_i,  // CSR valid
    input wire logic csr_key_ready_o,  // CSR ready
    input wire hce_pkg::key_load_t csr_key_i,  // CSR payload
    // Engines
    input wire logic [NumCores-1:0] eng_key_req_valid_i,  // requests
    input wire logic [NumCores-1:0] key_eng_req_ready_o,  // grants
    input wire hce_pkg::key_req_t [NumCores-1:0] eng_key_req_i,  // request payloads
    input wire logic [NumCores-1:0] key_eng_rsp_valid_o,  // responses
    input wire hce_pkg::key_rsp_t key_eng_rsp_o,  // response bus
    input wire logic [NumCores-1:0] key_eng_zeroize_o,  // notices
    input wire logic [NumCores-1:0] use_user_valid,  // user registers
    // RAM port and operations
    input wire logic ram_wr_en,  // RAM write
    input wire logic ram_rd_en,  // RAM read
    input wire logic e_ready_q,  // zero fill done
    input wire logic key_inj_wr,  // write injection
    input wire logic use_rd_req,  // fetch word read
    input wire logic e_start,  // operation start
    input wire logic e_op_idle,  // no operation
    input wire logic op_drain,  // waiting for users
    // Records (aclk ports) and the user and retiring registers (eclk)
    input wire logic cpl_accept_i,  // completion accepted
    input wire hce_pkg::job_id_t cpl_accept_id_i,  // its job
    input wire logic cpl_accept_ready_o,  // the acceptance crossing has room
    input wire logic rec_done_i,  // record done
    input wire logic e_acc_valid,  // acceptance in eclk
    input wire hce_pkg::job_id_t e_acc_id,  // its job
    input wire logic [RecTagW-1:0] e_acc_num,  // its record number
    input wire logic e_wipe,  // bus-reset wipe
    input wire hce_pkg::job_id_t [NumCores-1:0] use_user_id,  // users' jobs
    input wire logic [NumRet-1:0] use_ret_valid,  // retiring registers
    input wire hce_pkg::job_id_t [NumRet-1:0] use_ret_id,  // their jobs
    input wire logic [NumRet-1:0] use_ret_match,  // record number known
    input wire logic [NumRet-1:0][RecTagW-1:0] use_ret_num  // the record's number
);

  import hce_pkg::*;

  hce_hs_chk #(
      .Width($bits(key_load_t))
  ) u_port_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(key_valid_i),
      .ready_i(key_ready_o),
      .data_i (a_port_load)
  );

  hce_hs_chk #(
      .Width($bits(key_load_t))
  ) u_csr_hs_chk (
      .clk_i  (aclk_i),
      .rst_ni (arst_ni),
      .valid_i(csr_key_valid_i),
      .ready_i(csr_key_ready_o),
      .data_i (csr_key_i)
  );

  for (genvar e = 0; e < NumCores; e++) begin : gen_eng
    hce_hs_chk #(
        .Width($bits(key_req_t))
    ) u_req_hs_chk (
        .clk_i  (eclk_i),
        .rst_ni (erst_ni),
        .valid_i(eng_key_req_valid_i[e]),
        .ready_i(key_eng_req_ready_o[e]),
        .data_i (eng_key_req_i[e])
    );

    a_notice_user :
    assert property (@(posedge eclk_i) disable iff (!erst_ni)
        key_eng_zeroize_o[e] |-> use_user_valid[e])
    else $error("zeroize notice to engine %0d, which is no user", e);
  end

  // ---------------------------------------------------------------------------------------------
  // Record numbers, modelled from the aclk ports: the n-th accepted completion is record n, its
  // identity kept in a table of the last 2^RecTagW; the done reports count in the same order.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumRecs = 2 ** RecTagW;
  localparam logic [RecTagW-1:0] HalfRange = RecTagW'(NumRecs / 2);

  logic    [RecTagW-1:0] chk_acc_q;  // records accepted
  logic    [RecTagW-1:0] chk_done_q;  // records done
  job_id_t               chk_id_q                       [NumRecs];

  always_ff @(posedge aclk_i or negedge arst_ni) begin : rec_model
    if (!arst_ni) begin
      chk_acc_q  <= '0;
      chk_done_q <= '0;
    end else begin
      if (cpl_accept_i) begin
        chk_acc_q <= chk_acc_q + 1'b1;
        chk_id_q[chk_acc_q] <= cpl_accept_id_i;
      end
      if (rec_done_i) begin
        chk_done_q <= chk_done_q + 1'b1;
      end
    end
  end

  logic wipe_q;  // the wipe one eclk cycle ago

  always_ff @(posedge eclk_i or negedge erst_ni) begin : wipe_reg
    if (!erst_ni) begin
      wipe_q <= 1'b0;
    end else begin
      wipe_q <= e_wipe;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // No acceptance lost. At the aclk port: none while the crossing has no room. End to end:
  // the numbers read in eclk follow on from one another. The FIFO's clear after a reset of
  // either domain drops the words it holds (the same reset empties the retiring registers that
  // could use them), so the check is armed by the first word read after each engine-domain
  // reset, which a bus-domain reset also gives (the key store's eclk side takes both).
  // ---------------------------------------------------------------------------------------------
  logic               acc_armed_q;  // a word was read since the engine-domain reset
  logic [RecTagW-1:0] acc_last_q;  // the number of the last word read

  always_ff @(posedge eclk_i or negedge erst_ni) begin : acc_order_reg
    if (!erst_ni) begin
      acc_armed_q <= 1'b0;
      acc_last_q  <= '0;
    end else if (e_acc_valid) begin
      acc_armed_q <= 1'b1;
      acc_last_q  <= e_acc_num;
    end
  end

  a_acc_room :
  assert property (@(posedge aclk_i) disable iff (!arst_ni) cpl_accept_i |-> cpl_accept_ready_o)
  else $error("a completion was accepted while the key store's acceptance crossing was full");

  a_acc_in_order :
  assert property (@(posedge eclk_i) disable iff (!erst_ni)
      e_acc_valid && acc_armed_q |-> e_acc_num == acc_last_q + 1'b1)
  else
    $error(
        "accepted completion lost before the key store's eclk side: record %0d read after %0d",
        $sampled(
            e_acc_num
        ),
        $sampled(
            acc_last_q
        )
    );

  c_acc_held :
  cover property (@(posedge aclk_i) disable iff (!arst_ni) !cpl_accept_ready_o);

  for (genvar r = 0; r < NumRet; r++) begin : gen_ret
    logic               valid_q;  // the register's valid bit one cycle ago
    logic               match_q;  // ... and its match bit
    logic [RecTagW-1:0] snap_q;  // records accepted at the edge that filled the register
    logic [RecTagW-1:0] after_set;  // the record's number past that count
    logic [RecTagW-1:0] done_past;  // records done past the record's number
    logic               freed;  // the register was freed by a record (not by the wipe)
    logic               own_ok;

    always_ff @(posedge eclk_i or negedge erst_ni) begin : ret_snap
      if (!erst_ni) begin
        valid_q <= 1'b0;
        match_q <= 1'b0;
        snap_q  <= '0;
      end else begin
        valid_q <= use_ret_valid[r];
        match_q <= use_ret_match[r];
        // Taken at every edge while the register is free, so the last one is the edge that
        // fills it: an edge later the job's own completion may already be accepted (its status
        // is in the crossing at its end, and at a slow eclk an eclk cycle is many aclk ones).
        if (!use_ret_valid[r]) begin
          snap_q <= chk_acc_q;
        end
      end
    end

    // The job's number, identity and slot stay in the register after it is freed.
    assign freed = valid_q && !use_ret_valid[r] && !wipe_q;
    assign after_set = use_ret_num[r] - snap_q;
    assign done_past = chk_done_q - use_ret_num[r] - 1'b1;
    assign own_ok = match_q && (chk_id_q[use_ret_num[r]] == use_ret_id[r]) &&
                    (after_set < HalfRange) && (done_past < HalfRange);

    a_ret_own_record :
    assert property (@(posedge eclk_i) disable iff (!erst_ni || !arst_ni) freed |-> own_ok)
    else $error("retiring register %0d freed by a record other than its job's", r);

    c_ret_freed :
    cover property (@(posedge eclk_i) disable iff (!erst_ni || !arst_ni) freed);
  end

  for (genvar e = 0; e < NumCores; e++) begin : gen_user_chk
    a_acc_not_user :
    assert property (@(posedge eclk_i) disable iff (!erst_ni || !arst_ni)
        e_acc_valid && use_user_valid[e] |-> e_acc_id != use_user_id[e])
    else $error("an accepted completion names engine %0d's key user, still in its engine", e);

    // Only the user fills one of its engine's retiring registers, and it was granted with one
    // free: it always finds one at its end.
    a_user_ret_room :
    assert property (@(posedge eclk_i) disable iff (!erst_ni)
        use_user_valid[e] |-> !(&use_ret_valid[e*RetPerEng+:RetPerEng]))
    else $error("engine %0d has a key user and no free retiring register", e);
  end

  c_ret_second :
  cover property (@(posedge eclk_i) disable iff (!erst_ni)
      (RetPerEng > 1) && (&use_ret_valid[RetPerEng-1:0]));

  a_grant_onehot :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) $onehot0(key_eng_req_ready_o))
  else $error("more than one key request granted");
  a_rsp_onehot :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) $onehot0(key_eng_rsp_valid_o))
  else $error("more than one key response in a cycle");
  a_rsp_zero_outside :
  assert property (@(posedge eclk_i) disable iff (!erst_ni)
      (key_eng_rsp_valid_o == '0) |-> (key_eng_rsp_o == '0))
  else $error("key response bus not zero outside a response");
  a_rsp_refused_zero :
  assert property (@(posedge eclk_i) disable iff (!erst_ni)
      (key_eng_rsp_valid_o != '0) && (key_eng_rsp_o.status != ST_OK) |-> key_eng_rsp_o.key == '0)
  else $error("a refused key response carries key bits");
  a_ram_one_access :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) !(ram_wr_en && ram_rd_en))
  else $error("key RAM read and written in one cycle");
  a_no_inj_fill :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) ram_wr_en && !e_ready_q |-> !key_inj_wr)
  else $error("key store zero fill write with an injection mask");
  a_fetch_read_granted :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) use_rd_req && !ram_wr_en |-> ram_rd_en)
  else $error("key fetch read request not issued on a free RAM port");
  a_one_operation :
  assert property (@(posedge eclk_i) disable iff (!erst_ni) e_start |-> e_op_idle)
  else $error("key operation started while another is in flight");

  c_rsp_ok :
  cover property (@(posedge eclk_i) disable iff (!erst_ni)
      (key_eng_rsp_valid_o != '0) && (key_eng_rsp_o.status == ST_OK));
  c_rsp_refused :
  cover property (@(posedge eclk_i) disable iff (!erst_ni)
      (key_eng_rsp_valid_o != '0) && (key_eng_rsp_o.status != ST_OK));
  c_notice :
  cover property (@(posedge eclk_i) disable iff (!erst_ni) key_eng_zeroize_o != '0);
  c_drain_wait :
  cover property (@(posedge eclk_i) disable iff (!erst_ni) op_drain && (use_user_valid != '0));

endmodule

`default_nettype wire
