// CSR path of the key store: the write-only staging registers, KEY_CMD and KEY_STATUS.
//
// Function: KEY_DATA0 to KEY_DATA15, KEY_LEN and KEY_POLICY stage a key; a KEY_CMD write hands
// {OP, SLOT} and the staged key to the key store's intake (csr_key_valid_o until taken, then the
// staging registers are cleared to zero) and sets KEY_STATUS.BUSY until the operation's done
// report, which sets DONE or REFUSED with its reason and slot. Refused here, answering SLVERR
// and writing nothing: a KEY_CMD while BUSY (KEY_STATUS records KEY_REF_BUSY) and a staging
// write while BUSY or while CFG_LOCK.KEY_CSR is set. A LOAD, LOAD_LOCK or LOCK command while
// CFG_LOCK.KEY_CSR is set is refused with KEY_REF_CSR_OFF in KEY_STATUS (answered OKAY). The
// read data has no input from the staging registers or the key store's key bits: key
// registers read 0 by construction.
// Latency: a command reaches the intake the cycle after its write; KEY_STATUS follows the
// done report in the cycle after it.
// Handshakes: csr_key_valid_o/csr_key_ready_i valid/ready; key_done_i is a pulse.

`default_nettype none

module hce_csr_key #(
    parameter int unsigned NumKeys = 16  // key slots: bits of the slot maps that exist
) (
    input wire logic clk_i,  // aclk
    input wire logic rst_ni,  // aclk reset
    // Register write (mapped and allowed by its access rule; refused here by wr_refused_o)
    // and read of the key range
    input wire logic wr_i,  // write allowed
    input wire logic [7:2] wr_off_i,  // word offset
    input wire logic [31:0] wr_data_i,
    input wire logic [3:0] wr_strb_i,
    output logic wr_refused_o,  // answer SLVERR
    input wire logic [7:2] rd_off_i,
    output logic [31:0] rd_value_o,
    input wire logic key_csr_off_i,  // CFG_LOCK.KEY_CSR
    // Key store
    output logic csr_key_valid_o,
    input wire logic csr_key_ready_i,
    output hce_pkg::key_load_t csr_key_o,
    input wire logic key_done_i,  // pulse
    input wire hce_pkg::key_done_t key_done_rpt_i,
    input wire logic [hce_pkg::MAX_KEYS-1:0] slot_valid_i,
    input wire logic [hce_pkg::MAX_KEYS-1:0] slot_locked_i,
    output logic refused_o  // pulse: ERR_CAUSE.KEY
);

  import hce_pkg::*;

  if (NumKeys < 1 || NumKeys > MAX_KEYS) begin : gen_keys_check
    $error("hce_csr_key: NumKeys must be 1 to 16");
  end

  // Word offsets inside the key range (byte offset / 4).
  localparam logic [7:2] OFF_DATA_LAST = 6'h0F;  // KEY_DATA15 at 0x23C
  localparam logic [7:2] OFF_LEN = 6'h10;  // 0x240
  localparam logic [7:2] OFF_POLICY = 6'h11;  // 0x244
  localparam logic [7:2] OFF_CMD = 6'h12;  // 0x248
  localparam logic [7:2] OFF_STATUS = 6'h13;  // 0x24C
  localparam logic [7:2] OFF_VALID = 6'h14;  // 0x250
  localparam logic [7:2] OFF_LOCKED = 6'h15;  // 0x254
  // Field positions.
  localparam int unsigned CMD_SLOT_LSB = 0;
  localparam int unsigned CMD_OP_LSB = 8;
  localparam int unsigned ST_BUSY_BIT = 0;
  localparam int unsigned ST_DONE_BIT = 1;
  localparam int unsigned ST_REFUSED_BIT = 2;
  localparam int unsigned ST_REASON_LSB = 4;
  localparam int unsigned ST_SLOT_LSB = 8;
  localparam logic [MAX_KEYS-1:0] SLOT_MASK = MAX_KEYS'((1 << NumKeys) - 1);

  logic        [KEY_CSR_WORDS-1:0][31:0] stg_data_q;  // key material: reset, cleared
  logic        [    KEY_LEN_W-1:0]       stg_len_q;
  key_policy_t                           stg_policy_q;
  logic                                  stg_clear;
  logic                                  ks_busy_q;  // the CSR path's operation not done
  logic                                  ks_pend_q;  // command offered to the intake
  key_op_e                               ks_op_q;
  logic        [   KEY_SLOT_W-1:0]       ks_slot_q;
  logic                                  ks_done_q;
  logic                                  ks_refused_q;
  key_refuse_e                           ks_reason_q;
  logic        [   KEY_SLOT_W-1:0]       ks_rpt_slot_q;
  logic                                  wr_stage;  // write of a staging register
  logic                                  wr_cmd;
  logic                                  wr_status;
  logic                                  cmd_busy;  // KEY_CMD refused: BUSY
  logic                                  cmd_off;  // KEY_CMD refused: CSR_OFF
  logic                                  cmd_take;
  key_op_e                               cmd_op;
  logic        [   KEY_SLOT_W-1:0]       cmd_slot;
  logic        [             31:0]       wr_ones;
  logic                                  op_load;

  assign wr_stage = wr_i && (wr_off_i <= OFF_POLICY);
  assign wr_cmd = wr_i && (wr_off_i == OFF_CMD);
  assign wr_status = wr_i && (wr_off_i == OFF_STATUS);
  assign cmd_op = key_op_e'(wr_data_i[CMD_OP_LSB+:2]);
  assign cmd_slot = wr_data_i[CMD_SLOT_LSB+:KEY_SLOT_W];
  assign cmd_busy = wr_cmd && ks_busy_q;
  assign cmd_off = wr_cmd && !ks_busy_q && key_csr_off_i && (cmd_op != KEY_OP_ZEROIZE);
  assign cmd_take = wr_cmd && !ks_busy_q && !cmd_off;
  assign wr_refused_o = cmd_busy || (wr_stage && (ks_busy_q || key_csr_off_i));
  assign stg_clear = ks_pend_q && csr_key_ready_i;
  assign op_load = (ks_op_q == KEY_OP_LOAD) || (ks_op_q == KEY_OP_LOAD_LOCK);
  assign refused_o = cmd_busy || cmd_off || (key_done_i && (key_done_rpt_i.reason != KEY_REF_NONE));

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      wr_ones[8*b+:8] = wr_strb_i[b] ? wr_data_i[8*b+:8] : 8'h00;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Staging registers: byte strobes apply; cleared when the intake takes the command
  // ---------------------------------------------------------------------------------------------
  for (genvar w = 0; w < KEY_CSR_WORDS; w++) begin : gen_stage
    localparam logic [7:2] WordOff = 6'(w);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stg_data_q[w] <= '0;
      end else if (stg_clear) begin
        stg_data_q[w] <= '0;
      end else if (wr_stage && !wr_refused_o && (wr_off_i == WordOff)) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (wr_strb_i[b]) begin
            stg_data_q[w][8*b+:8] <= wr_data_i[8*b+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_len_q    <= '0;
      stg_policy_q <= '0;
    end else if (stg_clear) begin
      stg_len_q    <= '0;
      stg_policy_q <= '0;
    end else if (wr_stage && !wr_refused_o) begin
      if ((wr_off_i == OFF_LEN) && wr_strb_i[0]) begin
        stg_len_q <= wr_data_i[KEY_LEN_W-1:0];
      end
      if (wr_off_i == OFF_POLICY) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (wr_strb_i[b]) begin
            stg_policy_q[8*b+:8] <= wr_data_i[8*b+:8];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command and status
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ks_busy_q     <= 1'b0;
      ks_pend_q     <= 1'b0;
      ks_op_q       <= KEY_OP_LOAD;
      ks_slot_q     <= '0;
      ks_done_q     <= 1'b0;
      ks_refused_q  <= 1'b0;
      ks_reason_q   <= KEY_REF_NONE;
      ks_rpt_slot_q <= '0;
    end else begin
      if (cmd_take) begin
        ks_busy_q <= 1'b1;
        ks_pend_q <= 1'b1;
        ks_op_q   <= cmd_op;
        ks_slot_q <= cmd_slot;
      end else begin
        if (stg_clear) begin
          ks_pend_q <= 1'b0;
        end
        if (key_done_i) begin
          ks_busy_q <= 1'b0;
        end
      end
      // The report of an operation, or of a command refused here; a write of 1 clears DONE
      // and REFUSED (a report in the same cycle wins).
      if (key_done_i) begin
        ks_done_q     <= (key_done_rpt_i.reason == KEY_REF_NONE);
        ks_refused_q  <= (key_done_rpt_i.reason != KEY_REF_NONE);
        ks_reason_q   <= key_done_rpt_i.reason;
        ks_rpt_slot_q <= key_done_rpt_i.slot;
      end else if (cmd_busy || cmd_off) begin
        ks_done_q     <= 1'b0;
        ks_refused_q  <= 1'b1;
        ks_reason_q   <= cmd_busy ? KEY_REF_BUSY : KEY_REF_CSR_OFF;
        ks_rpt_slot_q <= cmd_slot;
      end else if (wr_status) begin
        ks_done_q    <= ks_done_q && !wr_ones[ST_DONE_BIT];
        ks_refused_q <= ks_refused_q && !wr_ones[ST_REFUSED_BIT];
      end
    end
  end

  // The staged key goes to the intake for a load only.
  always_comb begin
    csr_key_o          = '0;
    csr_key_o.op       = ks_op_q;
    csr_key_o.slot     = ks_slot_q;
    csr_key_o.from_csr = 1'b1;
    if (op_load) begin
      csr_key_o.len    = stg_len_q;
      csr_key_o.policy = stg_policy_q;
      for (int unsigned w = 0; w < KEY_CSR_WORDS; w++) begin
        csr_key_o.key[32*w+:32] = stg_data_q[w];
      end
    end
  end
  assign csr_key_valid_o = ks_pend_q;

  // ---------------------------------------------------------------------------------------------
  // Read values: status and the slot maps only
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_value_o = '0;
    unique case (rd_off_i)
      OFF_STATUS: begin
        rd_value_o[ST_BUSY_BIT]             = ks_busy_q;
        rd_value_o[ST_DONE_BIT]             = ks_done_q;
        rd_value_o[ST_REFUSED_BIT]          = ks_refused_q;
        rd_value_o[ST_REASON_LSB+:3]        = ks_reason_q;
        rd_value_o[ST_SLOT_LSB+:KEY_SLOT_W] = ks_rpt_slot_q;
      end
      OFF_VALID:  rd_value_o[MAX_KEYS-1:0] = slot_valid_i & SLOT_MASK;
      OFF_LOCKED: rd_value_o[MAX_KEYS-1:0] = slot_locked_i & SLOT_MASK;
      default:    rd_value_o = '0;
    endcase
  end

  // The data key byte order: KEY_DATA word i holds bytes 4i to 4i + 3, byte 4i in bits 7:0,
  // which is the packed order of stg_data_q (word 0 in bits 31:0).
  logic unused_last;
  assign unused_last = ^{OFF_DATA_LAST, wr_ones[31:3], key_done_rpt_i.from_csr, key_done_rpt_i.op};

endmodule

`default_nettype wire
