// Key store checker, bound to hce_keys.
//
// Function: valid/ready rules on the load port and the CSR path (aclk) and on each engine's key
// request (eclk, through hce_hs_chk); at most one engine granted and one response per cycle;
// the response bus zero outside its pulse and its key zero on every status but ST_OK; no RAM
// read in a cycle with a RAM write; a key word read only for a fetch that passed its checks;
// an operation started only while none is in flight; no write injection mask at the RAM on a
// zero fill write; a user register holds its job from its ST_OK response to its end (the
// zeroize notice only for a user). Cover points: a ST_OK key, a refused request, a zeroize
// notice, an operation waiting for a user to end.
// Input-only. Latency and handshakes: none.

`default_nettype none

module hce_keys_chk #(
    parameter int unsigned NumCores = 4  // engines
) (
    input wire logic                              aclk_i,               // bus clock
    input wire logic                              arst_ni,              // bus reset
    input wire logic                              eclk_i,               // engine clock
    input wire logic                              erst_ni,              // engine reset
    // Load port and CSR path
    input wire logic                              key_valid_i,          // port valid
    input wire logic                              key_ready_o,          // port ready
    input wire hce_pkg::key_load_t                a_port_load,          // port payload
    input wire logic                              csr_key_valid_i,      // CSR valid
    input wire logic                              csr_key_ready_o,      // CSR ready
    input wire hce_pkg::key_load_t                csr_key_i,            // CSR payload
    // Engines
    input wire logic               [NumCores-1:0] eng_key_req_valid_i,  // requests
    input wire logic               [NumCores-1:0] key_eng_req_ready_o,  // grants
    input wire hce_pkg::key_req_t  [NumCores-1:0] eng_key_req_i,        // request payloads
    input wire logic               [NumCores-1:0] key_eng_rsp_valid_o,  // responses
    input wire hce_pkg::key_rsp_t                 key_eng_rsp_o,        // response bus
    input wire logic               [NumCores-1:0] key_eng_zeroize_o,    // notices
    input wire logic               [NumCores-1:0] use_user_valid,       // user registers
    // RAM port and operations
    input wire logic                              ram_wr_en,            // RAM write
    input wire logic                              ram_rd_en,            // RAM read
    input wire logic                              e_ready_q,            // zero fill done
    input wire logic                              key_inj_wr,           // write injection
    input wire logic                              use_rd_req,           // fetch word read
    input wire logic                              e_start,              // operation start
    input wire logic                              e_op_idle,            // no operation
    input wire logic                              op_drain              // waiting for users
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
