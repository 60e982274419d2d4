RAS unit microarchitecture (rtl/ras)
====================================

This document specifies the RAS unit (``hce_ras``, aclk, one per block) and what the other
units owe it: the error events they report, the injection inputs they take, the scrub ports of
the RAMs that hold data between jobs and the parity added to the core's registers. Built
(rtl/ras): the event intake, counters, cause
register and error interrupt, the error log, the injection registers of every SECDED RAM and
of every core, the time base and the time-out tick, the register block of the RAS range, and
the parity crossing of the bank; wired to it: the prefetch buffer, the read buffer, the write
buffers, the AXI responses of every phase, each core's bank parity, and the write DMA's
response time-outs with quarantine, the read DMA's response time-outs with quarantine, and
the scrub sequencer with the prefetch buffer's scrubber (in the queue manager), the
injection and error crossings of the context store, the key store and every core's node stack
(one cell, ``hce_ras_ram_cdc``), the scrubbers of those three eclk RAMs (``hce_ras_escrub``),
and the queue manager's report of a failed completion-record write, and the count of the
reports dropped in eclk (``hce_ras_drop_cdc``, "Event crossings"). Not built: the Gray-coded
crossing of the event counts; "Not built yet" below lists it with the deviations of the built
part. The software view (what each error status means, the ``detail``
field, queue isolation, halt, time-outs, the completion-record write failure, reset of one
domain alone) is in :doc:`programming`, "Errors, isolation and recovery"; this document does
not repeat it. The reference model is ``dv/model/hce_ras_model.py`` ("Reference model" below).

Standards: AMBA AXI and ACE Protocol Specification (AXI4 responses: section "Read and write response
structure"; ID rules: chapter "Transaction Identifiers and Ordering"). The SECDED code is the common
cells' (:doc:`common`, "hce_secded_pkg").

Files (``rtl/ras/ras.f``, listed after ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``; the
scrubber ``hce_ras_scrub.sv`` is instantiated for the prefetch buffer and, through
``hce_ras_escrub``, for the eclk RAMs, and ``hce_ras_cdc.sv`` serves the core parity, see
"Not built yet"):

=======================  ===================================================================
File                     Content
=======================  ===================================================================
``hce_ras.sv``           top: event intake, counters, cause register, interrupt, register
                         block of the RAS range, time base
``hce_ras_log.sv``       error log FIFO: write arbiter, SECDED RAM, head register, overflow
``hce_ras_cnt.sv``       the counters (per RAM CORR and UNCORR, parity, AXI, time-out) and the
                         CORR_THRESH compare
``hce_ras_inj.sv``       one injector per SECDED RAM and per core's parity groups: the armed
                         command levels, their crossing and the DONE report
``hce_ras_scrub.sv``     one scrub sequencer (walk pointer, interval counter); aclk instance
                         for the prefetch buffer, eclk instance for the context store, key
                         store and node stacks
``hce_ras_to_pick.sv``   the DMAs' response time-out pick (one per cycle), quarantine count,
                         no-room report and time-out event (used by ``hce_rdma_timeout``
                         and ``hce_wdma_timeout``)
``hce_ras_cmd_cdc.sv``   one injection command from aclk to eclk: the word sent at each
                         change of ARM and after each reset of the eclk side
``hce_ras_cdc.sv``       eclk side of one core's parity crossing: the INJ_PAR command and
                         the event FIFO of its parity reports
``hce_ras_drop_cdc.sv``  the count of reports dropped in eclk: one Gray-coded counter per
                         drop point, its difference in aclk (in hce_ras_cdc, hce_ras_ram_cdc)
``hce_ras_ram_cdc.sv``   eclk side of one SECDED RAM's crossing (key store, context store,
                         or the node stacks of every core): INJ_* command, done pulse, one
                         report register per port and the event FIFO
``hce_ras_escrub.sv``    the eclk scrubbers: SCRUB_CTRL into eclk, one ``hce_ras_scrub`` per
                         RAM (per core for the node stacks), PASS back to aclk
``hce_ras_chk.sv``       checker (``dv/assert/hce_ras_bind.sv``): one log write per cycle,
                         counters monotonic and saturating, injection applied at most once
                         per arm, scrub spacing, cause bits set only by an enabled event
=======================  ===================================================================

Place in the design
-------------------

::

       aclk                                                       |  eclk
                                                                  |
   queue manager ── prefetch buffer ◄─ inj ─┐                     |  engine n
     │  (scrub port, aclk scrubber) ─ ev ─┐ │                     |   core: bank, chain, block
   read DMA ── read buffer ◄──── inj ─────┼─┤                     |   buffer, precompute, const
     │  AXI R response, time-out ── ev ───┤ │                     |   squeeze: capture register
   write DMA ── burst buffers ◄── inj ────┼─┤                     |   node stack (per core)
     │  AXI B response, time-out ── ev ───┤ │   levels, sync_2ff  |     │ ev        ▲ inj
   completion writer ── record ── ev ─────┤ ├─────────────────────╪─────┼───────────┘
   dispatcher ── job end, eclk reset ─ ev ┤ │                     |   hce_ras_cdc (per core) ─┐
                                          ▼ │                     |   context store ◄ scrub ─┐│
              hce_ras: counters, cause, ◄─────── async FIFO, ◄────╪── key store    ◄ scrub ─┤│
              log FIFO (SECDED RAM),     │       Gray counts      |   hce_ras_scrub (eclk) ─┘│
              injectors, time base,      │                        |   hce_ras_cdc (ctx, keys)┘
              RAS registers ◄─ CSR block │
              irq: IRQ_STATUS.ERR ───────┘

The RAS unit lives in aclk beside the CSR block, which forwards the RAS register range
(0x100 to 0x1FF) to it. It never sits on a data path: a unit that finds an error handles it at
once (poisons the data, ends the job, drops the write strobes) and sends the RAS unit an event;
the RAS unit counts, logs and raises the interrupt. The injection commands are the only signals
the RAS unit drives into the data paths, and they are register outputs.

Error sources
-------------

Every error is found by the unit that owns the storage or the bus phase, in the cycle the data
is used. ``ras_src_e`` names the source; its value is bits 31:27 of the error word.

========  ====  ======================  ============================  ===================
Source    Code  Found by, when          Address field (bits 15:0)     Job status
========  ====  ======================  ============================  ===================
PREFETCH  1     queue manager, the      bits 11:0 the bank word       ``ST_ECC_DESC``
                dispatch read of a      (queue x 4 + slot), bits
                descriptor or a scrub   15:12 the first failing bank
RDBUF     2     read DMA drain, the     {slot, beat}                  ``ST_ECC_RDBUF``
                buffer read of a beat
WRBUF     3     write DMA, the buffer   bits 4:0 the beat, bits       ``ST_ECC_WRBUF``
                read of a W beat        10:8 the source
CTX       4     context store, a        {slot, word}                  ``ST_ECC_CTX``
                restore, prefix read
                or scrub
KEY       5     key store, a key fetch  {slot, word}                  ``ST_ECC_KEY``
                or scrub
STACK     6     sequencer, a pop,       stack word (core in 17:16)    ``ST_ECC_STACK``
                refill check or scrub
ERRLOG    7     RAS unit, the head      log entry                     none
                read of the log
BANK      8     core, parity check of   lane 0 to 24                  ``ST_STATE_PARITY``
                a lane in use
CHAIN     9     core, chaining update   word 0 to 7; bit 4: upper     ``ST_STATE_PARITY``
                and offer               32-bit half
BLKBUF    10    core, block take        word 0 to 20; bit 5: upper    ``ST_STATE_PARITY``
                                        half
PRECOMP   11    core, round use of      0 ``pre_q``, 1 ``dpre_q``;    ``ST_STATE_PARITY``
                ``pre_q``, ``dpre_q``   bit 4: upper half
CONST     12    core, round use of      ROM address                   ``ST_STATE_PARITY``
                ``const_q``             bit 8: upper half
CAPTURE   13    squeeze unit, read of   word 0 to 20; bit 5: upper    ``ST_STATE_PARITY``
                a captured word         half
AXI_DESC  16    read DMA, R beat of a   AXI ID                        ``ST_DESC_SLVERR``,
                descriptor fetch                                      ``_DECERR``,
                                                                      ``_TIMEOUT``
AXI_RD    17    read DMA, R beat of a   AXI ID                        ``ST_RD_SLVERR``,
                data read                                             ``_DECERR``,
                                                                      ``_TIMEOUT``
AXI_WR    18    write DMA, B of an      AXI ID                        ``ST_WR_SLVERR``,
                output or spill write                                 ``_DECERR``,
                                                                      ``_TIMEOUT``
AXI_CPL   19    write DMA, B of a       completion slot               none (the record
                completion record                                     is lost; QSTATUS)
ERESET    20    dispatcher, a job in    core                          ``ST_ABORTED``
                flight on an engine
                whose domain reset
========  ====  ======================  ============================  ===================

Codes 14, 15 and 21 to 31 are not used. The core field (bits 17:16) names the core for the
sources 6 and 8 to 13 (and the core of the job for ERESET), else 0.

Syndrome classes (``ras_class_e``, bits 26:24): 1 CORR (single-bit error, corrected), 2 UNCORR
(any other non-zero syndrome), 3 PARITY, 4 SLVERR, 5 DECERR, 6 TIMEOUT, 7 RESET; 0 none.

Error word and record
---------------------

The error word (``hce_pkg::ras_err_word_t``, 32 bits) is both the completion record's
``detail`` field and word 0 of an error log record, so software decodes one format:

