// Abacus-HCE register map (SystemRDL 2.0), Datacenter-RoT configuration: 8 queues. The
// Secure-boot configuration implements queue blocks 0 and 1; the queue blocks of absent queues
// answer SLVERR (ERR_CAUSE.DECODE) and read 0; the interrupt bits of absent queues read 0 and
// ignore writes.
//
// The CSR block (rtl/csr/hce_csr.sv) is written by hand to this map. `make regs` generates
// sw/hce_regs.h (PeakRDL c-header) and doc/registers/registers.rst (doc/registers/
// gen_regs_rst.py) from this file.

addrmap hce_regs {
    name = "Abacus-HCE registers";
    desc = "AXI4-Lite 32-bit register map of the Abacus-HCE hash and MAC offload engine.
An access to an unmapped or reserved address, a write to a register with no writable field,
an access that its AxPROT rule refuses and a write that CFG_LOCK refuses answer SLVERR, write
nothing and read 0 (CSR periphery specification). Key registers need privileged, secure
accesses (AxPROT[0] = 1, AxPROT[1] = 0) for reads and writes; CTRL, CFG_LOCK and the queue
configuration need them for writes; IRQ_STATUS, IRQ_ENABLE and IRQ_TEST need privileged
writes; the doorbells SQ_TAIL and CQ_HEAD and every read outside the key range take any
AxPROT, except PERF_CTRL writes (privileged) and COAL_CTRL and IRQ_COAL writes (privileged,
secure). 0x100-0x1FF is the RAS unit's range; in 0x300-0x3FF the per-queue BYTES counters are
not built (SLVERR). The map is shown
for Datacenter-RoT (8 queues); a configuration with fewer queues has queue blocks 0 to
NumQueues - 1 only: the queue blocks of absent queues answer SLVERR (ERR_CAUSE.DECODE) and read
0; the interrupt bits of absent queues read 0 and ignore writes. The capability registers read the configuration as built; the reset values
listed for them are those of Datacenter-RoT.";
    default regwidth = 32;
    default accesswidth = 32;

    reg {
        name = "Version";
        desc = "Register map version.";
        field { sw = r; hw = na; desc = "Patch level."; } PATCH[15:0] = 0x0;
        field { sw = r; hw = na; desc = "Minor version."; } MINOR[23:16] = 0x0;
        field { sw = r; hw = na; desc = "Major version."; } MAJOR[31:24] = 0x1;
    } VERSION @ 0x000;

    reg {
        name = "Configuration capabilities";
        desc = "Sizes of the configuration as built.";
        field { sw = r; hw = na; desc = "Unified cores."; } CORES[3:0] = 0x4;
        field { sw = r; hw = na; desc = "Submission and completion ring pairs."; }
            QUEUES[7:4] = 0x8;
        field { sw = r; hw = na; desc = "Saved context slots."; } CONTEXTS[14:8] = 0x40;
        field { sw = r; hw = na; desc = "Key slots."; } KEYS[19:15] = 0x10;
        field { sw = r; hw = na; desc = "AXI4 manager data width in bytes."; }
            DATA_BYTES[27:20] = 0x10;
    } CAP_CONFIG @ 0x004;

    reg {
        name = "Algorithm capabilities";
        desc = "Modes and features of this release as built (the same in every
configuration). A feature bit reads 1 exactly when the build has that feature and it runs at
the top level.";
        field { sw = r; hw = na; desc = "Bit m set for every mode_e value m implemented."; }
            MODES[19:0] = 0xfff3f;
        field { sw = r; hw = na; desc = "HMAC-SHA2."; } HMAC[24:24] = 0x1;
        field { sw = r; hw = na; desc = "Dual-lane SHA-224/256."; } DUAL_LANE[25:25] = 0x1;
        field { sw = r; hw = na; desc = "Chain jobs."; } CHAIN[26:26] = 0x1;
        field { sw = r; hw = na; desc = "Tree jobs."; } TREE[27:27] = 0x1;
        field { sw = r; hw = na; desc = "Multi-part sessions (saved contexts)."; }
            MULTI_PART[28:28] = 0x1;
        field { sw = r; hw = na; desc = "Key store."; } KEY_STORE[29:29] = 0x1;
    } CAP_ALGS @ 0x008;

    reg {
        name = "Size capabilities";
        desc = "Outstanding bursts and tree stack size.";
        field { sw = r; hw = na; desc = "Read bursts outstanding."; } RD_OUTSTANDING[7:0] = 0x10;
        field { sw = r; hw = na; desc = "Write bursts outstanding."; } WR_OUTSTANDING[15:8] = 0x8;
        field { sw = r; hw = na; desc = "Tree node stack entries."; } TREE_STACK[31:16] = 0x100;
    } CAP_SIZES @ 0x00C;

    reg {
        name = "Control";
        desc = "Global enable and abort.";
        field { sw = rw; hw = r; desc = "0: no new descriptor is fetched on any queue."; }
            ENABLE[0:0] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Write 1: abort every engine. Reads 0."; }
            ABORT[1:1] = 0x0;
    } CTRL @ 0x010;

    reg {
        name = "Status";
        desc = "Engine status.";
        field { sw = r; hw = w; desc = "No job anywhere in the engine."; } IDLE[0:0] = 0x1;
        field { sw = r; hw = w; desc = "Bit q: queue q is halted."; } HALTED[15:8] = 0x0;
    } STATUS @ 0x014;

    reg {
        name = "IP identification";
        desc = "Designer and product codes.";
        field { sw = r; hw = na; desc = "Product code."; } PRODUCT[15:0] = 0x4845;
        field { sw = r; hw = na; desc = "Designer code."; } DESIGNER[31:16] = 0x4142;
    } IP_ID @ 0x018;

    reg {
        name = "Periphery feature capabilities";
        desc = "One bit per CSR periphery feature built.";
        field { sw = r; hw = na; desc = "SLVERR responses."; } SLVERR[0:0] = 0x1;
        field { sw = r; hw = na; desc = "AxPROT access rules."; } AXPROT[1:1] = 0x1;
        field { sw = r; hw = na; desc = "CFG_LOCK."; } CFG_LOCK[2:2] = 0x1;
        field { sw = r; hw = na; desc = "ERR_CAUSE."; } ERR_CAUSE[3:3] = 0x1;
        field { sw = r; hw = na; desc = "Interrupt coalescing."; } COALESCE[4:4] = 0x1;
        field { sw = r; hw = na; desc = "Performance counters (0: the per-queue BYTES counters
are not built)."; } PERF[5:5] = 0x0;
        field { sw = r; hw = na; desc = "RAS unit."; } RAS[6:6] = 0x1;
        field { sw = r; hw = na; desc = "Key store CSR path."; } KEY_CSR[7:7] = 0x1;
        field { sw = r; hw = na; desc = "Key store load port."; } KEY_PORT[8:8] = 0x1;
    } CAP_FEAT @ 0x01C;

    reg {
        name = "Interrupt status";
        desc = "Write 1 to clear a bit.";
        field { sw = rw; hw = r; onwrite = woclr; hwset;
                desc = "Bit q: records written on completion queue q for descriptors with
FLAG_IRQ set reached IRQ_COAL.COUNT, or IRQ_COAL.TIMEOUT ticks passed since the first of them,
or a record with a status other than ST_OK was written. Set by the queue manager from the
coalescing of the CSR block, cleared by writing 1; it drives irq_cq[q]."; } CQ[7:0] = 0x0;
        field { sw = rw; hw = r; onwrite = woclr; hwset;
                desc = "A record with a status other than ST_OK was written, or an error event
set an ERR_CAUSE bit that ERR_CAUSE_EN enables. Set by the queue manager, cleared by writing 1;
it drives irq_err."; } ERR[8:8] = 0x0;
    } IRQ_STATUS @ 0x020;

    reg {
        name = "Interrupt enable";
        desc = "irq_cq[q] = IRQ_STATUS.CQ[q] and IRQ_ENABLE.CQ[q]; irq_err likewise.";
        field { sw = rw; hw = r; desc = "Completion queue interrupt enables."; } CQ[7:0] = 0x0;
        field { sw = rw; hw = r; desc = "Error interrupt enable."; } ERR[8:8] = 0x0;
    } IRQ_ENABLE @ 0x024;

    reg {
        name = "Interrupt test";
        desc = "Write 1 to a bit to set that IRQ_STATUS bit. Reads 0.";
        // One field per bit: SystemRDL allows singlepulse on one-bit fields only.
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[0]."; } CQ0[0:0] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[1]."; } CQ1[1:1] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[2]."; } CQ2[2:2] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[3]."; } CQ3[3:3] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[4]."; } CQ4[4:4] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[5]."; } CQ5[5:5] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[6]."; } CQ6[6:6] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.CQ[7]."; } CQ7[7:7] = 0x0;
        field { sw = w; hw = r; singlepulse; desc = "Set IRQ_STATUS.ERR."; } ERR[8:8] = 0x0;
    } IRQ_TEST @ 0x028;

    reg {
        name = "Interrupt coalescing control";
        desc = "Tick of the coalescing timers of every completion queue. Writes need privileged,
secure accesses and answer SLVERR while CFG_LOCK.QCFG is set.";
        field { sw = rw; hw = r; desc = "Tick = 2^PRESCALE aclk cycles."; } PRESCALE[3:0] = 0x8;
    } COAL_CTRL @ 0x02C;

    reg {
        name = "Error causes";
        desc = "Write 1 to clear a bit; an event in the same cycle as its clear leaves it set.
Every event that sets a bit enabled in ERR_CAUSE_EN sets IRQ_STATUS.ERR.";
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A completion record with a
status other than ST_OK."; } CPL[0:0] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A completion record write
failed."; } CPL_FAIL[1:1] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "An enabled RAS cause (no RAS
unit is built: reads 0)."; } RAS[2:2] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "An unmapped access or a write
to a read-only register."; } DECODE[3:3] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "An access refused by its
AxPROT rule."; } PROT[4:4] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A write refused by
CFG_LOCK."; } LOCKED[5:5] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A key load, zeroization or
lock refused (either path)."; } KEY[6:6] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A record with ST_KEY_POLICY,
ST_KEY_ZEROIZED or ST_ECC_KEY."; } KEY_USE[7:7] = 0x0;
    } ERR_CAUSE @ 0x030;

    reg {
        name = "Error cause enables";
        desc = "ERR_CAUSE bits that set IRQ_STATUS.ERR.";
        field { sw = rw; hw = r; desc = "Enables, one per ERR_CAUSE bit."; } EN[7:0] = 0xff;
    } ERR_CAUSE_EN @ 0x034;

    reg {
        name = "First refused access";
        desc = "The first refused access after ERR_CAUSE.DECODE, PROT and LOCKED were all 0;
cleared when software clears the last of them.";
        field { sw = r; hw = w; desc = "Byte address."; } ADDR[11:0] = 0x0;
        field { sw = r; hw = w; desc = "1: a write."; } WRITE[12:12] = 0x0;
        field { sw = r; hw = w; desc = "AxPROT of the access."; } AXPROT[15:13] = 0x0;
        field { sw = r; hw = w; desc = "An access is held."; } VALID[31:31] = 0x0;
    } ERR_ADDR @ 0x038;

    reg {
        name = "Configuration locks";
        desc = "Write 1 to set a lock; only a reset of the bus domain clears it.";
        field { sw = rw; hw = r; onwrite = wset; desc = "Queue configuration: SQ_BASE, CQ_BASE,
SIZE and SQ_HEAD writes answer SLVERR; a QCTRL write keeps HALT_ON_ERR and WEIGHT (SLVERR if it
tried to change them)."; } QCFG[0:0] = 0x0;
        field { sw = rw; hw = r; onwrite = wset; desc = "Key CSR path: KEY_DATA, KEY_LEN and
KEY_POLICY writes answer SLVERR; LOAD, LOAD_LOCK and LOCK commands are refused
(KEY_REF_CSR_OFF); ZEROIZE stays open."; } KEY_CSR[1:1] = 0x0;
        field { sw = rw; hw = r; onwrite = wset; desc = "RAS injection registers (none built
yet)."; } RAS_INJ[2:2] = 0x0;
    } CFG_LOCK @ 0x03C;

    reg {
        name = "Performance counter control";
        desc = "Writes need privileged accesses.";
        field { sw = rw; hw = r; desc = "1: the counters count."; } ENABLE[0:0] = 0x1;
        field { sw = w; hw = r; singlepulse; desc = "Write 1: clear every counter."; }
            CLEAR[1:1] = 0x0;
    } PERF_CTRL @ 0x300;

    // One 48-bit counter: LO then HI. A LO read copies bits 47:32 of that counter into the
    // shadow that every HI word reads until the next LO read.
    regfile perf_cnt_t {
        reg {
            name = "Counter bits 31:0";
            desc = "Reading it copies bits 47:32 into the HI shadow.";
            field { sw = r; hw = w; desc = "Count bits 31:0."; } COUNT[31:0] = 0x0;
        } LO @ 0x0;
        reg {
            name = "Counter bits 47:32";
            desc = "Bits 47:32 of the counter whose LO word was read last.";
            field { sw = r; hw = w; desc = "Count bits 47:32."; } COUNT[15:0] = 0x0;
        } HI @ 0x4;
    };

    perf_cnt_t PERF_STALL_DISP @ 0x308;
    PERF_STALL_DISP -> desc = "aclk cycles in which the dispatcher holds a checked job and no
issue finishes (no core free for it, or a pair or fence wait).";
    perf_cnt_t PERF_PAIR_ELIG @ 0x310;
    PERF_PAIR_ELIG -> desc = "Jobs dispatched to a core that were eligible for pairing (OP_HASH
SHA-224/256, or OP_CHAIN SHA-256 plain form; FLAG_NO_PAIR clear, checks passed).";
    perf_cnt_t PERF_PAIRED @ 0x318;
    PERF_PAIRED -> desc = "Jobs dispatched into a pair; the pairing rate is PAIRED / PAIR_ELIG.";
    perf_cnt_t PERF_STALL_RD @ 0x320;
    PERF_STALL_RD -> desc = "aclk cycles with ARVALID high and ARREADY low.";
    perf_cnt_t PERF_STALL_WR @ 0x328;
    PERF_STALL_WR -> desc = "aclk cycles with AWVALID high and AWREADY low, or WVALID high and
WREADY low.";
    reg {
        name = "Multi-part jobs dispatched";
        desc = "The dispatcher's context affinity counter of multi-part jobs (OP_INIT,
OP_UPDATE, OP_FINAL, OP_SQUEEZE, OP_CLEAR) dispatched to a core. 32 bits, saturating; reset
to 0 by the bus reset only (PERF_CTRL neither stops nor clears it).";
        field { sw = r; hw = w; desc = "Count."; } COUNT[31:0] = 0x0;
    } PERF_CTX_MULTI @ 0x330;
    reg {
        name = "Multi-part jobs dispatched to their resident core";
        desc = "Of the jobs PERF_CTX_MULTI counts, those dispatched to the core whose
resident slot was the job's slot (context affinity); the affinity rate is PERF_CTX_RESIDENT /
PERF_CTX_MULTI. 32 bits, saturating; reset to 0 by the bus reset only.";
        field { sw = r; hw = w; desc = "Count."; } COUNT[31:0] = 0x0;
    } PERF_CTX_RESIDENT @ 0x338;
    perf_cnt_t PERF_JOBS[8] @ 0x340 += 0x8;
    PERF_JOBS -> desc = "Completion records written for queue q (every status); absent queues'
