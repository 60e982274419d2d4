// CSR access rules: which addresses are mapped, which are writable, and what AxPROT each needs.
//
// Function: decodes one access (word address, write or read, AxPROT) against the register map
// of the CSR periphery specification, "Responses" and "Access rules". An access to an unmapped
// or reserved offset, an address above bit 11, a queue block of an absent queue, or a write to
// a register with no writable field is refused with cause DECODE; an access whose AxPROT does
// not meet the register's rule (ANY, PRIV: AxPROT[0] = 1, PRIV_SEC: AxPROT[0] = 1 and
// AxPROT[1] = 0) with cause PROT. A refused access answers SLVERR, writes nothing and reads 0.
// The RAS range (0x100 to 0x1FF) follows the RAS unit microarchitecture, "Registers"; in the
// performance counter range (0x300 to 0x3FF) BYTES[q] is not built (unmapped).
// Latency: combinational.
// Handshakes: none.

`default_nettype none

module hce_csr_rule #(
    parameter int unsigned NumQueues = 8,  // queue blocks present, 1 to 8
    parameter int unsigned NumCores  = 4   // BUSY counters present, 1 to 4
) (
    input  wire logic [11:2] addr_i,     // word address inside the 4 KiB window
    input  wire logic        high_i,     // address bits above bit 11 are not zero
    input  wire logic        write_i,    // 1 = write, 0 = read
    input  wire logic [ 2:0] prot_i,     // AxPROT
    output logic             decode_o,   // refused: unmapped, or a write to a read-only register
    output logic             prot_o,     // refused: AxPROT does not meet the rule
    output logic             key_o,      // the key range 0x200 to 0x2FF, mapped
    output logic             ras_inj_o,  // a RAS injection register (INJ_*), mapped
    output logic             queue_o,    // a present queue block, mapped
    output logic             perf_o      // the performance counter range, mapped
);

  import hce_pkg::*;

  if (NumQueues < 1 || NumQueues > MAX_QUEUES) begin : gen_nq_check
    $error("hce_csr_rule: NumQueues must be 1 to 8");
  end
  if (NumCores < 1 || NumCores > MAX_CORES) begin : gen_nc_check
    $error("hce_csr_rule: NumCores must be 1 to 4");
  end

  // Access class of one register and direction.
  typedef enum logic [1:0] {
    RULE_NONE = 2'd0,  // not mapped, or no writable field (for a write)
    RULE_ANY  = 2'd1,
    RULE_PRIV = 2'd2,
    RULE_PSEC = 2'd3   // privileged and secure
  } rule_e;

  rule_e        rd_rule;
  rule_e        wr_rule;
  rule_e        rule;
  logic  [11:0] byte_addr;
  logic  [ 5:0] qoff;
  logic         qpresent;
  logic         is_key;
  logic         is_queue;
  logic         is_ras_inj;
  logic         is_perf;

  assign byte_addr = {addr_i, 2'b00};
  assign qoff      = byte_addr[5:0];
  assign qpresent  = (32'(byte_addr[9:6]) < NumQueues);

  always_comb begin
    rd_rule = RULE_NONE;
    wr_rule = RULE_NONE;
    is_key = 1'b0;
    is_queue = 1'b0;
    is_ras_inj = 1'b0;
    is_perf = 1'b0;
    if (!high_i) begin
      if (byte_addr[11:10] == 2'b01) begin
        // Queue blocks.
        if (qpresent) begin
          unique case (qoff)
            6'h00, 6'h04, 6'h08, 6'h0C, 6'h10, 6'h14, 6'h1C, 6'h34: begin
              rd_rule = RULE_ANY;
              wr_rule = RULE_PSEC;
            end
            6'h18, 6'h24: begin  // doorbells
              rd_rule = RULE_ANY;
              wr_rule = RULE_ANY;
            end
            6'h20, 6'h28, 6'h30: begin  // CQ_TAIL, QSTATUS, CPL_FAIL_IDX
              rd_rule = RULE_ANY;
            end
            6'h2C: begin  // QERR (CFG_REFUSED, write 1 to clear)
              rd_rule = RULE_ANY;
              wr_rule = RULE_PRIV;
            end
            default: ;
          endcase
          is_queue = (rd_rule != RULE_NONE);
        end
      end else if (byte_addr[11:8] == 4'h2) begin
        // Key range: KEY_DATA0-15, KEY_LEN, KEY_POLICY, KEY_CMD, KEY_STATUS, the bit maps.
        if (byte_addr[7:0] <= 8'h4C) begin
          rd_rule = RULE_PSEC;
          wr_rule = RULE_PSEC;
        end else if (byte_addr[7:0] <= 8'h54) begin
          rd_rule = RULE_PSEC;
        end
        is_key = (rd_rule != RULE_NONE);
      end else if (byte_addr[11:8] == 4'h1) begin
        // RAS range (RAS unit microarchitecture, "Registers").
        unique case (byte_addr[7:0])
          8'h00, 8'h08, 8'h24, 8'h28, 8'h30: begin  // RAS_CTRL, RAS_CAUSE_EN, CORR_THRESH,
            rd_rule = RULE_ANY;  // SCRUB_CTRL, TIMEOUT_CTRL
            wr_rule = RULE_PSEC;
          end
          8'h04, 8'h10, 8'h14, 8'h2C: begin  // RAS_CAUSE, ERRLOG_STATUS, ERRLOG_POP,
            rd_rule = RULE_ANY;  // SCRUB_STATUS
            wr_rule = RULE_PRIV;
          end
          8'h0C, 8'h18, 8'h1C, 8'h20, 8'h34, 8'h40, 8'h44, 8'h48, 8'h4C, 8'h50, 8'h54, 8'h58,
          8'h5C, 8'h60: begin  // RAS_TIME, ERRLOG_HEAD0-2, TIMEOUT_STATUS, the counters
            rd_rule = RULE_ANY;
          end
          8'h80, 8'h84, 8'h88, 8'h8C, 8'h90, 8'h94, 8'h98, 8'hA0, 8'hA4, 8'hA8, 8'hAC: begin
            rd_rule    = RULE_ANY;  // INJ_* of the RAMs, INJ_PAR of each core
            wr_rule    = RULE_PSEC;
            is_ras_inj = 1'b1;
          end
          default: ;
        endcase
      end else if (byte_addr[11:8] == 4'h3) begin
        // Performance counters: PERF_CTRL, then LO and HI words of each counter built.
        if (byte_addr[7:0] == 8'h00) begin
          rd_rule = RULE_ANY;
          wr_rule = RULE_PRIV;
        end else if (byte_addr[7:0] >= 8'h08 && byte_addr[7:0] <= 8'h2C) begin
          rd_rule = RULE_ANY;  // STALL_DISP, PAIR_ELIG, PAIRED, STALL_RD, STALL_WR
        end else if (byte_addr[7:0] == 8'h30 || byte_addr[7:0] == 8'h38) begin
          rd_rule = RULE_ANY;  // CTX_MULTI, CTX_RESIDENT (32 bits, no HI word)
        end else if (byte_addr[7:6] == 2'b01 && 32'(byte_addr[5:3]) < NumQueues) begin
          rd_rule = RULE_ANY;  // JOBS[q]
        end else if (byte_addr[7:6] == 2'b11 && 32'(byte_addr[5:3]) < NumCores) begin
          rd_rule = RULE_ANY;  // BUSY[c]
        end
        is_perf = (rd_rule != RULE_NONE);
      end else if (byte_addr[11:8] == 4'h0) begin
        // Global block.
        unique case (byte_addr[7:0])
          8'h00, 8'h04, 8'h08, 8'h0C, 8'h14, 8'h18, 8'h1C: begin
            rd_rule = RULE_ANY;  // VERSION, capabilities, STATUS, IP_ID, CAP_FEAT
          end
          8'h10, 8'h2C, 8'h3C: begin  // CTRL, COAL_CTRL, CFG_LOCK
            rd_rule = RULE_ANY;
            wr_rule = RULE_PSEC;
          end
          8'h20, 8'h24, 8'h28, 8'h30, 8'h34: begin  // IRQ_*, ERR_CAUSE, ERR_CAUSE_EN
            rd_rule = RULE_ANY;
            wr_rule = RULE_PRIV;
          end
          8'h38: begin  // ERR_ADDR
            rd_rule = RULE_ANY;
          end
          default: ;
        endcase
      end
    end
  end

  assign rule = write_i ? wr_rule : rd_rule;

  // Unmapped first; then a write to a mapped read-only register; then the access rule.
  always_comb begin
    decode_o = (rule == RULE_NONE);
    prot_o   = 1'b0;
    unique case (rule)
      RULE_PRIV: prot_o = !prot_i[AXPROT_PRIV];
      RULE_PSEC: prot_o = !prot_i[AXPROT_PRIV] || prot_i[AXPROT_NONSEC];
      default:   prot_o = 1'b0;
    endcase
  end

  assign key_o     = is_key;
  assign queue_o   = is_queue;
  assign ras_inj_o = is_ras_inj;
  assign perf_o    = is_perf;

endmodule

`default_nettype wire