=====  =============  =======================================================================
Bits   Field          Meaning
=====  =============  =======================================================================
15:0   ``addr``       failing word, parity word or AXI ID (table above)
17:16  ``core``       core of an engine-side source, else 0
18     ``job_valid``  1: ``queue`` (and, in a log record, ``sq_index``) name the job that the
                      error ended or would have hit; 0: no job (a scrub, the error log
                      itself, a word no job reads)
21:19  ``queue``      queue of that job
23:22  —              zero
26:24  ``cls``        syndrome class
31:27  ``src``        source
=====  =============  =======================================================================

A WRBUF error on a completion record (write DMA source 0) also gives the completion slot in
bits 15:0, as AXI_CPL does, since the record's failure is reported per slot.

A completion record with ``ST_OK`` or with a status that no RAS source gives (the ``ST_BAD_*``,
key, context-state and abort statuses other than ERESET) has ``detail`` = 0. A record whose
status comes from a RAS source has the error word of the first error of that job (the one that
set its status), with ``job_valid`` = 1.

An error log record (``hce_pkg::ras_log_rec_t``, 96 bits) is three CSR words:

====  =====  ==============================================================================
Word  Bits   Field
====  =====  ==============================================================================
0     31:0   error word
1     15:0   ``sq_index`` of the job (``job_valid``), else 0
1     31:16  ``seq``: the log's event count when this record was taken, wrapping at 2^16;
             events dropped at a full log count too, so a gap in ``seq`` shows lost records
2     31:0   ``time_stamp``: RAS_TIME (aclk cycles, wrapping) when the record was written
====  =====  ==============================================================================

Event intake
------------

Each source drives a ``ras_event_t`` pulse (error word, ``sq_index``, and whether a scrubber
found it) in the cycle it finds the error; the RAS unit registers every event input. aclk
sources connect directly: the prefetch buffer (queue manager), the read buffer and the AXI R
responses (read DMA), the write buffers and the AXI B responses (write DMA), the ERESET job
ends (dispatcher). The engine-side sources cross as described in "Event crossings".

What each event does, in the cycle after it is registered:

1. Counters: the source's counter of its class increments (saturating).
2. Log: the event enters its source's two-entry event FIFO if it is logged: every class but
   CORR, and CORR too while RAS_CTRL.LOG_CORR is 1. A logged event that finds its source FIFO
   full is dropped from the log and counts in ERRLOG_STATUS.OVF_COUNT (never in the counters,
   which see every event). An event that is not logged is never counted there; the
   engine-side crossings apply the same rule to the reports they drop ("Drop count").
3. Cause: the cause bit of the event is set (table in "Interrupt").

A round-robin arbiter (``hce_arb_rr`` over the source FIFOs) moves one event per cycle into the
log. Events of one source keep their order; events of different sources are logged in
arbitration order, and their time stamps say when each was written.

Error log
---------

Storage
  ``RAS_LOG_DEPTH`` = 32 records in one ``hce_secded_ram`` (two ports, 96 data bits, 8 check
  bits: 104-bit codewords, 3,328 bits): in RAM macros at Secure-boot (``LogMacro``), a
  behavioural array under the macro threshold, and so flops, at Datacenter-RoT ("Sizing"
  below). Write pointer, read pointer and level are registers; the log is a FIFO in the RAM.
Write
  The arbiter's event is written at the write pointer with ``seq`` and the time stamp of that
  cycle, unless the log holds 32 records: then it is dropped, ERRLOG_STATUS.OVERFLOW is set and
  OVF_COUNT increments (saturating at 65,535), and ``seq`` still advances. The RAS_CAUSE
  bit LOG_OVF is set with OVERFLOW. The drops of logged events at the source FIFOs ("Event
  intake") and in eclk ("Event crossings", "Drop count") add into OVF_COUNT in the same
  cycle's saturating add and set OVERFLOW and LOG_OVF the same way.
Head register
  While the log is not empty and the head register is empty, the RAM is read at the read
  pointer; two cycles later the decoded record is in the head register and ERRLOG_STATUS.VALID
  is 1. ERRLOG_HEAD0 to HEAD2 read the head register; they read 0 while VALID is 0. Reading
  them has no side effect.
Pop
  A write of 1 to ERRLOG_POP while VALID is 1 empties the head register and advances the read
  pointer; the next record is in the head register three cycles later. A pop while VALID is 0
  is ignored. RAS_CTRL.LOG_CLEAR empties the log and the head register at once and clears
  OVERFLOW and OVF_COUNT; ``seq`` is not reset. A clear (LOG_CLEAR, or OVERFLOW written with
  1) zeroes OVF_COUNT before the drops of its own cycle are added: those count after the
  clear, and set OVERFLOW again, so that a stream of drops cannot hold a clear off.
The log's own errors
  A single-bit error in the head record is corrected and counts in CNT_ERRLOG.CORR. An
  uncorrectable head record is still shown, with ERRLOG_STATUS.HEAD_UNCORR = 1 (the three words
  as read, not to be trusted), counts in CNT_ERRLOG.UNCORR and sets RAS_CAUSE.LOG_ECC; it is
  not logged (the log cannot log itself). HEAD_UNCORR follows the head register.
Reset
  ``arst_ni`` empties the log (pointers, level, head register, OVERFLOW, OVF_COUNT, ``seq``).
  The log does not survive a reset of the bus domain; an eclk reset alone does not touch it.

Sizing
------

What each storage structure of more than about 256 flops must cover, and what it is built
from (``make synth-ras`` measures the unit alone, ports at 20 % of the period):

* Error log (32 records of 104 bits, 3,328 bits): its depth is the software view of the log
  (ERRLOG_STATUS level, when OVERFLOW is set, the tests that fill it), not a bus rate, so it is
  the same in both configurations. In flops it costs 3,328 storage flops with a write enable
  each and a 32-to-1 read multiplexer of 104 bits, about 3,100 flops and 1,790 um2 more than
  in RAM macros. ``hce_ras`` therefore sets the RAM wrapper's ``ForceMacro`` through its
  ``LogMacro`` parameter (``hce_top``: Secure-boot). The wrapper picks two
  ``fakeregfile_64x64`` tiles (one row, 2 x 64 >= 104 bits; its per-tile placement allowance
  makes two of these cheaper than three ``fakeregfile_32x46``) and keeps its write buffer and
  read registers beside them (about three codewords of flops). Nothing else changes: the
  wrapper's read latency is the same one cycle, and the encoder, the injection masks, the
  decoder and its output register are ``hce_secded_ram``'s, outside the RAM, so a record's
  SECDED correction, its HEAD_UNCORR and the INJ_ERRLOG injection on the next write or read
  behave as above. Simulation runs the behavioural array in both configurations (the macro
  variant of the wrappers is simulated by the common-cell RAM tests). Secure-boot, ``make
  synth-ras``: 6,809 flops and 5,566.3 um2 in flops; 3,699 flops and 3,778.6 um2 with the two
  macros (458.6 um2 of it); worst setup slack +418.8 and +560.6 ps, hold +66.9 and +48.3 ps
  (measured before the drop count; with it, below, the macro variant is 3,706 flops and
  3,739.7 um2, setup +466.7 ps, hold +48.3 ps).
  Datacenter-RoT keeps the flops, as its figures were measured. Run with the macros: the
  common cells' SECDED RAM and two-port RAM tests on the macro models at the log's geometry
  (32 x 96 data bits, ``ForceMacro``; not part of the suite), and the top-level groups ras,
  indep_ras, indep_ras_axi, indep_parity and ras_arm_reset at Secure-boot seed 1 (15 passed,
  the expected failure of ``ras-detail-log``), which simulate the behavioural array.
* Event input registers (one ``ras_event_t`` of 49 bits per port) and the two-entry event
  FIFO per port (98 bits): 14 ports at Secure-boot (686 and 1,372 flops), 20 at
  Datacenter-RoT. "Event intake" above specifies both; not resized.
* Counters (16 registers of 16 bits) and the injection registers: one per RAM and per core,
  as the register table gives them.
* Drop count ("Event crossings", "Drop count"): in ``hce_ras`` the register of the crossings'
  summed counts, 8 bits at Datacenter-RoT and 7 at Secure-boot. ``make synth-ras`` before and
  after it: Datacenter-RoT 7,987 and 7,995 flops, 6,571.1 and 6,553.2 um2, worst setup slack
  +248.4 and +214.0 ps, hold +66.9 ps both; Secure-boot 3,699 and 3,706 flops, 3,778.6 and
  3,739.7 um2, setup +560.6 and +466.7 ps, hold +48.3 ps both. The worst setup path is the
  same before and after (an event input register through the CORR_THRESH compare into
  ``cause_q``), so the slack moved with synthesis, not with the new add. In the crossings
  (``hce_top``, outside that run, counted from the RTL, not synthesized): 18 flops per drop
  point (3 binary and 3 Gray in eclk, 6 synchronizer, 3 sample and 3 base flops in aclk), 6
  per crossing (the up level's copy and the 5-bit count) and 2 per RAM crossing (LOG_CORR's
  synchronizer; each port's class rule is one AND-OR gate): 102 flops at Secure-boot (4 drop
  points, 3 RAM crossings), 228 at Datacenter-RoT (10 drop points, 3 RAM crossings). The LOG_CORR
  level changed ``hce_ras`` by one output port of an existing register; ``make synth-ras`` was
  not run again for it.

Counters
--------

Per SECDED RAM (PREFETCH to ERRLOG, seven registers CNT_*): CORR in bits 15:0 and UNCORR in
bits 31:16, 16 bits each, saturating at 65,535. PAR_CNT counts parity errors of every core and
group; AXI_CNT counts SLVERR and DECERR responses (bits 15:0, every AXI phase) and time-outs
(bits 31:16). Corrected words are counted per read that corrected them: a word read three times
before it is rewritten counts three times (a scrub write-back ends that). A write of 1 to
RAS_CTRL.CNT_CLEAR clears every counter at once; an event in that cycle is lost to the
counters (not to the log). CORR_THRESH: when a CORR count reaches the threshold (bits 15:0, 0
disables), RAS_CAUSE.CORR_THRESH is set.

Interrupt
---------

RAS_CAUSE (write 1 to clear; a set and a clear of a bit in one cycle leave it set):

===  ============  ================================================================
Bit  Name          Set by
===  ============  ================================================================
0    UNCORR        an uncorrectable word read by a job (any SECDED RAM but the log)
1    PARITY        a parity error of any core
2    AXI           an SLVERR or DECERR response in any phase
3    TIMEOUT       a read or write response time-out
4    CPL_FAIL      a completion-record write that failed (any queue)
5    LOG_OVF       a logged event dropped at the full log, at a full source FIFO or
                   in eclk (a drop count from an engine-side crossing)
6    CORR_THRESH   a CORR counter reaching CORR_THRESH
7    SCRUB_UNCORR  an uncorrectable word found by a scrubber
8    AXI_STUCK     a time-out that found no quarantine room ("Response time-outs")
9    ERESET        a reset of the engine domain alone ended jobs in flight
10   LOG_ECC       an uncorrectable error log record at the head
===  ============  ================================================================

IRQ_STATUS.ERR (:doc:`programming`, "Interrupts") is set in the cycle an event sets a RAS_CAUSE bit
whose RAS_CAUSE_EN bit is 1 (whether the cause bit was already set or not), in addition to the
records with a status other than ``ST_OK``; ``irq_err_o`` stays IRQ_STATUS.ERR AND IRQ_ENABLE.ERR
from a register. RAS_CAUSE_EN resets to all ones for the bits 0 to 10.

Scrubbing
---------

Scrubbed RAMs: those that hold data between jobs, where an error would otherwise wait for the
next user. The read and write buffers hold a burst for a few hundred cycles and are not
scrubbed.

========  =====  =============================  =======================  ================
RAM       Clock  Words scrubbed                 Write-back of a          Port
                                                corrected word
========  =====  =============================  =======================  ================
PREFETCH  aclk   every bank word of a slot      unless the slot was      read port (2p)
                 that holds a landed            read out since the       below the
                 descriptor                     scrub read               dispatch read;
                                                                         write port below
                                                                         the landing
CTX       eclk   every word of a valid slot     unless a transfer of     the one port,
                 not held by an engine, and of  that slot was granted    lowest priority
                 every slot once the zero fill  since the scrub read     (:doc:`ctx`)
                 after reset has finished
KEY       eclk   every word of a loaded slot    unless a load or         lowest priority
                 with no load or zeroization    zeroization of the slot
                 under way                      started meanwhile
STACK     eclk   the live words of a running    unless the word was      lowest priority,
                 tree job's parts (the window   written since
                 below the part's depth)
========  =====  =============================  =======================  ================

Sequencer (``hce_ras_scrub``, one per clock domain, a walk pointer per RAM)
  While SCRUB_CTRL.ENABLE of a RAM is 1, its walk pointer steps through the word addresses in
  order, one step per cycle. A word that is not eligible (table) is skipped in its cycle with no
  access; at an eligible word the sequencer raises the scrub request and waits for the grant,
  then waits INTERVAL cycles of the RAM's clock before it steps on (a wait under way when
  INTERVAL is lowered, such as one begun at the reset value, ends within the new value). So a
  RAM sees at most one scrub read per INTERVAL cycles, and a pass over a RAM of D words takes
  at most D x INTERVAL cycles plus the cycles in which jobs hold the port while a scrub
  request waits. The
  eligibility is a compare of the walk address against per-slot flags and the
  part windows (registers), never a search.