counters are not built.";
    perf_cnt_t PERF_BUSY[4] @ 0x3C0 += 0x8;
    PERF_BUSY -> desc = "aclk cycles in which core c is not idle (its idle level synchronized
into aclk); absent cores' counters are not built.";

    reg {
        name = "Key data";
        desc = "Staged key bytes 4i to 4i + 3, byte 4i in bits 7:0. Write only (reads 0);
cleared when a KEY_CMD is taken. Writes answer SLVERR while KEY_STATUS.BUSY or
CFG_LOCK.KEY_CSR is set.";
        field { sw = w; hw = r; desc = "Key bytes."; } DATA[31:0] = 0x0;
    } KEY_DATA[16] @ 0x200 += 0x4;

    reg {
        name = "Key length";
        desc = "Staged key length in bytes, 0 to 64. Write only (reads 0).";
        field { sw = w; hw = r; desc = "Bytes."; } LEN[6:0] = 0x0;
    } KEY_LEN @ 0x240;

    reg {
        name = "Key policy";
        desc = "Staged policy word (key_policy_t): bit m of bits 19:0 allows mode_e m (bits
5:0 HMAC with the six SHA-2 modes, bits 19:16 the four KMAC modes), bit 24 + q allows queue q.
Write only (reads 0).";
        field { sw = w; hw = r; desc = "Policy word."; } POLICY[31:0] = 0x0;
    } KEY_POLICY @ 0x244;

    reg {
        name = "Key command";
        desc = "Writing starts an operation on the key store with the staged key. Write only
(reads 0). A write while KEY_STATUS.BUSY answers SLVERR (KEY_REF_BUSY).";
        field { sw = w; hw = r; desc = "Slot index."; } SLOT[3:0] = 0x0;
        field { sw = w; hw = r; desc = "key_op_e: 0 LOAD, 1 LOAD_LOCK, 2 ZEROIZE,
3 LOCK."; } OP[9:8] = 0x0;
    } KEY_CMD @ 0x248;

    reg {
        name = "Key status";
        desc = "State of the CSR path's last operation.";
        field { sw = r; hw = w; desc = "The operation is not done."; } BUSY[0:0] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "It took effect."; }
            DONE[1:1] = 0x0;
        field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "It was refused."; }
            REFUSED[2:2] = 0x0;
        field { sw = r; hw = w; desc = "key_refuse_e of the last one."; } REASON[6:4] = 0x0;
        field { sw = r; hw = w; desc = "Slot of the last one."; } SLOT[11:8] = 0x0;
    } KEY_STATUS @ 0x24C;

    reg {
        name = "Key slots loaded";
        desc = "Bit s: slot s holds a key.";
        field { sw = r; hw = w; desc = "Valid map."; } VALID[15:0] = 0x0;
    } KEY_SLOT_VALID @ 0x250;

    reg {
        name = "Key slots locked";
        desc = "Bit s: slot s is locked until reset.";
        field { sw = r; hw = w; desc = "Lock map."; } LOCKED[15:0] = 0x0;
    } KEY_SLOT_LOCKED @ 0x254;
    // RAS unit (RAS unit microarchitecture, "Registers"): the RAS range 0x100-0x1FF, decoded
    // by rtl/ras/hce_ras.sv. RWA fields (INJ_*): written only while ARM is 0; while ARM is 1 a
    // write of ARM = 0 disarms and every other write is ignored.
    regfile ras_t {
        name = "RAS unit";
        desc = "Error log, counters, cause register, scrubbing and time-out control, and the
injection registers.";

        reg {
            name = "RAS control";
            field { sw = rw; hw = r; desc = "Log corrected errors too."; } LOG_CORR[0:0] = 0x0;
            field { sw = w; hw = r; singlepulse; desc = "Write 1: clear every counter."; }
                CNT_CLEAR[1:1] = 0x0;
            field { sw = w; hw = r; singlepulse; desc = "Write 1: empty the error log and clear
OVERFLOW and OVF_COUNT; the sequence number runs on."; } LOG_CLEAR[2:2] = 0x0;
        } RAS_CTRL @ 0x00;

        reg {
            name = "RAS cause";
            desc = "Write 1 to clear; a set in the same cycle wins. Bit 0 UNCORR, 1 PARITY, 2 AXI,
3 TIMEOUT, 4 CPL_FAIL, 5 LOG_OVF, 6 CORR_THRESH, 7 SCRUB_UNCORR, 8 AXI_STUCK, 9 ERESET,
10 LOG_ECC.";
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "Cause bits."; }
                CAUSE[10:0] = 0x0;
        } RAS_CAUSE @ 0x04;

        reg {
            name = "RAS cause enable";
            desc = "An event that sets an enabled cause bit sets IRQ_STATUS.ERR.";
            field { sw = rw; hw = r; desc = "Enabled cause bits."; } EN[10:0] = 0x7ff;
        } RAS_CAUSE_EN @ 0x08;

        reg {
            name = "RAS time";
            field { sw = r; hw = w; desc = "aclk cycles since reset, wrapping."; }
                TIME[31:0] = 0x0;
        } RAS_TIME @ 0x0C;

        reg {
            name = "Error log status";
            field { sw = r; hw = w; desc = "Records in the log, head included."; }
                LEVEL[5:0] = 0x0;
            field { sw = r; hw = w; desc = "The head registers hold a record."; }
                VALID[8:8] = 0x0;
            field { sw = r; hw = w; desc = "The head record is uncorrectable."; }
                HEAD_UNCORR[9:9] = 0x0;
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "An event was dropped
(writing 1 also clears OVF_COUNT)."; } OVERFLOW[10:10] = 0x0;
            field { sw = r; hw = w; desc = "Events dropped, saturating."; }
                OVF_COUNT[31:16] = 0x0;
        } ERRLOG_STATUS @ 0x10;

        reg {
            name = "Error log pop";
            field { sw = w; hw = r; singlepulse; desc = "Write 1: remove the head record (ignored
while VALID is 0)."; } POP[0:0] = 0x0;
        } ERRLOG_POP @ 0x14;

        reg {
            name = "Error log head, word 0";
            field { sw = r; hw = w; desc = "Error word: src 31:27, cls 26:24, queue 21:19,
job_valid 18, core 17:16, addr 15:0."; } ERR[31:0] = 0x0;
        } ERRLOG_HEAD0 @ 0x18;

        reg {
            name = "Error log head, word 1";
            field { sw = r; hw = w; desc = "sq_index of the job (job_valid), else 0."; }
                SQ_INDEX[15:0] = 0x0;
            field { sw = r; hw = w; desc = "Event count when the record was taken."; }
                SEQ[31:16] = 0x0;
        } ERRLOG_HEAD1 @ 0x1C;

        reg {
            name = "Error log head, word 2";
            field { sw = r; hw = w; desc = "RAS_TIME when the record was written."; }
                TIME_STAMP[31:0] = 0x0;
        } ERRLOG_HEAD2 @ 0x20;

        reg {
            name = "Corrected-count threshold";
            field { sw = rw; hw = r; desc = "CORR count that sets RAS_CAUSE.CORR_THRESH (0: off)."; }
                THRESH[15:0] = 0x0;
        } CORR_THRESH @ 0x24;

        reg {
            name = "Scrub control";
            field { sw = rw; hw = r; desc = "Bit 0 PREFETCH, 1 CTX, 2 KEY, 3 STACK."; }
                ENABLE[3:0] = 0xf;
            field { sw = rw; hw = r; desc = "Cycles between scrub reads of one RAM (0 off, 1 to 15
count as 16)."; } INTERVAL[31:16] = 0x1000;
        } SCRUB_CTRL @ 0x28;

        reg {
            name = "Scrub status";
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "A pass over the RAM
completed."; } PASS[3:0] = 0x0;
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "A corrected word was written
back."; } FIXED[19:16] = 0x0;
        } SCRUB_STATUS @ 0x2C;

        reg {
            name = "Time-out control";
            field { sw = rw; hw = r; desc = "Ticks to a read time-out (0: off)."; }
                RD_LIMIT[7:0] = 0xff;
            field { sw = rw; hw = r; desc = "Ticks to a write time-out (0: off)."; }
                WR_LIMIT[15:8] = 0xff;
            field { sw = rw; hw = r; desc = "A tick every 2^PRESCALE aclk cycles."; }
                PRESCALE[19:16] = 0xc;
        } TIMEOUT_CTRL @ 0x30;

        reg {
            name = "Time-out status";
            field { sw = r; hw = w; desc = "Read slots quarantined."; } RD_QUAR[4:0] = 0x0;
            field { sw = r; hw = w; desc = "Write slots quarantined."; } WR_QUAR[12:8] = 0x0;
            field { sw = r; hw = w; desc = "A time-out found no quarantine room."; }
                STUCK[16:16] = 0x0;
        } TIMEOUT_STATUS @ 0x34;

        reg cnt_t {
            name = "SECDED RAM counters";
            field { sw = r; hw = w; desc = "Corrected words read, saturating."; } CORR[15:0] = 0x0;
            field { sw = r; hw = w; desc = "Uncorrectable words read, saturating."; }
                UNCORR[31:16] = 0x0;
        };
        cnt_t CNT_PREFETCH @ 0x40;
        cnt_t CNT_RDBUF @ 0x44;
        cnt_t CNT_WRBUF @ 0x48;
        cnt_t CNT_CTX @ 0x4C;
        cnt_t CNT_KEY @ 0x50;
        cnt_t CNT_STACK @ 0x54;
        cnt_t CNT_ERRLOG @ 0x58;

        reg {
            name = "Parity error counter";
            field { sw = r; hw = w; desc = "Parity errors of every core and group, saturating."; }
                COUNT[15:0] = 0x0;
        } PAR_CNT @ 0x5C;

        reg {
            name = "AXI error counter";
            field { sw = r; hw = w; desc = "SLVERR and DECERR responses, saturating."; }
                RESP[15:0] = 0x0;
            field { sw = r; hw = w; desc = "Response time-outs, saturating."; }
                TIMEOUT[31:16] = 0x0;
        } AXI_CNT @ 0x60;

        reg inj_t {
            name = "SECDED RAM injection";
            field { sw = rw; hw = r; desc = "Arm: flip on the next access of the kind below."; }
                ARM[0:0] = 0x0;
            field { sw = rw; hw = r; desc = "0: next write, 1: next read (RWA)."; }
                ON_READ[1:1] = 0x0;
            field { sw = rw; hw = r; desc = "Flip BIT1 as well (RWA)."; } DOUBLE[2:2] = 0x0;
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "The injection was
applied."; } DONE[3:3] = 0x0;
            field { sw = rw; hw = r; desc = "Codeword bit position (RWA)."; } BIT0[15:8] = 0x0;
            field { sw = rw; hw = r; desc = "Second position (RWA)."; } BIT1[23:16] = 0x0;
        };
        inj_t INJ_PREFETCH @ 0x80;
        inj_t INJ_RDBUF @ 0x84;
        inj_t INJ_WRBUF @ 0x88;
        inj_t INJ_CTX @ 0x8C;
        inj_t INJ_KEY @ 0x90;
        inj_t INJ_STACK @ 0x94;
        inj_t INJ_ERRLOG @ 0x98;

        reg inj_par_t {
            name = "Parity injection of one core";
            desc = "INJ_PAR[c] for core c below the number of cores; the others read 0.";
            field { sw = rw; hw = r; desc = "Arm."; } ARM[0:0] = 0x0;
            field { sw = rw; hw = na; onwrite = woclr; hwset; desc = "The injection was
applied."; } DONE[3:3] = 0x0;
            field { sw = rw; hw = r; desc = "par_grp_e: 0 BANK, 1 CHAIN, 2 BLKBUF, 3 PRECOMP,
4 CONST, 5 CAPTURE; 6 and 7 flip nothing and never set DONE (RWA)."; } GROUP[6:4] = 0x0;
            field { sw = rw; hw = r; desc = "par_inj_e: 0 CHECK, 1 DATA, 2 TWO; 3 reserved
(RWA)."; } KIND[9:8] = 0x0;
            field { sw = rw; hw = r; desc = "Data bit of the word (RWA)."; } BIT[15:10] = 0x0;
            field { sw = rw; hw = r; desc = "Word (RWA)."; } WORD0[20:16] = 0x0;
            field { sw = rw; hw = r; desc = "Second word, PAR_INJ_TWO (RWA)."; }
                WORD1[28:24] = 0x0;
        };
        inj_par_t INJ_PAR[4] @ 0xA0 += 0x4;
    };

    ras_t RAS @ 0x100;

    regfile queue_t {
        name = "Queue";
        desc = "Submission and completion ring pair.";

        reg {
            name = "Submission ring base, low";
            desc = "Bits [31:6] of the submission ring base (64-byte aligned).";
            field { sw = rw; hw = r; desc = "Base address bits [31:6]."; } ADDR[31:6] = 0x0;
        } SQ_BASE_LO @ 0x00;

        reg {
            name = "Submission ring base, high";
            desc = "Bits [63:32] of the submission ring base.";
            field { sw = rw; hw = r; desc = "Base address bits [63:32]."; } ADDR[31:0] = 0x0;
        } SQ_BASE_HI @ 0x04;

        reg {
            name = "Completion ring base, low";
            desc = "Bits [31:4] of the completion ring base (16-byte aligned).";
            field { sw = rw; hw = r; desc = "Base address bits [31:4]."; } ADDR[31:4] = 0x0;
        } CQ_BASE_LO @ 0x08;

        reg {
            name = "Completion ring base, high";
            desc = "Bits [63:32] of the completion ring base.";
            field { sw = rw; hw = r; desc = "Base address bits [63:32]."; } ADDR[31:0] = 0x0;
        } CQ_BASE_HI @ 0x0C;

        reg {
            name = "Ring sizes";
            desc = "Ring sizes as log2 of entries, 1 to 15. A write while the queue is
disabled and not busy (QSTATUS.BUSY = 0) also restarts the completion ring: CQ_TAIL reads 0 and
the next record has phase 1. A write while the queue is enabled or busy is refused: SLVERR, the
register keeps its value, QERR.CFG_REFUSED. Writes answer SLVERR while CFG_LOCK.QCFG is set.";
            field { sw = rw; hw = r; desc = "log2 of submission entries."; } SQ_LOG2[3:0] = 0x0;
            field { sw = rw; hw = r; desc = "log2 of completion entries."; } CQ_LOG2[11:8] = 0x0;
        } SIZE @ 0x10;

        reg {
            name = "Queue control";
            desc = "Enable, error policy, restart and arbitration weight.";
            field { sw = rw; hw = r; desc = "Fetch and dispatch descriptors. 0 drops prefetched
descriptors; fetching resumes at SQ_HEAD."; } ENABLE[0:0] = 0x0;
            field { sw = rw; hw = r; desc = "A completion with a status other than ST_OK halts
the queue."; } HALT_ON_ERR[1:1] = 0x0;
            field { sw = w; hw = r; singlepulse; desc = "Write 1: clear the halt; fetching
resumes at SQ_HEAD. Reads 0."; } RESTART[2:2] = 0x0;
            field { sw = rw; hw = r; desc = "Weighted round-robin weight (0 counts as 1)."; }
                WEIGHT[15:8] = 0x0;
        } CTRL @ 0x14;

        reg {
            name = "Submission ring tail";
            desc = "Doorbell: the index after the last new descriptor.";
            field { sw = rw; hw = r; desc = "Ring index."; } INDEX[15:0] = 0x0;
        } SQ_TAIL @ 0x18;

        reg {
            name = "Submission ring head";
            desc = "Next descriptor the engine will take. Writable while CTRL.ENABLE = 0 and no
job of the queue is outstanding (QSTATUS.BUSY = 0 is sufficient); other writes are ignored.
The ring uses the value modulo the ring size.";
            field { sw = rw; hw = rw; desc = "Ring index."; } INDEX[15:0] = 0x0;
        } SQ_HEAD @ 0x1C;

        reg {
            name = "Completion ring tail";
            desc = "Next completion slot the engine will write.";
            field { sw = r; hw = w; desc = "Ring index."; } INDEX[15:0] = 0x0;
        } CQ_TAIL @ 0x20;

        reg {
            name = "Completion ring head";
            desc = "Software's consumer index. No descriptor of the queue is handed on while the
records written and not yet consumed (CQ_TAIL to CQ_HEAD) and the slots reserved by its jobs in
flight reach 2^CQ_LOG2 - 1 (QERR.CQ_NOROOM).";
            field { sw = rw; hw = r; desc = "Ring index."; } INDEX[15:0] = 0x0;
        } CQ_HEAD @ 0x24;

        reg {
            name = "Queue status";
            desc = "Halt state, activity and the last error status.";
            field { sw = r; hw = w; desc = "Halted by an error completion."; } HALTED[0:0] = 0x0;
            field { sw = r; hw = w; desc = "A descriptor fetched or in flight, a job pending or
a record not yet written."; } BUSY[1:1] = 0x0;
            field { sw = r; hw = w; desc = "Status of the queue's error taken last: a job
status other than ST_OK when the queue manager takes the job's completion (before its record
is written), or the ST_CPL_* code (ST_ECC_WRBUF) of a failed completion-record write when that
write ends. With several errors in flight it may differ from the last error record in the
ring."; }
                LAST_ERR[15:8] = 0x0;
        } QSTATUS @ 0x28;

        reg {
            name = "Queue errors";
            desc = "Completion-record write failures since the last RESTART, refused ring
configuration writes and the completion ring's room. Writes need privileged accesses; RESTART
clears CPL_FAIL and CPL_FAIL_CNT.";
            field { sw = r; hw = w; desc = "A completion-record write of this queue failed since
the last RESTART."; } CPL_FAIL[0:0] = 0x0;
            field { sw = rw; hw = w; onwrite = woclr; hwset; desc = "A SIZE or ring-base write
was refused (queue enabled or busy). Write 1 to clear; a refusal in the same cycle wins."; }
                CFG_REFUSED[1:1] = 0x0;
            field { sw = r; hw = w; desc = "The queue is enabled and no completion slot is free for
the next dispatch."; }
                CQ_NOROOM[2:2] = 0x0;
            field { sw = r; hw = w; desc = "Failed completion-record writes since RESTART,
saturating at 255."; } CPL_FAIL_CNT[15:8] = 0x0;
        } QERR @ 0x2C;

        reg {
            name = "First failed completion record";
            desc = "The first failed completion-record write since the last RESTART (zero after
RESTART).";
            field { sw = r; hw = w; desc = "Completion slot of the record."; } SLOT[15:0] = 0x0;
            field { sw = r; hw = w; desc = "sq_index of the record's descriptor."; }
                SQ_INDEX[31:16] = 0x0;
        } CPL_FAIL_IDX @ 0x30;

        reg {
            name = "Interrupt coalescing";
            desc = "Writes need privileged, secure accesses and answer SLVERR while
CFG_LOCK.QCFG is set.";
            field { sw = rw; hw = r; desc = "Pending records (FLAG_IRQ, ST_OK) that set
IRQ_STATUS.CQ; 0 and 1: every record."; } COUNT[7:0] = 0x1;
            field { sw = rw; hw = r; desc = "Ticks from the first pending record that set
IRQ_STATUS.CQ; 0: no time-out."; } TIMEOUT[31:16] = 0x0;
        } IRQ_COAL @ 0x34;
    };

    queue_t QUEUE[8] @ 0x400 += 0x40;
};