Result
  The RAM's decoder reports the word on its event output with ``scrub`` = 1: clean (no event),
  corrected (a CORR event, written back under the table's rule, SCRUB_STATUS.FIXED set), or
  uncorrectable (an UNCORR event with ``job_valid`` = 0, left as it is, RAS_CAUSE.SCRUB_UNCORR
  set). An uncorrectable word is found again by its next user, which ends with its status.
Rate
  SCRUB_CTRL.INTERVAL, 16 bits; 0 stops every walk; 1 to 15 count as 16. One value serves every RAM
  (in the RAM's clock). At the reset value (4,096) a pass on an idle port takes at most 16.8 million
  eclk cycles over the Datacenter-RoT context store (42 ms at 400 MHz) and 524,288 aclk cycles over
  its prefetch buffer (32 slots of 4 bank words).
Bound on the delay of a job
  A scrub access is granted only in a cycle where no job request for the port is present, and
  the grant covers one cycle (a read, or a write-back). A job request that arrives while a scrub
  access holds the port waits for that one cycle; a transfer that has been granted keeps the
  port to its end (:doc:`ctx`, "Transfers"). So each job transfer on a scrubbed RAM waits at
  most one cycle of that RAM's clock for the scrubber (``SCRUB_DELAY_MAX`` = 1), and a job
  with T transfers (an ``OP_UPDATE``: a restore and a commit) at most T cycles. On the prefetch
  buffer the scrubber uses only cycles the dispatch read and the landing leave free, so it never
  delays a descriptor. The scrubber takes at most 2 port cycles per INTERVAL (a read and a
  write-back), 1/8 of the port at the smallest interval; on the Secure-boot prefetch buffer,
  whose slot is four RAM words, a read and a write-back per word of the visited slot
  (:doc:`qmgr`, "SECDED prefetch buffer").
Status
  SCRUB_STATUS.PASS[r] is set when RAM r's walk pointer wraps, FIXED[r] when a corrected word
  is written back; both write 1 to clear.

Injection
---------

SECDED RAMs
  One INJ_* register per RAM (PREFETCH, RDBUF, WRBUF, CTX, KEY, STACK, ERRLOG), fields
  ``ras_inj_t``: ARM, ON_READ, DOUBLE, BIT0, BIT1, and DONE. Writing ARM = 1 arms the
  injector; the next access of the chosen kind (ON_READ = 0: the next functional write of any
  word of the RAM; 1: the next read) is the injected one, after which ARM reads 0 and DONE
  reads 1 (DONE: write 1 to clear). The zero fill after reset, the RAM's initialization, is no
  functional write: the fills of the context store and the key store never take a write
  injection, and a command armed while one runs stays armed until the RAM's first functional
  write (a context slot's commit or clear, a key load or zeroization, a scrub write-back), so
  that software may arm an injection at any time after reset and see it taken by its own
  traffic. The other SECDED RAMs have no fill. A write injection stores the codeword with bit BIT0 (and BIT1 when DOUBLE)
  inverted; the error stays in the word until it is rewritten or a scrub writes it back. A read
  injection inverts the bits in the word as decoded for that one read; the RAM keeps the right
  word. A write to an INJ register while ARM is 1 is ignored except ARM = 0, which disarms it.
Where "the next access" is
  The RAMs with several instances or banks take one command: PREFETCH applies it to every bank of
  the next descriptor landing (a write) or dispatch read (a read), so one injection puts the same
  flip in every bank word of one descriptor; WRBUF to the next write (or read) of any source's burst
  buffer; STACK to the next node write (or pop read) of any core's stack, the lowest-numbered
  core's where several cores make one in the same cycle; ERRLOG to the next record written (or
  read into the head register). The banks of a descriptor are read together and report once,
  with the first failing bank in bits 15:12 of the address: one event, and one count, per descriptor
  read.
Bit positions
  BIT0 and BIT1 are codeword bit positions: 0 to the data width - 1 are data bits, above them
  the check bits. A position at or above the codeword width flips nothing. DOUBLE with BIT1 =
  BIT0 flips one bit. Codeword widths:

  ========  =================  =======================  ====================
  RAM       Data bits          Datacenter-RoT codeword  Secure-boot codeword
  ========  =================  =======================  ====================
  PREFETCH  bus width          137 (128 + 9)            72 (64 + 8)
  RDBUF     bus width + RRESP  139 (130 + 9)            74 (66 + 8)
  WRBUF     bus + strobes      153 (144 + 9)            80 (72 + 8)
  CTX       64                 72                       72
  KEY       64                 72                       72
  STACK     64                 72                       72
  ERRLOG    96                 104                      104
  ========  =================  =======================  ====================

  The write DMA's burst buffer holds one bus beat with its strobes (:doc:`wdma`), so its
  codeword follows the bus width: the table above is corrected to the build (it gave 72 data
  bits in both configurations; the reference model's ``ram_table`` still does, so the tests
  choose positions below 80, valid in both).
Interface change to ``hce_secded_ram``
  The cell's ``inj_single_i``/``inj_double_i`` levels (bits 0 and 1 of every write while high)
  became ``inj_wmask_i`` and ``inj_rmask_i`` (codeword-wide masks, XORed into the stored
  codeword of a write, or into the read codeword before the decoder, while ``inj_wr_i`` or
  ``inj_rd_i`` is high) and ``inj_wdone_o``/``inj_rdone_o`` (a pulse in the cycle a masked
  access happens); :doc:`common` describes the cell as built. The injector holds the mask as a register from ARM until the done pulse, so
  exactly one access is injected. The mask is decoded from BIT0 and BIT1 in the injector (a
  one-hot decode per position), not in the RAM's path. The common cells document changes with
  the cell when the RTL is built.
Crossing of the eclk RAMs' commands
  For CTX, KEY and STACK (and INJ_PAR, below) the armed command is a level from a register,
  and the eclk side holds a copy of it: ``hce_ras_cmd_cdc`` sends the whole command word
  through the word crossing cell ``hce_cdc_hold`` at each change of ARM and again each time
  the eclk side comes out of a reset (the fields are stable while ARM is 1, because writes are
  ignored then; a change that waits for the crossing sends the latest word, and a disarm
  followed by a new ARM arrives as two words). The done pulse returns through
  ``hce_pulse_sync``. ARM reads 1 until the done pulse arrives in aclk, or until software
  disarms.
Resets and the injection commands
  The eclk side of every RAS crossing is reset with the engines, by either domain's reset, so
  it holds no command after a reset until the register's present one has crossed. After a
  reset of the bus domain (alone or with the engine domain) every INJ register reads 0 and no
  command armed before the reset acts after it: not on the first accesses of a RAM (the key
  store's zero fill), not on a core's first job. After a reset of the engine domain alone the
  registers keep their state: a command that still reads ARM 1 is sent again once the eclk
  side is up (``hce_ras_cmd_cdc`` sees it up three eclk cycles after its reset, through
  ``hce_sync_2ff``) and is applied at the next access of its kind after the reset (a write
  command after the zero fill, as above), once, with DONE; one disarmed during the reset is
  not. The eclk side is seen down by aclk for every reset
  while an aclk period is shorter than three eclk periods.
Parity
  One INJ_PAR register per core, fields ``par_inj_t``: ARM, GROUP (``par_grp_e``), KIND
  (``par_inj_e``), WORD0, WORD1, BIT, and DONE. The injection is applied at the next write of the
  chosen word (of either word for ``PAR_INJ_TWO``) in that core whose value a job lane reads:
  ``PAR_INJ_CHECK`` inverts the word's parity bit, ``PAR_INJ_DATA`` inverts data bit BIT of the
  word as written and keeps the parity of the data before the flip, ``PAR_INJ_TWO`` does the same
  in WORD0 and WORD1 (two parity words, each detected). Two flips in one parity word are not
  detected by parity, and no injection kind makes them. BIT (0 to 63) names a bit of the 64-bit
  word; in the groups with a parity bit per 32-bit half it also picks the half (bit 5 of BIT), for
  ``PAR_INJ_CHECK`` too, and the write that takes the injection is one of that half by the job
  lane that owns it (in SHA-224/256 half l is job lane l's; in other passes both halves are lane
  0's), with a value that lane goes on to read: a half that is only held, that is zeroized or
  cleared, or whose lane is idle or has ended does not take it (a lane that starts, or joins a
  running pass, takes it at its own writes), and the chaining, precompute and constant groups
  take none in a cycle where a job lane of the core is aborted or the core is zeroized. A bank
  lane takes it in a round of a pass that checks that lane (lane 24 in a Keccak pass only).
  Where no such write comes, the command stays armed (DONE 0). A WORD value outside the group (a
  lane above 24, a word above the group's last) flips nothing and DONE is never set: software
  disarms. The command crosses to eclk as the RAM commands do (``hce_ras_cmd_cdc``,
  "Crossing of the eclk RAMs' commands"), and the engine is given the last word as its level.

Parity of the core's registers
------------------------------

The state bank carries one even-parity bit per 64-bit lane (:doc:`core`, "Parity"). The
registers that hold a job's secret or result outside the bank carry parity too, generated where
they are written and checked where they are read, so that a flip anywhere between the block
buffer and the output ends the job:

=======  ===========================  =================  ==========================
Group    Register                     Parity bits        Checked at
=======  ===========================  =================  ==========================
BANK     state bank lanes 0..24       1 per 64-bit lane  every cycle a lane is used
CHAIN    ``chain_a``, ``chain_e``     1 per 32-bit half  every serial add reading
         (H0..H7)                     word               the head word, and each
                                                         word offered to squeeze,
                                                         save and prefix
BLKBUF   block buffer words 0..20     1 per 32-bit half  the take into the bank
PRECOMP  ``pre_q``, ``dpre_q``        1 per 32-bit half  their use in the round
CONST    ``const_q``                  1 per 32-bit half  its use in the round or
                                                         the Keccak iota step
CAPTURE  squeeze capture words 0..20  1 per 32-bit half  each read of a word for
                                                         output or feedback
=======  ===========================  =================  ==========================

Per 32-bit half: in dual-lane SHA-224/256 each half of those registers belongs to one job
lane, so an error confined to one half ends only that lane's job (``detail`` bit 4 or 5 of the
address says which half). A bank lane's parity covers both halves: a bank parity error in
dual-lane mode ends both jobs (:doc:`architecture`, "Errors in one lane").

Generation and timing
  Parity is computed from the value being written, in the cycle it is written, beside the
  register (a 32-input XOR tree, five levels) and stored in a flop next to it. A value computed
  by an adder gets its parity from the adder's output, after the add, in the same cycle: on the
  paths of ``pre_q``, ``dpre_q`` and the chaining adders that costs five XOR levels after the
  carry-propagate add. Where that does not fit the 2.5 ns cycle, the parity bit is registered
  one cycle later and the check of that register is delayed one cycle (a pipelined check);
  the fault is then found one cycle later and the job still ends before its output. Which
  registers need it is decided at synthesis. The check is registered: the error pulse leaves
  the core one cycle after the read, as the bank's does.
Effect
  A parity error ends the pass as the bank's does (:doc:`core`, "Parity"; :doc:`squeeze`,
  "Parity errors"): no output bytes, ``ST_STATE_PARITY``, the error word of the first failing
  word of the pass. The core reports one event per job lane and pass (that first word); later
  failures of the same pass are not reported again, so PAR_CNT counts job lanes ended. The
  engine keeps each job lane's first report until that lane's status leaves it: the status
  then carries the report's source and word (``eng_sts_t.err_src``, ``err_addr``) into the
  completion record's ``detail``, and the report goes to the RAS crossing with the job's
  identity, so that the log record has the same error word and the job's ``sq_index``
  (the event is therefore logged when the job lane ends, not in the cycle of the check). A
  split tree job (:doc:`seq`, "Tree reduction order") is one job lane, lane 0's, whose part 1
  runs in lane 1: from its header to its status the engine keeps a report that names lane 1
  as lane 0's, so that the tree's status, detail and log record carry the first failing word
  of either lane. The feedback path (an HMAC inner digest read from the capture register),
  whose poison the framing unit ignores today, ends the job: the framing unit takes the poison
  of a feedback beat as the job's error and ends the outer pass with ``ST_STATE_PARITY``.

Event crossings
---------------

Engine-side sources are the context store and the key store (one group) and, per core, the
node stack, the parity groups and the squeeze unit (one group per core). Each group has one
``hce_ras_cdc`` in eclk:

Counts (not built: "Not built yet")
  Per source and class (CORR, UNCORR, PARITY) a 16-bit eclk counter of events, Gray-coded, read
  in aclk through ``hce_sync_2ff`` as an asynchronous FIFO's pointers are; the RAS unit adds the
  difference from its last sample into the aclk counter. The counters therefore see every
  event, however many arrive per cycle; a count reaches aclk within 3 aclk cycles.
Events
  The logged events of the group go through one ``hce_fifo_async`` (depth 4, ``ras_event_t``) into
  the group's event FIFO in aclk. An event that finds the crossing FIFO full is dropped in eclk and,
  if it would be logged, counted in a Gray-coded drop counter that crosses the same way and adds
  into OVF_COUNT ("Drop count" below, as built). The job identity of an engine-side event is the
  engine's present job header (``eng_job_t.id``), for a parity event the job lane that the error
  ended; a scrub event has ``job_valid`` = 0.
Drop count (``hce_ras_drop_cdc``, as built)
  Drop points, each with its own counter: each port's one-entry report register of the key store's,
  the context store's and the node stacks' crossings (``hce_ras_ram_cdc``: a report that finds it
  full; the crossing FIFO itself drops nothing, since a held report waits for room), and per core
  the parity crossing (``hce_ras_cdc``: a report that finds its crossing FIFO full, and a job lane's
  ``ST_STATE_PARITY`` status that leaves the engine with no report, ``hce_engine``
  ``par_err_lost_o``: its report was lost in the engine, see "Not built yet", Parity; the two never
  fall in one cycle). The key store, the context store and the node stacks give one report per RAM
  read and drop none before the crossing. A drop counts only where its event would be logged ("Event
  intake"): a parity report always; a RAM crossing's UNCORR report always, its CORR report only
  while RAS_CTRL.LOG_CORR is 1. LOG_CORR, a quasi-static register bit, reaches each RAM crossing as
  a level through ``hce_sync_2ff`` in eclk (``a_log_corr_i``), and a port's drop strobe is its
  dropped report qualified by that class rule, so with LOG_CORR = 0 a CORR report that finds its
  register full is neither logged nor counted, as a CORR event at an aclk source FIFO. A report
  dropped in the 2 to 3 eclk cycles after a change of LOG_CORR, or in the 2 eclk cycles after a
  reset of the eclk side, is classed by the synchronizer's previous value (0 after that reset),
  while the event, had it crossed, would reach the intake 6 to 7 aclk cycles later and be classed by
  LOG_CORR then: around a change the two can differ for the few reports of that window. A drop point
  drops at most one report per eclk cycle, and its counter (``RAS_DROP_CNT_W`` = 3 bits, wrapping,
  reset with the eclk side) steps once per counted drop, held in a Gray-code flop beside its binary
  one. The Gray value crosses through ``hce_sync_2ff`` (the common cells) and is decoded into a
  register in aclk; every aclk cycle the difference of that sample and the previous one (modulo 8)
  is the drops since then. aclk never resets or clears the counter: a clear of OVF_COUNT clears only
  the aclk register. A crossing sums its counters' differences into a 5-bit register
  (``ras_drops_t``, 28 at most with four node stack ports), the RAS unit sums the crossings' counts
  (``eng_drops_i``: 7 at Datacenter-RoT, 4 at Secure-boot) into a register and adds that into
  OVF_COUNT. A drop reaches OVF_COUNT 6 to 7 aclk cycles after its eclk edge.
Width of the counter
  Between two aclk samples the counter moves by at most the eclk edges of one aclk period plus
  one (the edge a metastable bit resolves around), so 3 bits (a difference of up to 7) count
  exactly while eclk runs at most 6 times faster than aclk; a slower eclk, however slow, is
  always exact. The integration guide allows any ratio of the two clocks; the rated clocks
  (eclk 400 MHz, aclk 500 MHz) have eclk 0.8 times aclk, and every other RAS crossing's reset
  rule below already asks an aclk period shorter than three eclk periods (eclk below 3 times
  aclk), half the bound of the counter. Beyond 6 times the count can miss drops (a multiple of
  8 per counter and sample); the RAS crossing checker then reports it (``a_drop_all_counted``).
Resets
  A reset of the eclk side returns its counters to zero, a change of many bits at once. aclk
  takes that side's up level from the command crossing (``hce_ras_cmd_cdc``, three eclk cycles
  after the reset, through ``hce_sync_2ff``): while it reads the side down, and in its first
  cycle up, it counts nothing and holds zero as the base of the next difference, and the count
  sample is registered one cycle behind the up level, so a sample taken while the counters
  return to zero is never counted and every drop after the reset is. Drops that the reset finds
  not yet sampled in aclk (those of about the last three aclk cycles before it) are lost. This
  needs aclk to see every reset of the eclk side, as the command crossings do (an aclk period
  shorter than three eclk periods, or a longer reset); a reset that aclk does not see adds up
  to 7 drops that were not made, per counter. A reset of the bus domain resets both sides.
Levels
  ERESET: the dispatcher sees each engine's reset through the bridge (``hce_eng_bridge_rst``:
  the reset level crossed to aclk), whose ST_ABORTED status of each lost job names ERESET; the
  dispatcher raises the ERESET event in aclk itself at that job's completion (:doc:`disp`,
  "Reset of one domain alone").

Ordering: the job's status reaches its completion through the engine's return FIFO and its
event reaches the log through the RAS crossing; the two are not ordered. A test that reads the
log after the record must allow the log record to arrive up to 40 aclk cycles after the
completion record (the crossing, and the arbiter behind at most two events of each of the
other 13 source FIFOs of Datacenter-RoT).

Response time-outs
------------------

Time base
  RAS_TIME is a 32-bit aclk cycle counter (reset 0, wrapping). The time-out tick is one pulse
  every 2^TIMEOUT_CTRL.PRESCALE aclk cycles, from RAS_TIME's bits (a compare of a bit slice,
  no divider).
Read DMA
  Each read slot has an 8-bit counter, cleared at its AR handshake and at each of its R beats,
  counting ticks. When it reaches RD_LIMIT (1 to 255; 0 disables) before the burst's RLAST, the
  slot times out: the beats not received are delivered to the drain as poisoned beats with
  status ``ST_RD_TIMEOUT`` (``ST_DESC_TIMEOUT`` for a descriptor fetch), so the client's stream
  runs to its end as for an error response, and the slot is quarantined. The delay between a
  missing beat and the time-out is between RD_LIMIT - 1 and RD_LIMIT ticks.
Write DMA
  Each write slot counts ticks from the later of its AW handshake and its WLAST handshake on
  the bus: AXI4 lets the subordinate wait for both before ``BVALID`` (AMBA AXI and ACE Protocol
  Specification, section A3.3.1), and the write DMA sends W ahead of AW, so an interconnect may
  take the W data and hold ``AWREADY`` low for a long time without the burst being late. The
  first tick after the later handshake only arms the count; at WR_LIMIT counted ticks without
  a B response (between WR_LIMIT and WR_LIMIT + 1 ticks after the later handshake) the slot
  times out: the command's outcome is ``ST_WR_TIMEOUT`` (a completion record:
  ``ST_CPL_TIMEOUT`` for the queue, :doc:`programming`), its done is given when the command's
  other bursts have retired, and the slot is quarantined.
Quarantine
  A quarantined slot keeps its AXI ID and its AXI credit: the ID is not used again until the late
  response arrives (its beats, or its B, are then dropped, and the slot and credit are freed), so a
  late response is never taken for a new burst (AMBA AXI and ACE Protocol Specification, chapter
  "Transaction Identifiers and Ordering"). The read buffer area of a quarantined slot is not used
  either. At most ``NumSlots - NumClients`` read slots (7 in Datacenter-RoT, 1 in Secure-boot; and
  at most the read DMA's ``NumOutstanding - 1``, which no shipped configuration reaches) and
  ``NumOutstanding - 1`` write slots (7, 1) may be quarantined, so that the read DMA's reservation
  still gives every client a slot and an AXI credit is left, and one write slot stays usable: the
  block stays usable at lower throughput. The read DMA takes a quarantined slot out of its
  client's reservation once the slot's items are drained (:doc:`rdma`, "Reservation and
  quarantine"). A time-out that finds no quarantine room sets RAS_CAUSE.AXI_STUCK and
  TIMEOUT_STATUS.STUCK; the slot is then quarantined anyway and the block may stall; only a reset of
  the bus domain (with the interconnect) clears it. TIMEOUT_STATUS shows the quarantined slot
  counts.

Registers
---------

Planned registers of the RAS range (0x100 to 0x1FF of the global block) and two new registers
in each queue block. They are added to the SystemRDL source (``rtl/csr/hce_regs.rdl``) when
the RTL is built; until then the range reads 0 and ignores writes (:doc:`csr`). Access: RO read
only, RW read-write, W1C write 1 to clear, W1P write 1 for a one-cycle pulse (reads 0), RWA
read-write while not armed (only ARM = 0 is taken while ARM is 1). Reset values are those of
every configuration; bits not listed read 0.

========  ==============  =====  ======  ======  =======================================
Offset    Register        Bits   Access  Reset   Field
========  ==============  =====  ======  ======  =======================================
0x100     RAS_CTRL        0      RW      0       LOG_CORR: log corrected errors too
..                        1      W1P     0       CNT_CLEAR: clear every counter
..                        2      W1P     0       LOG_CLEAR: empty the error log
0x104     RAS_CAUSE       10:0   W1C     0       cause bits ("Interrupt")
0x108     RAS_CAUSE_EN    10:0   RW      0x7ff   cause bits that set IRQ_STATUS.ERR
0x10C     RAS_TIME        31:0   RO      0       aclk cycles since reset, wrapping
0x110     ERRLOG_STATUS   5:0    RO      0       LEVEL: records in the log, head
                                                 included
..                        8      RO      0       VALID: the head registers hold a record
..                        9      RO      0       HEAD_UNCORR: the head record is
                                                 uncorrectable
..                        10     W1C     0       OVERFLOW: an event was dropped (also
                                                 clears OVF_COUNT)
..                        31:16  RO      0       OVF_COUNT: events dropped, saturating
0x114     ERRLOG_POP      0      W1P     0       POP: remove the head record
0x118     ERRLOG_HEAD0    31:0   RO      0       record word 0 (error word)
0x11C     ERRLOG_HEAD1    31:0   RO      0       record word 1 (``seq``, ``sq_index``)
0x120     ERRLOG_HEAD2    31:0   RO      0       record word 2 (time stamp)
0x124     CORR_THRESH     15:0   RW      0       CORR count that sets CORR_THRESH
                                                 (0: off)
0x128     SCRUB_CTRL      3:0    RW      0xf     ENABLE: bit 0 PREFETCH, 1 CTX, 2 KEY,
                                                 3 STACK
..                        31:16  RW      0x1000  INTERVAL: cycles between scrub reads
                                                 of one RAM (0 off, 1-15 count as 16)
0x12C     SCRUB_STATUS    3:0    W1C     0       PASS: a pass over the RAM completed
..                        19:16  W1C     0       FIXED: a corrected word written back
0x130     TIMEOUT_CTRL    7:0    RW      0xff    RD_LIMIT: ticks to a read time-out
                                                 (0: off)
..                        15:8   RW      0xff    WR_LIMIT: ticks to a write time-out
                                                 (0: off)
..                        19:16  RW      0xc     PRESCALE: tick every 2^PRESCALE aclk
                                                 cycles
0x134     TIMEOUT_STATUS  4:0    RO      0       RD_QUAR: read slots quarantined
..                        12:8   RO      0       WR_QUAR: write slots quarantined
..                        16     RO      0       STUCK: a time-out found no quarantine
                                                 room
0x140     CNT_PREFETCH    15:0   RO      0       CORR (bits 31:16 UNCORR), saturating
0x144     CNT_RDBUF       31:0   RO      0       as CNT_PREFETCH
0x148     CNT_WRBUF       31:0   RO      0       as CNT_PREFETCH
0x14C     CNT_CTX         31:0   RO      0       as CNT_PREFETCH
0x150     CNT_KEY         31:0   RO      0       as CNT_PREFETCH
0x154     CNT_STACK       31:0   RO      0       as CNT_PREFETCH
0x158     CNT_ERRLOG      31:0   RO      0       as CNT_PREFETCH
0x15C     PAR_CNT         15:0   RO      0       parity errors, all cores and groups
0x160     AXI_CNT         15:0   RO      0       SLVERR and DECERR responses
..                        31:16  RO      0       response time-outs
0x180     INJ_PREFETCH    0      RWA     0       ARM
..                        1      RWA     0       ON_READ: 0 next write, 1 next read
..                        2      RWA     0       DOUBLE: flip BIT1 as well
..                        3      W1C     0       DONE: the injection was applied
..                        15:8   RWA     0       BIT0: codeword bit position
..                        23:16  RWA     0       BIT1: second position
0x184     INJ_RDBUF       23:0   as      0       as INJ_PREFETCH
0x188     INJ_WRBUF       23:0   as      0       as INJ_PREFETCH
0x18C     INJ_CTX         23:0   as      0       as INJ_PREFETCH
0x190     INJ_KEY         23:0   as      0       as INJ_PREFETCH
0x194     INJ_STACK       23:0   as      0       as INJ_PREFETCH
0x198     INJ_ERRLOG      23:0   as      0       as INJ_PREFETCH
0x1A0+4c  INJ_PAR[c]      0      RWA     0       ARM (core c below NumCores)
..                        3      W1C     0       DONE
..                        6:4    RWA     0       GROUP (``par_grp_e``): 0 BANK, 1 CHAIN,
                                                 2 BLKBUF, 3 PRECOMP, 4 CONST, 5 CAPTURE
                                                 (6 and 7 flip nothing and never set
                                                 DONE)
..                        9:8    RWA     0       KIND (``par_inj_e``): 0 CHECK, 1 DATA,
                                                 2 TWO (3 reserved)
..                        15:10  RWA     0       BIT: data bit of the word
..                        20:16  RWA     0       WORD0
..                        28:24  RWA     0       WORD1 (``PAR_INJ_TWO``)
========  ==============  =====  ======  ======  =======================================

Per queue (queue block offsets, beside QSTATUS at 0x28):

======  ============  =====  ======  =====  =====================================
Offset  Register      Bits   Access  Reset  Field
======  ============  =====  ======  =====  =====================================
0x2C    QERR          0      RO      0      CPL_FAIL: a record write failed since
                                            the last RESTART
..                    1      W1C     0      CFG_REFUSED: a SIZE or base write was
                                            refused
..                    2      RO      0      CQ_NOROOM: the queue is enabled and
                                            no completion slot is free for the
                                            next dispatch
..                    15:8   RO      0      CPL_FAIL_CNT: failed record writes
                                            since RESTART, saturating
0x30    CPL_FAIL_IDX  15:0   RO      0      completion slot of the first failed
                                            record since RESTART
..                    31:16  RO      0      ``sq_index`` of that record
======  ============  =====  ======  =====  =====================================

Offsets 0x138, 0x13C, 0x164 to 0x17C, 0x19C, 0x1B0 to 0x1FC are reserved: they answer SLVERR,
read 0 and ignore writes (:doc:`periphery`, "Responses"). The RAS
range keeps the CSR block's decode (bits 11:10 = 0, bits 9:8 = 1); reads have no side effects.

Interfaces
----------

Ports of ``hce_ras`` as built (aclk, ``rst_ni`` the synchronized ``arst_ni``); the list below
was the plan, and the differences are: the events arrive on one ``ev_valid_i``/``ev_i`` array
(one port per source unit output, numbered in ``hce_top``), the aclk RAMs take their command as
``ras_<ram>_wr_en_o``/``_wr_mask_o``/``_rd_en_o``/``_rd_mask_o`` with a ``<ram>_ras_done_i`` pulse,
the engine-side crossings' drop counts arrive on ``eng_drops_i`` (one ``ras_drops_t`` per
crossing, "Drop count"), and no Gray counts of events arrive (see "Not built yet"):

* ``csr_ras_*``: the RAS range's register write strobes and data, and ``ras_csr_rdata`` with
  a read select, from and to the CSR block (one cycle, as the CSR block's own registers).
* ``<unit>_ras_ev_i`` (``ras_event_t`` with a valid bit) from the queue manager, read DMA,
  write DMA, dispatcher and the two engine-side crossings; ``<unit>_ras_cnt_i`` (the Gray
  counts) from the crossings.
* ``ras_<ram>_inj_o`` (``ras_inj_t`` as a mask, enable and kind) to each SECDED RAM and
  ``ras_core_par_inj_o[c]`` (``par_inj_t``) to each engine; ``<ram>_ras_inj_done_i`` back.
* ``ras_<ram>_scrub_*`` request and grant to the prefetch buffer (aclk) and the SCRUB_CTRL
  levels to the eclk scrubber; ``ras_rdma_timeout_o`` and ``ras_wdma_timeout_o`` (the tick and
  the limits) to the DMAs, which keep the per-slot counters.
* ``ras_irq_err_o``: the pulse that sets IRQ_STATUS.ERR in the queue manager.

Changes the other units need (made with the RTL, in their documents): the ``detail`` word
carried with a job's status (``job_t``, ``eng_sts_t`` and ``wr_done_t`` each gain a
``ras_err_word_t``, an edit of existing package lines not made here); the queue manager's
completion-slot reservation, refused writes, record-write failure and early error strobe
(:doc:`programming`); the parity groups of the core and the squeeze unit; the DMAs' per-slot
time-out counters and quarantine; the CSR block's SLVERR for a refused SIZE or base write
(the integration guide and the CSR document say today that every access answers OKAY; they
change with it).

Acceptance per injection
------------------------

What each injection must give at the top level, under traffic on every queue (the reference
model's ``expect()`` states it for the tests):

============  =========================================  ======================================
Target        Single bit (or PAR_INJ_CHECK, _DATA)       Two bits (or PAR_INJ_TWO)
============  =========================================  ======================================
PREFETCH      the descriptor is dispatched corrected;    that descriptor ends ``ST_ECC_DESC``
              CNT_PREFETCH.CORR counts one per           (tag and opcode 0, no field used),
              descriptor read (the banks report          UNCORR counts, one log record; if the
              together); all jobs ``ST_OK``              queue stops before the dispatch read,
                                                         no job is affected
RDBUF         the beat is used corrected; all ``ST_OK``  the job whose beat it is ends
                                                         ``ST_ECC_RDBUF`` (a descriptor fetch:
                                                         that descriptor); one log record
WRBUF         the beat is written corrected              the beat is written with no strobes;
                                                         the job ends ``ST_ECC_WRBUF``; on a
                                                         completion record: a failed record
                                                         write (CPL_FAIL, ``ST_ECC_WRBUF`` in
                                                         LAST_ERR)
CTX           the part that reads the word succeeds      the part that reads it ends
              (a scrub may correct it first)             ``ST_ECC_CTX`` and the slot empties; a
                                                         scrub that finds it first logs it with
                                                         ``job_valid`` = 0
KEY           the MAC job succeeds                       the job that fetches the key ends
                                                         ``ST_ECC_KEY``
STACK         the tree job succeeds                      the tree job ends ``ST_ECC_STACK``
ERRLOG        the record reads corrected                 HEAD_UNCORR for that record, LOG_ECC;
                                                         no job affected
parity group  the job on that core ends                  as single (each word detected)
              ``ST_STATE_PARITY`` (both lanes for a
              BANK error in dual-lane mode, one lane
              for a half of the other groups)
============  =========================================  ======================================

In every case: every other job of every queue completes with its own expected status and
output; the failing job's queue then halts (HALT_ON_ERR = 1) or goes on; RESTART resumes a
halted queue at SQ_HEAD; descriptors submitted minus completion records seen (with the
record-write failures counted as reported by CPL_FAIL_IDX and the log) is 0. A single-bit
injection of a RAM word that is rewritten before it is read gives no count; the tests choose
traffic that reads the injected word.

Reference model
---------------

``dv/model/hce_ras_model.py`` models this document and the error sections of
:doc:`programming`: the error word and record encodings, the sources and their statuses, the
error log FIFO with its overflow and its own ECC, the counters, the cause register and the
interrupt, the injectors with their one-shot rule and bit positions, a SECDED word as the set
of its flipped bits (0 clean, 1 corrected, 2 or more uncorrectable, as the code guarantees),
the scrubber's eligibility, write-back and delay bound, the parity groups, the response
time-outs with quarantine, the queue manager's completion-slot reservation, halt bound,
restart and refused writes, the record-write failure, and the ledger of completions per
(queue, ``sq_index``, ring pass) that gives ``ras_jobs_lost`` and finds duplicates. It is
tested by ``dv/model/test_ras_model.py``, which also checks the encodings against ``hce_pkg``
and the register table above.

Use by the queue model
  ``hce_queue_model.HceQueueModel`` does not call the RAS model; the top-level tests use the
  two models side by side (``dv/top/hce_ras_test_base.py``), as ``test_ras_model.py`` does,
  through this interface: ``ras.ledger.submitted(q, index)`` at a submission;
  ``ras.apply_hits(q, index, exp)`` on an expectation, which replaces the status (status
  precedence: descriptor, read, engine, write), clears the output and, for a descriptor whose
  bytes are unusable, expects tag and opcode 0, when an error registered with ``ras.hit()``
  (or found by the model's RAM, parity, AXI and reset calls) falls on that descriptor;
  ``ras.on_record(q, rec, exp)`` on a record, which checks the ``detail`` field against
  ``ras.expected_detail()`` and the zero tag and opcode, and updates the ledger;
  ``ras.axi_error()`` for a bus fault, so that its ``detail`` is expected. The
  halt-or-continue policy and the completion slots are modelled per queue by
  ``ras.queues[q]`` (``QueueRas``), which a test drives from the events it sees.

Verification plan and status
----------------------------

Every group below runs in ``make test`` (seed 1, Secure-boot) with every bound checker
(``hce_ras_chk``, ``hce_ras_cdc_chk``, ``hce_ras_scrub_chk`` and the units' ``a_no_inj_fill``
included); each test compares with the reference model (``hce_ras_model.injection_plan`` and
``expect()``) and the queue model. Every case passes but this expected failure
(``dv/top/known_failures.py``): ``indep_ras`` ``HceIndepRasInjectTest`` (``ras-detail-log``).
``make test-full`` has not been run on this design; ``ras`` has been run on seeds 1, 2 and 3 in
both configurations on an earlier revision. On this revision, Datacenter-RoT seed 1, the
other nine cases pass; ``HceRasScrubTest`` in its present form (its descriptor held by a fence)
passes at Datacenter-RoT seeds 1, 2 and 3 and Secure-boot seed 1, each run alone.

* ``ras`` (``dv/top/grp_ras.py``):

  - ``HceRasRegsTest``: reset values of the register table, RW fields, the RWA rule of the
    injection registers, reserved offsets;
  - ``HceRasInjectTest``: PREFETCH, RDBUF, WRBUF and ERRLOG with one and two bits, on the next
    write and the next read, traffic on every queue after the injection, the halt policy with
    RESTART on half of the two-bit cases, the continue policy on the others;
  - ``HceRasParityTest``: BANK with PAR_INJ_CHECK, PAR_INJ_DATA and PAR_INJ_TWO, with
    ERR_CAUSE.RAS (DONE polled after the jobs, since the core applies a flip at a round);
  - ``HceRasAxiTest``: SLVERR and DECERR of the descriptor read, the data read, the output
    write and the completion-record write: status, detail, log record, AXI_CNT, cause; the
    detail and the log record as the model gives them ("Job identity": the job in both, the
    failing burst's AXI ID, seen on the bus, in the log and in a data read's detail, address 0
    in a descriptor read's detail);
  - ``HceRasLogTest``: overflow, sequence numbers, time stamps bounded by RAS_TIME, pop, clear,
    LOG_CORR and CORR_THRESH;
  - ``HceRasTimeoutTest``: an output write's B held 3,000 cycles (ST_WR_TIMEOUT, quarantine and
    its release, the AXI ID not reused) and a completion record's B never given (a failed
    record write, the slot left quarantined);
  - ``HceRasRdTimeoutTest``: a data read's R beats held 3,000 cycles with RD_LIMIT ticks of 16
    cycles, at least 8 and past the latest first beat of a burst that the memory, serving ready
    bursts oldest first, gives behind 16 beats of every other burst in flight (19 ticks in
    Datacenter-RoT, 8 in Secure-boot) (ST_RD_TIMEOUT with no output, the detail and the
    AXI_RD TIMEOUT log record naming the job and the held burst's AXI ID, RD_QUAR while the
    response is out, the ID not reused, every other job ST_OK);
  - ``HceRasScrubTest``: a one-bit write injection into a descriptor held in the prefetch
    buffer by its fence (FLAG_FENCE behind an 8 KiB SHA-512 job of its queue, :doc:`qmgr`,
    "Held queues"), found, counted once and written back by the scrubber before its
    dispatch; the CORR record has ``job_valid`` = 0 and names a slot of the queue, bank 0;
  - ``HceRasFloorTest``: CTX and STACK with one and two bits, on the next write and the next
    read. A context store case runs an ``OP_INIT`` (write) or the scrubbers at the smallest
    interval (read) and passes when DONE is set with every job ``ST_OK``. A node stack case
    runs one SHA-256 tree job (16 to 64 leaves) with every scrubber off among hash jobs on
    every queue, and checks the acceptance above: one bit, the tree job's root right and one
    CORR; two bits, the tree job ``ST_ECC_STACK`` with the detail and one log record naming
    the node stack, the queue and the job, one UNCORR and RAS_CAUSE.UNCORR;
  - ``HceRasSummaryTest``: the PERF lines ``ras_injections_run`` (the cases of this group: four
    per SECDED RAM but the key store, and the bank's three parity kinds, 27 against the floor
    of 26) and ``ras_jobs_lost`` (README, "Measured results").

* ``indep_ras`` (``HceIndepRasInjectTest``: the key store's one- and two-bit cases
  with HMAC jobs on the slot, RDBUF, WRBUF, the error log), ``indep_parity``
  (``HceIndepParityInjectTest``: every other parity group and kind), ``parity_detail``
  (``HceParityDetailTest``), ``par_idle_half``, ``indep_ras_axi`` (``HceIndepRasAxiTest``),
  ``ras_arm_reset`` (INJ_PAR, INJ_CTX, INJ_KEY and INJ_STACK armed across a bus-domain reset,
  INJ_PAR across an engine-domain reset), ``scrub`` (``HceScrubEclkRamsTest``),
  ``scrub_prefetch`` (``HceScrubPrefetchUncorrTest``), ``key_scrub``, ``key_corr``,
  ``ctx_ecc`` (``HceCtxEccTest``), ``tree_ecc`` (``HceTreeEccTest``), ``rdma_status``,
  ``wr_timeout``, ``errors`` and ``memory``.

* ``rd_quar`` (``HceRdQuarOneTest``, ``HceRdQuarRoomTest``): read bursts that stop after 0 or 1
  beats (the poisoned fill of the rest, ST_RD_TIMEOUT), one slot and the whole quarantine room
  of one client quarantined with jobs of other lanes and queues behind them, the late responses
  dropped (RD_QUAR back to 0).

* ``ras_ovf`` (``HceRasOvfCrossTest``, Datacenter-RoT only, aclk 256 times slower than eclk):
  one single-bit word planted in each of the 16 key slots and found once by the key walk at
  INTERVAL 16, so that 16 reports come within one pass, more than the key store's crossing
  passes: OVF_COUNT + LEVEL = 16 with at least one drop, the records in the walk's order with
  increasing ``seq``, OVERFLOW written 1 and LOG_CLEAR each clearing OVF_COUNT; then a third
  round with LOG_CORR = 0: no record, OVERFLOW, OVF_COUNT or LOG_OVF. The first two rounds fail
  on a design that does not count the drops and pass with the drop count (seeds 1 to 3:
  OVF_COUNT 6 and LEVEL 10 in each round). The third round fails on a design whose drop points
  count every dropped report (seed 1: ERRLOG_STATUS 0x00060400, OVERFLOW with OVF_COUNT 6, and
  RAS_CAUSE 0x020, LOG_OVF set, at aclk cycle 1,206) and passes with the class rule of "Drop
  count" (seeds 1 to 3: ERRLOG_STATUS 0 and RAS_CAUSE 0 after the third walk; 1,199 aclk
  cycles, 84 to 92 s of CPU time). Saturation and the node stacks' per-core registers are not
  reached (:doc:`testplan`, "Clock ratio and engine-domain reset during a spill").

* ``dv/ras/test_ras_ram_cdc.py``: ``hce_ras_ram_cdc`` alone with four ports (the node
  stacks' cell at Datacenter-RoT) and its checker: the enable of the armed kind with its
  decoded mask, the lowest-numbered of the ports accessing in one cycle taking the command for
  every pattern of two to four ports and at random access rates, nothing taken after it, one
  done pulse in aclk, and a disarmed command taking none (seeds 1 to 3 run). A copy of the
  cell that enables every port fails it (the bench and ``a_one_ram``). A second case
  (``ram_cdc_drop_class``) sends reports of both classes on every port above the crossing's
  rate with LOG_CORR 0, 1 and 0: per class, the reports made less the events seen in aclk are
  the drops, and ``a_drops_o`` must give exactly the UNCORR ones, plus the CORR ones while
  LOG_CORR is 1. It failed on the cell before the class rule (seed 1: 153 drops given where 75
  were expected, in both LOG_CORR 0 parts) and passes with it (seeds 1 to 3); a copy of the
  present cell with the class rule taken out stops it at ``a_drop_logged`` (seed 1, 35,337
  ns, the first CORR drops with LOG_CORR 0).

* The drop count: ``hce_ras_cdc_chk`` checks it on every engine-side crossing in every run
  above (each counter steps once per drop and its Gray flop one bit per step; no count while
  aclk sees the eclk side down or in the two cycles after; aclk never counts more drops than
  eclk made; after a reset of both sides and no reset of the eclk side alone, every drop is
  counted within 8 aclk cycles of the last one; on a RAM crossing, ``a_drop_logged``: a drop
  is counted exactly when a report that finds its port register full is UNCORR or LOG_CORR is
  1 in eclk, and ``a_log_corr_follows``: the eclk copy of LOG_CORR equals the register once
  it has been stable 4 eclk cycles). The tests that make drops are ``ras_ovf`` (the key store's
  crossing, Datacenter-RoT) and ``ram_cdc_drop_class`` (four ports); no test makes a drop at a
  parity crossing, the context store's or a node stack's, and the model does not predict
  OVF_COUNT's engine-side part (the tests check it by conservation: reports made = records +
  count). Run with the class rule built (Secure-boot, seed 1): ``ras``, ``indep_ras``,
  ``indep_parity`` and ``parity_detail`` (12 passed, the expected failure ``ras-detail-log``);
  ``ras_ovf`` (Datacenter-RoT, seeds 1 to 3, passed) and ``dv/ras/test_ras_ram_cdc.py``
  (seeds 1 to 3, passed). ``par_idle_half``, ``ras_arm_reset``, the other Secure-boot seeds
  and the other Datacenter-RoT groups were not run with it.

Not covered: a descriptor fetch time-out, a time-out with the quarantine room used up (STUCK),
and a prefetch write-back dropped by a dispatch read or landing.

Not built yet
-------------

What is not built, and where the built part departs from the sections above:

* Scrubbing: built for the prefetch buffer. ``hce_ras_scrub`` (the sequencer above, checked
  by ``hce_ras_scrub_chk``: grant only with a request, request held, grants at least 16
  cycles apart) is instantiated in the queue manager's dispatch stage (``hce_qmgr_disp``),
  which keeps one eligibility flag per buffer word (set when the descriptor's last bank
  lands, cleared by its dispatch read; a slot whose queue is flushed before its dispatch stays
  eligible and is scrubbed as stale data until it lands again), gives the read port to the
  scrubber only in a cycle with no dispatch read and the write port to a write-back only in a
  cycle with no landing write (so no descriptor waits for it), drops the write-back when the
  word is read out or landed between the scrub read and the write-back, and keeps the
  injector's commands off the scrub accesses. PASS[0] and FIXED[0] are set. The eclk RAMs'
  scrubbers are in ``hce_ras_escrub`` at the top level: ENABLE bits 1 to 3 cross through
  ``hce_sync_2ff``, INTERVAL through ``hce_cdc_hold``, sent again at every round trip, so that
  its eclk register always holds a whole value and takes a new one within two round trips
  (about 20 aclk cycles), also after an engine-domain reset; one sequencer per RAM and per core's node stack, and each PASS pulse returns through
  ``hce_pulse_sync`` (PASS[3]: a pass of any core's stack). FIXED[1] to FIXED[3] are set by
  the crossing's scrub event of class CORR (those RAMs write a corrected word back, also in
  the rare case where the RAM's rule then drops the write-back). The key store writes a
  corrected word back from a register in a cycle with no operation write or fetch, and drops
  it when an operation on that slot starts or writes the slot after the scrub read (key
  store, "As built"). Eligibility: the context store's sequencer walks the words a slot
  uses (0 to 48 of each 64-word stride), a word of a slot an engine holds is not eligible
  (the store reports it for the presented word, so the walk skips it), and the store grants a
  word only when the zero fill has finished and no transfer asks for the port; the key store's and
  the node stacks' sequencers walk every word and their RAMs decide (a node stack grants a
  request for a word that is not live with no access). Deviation
  from "Bound on the delay of a job": the context store keeps its port for a scrub's read,
  decode and write-back (3 cycles, 4 with a write-back; context store microarchitecture), so
  a job transfer that asks in those cycles waits up to 4 eclk cycles, not
  ``SCRUB_DELAY_MAX`` = 1; not measured.
* Response time-outs: built for writes (the write DMA's ``hce_wdma_timeout``: per-slot
  counters, ``ST_WR_TIMEOUT``, a timed-out record write as a failed record write, quarantine
  until the late B, TIMEOUT_STATUS.WR_QUAR and STUCK, RAS_CAUSE.AXI_STUCK) and for reads (the
  read DMA's ``hce_rdma_timeout``: per-slot counters, the poisoned fill of the missing beats
  with ``ST_RD_TIMEOUT``, quarantine of slot, ID and credit until the late RLAST,
  TIMEOUT_STATUS.RD_QUAR, STUCK; :doc:`rdma`, "Response time-outs"). A descriptor fetch that
  times out ends ``ST_DESC_TIMEOUT`` (the queue manager's landing code, ``qm_land_e``, has a
  time-out value). A read
  response that never comes leaves its slot quarantined for ever (STUCK once the room is used
  up), as specified.
* Engine-side crossings: per core, ``hce_ras_cdc`` carries the INJ_PAR command (the command
  word through ``hce_ras_cmd_cdc`` at each change of ARM and after each reset of the eclk
  side, held as the engine's ``par_inj_t`` level until the disarm word), the engine's done
  pulse (``hce_pulse_sync``) and each parity report (``lane_par_err_t``: the core's report and
  the job it ended, sent by the engine as that job lane's status leaves) through an
  ``hce_fifo_async`` of depth 4, so close reports are never merged; the event names the
  group's source (BANK, CHAIN, BLKBUF, PRECOMP, CONST, CAPTURE), class PARITY, the core, the
  report's address and the job (``job_valid``, queue, ``sq_index``). For the key store,
  ``hce_ras_ram_cdc`` carries INJ_KEY (the command word through ``hce_ras_cmd_cdc``; the
  codeword mask decoded in eclk from an armed word; the write or read enable held until the
  RAM's masked-access pulse, so one access is injected), the done pulse, and each
  ``key_err_t`` report with the fetch's queue and
  submission index through an ``hce_fifo_async`` of depth 4 (event KEY, CORR or UNCORR, the
  word {slot, word}, ``job_valid`` for a fetch). A report that finds its crossing register or
  FIFO full is dropped, and counted in OVF_COUNT if its event would be logged ("Event
  crossings", "Drop count"). Not built:
  the Gray-coded crossing of the event counts (the counters see the events that cross, so a
  dropped report is counted in OVF_COUNT and in no CORR, UNCORR or PARITY counter). Only an
  ``ST_STATE_PARITY``
  status sends its report: the report of a job lane that ends aborted is not logged or
  counted.
* Parity: every group and kind is injected through the core's injector (``hce_core_par_inj``;
  the bank lane flip port ``ras_inj_valid_i`` is tied 0); DONE is set when the core has applied
  every flip of the command (core microarchitecture, "Parity"), so a command for a core that
  runs no job stays armed until software disarms it. The completion record's detail of an
  ``ST_STATE_PARITY`` job names the group's source, the core, the first failing word and the
  job, as its log record does. A report of a job lane's next pass that comes before the
  previous job's state is taken from the core goes with the previous job's status (it is
  then dropped when that status is not ``ST_STATE_PARITY``: the next job's detail names BANK
  with address 0 and no log record is made for it; its status leaves with no report, which
  the engine gives as a lost report, counted in OVF_COUNT). Every ``ST_STATE_PARITY`` status
  that leaves with no report is counted so (``par_err_lost_o``), also a report that a held
  report of an earlier status kept out of the held register, and a capture report lost to a
  core report of the same cycle. The feedback poison does not end a
  job.
* The eclk RAMs: INJ_KEY, INJ_CTX and INJ_STACK each cross through one ``hce_ras_ram_cdc``
  (the cell described above for the key store, parameterized by codeword and address width,
  number of RAMs and source). The node stack cell serves every core: one command, its write or
  read enable given to every core's stack and dropped at the first masked access of any core.
  Each stack tells the cell in which cycles it makes a node write or a pop read
  (``stk_ras_inj_wr_acc_o``, ``stk_ras_inj_rd_acc_o``, decoded from its operation state); in a
  cycle where several cores make one, only the lowest-numbered of them is enabled, so exactly
  one access takes the command (checked by ``hce_ras_cdc_chk`` ``a_one_ram``). Each core's
  report waits in a one-entry register of its port and the ports enter the crossing FIFO in
  round-robin order, the core in bits 17:16 of the event. A report that finds its port register
  full is dropped, and counted in OVF_COUNT if its event would be logged ("Drop count"). A
  context store report of an engine's read names the job in that
  engine's lane 0 (the last lane-0 header the engine took, which is the running job while a
  lane takes its next header only after its job ended); a scrub's names none. A node stack
  report names the job in its core's lane 0 the same way.
  Each core's node stack takes the masks on its node writes and pop reads only, never on the
  scrubber's own accesses (:doc:`seq`, "Node stack").
* ERR_CAUSE.RAS: set by ``ras_irq_err_o`` (a RAS_CAUSE bit that RAS_CAUSE_EN enables), which
  also sets IRQ_STATUS.ERR through the queue manager.
* Job identity: the prefetch buffer's, the key store's, the context store's, the node
  stacks' and the parity events and the failed record writes name the job (queue,
  ``sq_index``), and so do the write DMA's AXI_WR events (a B error or a time-out of a
  core's output burst: the job travels with the write command into the burst's slot) and the
  read DMA's RDBUF, AXI_DESC and AXI_RD events (the job travels with the read command into
  the burst's slot; a descriptor fetch names the descriptor that holds the failing beat,
  :doc:`rdma`, "RAS events"); WRBUF events (but a record's) have ``job_valid`` = 0. The
  completion record's detail names the job but carries an address only for a write error (the
  failing burst's AWID), for a core lane's read error (the AXI ID, or {slot, beat} for
  ``ST_ECC_RDBUF``: the first poisoned beat of the stream carries it, and the engine bridge
  gives it with the stream's read status), for ``ST_ECC_KEY`` (the fetch's first
  uncorrectable word {slot, word}: the key store gives it with the response, and the engine
  bridge puts it into the lane's status, ``eng_sts_t.err_addr``), for ``ST_ECC_STACK`` (the
  failing node stack word, carried in ``eng_sts_t.err_addr``) and for ``ST_STATE_PARITY``
  (the parity word, with the group's source in ``eng_sts_t.err_src``); the descriptor errors
  (a descriptor fetch's read error and ``ST_ECC_DESC``) give address 0 in the detail, and the
  log record has the address.
* AXI_CNT counts one per burst with an error response, not one per beat. A failed record write
  is logged and counted once, from the queue manager's failure report (its completion slot in
  bits 15:0, the job's queue and ``sq_index``; source AXI_CPL with the response's class, or
  WRBUF UNCORR for an uncorrectable beat), which also drives ``cpl_fail_i``; the write DMA's
  own events of a record write (an AXI_CPL response or time-out, an uncorrectable beat of
  source 0) are not passed to the RAS unit at the top level.
* The write-buffer injection goes to every source's buffer: two sources that access their
  buffers in the same cycle right after arming both take it (one DONE).
* The queue block's QERR and CPL_FAIL_IDX are built in the CSR block (:doc:`csr`, "Registers
  and side effects"), fed by the queue manager's failed record-write event
  (``cpl_csr_fail_*``) and CQ_NOROOM level (``qmgr_csr_cq_noroom``); CFG_LOCK.RAS_INJ is not
  built.
* The key store, whose RAM this document assumes to have 64-bit words addressed {slot, word}:
  the key store document, when written, governs and this document follows it.
