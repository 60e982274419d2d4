Test plan
=========

Every feature and required corner case, mapped to the test that covers it. Tests are
self-checking cocotb tests on Verilator (pyuvm for the engine and top-level environments), on
fixed seeds, with the SystemVerilog checkers of ``dv/assert`` bound. Expected values come from
Python's hashlib, cryptography (HMAC), pycryptodome (cSHAKE, KMAC) and the project's reference
model (``dv/model``), itself cross-checked against those libraries and the openssl command line
by ``dv/model/test_model.py``; never from the design. ``make test`` runs every one of them
once and ``make test-full`` on every configuration and seed (see "Test runs"). The
"State" column says whether the test exists in the suite ("in suite") or is planned for the unit
that enables it ("planned"); which tests pass is recorded in the README's known-issues list.

Common cells (``dv/common``, one simulation per cell)
-----------------------------------------------------

=====================================  ===================================  ========
Feature                                Test (module)                        State
=====================================  ===================================  ========
Async FIFO, nine clock ratios, random  cc_fifo_async                        in suite
push/pop, reset of either side, full
and empty flags, read latency
Sync FIFO, level, full throughput      cc_fifo_sync                         in suite
SECDED every single and double error   cc_secded (hce_secded_tb wrapper)    in suite
position at widths 32, 64, 66, 72,
128, 130, 144; all-zero and all-one
words flagged uncorrectable
SECDED RAM injection, failing address  cc_secded_ram                        in suite
RAM wrappers: read after write, read   cc_ram_1p, cc_ram_2p                 in suite
data held, same-cycle collision
Round-robin and weighted arbiters,     cc_arb_rr, cc_arb_wrr,               in suite
grant checker; weights written during  cc_arb_wrr_weight
turns under random requests and acks
Credit counter                         cc_credit_cnt                        in suite
Register slice under backpressure      cc_reg_slice                         in suite
Synchronizers, reset synchronizer      cc_sync (hce_sync_tb wrapper)        in suite
Pulse synchronizer: spaced events and  cc_pulse_sync, cc_pulse_sync_burst,  in suite
latency, merged bursts with no event   cc_pulse_sync_reset,
lost, reset of either domain alone,    cc_pulse_sync_src_wait
the source's two-cycle wait after its
reset
Clock gate                             cc_clk_gate                          in suite
=====================================  ===================================  ========

Engine (``dv/engine``, DUT ``hce_engine``: framing unit, unified core, squeeze unit)
------------------------------------------------------------------------------------

==============================================  ==============================  ========
Feature or corner case                          Test                            State
==============================================  ==============================  ========
Twelve fixed-output modes                       test_eng_fixed_modes            in suite
Every length within 9 bytes of a SHA-2 block    test_eng_sha2_boundaries        in suite
boundary, zero length, length spill
Every length within 9 bytes of each Keccak      test_eng_keccak_boundaries      in suite
rate boundary
SHAKE and cSHAKE, random output lengths to      test_eng_xof                    in suite
several rate blocks
KMAC128/256 and KMACXOF, keys on the key port   test_eng_kmac                   in suite
HMAC-SHA2, all six, keys 0 to 64 bytes          test_eng_hmac                   in suite
Random lengths to 8 KiB, input stalls, output   test_eng_random                 in suite
backpressure
Dual-lane pairs of different lengths, one lane  test_eng_dual                   in suite
spilling into an extra block
Poisoned input, one lane of a pair poisoned     test_eng_poison                 in suite
while the other completes
Key status error, zeroize during a MAC job      test_eng_key_errors             in suite
Abort in the middle of a block, and while a     test_eng_abort                  in suite
key response is owed
Abort while output is being sent: stream        test_eng_abort_output           in suite
closed, zeros after the offered beat
Abort with a core command or block word         test_eng_abort_stalled          in suite
stalled
KMAC and KMACXOF with the function name         test_eng_kmac_implied           in suite
implied (n_len = 0), every S alignment
All modes at 4 to 8 KiB with stalls             test_eng_long                   in suite
Output held off and input paused for up to      test_eng_backpressure           in suite
300 cycles, jobs and pairs mixed
State-lane parity flip mid-job:                 test_eng_parity                 in suite
ST_STATE_PARITY, no output
Injections into the registers whose parity is   test_eng_add_par_inject         in suite
generated from an adder (bank lanes 15, a, e
by ras_inj and group BANK; CHAIN words 0 and
4; PRECOMP words 0 and 1; a parity and a data
bit) in SHA-512 and a SHA-256 pair (one half
ends one lane): ST_STATE_PARITY, the jobs
after it correct
Reset in the middle of a block                  test_eng_reset                  in suite
Unbuilt opcodes and bad modes end with a        test_eng_bad_job                in suite
status, input consumed
SHA-512 cycles per block (limit 88), steady     test_eng_perf_sha512            in suite
state over four 4 KiB jobs
Dual SHA-256 cycles per block pair (limit 72)   test_eng_perf_sha256x2          in suite
SHAKE256 cycles per block (limit 28)            test_eng_perf_shake256          in suite
Back-to-back passes of random modes (HMAC,      test_eng_b2b_random             in suite
KMAC, SHAKE and cSHAKE with random output
lengths, pairs, lone paired headers), idle
gaps of 0 to 20 cycles between headers and in
the streams
Pairs with one lane's length field spilling     test_eng_b2b_pairs              in suite
(55, 56, 63, 64, 119, 120 modulo 64 against
shorter and longer partners), SHA-224 with
SHA-256, lone paired headers in either lane
Per-lane abort: one lane aborted mid-block      test_eng_lane_abort             in suite
while the other completes; the freed lane
takes new work; bit 0 on a whole-core job
Abort bit 1 alone beside a whole-core job: the  test_eng_lane_abort_whole       in suite
job completes, a lane-1 job queued behind it
ends with ST_ABORTED
Poison in one lane's stream while the other     test_eng_lane_poison            in suite
completes, back to back, lone paired headers
Lane reuse: short lane jobs in one lane beside  test_eng_lane_reuse             in suite
a long one in the other, each ending before
it;
random mixes of lone lane jobs, pairs and
SHA-512, SHA-384, SHA3-256, SHAKE128 and
HMAC-SHA-256 jobs, with gaps and stalls
OP_NOP and failed jobs in KMAC and cSHAKE       test_eng_nop_failed             in suite
modes: no output, status, dummy pass within
one SHA-256 compression, the next job correct
Back-to-back one-block jobs, cycles per job:    test_eng_perf_b2b_sha256,       in suite
SHA-256 (limit 68), SHA-256 pairs (70 per       test_eng_perf_b2b_sha256x2,
pair), SHA-512 (86), SHA3-256 (28)              test_eng_perf_b2b_sha512,
                                                test_eng_perf_b2b_sha3_256
==============================================  ==============================  ========

Every engine test has a total cycle budget that grows only with the work it sends (it is not
restarted by handshakes, unlike the drain watchdog), flags every output byte past the expected
length as it arrives and ends once an output runs 4,096 bytes past it; its seed is printed and
the environment variable ``HCE_SEED`` overrides it.

Node stack (``dv/seq``, DUT ``hce_seq_stack``)
----------------------------------------------

==============================================  ==============================  ========
Feature or corner case                          Test                            State
==============================================  ==============================  ========
Pushes and pops of every node size W = 1 to 8   test_seq_stack (stack_traffic)  in suite
under random scrub requests: every node pops
back, no error report, every request granted
Single-bit write injection corrected (by the    test_seq_stack (stack_inject)   in suite
scrubber's write-back or the pop); double-bit
write and read injections end the job's pops
with ecc_err_o and the failing word; the
scrubber's uncorrectable word does not; the
read mask never lands on a scrub read
==============================================  ==============================  ========

RAM injection crossing (``dv/ras``, DUT ``hce_ras_ram_cdc``, four ports)
------------------------------------------------------------------------

==============================================  ==============================  ========
Feature or corner case                          Test                            State
==============================================  ==============================  ========
One injection command, one access: the          test_ras_ram_cdc                in suite
enable of its kind and its mask (positions      (ram_cdc_one_access)
past the codeword flip nothing); of ports
accessing in one cycle only the
lowest-numbered takes it, for every pattern
of two to four ports and at random rates;
nothing taken after it, one done pulse in
aclk; a disarmed command takes none
==============================================  ==============================  ========

Test runs
---------

``make test`` is the per-landing run: every unit test under ``dv/`` on seed 1, and every
top-level group once, on the configuration and seed that exercise what it tests
(``dv/top/test_top.py``: Secure-boot, seed 1, unless the group's entry in ``QUICK`` names
Datacenter-RoT with its reason, or the group runs on Datacenter-RoT only). ``make test-full``
runs the whole cross: every unit test and every top-level group on each of its configurations
and every seed of ``hce_sim.CI_SEEDS`` (1, 2 and 3). ``HCE_SEED`` replaces the seeds of
either run. Status: ``make test`` (seed 1) gives 625 passed and 5 expected failures on this design;
``make test-full`` has not been run on it.

Each top-level group is one simulation per configuration and seed, and each of its cocotb test
cases is its own pytest item (the cases are read from the group's ``pyuvm.test()(Class)``
lines). The items of one simulation go to one pytest-xdist worker together, in order (the
scheduler in ``dv/conftest.py``): the first to run starts the simulation with every selected
case, and each item reports its own case. A bound checker that stops the simulation fails the case that was running; the cases
after it run again in a new simulation.

Expected failures are per case, in ``dv/top/known_failures.py``: (group, case class,
configuration or none, seed or none) and the tag of the README's known-issues line that
explains it. They are strict: a listed case that passes fails the run, so the list is exact.
A case that could not be judged (a failed build, a simulation that did not report it) fails
even when it is listed. ``test_known_failure_table`` checks that every entry names a group and
case that exist and a tag of the README's known issues, and that every tagged known-issues line
is named by an entry or listed as not a test failure.

Watchdogs. Every top-level case runs under its own aclk cycle budget (``max_cycles``) and under
the simulation's budget for all of its cases together (``HCE_SIM_CYCLES``, set per
configuration in ``test_top.SIM_CYCLES`` from the measured cycle rate so that a simulation
ends well inside its 600 s wall-clock limit); either one ends a hung case with the
descriptors still outstanding: queue, submission index, opcode, the descriptor's fields, and
the last bus burst the testbench saw of the job (descriptor fetch, source read or output
write) with its cycle. Each case's report line gives its aclk cycles, its budget, its wall and
CPU seconds and its cycle rate.

Measurements. A ``PERF <metric> <value> <unit> limit <limit>`` line fails its case when the
value misses the limit (a floor for percentages and counts of cases run, a ceiling otherwise;
``limit none`` is printed only), and a PERF line that names a limit in another form fails
too. pytest's closing summary repeats the PERF lines of every item, expected failures and
unexpected passes included.

Top level (``dv/top``, DUT ``hce_top``, both configurations)
------------------------------------------------------------

==============================================  ==============================  ========
Feature or corner case                          Test (class)                    State
==============================================  ==============================  ========
SHA-256 and SHA3-256 end to end                 HceSmokeSha256Test,             in suite
                                                HceSmokeSha3Test
Register map against the SystemRDL description  HceCsrMapTest                   in suite
Every mode, random 0 to 8 KiB messages on all   HceRandomTrafficTest            in suite
queues at once, unaligned buffers,
backpressure, out-of-order read responses
Every length within 9 bytes of a block or rate  HceBoundaryLengthsTest          in suite
boundary, block multiples 0, 1 and 2
Ring wrap and the phase bit                     HceRingWrapTest                 in suite
QUEUE[0].CTRL.WEIGHT lowered to 2 or 3 after 4  HceQueueWeightTest              in suite
to 8 of the queue's records and raised again,
queues 0 and 1 busy with weight 200
Rings at bases with alternating address bits    HceRingBaseTest                 in suite
23 to 46, each submission ring wrapping across
an 8 MiB boundary
Reset under traffic                             HceResetTrafficTest             in suite
AXI errors on a descriptor read, a data read    HceAxiErrorsTest                in suite
and a write; other queues finish
Malformed descriptor fields                     HceMalformedTest                in suite
Halt-on-error policy and restart: the halt      HceHaltRestartTest              in suite
point from the records seen, SQ_HEAD checked
against it, the halt bound, no record while
halted
Write responses 800 to 4,000 cycles after the   HceWriteStressTest              in suite
last W beat, out of order, eight outstanding,
outputs cut into short bursts at 16-beat
blocks
Source and destination at every byte offset of  HceBufferOffsetsTest            in suite
a beat, across 4 KiB pages and burst blocks
Every length within 9 bytes of every block or   HceBoundarySweepTest            in suite
rate boundary from 0 to 8 KiB, every mode, all
queues, one numbered slice per run (set below)
Partial-strobe writes to every writable         HceCsrStrobesTest               in suite
register (storage, IRQ_TEST, IRQ_STATUS,
ERR_CAUSE, QERR, the key registers through a
load and MACs, CFG_LOCK)
Write response time-outs one after another and  HceWrTimeoutCountTest           in suite
several at once: status, detail, log, AXI_CNT
counts, WR_QUAR, traffic around them
The same, each log record naming its job        HceWrTimeoutLogTest             in suite
(job_valid, queue, sq_index)
Write time-out counted from the later of a      HceWrTimeoutAwLateTest          in suite
burst's AW and last W handshakes: W taken at
once, AWREADY held until 640 cycles after the
last W beat (twice the longest time-out),
OKAY at once; a digest, a SHAKE256 output of
several bursts and a completion record: ST_OK,
hashlib output, no RAS time-out event
Control: AW taken at once, B held past the      HceWrTimeoutBLateTest           in suite
time-out: ST_WR_TIMEOUT (detail, log,
AXI_CNT, WR_QUAR) and a failed record write
(halt, LAST_ERR, QERR, CPL_FAIL_IDX, log,
RESTART); irq_err_o rising WR_LIMIT to
WR_LIMIT + 1 ticks after the later handshake
for the output burst, no earlier than WR_LIMIT
ticks for the record
The control with each AW held two ticks after   HceWrTimeoutAwPartTest          in suite
its last W beat: the time-out counts from the
AW handshake
CTRL.ABORT under traffic: ST_ABORTED, zero      HceAbortTest                    in suite
fill, queues continue
SLVERR and DECERR on a completion-record write  HceRecordErrorsTest             in suite
The C driver's recovery from failed record      HceDrvCplFailTest               in suite
writes (SLVERR) over more than three passes of
a four-record ring
aclk reset alone under traffic                  HceAclkResetAloneTest           in suite
eclk reset alone under traffic                  HceEclkResetAloneTest           in suite
Undrained completion ring on one queue while    HceIsoCqStallTest               in suite
the others complete (slot reservation)
Completion ring at its reset size (one entry)   HceIsoCqSize1Test               in suite
SIZE and ring base writes refused with SLVERR   HceIsoCfgRefusedTest            in suite
while enabled or busy
Halt bound of HALT_ON_ERR for a check failure,  HceHaltBoundTest                in suite
a source read error and a descriptor read
error; no descriptor handed on from the second
cycle after the error strobe
(``a_halt_strobe`` of ``hce_qmgr_chk``)
HALTED on the retire path's error strobe of a   HceHaltStrobeTest               in suite
source read error, read while the completion
waits behind the previous job's held write
response
One record per descriptor over many passes of   HceIsoRingLongTest              in suite
small rings under random memory timing
MAC jobs without a key store: every HMAC and    HceMacTest                      in suite
KMAC mode ends with ST_KEY_EMPTY, no output
64-byte SHA-256 latency (limit 320 aclk)        HceLatencyTest                  in suite
Read data valid on 75% of cycles, four 4 KiB    HceReadBandwidthTest            in suite
SHAKE256 jobs, 100-cycle memory
Pairing rate (limit 90 %), sixteen queued       HcePairRateTest                 in suite
1 KiB SHA-256 jobs
Dual-lane SHA-256 cycles per block pair per     HcePairThroughputTest           in suite
core (limit 72), sixteen 4 KiB jobs
Dual-lane SHA-256 cycles per block pair per     HcePairLaneFillTest             in suite
core (limit 72), every lane filled: 24 4 KiB
jobs on eight queues written before the
doorbells, six rounds from a reset, each at
seeded random addresses and memory timing
Pairing rate of random mixed-mode traffic and   HcePairMixedRateTest            in suite
its elapsed aclk cycles (printed, no limit)
Simulation speed: aclk cycles per CPU second    HceSimSpeedTest                 in suite
of the model under hash traffic on every
queue, checkers bound (printed, no limit)
One lane of a paired core poisoned (SLVERR,     HcePairPoisonTest               in suite
DECERR) while the other completes
One lane aborted by disabling its queue mid-    HcePairDisableTest              in suite
block; CTRL.ABORT aborts both lanes             HcePairAbortTest
Paired lanes of different lengths, one lane's   HcePairSpillTest                in suite
length field spilling into an extra block
SHA-224 paired with SHA-256                     HcePairSha224Test               in suite
Partners from queues of different WRR weights,  HcePairRandomTest               in suite
random lengths to 8 KiB, random doorbell gaps,
pairs forming and breaking
FLAG_NO_PAIR honoured (header paired bit, lane  HcePairNoPairTest               in suite
mask)
FENCE holds only its queue while other queues   HceFenceTest                    in suite
complete
Chain and tree jobs against the model, bad      grp_chain, grp_tree*,           in suite,
inputs, AXI errors, abort, spill and refill,    grp_xmss, grp_tree_ecc,         expected
stack ECC, RFC 8554 known answer; 16 chains of  grp_chain_perf, grp_tree_perf   failure
15 steps in 2,500 eclk cycles                   (see "Chain, tree and session
                                                tests" below)
64 interleaved multi-part sessions; context     grp_ctx, grp_ctx_ecc,           in suite,
saved after a partial squeeze; a double-bit     grp_ctx_keyed, grp_ctx_perf     expected
error in a context about to be restored                                         failure
Keys from the port and the CSRs, key reads      grp_keys, grp_key_driver,       in suite
return zero, zeroization racing a queued job    grp_indep_keys,
                                                grp_indep_zeroize,
                                                grp_key_zeroize_window
Single- and double-bit injection in every RAM   grp_ras, grp_indep_ras,         in suite,
and lane parity; error log; counters            grp_indep_parity,               expected
                                                grp_parity_detail               failure
PERF_CTRL.CLEAR in a cycle where a counter      HceCsrPerfClearTest             in suite
counts (BUSY[0] under a 4 KiB SHA-512 job)
One flipped key store bit on a load and on a    HceKeyCorrTest (grp_key_corr)   in suite
fetch: MACs right, CNT_KEY.CORR rises, no log
record
Engine-side reports dropped at a full          HceRasOvfCrossTest              in suite
crossing counted in OVF_COUNT, the others       (grp_ras_ovf)
logged in order; OVERFLOW and LOG_CLEAR clear
it; with LOG_CORR 0 no CORR drop counted
==============================================  ==============================  ========

Chain, tree and session tests
-----------------------------

Written from the programming model ("Chain and tree jobs", "Chain and tree checks",
"Multi-part sessions"), :doc:`seq` and :doc:`ctx`, not from the RTL. Records and outputs come
from ``dv/top/tc_ctx_model.py``: the queue model with the sequencer model and the context
model behind it; session outputs are also checked against one long one-shot output of
hashlib, pycryptodome, the standard library's hmac and the openssl command line
(``tc_ctx_base``), and chain ends of the RFC 8554 case against hashlib. The pairing monitor
records the engines' headers and SHA-256 block starts, which the pairing figures and the
two-queue test read. Each group runs in both configurations unless marked.

=======================  ======================================================================
Group: test              What it runs and checks
=======================  ======================================================================
chain: random            random plain-form chain jobs, SHA-256, SHA-512, SHAKE256, random
                         templates, widths, offsets, counter starts, chain indices, n, 1 to 255
                         steps, prefix none or from memory, on every queue with hash jobs,
                         latency and backpressure
chain: bad               every chain bad-input status of checks 4, 5, 8 and S1 to S3 (40 cases,
                         each status typed from the specification and compared with the
                         model), no output
chain: errors            SLVERR and DECERR on prefix, template, first value and output write
chain: abort             CTRL.ABORT during 255-step SHA-512 and SHA-256 chains (both at once
                         where each has a core, one after the other on Secure-boot's one
                         core), each still running at the abort: ST_ABORTED, output buffers
                         untouched, the next jobs correct
chain: overlap           16 SHA-256 chain jobs of 1 to 3 steps per queue, random templates of
                         one and two blocks, paired in the lanes, memory latency of 20 to 80
                         cycles per burst, backpressure of probability 0.6 on every AXI
                         channel: every record and output as the model says
chain: output lock       48 SHA-256 chain jobs (24 in Datacenter-RoT) of 1 to 3 steps shared
                         out over the queues, paired in the lanes, the W channel stalled most of
                         the time (about one beat in 150 cycles), so that one lane's job ends
                         while the other's output is still going: every record and output as
                         the model says, no beat changed while stalled at the bridge's return
                         FIFO
chain: lane join         per core a pair of a one-step chain and a chain of 30 to 40 steps, then
                         a pair of chains with two-block templates (56 to 119 bytes; 45 to 55
                         steps in lane 0, 2 to 4 in lane 1), all SHA-256 without a prefix on
                         one queue: a two-block job starts beside a running chain in lane 0
                         and in lane 1 (checked from the engines' headers and statuses), every
                         record as the model says
chain_fields             counter widths 1 to 4 at every offset of a full-length template, every
                         mode, two or three steps, a chain index beside it; each job's template
                         drawn until the model's output differs from that of a counter one byte
                         off, one byte narrower or wider, little-endian or not stepped, and of
                         a missing chain index; the model's chain ends checked against hashlib;
                         1,954 jobs in eight slices, one per run (HCE_CHAIN_FIELDS_SLICE, else
                         the seed)
tree: random             random plain-form trees of 2 to 300 leaves, every mode, split and
                         FLAG_NO_PAIR, exact spill areas; spill traffic against the model
tree: bad                every tree bad-input status of checks 4, 5 and S1 to S4 (22 cases),
                         no output and no spill write
tree_spill: errors       DECERR on the template, SLVERR on a leaf, SLVERR and DECERR on a spill
                         write and on a refill read, DECERR on the output write
tree_spill: spill        4,096 x 32 bytes SHA-256 (split), 1,024 x 64 SHA-512, 1,024 x 64
                         SHAKE256: spill writes byte for byte, refill reads covering the model's
tree_abort               CTRL.ABORT during a 1,024-leaf SHA-256 tree and a spilling 1,024-leaf
                         SHA-512 tree, timed as in chain: abort
tree_lms                 RFC 8554 Appendix F Test Case 2 (second-level key): LM-OTS chains of
                         leaf 0 on the engine (two per core), against hashlib; the 32-leaf tree
                         on the engine gives T[1]
xmss                     random XMSS-form chain and tree jobs, every mode; the idle allowance
                         and the case budget from the jobs' specified work (PRF, F and H blocks
                         at the specification's per-block limits, SHA-256 at its sequential
                         cost, a quarter margin)
tree_ecc                 INJ_STACK single-bit (corrected, counted) and double-bit (ST_ECC_STACK,
                         detail word, counted) on the next stack read
chain_perf (DC only)     ``top_chain_16x15_eclk`` (limit 2,500), ``top_chain_pairing_rate``
tree_perf (DC only)      ``top_tree_sha256_eclk_per_node`` (limit 40),
                         ``top_tree_pairing_rate``
ctx: random              64 interleaved unkeyed sessions, every SHA-2, SHA-3, SHAKE and cSHAKE
                         mode, parts of 0 bytes to 5 KiB with edges at random block positions,
                         FINAL and SQUEEZE outputs; slots reused 16 times at Secure-boot
ctx: squeeze             FINAL with FLAG_KEEP_CTX, then SQUEEZE parts ending inside, at the end
                         of, one past and across rate blocks, equal to one long squeeze
ctx: two queues          two queues submitting parts of one session: ST_OK or ST_CTX_BUSY, no
                         refused part at an engine, no overlap of two queues' parts, digest of
                         the parts that took effect
ctx: bad                 every M1, M2 and C2 status and the mode and length checks (35 cases);
                         the sessions go on unchanged; OP_CLEAR
ctx: prefix              chain and tree jobs with SEQ_PRE_CTX: valid prefixes and every
                         ST_CTX_INVALID case; the session unchanged by the job
ctx: reset               reset with every slot open: every part after it ST_CTX_INVALID
ctx_ecc                  INJ_CTX on the restore of a fenced part: single-bit (corrected) and
                         double-bit (ST_ECC_CTX, detail word, slot empty, others unaffected)
ctx_keyed                HMAC, KMAC and KMACXOF sessions with keys from the key port;
                         ST_KEY_CHANGED after a key reload
ctx_perf (DC only)       ``top_ctx_update_cycles`` with and without affinity (printed)
=======================  ======================================================================

Status: every case passes in ``make test`` but these expected failures
(``dv/top/known_failures.py``): ``tree`` ``HceTreeSpillTest`` and ``HceTreeAbortTest``
(``tree-spill``). The
entry for Datacenter-RoT alone (``tree`` ``HceChainLmsTest``, ``tree-spill``) applies to ``make
test-full``, which has not been run whole on this design.

Not covered here: an HMAC session as a chain prefix (ST_CTX_INVALID), a reset of the engine domain alone with sessions open
(the test resets both domains, as :doc:`ctx` requires), SLH-DSA and XMSS known answers
(FIPS 205 and RFC 8391 print no test vectors), and the pass counters of the sequencer (the
pairing figures are taken from the core's block starts instead).

Zeroization points, resets under MAC traffic, scrubbing, part aborts
--------------------------------------------------------------------

Written from the programming model ("Keys and MAC jobs", "Reset of one domain alone",
"What a failed part does to the slot", "Multi-part sessions"), :doc:`keys`, :doc:`ctx` and
:doc:`ras` ("Scrubbing", "Injection"), not from the RTL. Each group is a simulation of its
own in both configurations; expected values come from the queue, context and sequencer
models and the libraries (hashlib, the standard library's hmac, pycryptodome, the openssl
command line).

========================  ======================================================================
Group: test               What it runs and checks
========================  ======================================================================
key_points:               zeroization of a MAC job's key slot at points taken from the job's own
tc_key_zeroize_points     bus traffic: queued (0 to 40 cycles after the doorbell: ST_KEY_EMPTY or
                          ST_KEY_ZEROIZED), the last key-dependent block of an HMAC job (60 to
                          120 cycles before the output AW that an identical job showed:
                          ST_KEY_ZEROIZED), the output (at the first output AW of a KMACXOF or
                          HMAC job: ST_OK with the whole output); a failed job's output buffer
                          untouched; a job after the done report ST_KEY_EMPTY
reset_mac_eclk,           erst_ni or arst_ni alone while HMAC, KMAC and KMACXOF jobs run on every
reset_mac_aclk:           queue: one record per descriptor (ST_OK, ST_ABORTED, or ST_KEY_EMPTY
tc_reset_mac_*            with the buffer untouched) after an engine reset, RAS_CAUSE.ERESET;
                          after a bus reset no write of an old job, fresh rings and the
                          descriptors without a record submitted again; then KEY_SLOT_VALID and
                          KEY_SLOT_LOCKED 0, ST_KEY_EMPTY on an old slot, the keys loaded again
                          and every MAC right
scrub:                    a one-bit write injection into an idle key slot (the load), an idle
tc_scrub_eclk_rams        context slot (an OP_INIT's commit) and a live node stack word (a push
                          of a 32-leaf SHA-512 tree, up to three jobs): SCRUB_STATUS.FIXED (and
                          PASS for the key store), CNT_<RAM> one CORR, one CORR log record with
                          job_valid 0 naming the slot, later jobs right and no second count
scrub_prefetch:           a two-bit write injection into a prefetch buffer entry held by its fence
tc_scrub_prefetch_uncorr  behind an 8 KiB SHA-512 job of its queue: the walk reports it
                          (CNT_PREFETCH UNCORR, RAS_CAUSE.SCRUB_UNCORR, log records with
                          job_valid 0, no FIXED) and leaves it; the dispatch read then ends the
                          descriptor ST_ECC_DESC (tag and opcode 0) with one more UNCORR and a
                          log record naming its queue and sq_index
key_scrub:                a two-bit write injection into an idle key slot other than 0 (the
tc_key_scrub_uncorr,      load): the key walk reports it (CNT_KEY UNCORR, RAS_CAUSE.SCRUB_UNCORR
tc_key_scrub_detail       and not UNCORR, log records KEY UNCORR with job_valid 0 naming one word
                          of the slot, no FIXED) and leaves it; an HMAC job on the slot then ends
                          ST_ECC_KEY (detail KEY, UNCORR, its queue), one more UNCORR, a log
                          record with that word and its sq_index, RAS_CAUSE.UNCORR; after a new
                          load MACs are right; the detail test also wants that word in the
                          record's detail address
ctx_abort_restore,        CTRL.ABORT at the handshake of an OP_UPDATE's restore request
ctx_abort_commit:         (ST_ABORTED, the session goes on without the part) or of its commit
tc_ctx_abort_*            request (ST_OK, the part took effect); each session's FINAL against
                          hashlib
ctx_squeeze_keyed:        tc_ctx_squeeze over KMACXOF128 and KMACXOF256 sessions bound to key
tc_ctx_squeeze_kmacxof    slots: FINAL with FLAG_KEEP_CTX and SQUEEZE parts against one long
                          KMACXOF output of ``openssl mac``
ctx_abort_keep:           CTRL.ABORT swept cycle by cycle over the end of OP_FINAL with
tc_ctx_abort_keep_final,  FLAG_KEEP_CTX (SHAKE128; SHAKE256 and cSHAKE256 at Secure-boot), a
tc_ctx_qdisable_keep      queue disable over it and over an OP_UPDATE with a core pass. The window
                          comes from a run without the cut in the same simulation (descriptor
                          fetch, first output write, commit request, record): a sparse grid,
                          then every cycle near the commit request and wherever the status
                          changes between grid points. ST_ABORTED with the slot as it was or
                          ST_OK with the slot moved on, shown by the parts that follow
                          (OP_SQUEEZE, probes that end ST_CTX_INVALID); outputs against the
                          queue model and hashlib (pycryptodome for cSHAKE256)
ctx_abort_parts:          the same sweep of CTRL.ABORT over the end of OP_INIT, OP_UPDATE and
tc_ctx_abort_parts,       OP_FINAL without FLAG_KEEP_CTX that run a core pass, and of OP_SQUEEZE
tc_ctx_abort_squeeze,     with and without the flag across a rate block; over the restore of
tc_ctx_abort_stream       OP_UPDATE and OP_SQUEEZE parts while the state words stream to the
                          core, also with the session's next part right behind an aborted one
ctx_abort_noblock,        CTRL.ABORT swept over OP_UPDATE, OP_INIT and OP_SQUEEZE parts that run
ctx_abort_noblock_init,   no core pass (one group each), from the descriptor fetch to past the
ctx_abort_noblock\_       record (restore, replay, hand-over, end), each followed by one
squeeze:                  one-shot job per core and one more and further parts of the session,
tc_ctx_abort_noblock_*    every output against hashlib, the bound checkers on
ctx_qdisable_noblock:     queue disable (QCTRL.ENABLE 0, then 1 once QSTATUS.BUSY reads 0) swept
tc_ctx_qdisable_noblock   over an OP_UPDATE that absorbs no whole block (SHAKE128, SHA-256):
                          ST_ABORTED or ST_OK, never ST_BAD_FIELD; the session's later parts
                          against hashlib
ctx_abort_clear:          CTRL.ABORT swept over an OP_CLEAR of a session in the squeeze state:
tc_ctx_abort_clear        ST_OK only with the slot empty (the next OP_SQUEEZE ends
                          ST_CTX_INVALID), ST_ABORTED only with the slot untouched (the
                          OP_SQUEEZE continues the output, hashlib)
ctx_keyed_race:           a zeroization (key port, every third over the CSR path) of the key
tc_ctx_keyed_race_*       slot of an HMAC-SHA-256 (OP_INIT, OP_UPDATE, OP_FINAL), HMAC-SHA-512
                          (OP_FINAL), KMAC128 (OP_INIT, OP_UPDATE, OP_FINAL), KMAC256 (OP_INIT,
                          OP_FINAL) and KMACXOF256 session (OP_INIT, OP_UPDATE, OP_FINAL with
                          FLAG_KEEP_CTX, OP_SQUEEZE), done before the part is written
                          (ST_KEY_CHANGED; ST_KEY_EMPTY for OP_INIT) and at delays from the
                          doorbell to past the part's record (2 or 3 per part at Secure-boot, 1
                          or 2 at Datacenter-RoT, from a calibration run in the same
                          simulation, phase from the seed): ST_OK, ST_KEY_ZEROIZED or
                          ST_KEY_CHANGED (ST_KEY_EMPTY for OP_INIT) only, no byte at dst unless
                          ST_OK, the done report after the record of a part that ended ST_OK,
                          the next part ST_KEY_CHANGED and then ST_CTX_INVALID after a part
                          that ended ST_OK and left the session open, else ST_CTX_INVALID; a
                          key reload (LOAD) of the slot between and across HMAC-SHA-256 and
                          KMAC128 parts, an OP_INIT after it bound to the new key; CTRL.ABORT
                          across HMAC-SHA-256, KMAC256 and KMACXOF256 parts: ST_ABORTED (fill
                          pattern or zeros at dst, the part run again with the same key) or
                          ST_OK, KEY_SLOT_VALID unchanged, then OP_MAC jobs on every core and a
                          session with another key slot's key right; a session on another key
                          slot and queue interleaved with zeroization races, every part ST_OK.
                          Outputs against the queue and context models, the standard library's
                          hmac and the openssl command line
========================  ======================================================================

Status: every case passes in ``make test``; the ``ctx_abort_noblock`` groups also passed at
Datacenter-RoT (seed 1). ``make test-full`` has not been run whole on this design.

Output status, injections across one-domain resets, parity detail, key port, pairing rounds
-------------------------------------------------------------------------------------------

Written from :doc:`rdma` ("Output streams"), :doc:`ras` ("Error sources", "Injection",
"Registers"), :doc:`keys` ("Operations", "Reset"), :doc:`integration` ("Key port"), the
programming model ("Error word", "Reset of one domain alone", "Rings and doorbells"),
:doc:`disp` ("Lone wait", "Pick rules"), :doc:`architecture` ("Cycle budgets", "Engine job
interface and dual-lane pairing") and the README's pairing figure, not from the RTL. Each
group is a simulation of its own, in both configurations unless named; expected values come
from the queue, context and sequencer models, hashlib and cryptography.

========================  ======================================================================
Group: test               What it runs and checks
========================  ======================================================================
rdma_status:              OP_HASH cSHAKE128, N empty, S of exactly one bus beat at a 64-byte
tc_rdma_status_first      boundary, a 183-byte source at a 256-byte boundary answering DECERR on
                          every R beat, 20-cycle memory: as the first job after reset, then on
                          every queue after random traffic; each ends ST_RD_DECERR, out_bytes 0,
                          output buffer untouched, and ``hce_rdma_chk`` ``a_out_poison_status``
                          (no status on a beat without poison) holds
tc_rdma_status_cust       the same for cSHAKE128/256 with N and S filling whole beats in several
                          splits and KMAC128/256 with a one-beat S (a port-loaded key), after
                          traffic, some sources unaligned; then random N and S of 0 to 3 beats
                          and sources failing with DECERR or SLVERR on every queue at once
tc_rdma_status_chain      SHA-256 OP_CHAIN jobs with a template of whole beats at a 64-byte
                          boundary and a first chain value answering DECERR on every beat
ras_arm_reset:            INJ_PAR of every core armed (BANK, DATA, WORD0 0, BIT 3) with no job
tc_ras_arm_reset_par      running, arst_ni alone low for 20 aclk cycles, the queues set up
                          again, SHA-256 jobs of 200 bytes: every INJ_PAR reads 0, every record
                          ST_OK, every counter, PAR_CNT and RAS_CAUSE 0, the error log empty,
                          ``irq_err_o`` never high
tc_ras_arm_reset_ram      INJ_CTX, INJ_KEY and INJ_STACK armed with two bits (next write, then
                          next read; scrubbers off) across the same reset, then a port key load
                          and HMAC-SHA-256 jobs, a SHA-256 session (INIT, UPDATE, FINAL) and a
                          16-leaf SHA-256 tree: the same checks
tc_ras_arm_ereset         INJ_PAR of every core armed across erst_ni alone: the registers read
                          ARM afterwards (they keep their state), four SHA-256 jobs per core
                          apply each injection once (DONE, at most two ST_STATE_PARITY records
                          per core, source BANK), a second round after DONE is cleared all ST_OK
parity_detail:            INJ_PAR of every core with GROUP CHAIN, BLKBUF, PRECOMP, CONST and
tc_parity_detail          CAPTURE (PAR_INJ_CHECK, word 0, bit 0), one SHA-512 job of 300 bytes
                          each: ST_STATE_PARITY, detail source 9 to 13, class PARITY, its core,
                          job_valid and queue, address 0 for BLKBUF, PRECOMP and CAPTURE, and
                          one error log record (read through the CSRs) of the job whose word 0
                          equals the detail
par_idle_half:            INJ_PAR with GROUP CHAIN, KIND PAR_INJ_CHECK into one 32-bit half (one
tc_par_idle_half_tree\_   job lane), 0 to 20 cycles of memory latency, one queue: the lower half
low, _high                (WORD0 0, BIT 0, then a random word 1 to 7) or the upper half (BIT 32,
                          then a random word) of every core, then one SHA-256 plain-form tree of
                          3 to 8 leaves (random), no prefix, FLAG_NO_PAIR clear:
                          ST_STATE_PARITY, no output, detail {CHAIN, PARITY, its core,
                          job_valid, queue, the half in address bit 4}, one log record with that
                          word and its sq_index, PAR_CNT 1, RAS_CAUSE.PARITY, ERR_CAUSE.RAS,
                          DONE 1 and ARM 0 on its core, the other cores still armed; only where
                          the sequencer's order gives lane 1 no node (3 or 5 leaves) and lane 1
                          starts no block may the upper half's command stay armed (ST_OK with
                          the model's root, nothing counted), and then a SHA-512 job must take
                          it with the same checks
tc_par_idle_half_join     a 2,560-byte SHA-256 job paired with a one-block one so that it runs
                          in lane 0 or lane 1; once the short job has its record, INJ_PAR of
                          that core into the empty lane's half (WORD0 0 with BIT 32 and BIT 0,
                          then a random word and bit), and a SHA-256 job of 0 to 300 bytes that
                          must join the empty lane: it ends ST_STATE_PARITY with the checks
                          above, the running job ST_OK with the hashlib digest
key_ereset:               a port LOAD (64-byte key, HMAC-SHA-256, every queue) with erst_ni alone
tc_key_ereset             low 0 to 11 aclk cycles after the handshake for 5 to 24 cycles, on a
                          grid of twelve points and eight drawn from the seed: exactly one
                          ``key_done_o`` for the operation within 2,000 cycles (none more in
                          the next 300), ``key_ready_o`` low until it; after the zero fill a
                          new LOAD is taken and an HMAC job on the slot matches cryptography
key_ident_reuse:          queue 0 with a two-entry submission ring, every write response 3,000
tc_key_ident_reuse        aclk cycles after its last W beat: a SHA-256 job P at ring index 0,
                          an OP_NOP at 1 and an HMAC-SHA-256 job A at index 0 again (handed on
                          once P has completed, before P's record is written); A's key slot
                          zeroized once A's MAC is in memory: A's record must be in memory
                          before ``key_done_o`` (key store microarchitecture, "Users"); P's
                          digest against hashlib, A's MAC against hmac
tc_key_ident_reuse\_      six rounds on the same two-entry ring, each with a write response
rounds                    latency of 300, 1,200 or 3,000 cycles: P a SHA-256 hash or an
                          HMAC-SHA-256 job on slot 0, X an OP_NOP or a SHA3-256 hash, A an
                          HMAC-SHA-256 job at P's ring position; after A's MAC is in memory
                          the slot is zeroized (every MAC job of the round must have its
                          record in memory before ``key_done_o``) and loaded with a new key;
                          every record, digest and MAC against hashlib and hmac
key_mac_b2b:              16 HMAC-SHA-256 jobs of 64 bytes with one key on queue 0, one
tc_key_mac_b2b            doorbell, 20-cycle memory: aclk cycles from the doorbell to the last
                          record, printed as ``top_mac_b2b_cycles`` (no limit); every MAC
                          against hmac through the digest scoreboard
ctx_interleave_cut:       rounds over a pool of context slots (12 at Datacenter-RoT, all 4 at
tc_ctx_interleave_cut     Secure-boot), each slot holding one session at a time of a random
                          SHA-2, SHA-3, SHAKE or cSHAKE mode on a random queue (the next session
                          on a slot drawn again, so slots move between queues): plain rounds
                          with one to four parts per session back to back (OP_INIT, OP_UPDATE,
                          OP_FINAL with and without FLAG_KEEP_CTX, OP_SQUEEZE; a new session on
                          the same slot and queue right behind one that ends), queue-disable
                          rounds (QCTRL.ENABLE 0 at a seeded cycle after the doorbells, 1 once
                          QSTATUS.BUSY reads 0; that queue's sessions one part each) and
                          CTRL.ABORT rounds (at a seeded cycle; one part per session); 0-byte
                          OP_UPDATE probes from two queues at once on slots idle in the round
                          (the model's status or ST_CTX_BUSY). Parts of 0 bytes to a block and a
                          byte over (in cut rounds half of them one to four blocks); 30 rounds at
                          Datacenter-RoT, 36 at Secure-boot, a third of each kind, then closing
                          rounds. Every record against the context model (a part that may
                          meet the cut may end ST_ABORTED, its slot put back), every ended
                          session against one long one-shot output (hashlib, pycryptodome)
pair_rate_seeds:          Datacenter-RoT only: idle block, 20-cycle memory, queue 0 with a
tc_pair_rate_seeds        32-entry ring, sixteen 1 KiB SHA-256 jobs at seeded random addresses
                          published with one SQ_TAIL write, eight rounds in one simulation:
                          PERF_PAIR_ELIG rises by 16 a round, the lowest PAIRED / PAIR_ELIG is
                          printed as ``top_pair_rate_min`` against the README's 90 %; every
                          digest against hashlib
pair_lane_fill:           Datacenter-RoT only: six rounds, each from a reset of the block with
tc_pair_lane_fill         its own printed round seed (1000 x HCE_SEED + 0 to 5, or
                          HCE_LANE_FILL_ROUNDS to rerun rounds alone), which draws 64-byte
                          aligned or unaligned sources and destinations at random positions,
                          read and write latency ranges, backpressure and read beat
                          interleaving; all eight queues with 32-entry rings and weight 1, 24
                          OP_HASH SHA-256 jobs of 4,096 bytes (FLAG_NO_PAIR clear, job i on
                          queue i mod 8) written first, then the eight SQ_TAIL doorbells back to
                          back. A round's figure is the eclk cycles from the eighth record to
                          the 24th divided by 65 blocks x 2 jobs per lane (architecture
                          specification, "Cycle budgets"), printed per round and as the worst,
                          ``top_pair_lane_fill_eclk_per_pair``, against 72; every digest against
                          hashlib
========================  ======================================================================

Status: every case of these groups passes in ``make test`` (``pair_lane_fill`` and
``pair_rate_seeds`` on Datacenter-RoT, the others on Secure-boot); no case is an expected
failure. ``par_idle_half`` is also written from :doc:`ras` ("Parity of the core's
registers", "Acceptance per injection"), :doc:`core` ("Chaining update": loads are per half)
and :doc:`seq` ("Tree reduction order").

Read quarantine and reused job identities
-----------------------------------------

Written from :doc:`ras` ("Response time-outs", "Quarantine"), :doc:`rdma` ("Reservation",
"Response time-outs"), :doc:`keys` ("Users", "Zeroization") and the programming model ("Rings
and doorbells", "Response time-outs"), not from the RTL. Expected values come from the queue
model, the RAS model's time-out model, hashlib, cryptography and pycryptodome.

========================  ======================================================================
Group: test               What it runs and checks
========================  ======================================================================
rd_quar:                  Both configurations. TIMEOUT_CTRL 0x0004_2828 (PRESCALE 4, RD_LIMIT
tc_rd_quar_one            40), memory latency 10 to 30 cycles, ready bursts oldest first; queues
                          0 and 1 with 32-entry rings. Queue 0: a SHA-256 job of 40 to 240
                          bytes whose burst holding a random source byte returns 0 or 1 beats
                          and stops, its late response held: ST_RD_TIMEOUT, detail AXI_RD
                          TIMEOUT, RD_QUAR 1, STUCK 0. Queue 1, one SQ_TAIL write: SHA-512 of
                          3,000 bytes and two SHA-256 of 2,000 bytes, all ST_OK with their
                          digests while the slot stays quarantined; then the late response is
                          released: RD_QUAR 0, one AXI_RD TIMEOUT log record, AXI_CNT, and
                          random jobs on both queues right
tc_rd_quar_room           the same set-up on two queues (three at Datacenter-RoT), memory
                          latency 10 to 100 cycles: one SHA-256 job with NumSlots - NumClients
                          of its bursts stopped after 0 or 1 beats (7 at Datacenter-RoT, 1 at
                          Secure-boot: the whole quarantine room, one client): RD_QUAR at the
                          room, STUCK 0; six batches (two at Secure-boot) of jobs behind it
                          (four SHA-256 jobs for the lanes and a SHA-512 or SHA3-256 job per
                          queue, 1,000 to 3,000 bytes), all ST_OK; the release, one log record
                          per time-out with different read IDs, jobs after it right
key_retire_reuse:         Datacenter-RoT only (one engine at Secure-boot never runs two jobs of
tc_key_retire_reuse       one identity at once). A 4-entry ring: an OP_MAC job A whose record's
                          write response is held 4,000 cycles, three short jobs, long hash jobs
                          on another queue until one runs on A's engine, and an OP_MAC job B on
                          A's ring position (the same job identity) whose output response is
                          held 9,000 cycles; once B's status has left its engine, ZEROIZE of
                          the key slot: every job that used the key has its record before the
                          done report; outputs against the queue model and the libraries; the
                          test fails if no round had B at another engine than A's while A's
                          record waited
========================  ======================================================================

Status: on this design every ``rd_quar`` case fails at Secure-boot (seeds 1 to 3) and
``tc_rd_quar_room`` at Datacenter-RoT (seeds 1 to 4), each ended by its wait's cycle bound with
the read DMA issuing no AR (``rd-quar-hang``, README's known issues); ``tc_rd_quar_one`` passes
at Datacenter-RoT (seeds 1 to 3). ``key_retire_reuse`` fails at seeds 1 to 3
(``key-retire-reuse``): in three rounds of four at each seed the done report came 5,400 to
8,600 aclk cycles before B's record.

Clock ratio and engine-domain reset during a spill
--------------------------------------------------

Written from the integration guide ("Clocks and resets": any ratio of the two clocks; either
reset alone under traffic), the programming model ("Descriptor checks", "Keys and MAC jobs",
"Reset of one domain alone", "Chain and tree jobs"), :doc:`keys` ("Users", "Zeroization"),
:doc:`seq` ("Node stack") and :doc:`ras` ("Error word and record"), not from the RTL. Expected
values come from the queue and sequencer models, hashlib, cryptography and the openssl command
line.

========================  ======================================================================
Group: test               What it runs and checks
========================  ======================================================================
key_slow_eclk:            Both configurations, eclk 16 times slower than aclk (32,000 ps against
tc_key_slow_eclk          2,000 ps, ``GROUP_CLOCKS`` in ``dv/top/hce_tb_clock.py``; every other
                          group runs 2,000 and 2,500 ps), 0 to 4 cycles of memory latency, every
                          queue with 64-entry rings. Three rounds: slots 0 and 1 loaded (port
                          and CSR path in turn; KEY_SLOT_VALID 0b11), half the queues (one at
                          Secure-boot) given 90 to 150 records that need no engine (OP_NOP and
                          descriptors failing checks 3 to 8) with 3 % MAC jobs, the others 24
                          to 40 with 35 % (15 % at Datacenter-RoT) HMAC-SHA-256, KMAC128 and
                          KMAC256 jobs on slot 0 or 1; at the AW of the output of the 1st to
                          4th MAC job on the round's slot, ZEROIZE of it over the port. That job
                          must end ST_OK with its MAC; every job on the slot written before
                          ``key_done_o`` ends ST_OK (its MAC right), ST_KEY_ZEROIZED or
                          ST_KEY_EMPTY (out_bytes 0, its buffer untouched), and one that used
                          the key has its record written before ``key_done_o``; MAC jobs on the
                          slot written after it end ST_KEY_EMPTY and write nothing; every record
                          against the queue model, every ST_OK MAC against cryptography (HMAC)
                          or ``openssl mac`` (KMAC); every operation reported done; no hang. The
                          peak of records written in 16 eclk cycles is printed
key_slow_eclk:            Both configurations, the group's clocks, 0 to 4 cycles of memory
tc_key_abort_accept       latency. Queue 0 has a two-entry submission ring; up to three other
                          queues carry a flood of OP_NOP and ST_BAD_OPCODE descriptors, so the
                          key store's acceptance crossing is full (at least 24 flood records in
                          the 32 eclk cycles before each source read timed, the crossing's one
                          per eclk cycle). Per abort delay, on queue 0: E (KMAC128 or KMAC256 on
                          slot B), X (OP_NOP), then J at E's ring position (HMAC-SHA-256,
                          KMAC128 or KMAC256 on slot A, its record's write response held 1,200
                          cycles); CTRL.ABORT written that many aclk cycles after J's source
                          read (every 4 cycles through 4 eclk cycles, then one per eclk cycle
                          to 17 at a stepping phase, then every cycle between the last delay
                          without J holding its key and the first with: 33 delays at seed 1),
                          then ZEROIZE of slot A over the port. E, X and J each have one
                          record naming them (queue, sq_index, tag); E ends ST_OK with
                          openssl's KMAC, its output response before J's source read; J ends
                          ST_ABORTED, out_bytes 0, its buffer untouched (or, aborted before
                          reaching an engine, ST_OK with its MAC from cryptography or openssl,
                          ST_KEY_ZEROIZED or ST_KEY_EMPTY with nothing written); the done report after J's record where J used
                          the key (ST_OK, ST_KEY_ZEROIZED, or aborted 28 eclk cycles or more
                          after its source read); every delay 32 aclk cycles past the first one
                          with J a key user finds J a key user; the sweep has delays on both
                          sides. Between J's request and its key response the outcome seen from
                          outside is the same for J without its key and for the known race
                          (README, known issues): there the key store's checker
                          (``a_ret_own_record``, ``a_acc_not_user``) is the check
tree_spill_ereset:        Both configurations. A SHAKE256 tree of 1,024 leaves of 64 bytes on
tc_tree_spill_ereset\_    queue 0 (the model spills one node at pass 1,013 of 1,023 and refills
write, _read              it at the next) and a hash job on every other queue, 0 to 20 cycles of
                          memory latency, 5 % backpressure; erst_ni alone for 4 to 40 eclk
                          cycles 0 to 32 aclk cycles (seeded) after the AW of the spill write
                          (``_write``) or the AR of the refill read (``_read``). The tree ends
                          ST_ABORTED, out_bytes 0, detail ERESET, RESET, job_valid, queue 0 and
                          its core, its output untouched or zeros, no write into its spill
                          area with its AW after its record; RAS_CAUSE.ERESET. Then on queue 0
                          one spilling tree per core (so one on the interrupted tree's core), a
                          small SHA-256 tree and hash jobs, a hash job on every other queue:
                          records, roots and digests against the models and hashlib, spill
                          writes and refill reads against the model's transfers, no write into
                          a later job's buffers with its AW before its header reached an engine;
                          no hang. Two rounds a case at Secure-boot, one at Datacenter-RoT
ras_ovf:                  Datacenter-RoT only (16 key slots; Secure-boot's two cannot fill the
tc_ras_ovf_cross          crossing), aclk 256 times slower than eclk (640,000 ps against 2,500
                          ps, ``GROUP_CLOCKS``), no jobs. Three rounds: with every walk off, one
                          INJ_KEY single-bit write injection (a random codeword bit) taken by
                          the LOAD of each of the 16 slots (DONE, ARM 0; CNT_KEY and
                          ERRLOG_STATUS unchanged), LOG_CORR 1, then the key walk alone at
                          INTERVAL 16 for three PASS reports: each planted word is reported
                          once, as CORR, and written back (FIXED), 16 reports within one pass
                          of at most 2,048 eclk cycles, more than the key store's crossing (a
                          report register and a FIFO of depth 4, drained at one report per
                          aclk cycle) can pass. Checks: OVF_COUNT + LEVEL = 16 with LEVEL below
                          16 (a round with no drop fails), OVERFLOW with OVF_COUNT, VALID with
                          LEVEL; every record KEY CORR, job_valid 0, core, queue and sq_index
                          0, naming a word of a planted slot, no slot twice, addresses in the
                          walk's order (one wrap at most), sequence numbers increasing, running
                          on into round 2; round 1: popping keeps OVERFLOW and OVF_COUNT, writing
                          1 to OVERFLOW clears both (still 0 16 cycles later); round 2: LOG_CLEAR
                          clears the log, OVERFLOW and OVF_COUNT (still 0 later); round 3, with
                          LOG_CORR 0 and RAS_CAUSE cleared, the same planting and walk:
                          ERRLOG_STATUS 0 (no record, OVERFLOW and OVF_COUNT 0) and
                          RAS_CAUSE.LOG_OVF 0 after the walk, ERRLOG_STATUS still 0 16 cycles
                          later. CNT_KEY is printed, not checked; RAS_CAUSE is printed in
                          rounds 1 and 2. Not covered: OVF_COUNT's
                          saturation (65,535 drops need more than 8.4 million eclk cycles of
                          scrubbing) and the node stacks' per-core report registers
========================  ======================================================================

Status: ``key_slow_eclk`` ``HceKeyAbortAcceptTest`` passes at both configurations, seed 1 (not
run at seeds 2 and 3): J was first found holding its key 32 aclk cycles after its source read at
Secure-boot and 34 at Datacenter-RoT, J's source read came 179 to 255 aclk cycles after E's output
response and 128 to 205 after E's record, 31 or 32 flood records were written in each 32 eclk
cycles before it, and no done report came before the record of a J that held its key; it does
not show the race of the README's known issue absent (see the row). ``HceKeySlowEclkTest``
passes at both configurations, seeds 1 to 3, with the key store's
acceptance backpressure (:doc:`keys`, "Acceptance crossing"); before it, all six runs failed, an
acceptance finding the crossing full 2,800 to 25,000 aclk cycles in. ``tree_spill_ereset`` passes
at both configurations, seeds 1 to 3, with the spill paths' handling of an engine-domain reset
(:doc:`disp`, "Reset of one domain alone"); before it, 10 of the 12 runs failed
(``hce_seq_stack_chk`` ``a_spill_done_inflight`` or ``a_rf_dat_requested``, or at Secure-boot no
record for the next job on the core), and the two that passed reset 20 cycles after the transfer.
``ras_ovf`` was run at seed 1 on the design whose engine-side crossings drop a report at a full
report register without counting it: it failed, round 1 reading ERRLOG_STATUS 0x0000010a at aclk
cycle 326 (OVF_COUNT 0 + LEVEL 10 = 10 of the 16 reports; round 2 the same), 879 aclk cycles,
66 s of CPU time. With the drop count (:doc:`ras`, "Event crossings") it passes at seeds 1 to
3 (every round OVF_COUNT 6 and LEVEL 10, OVERFLOW and RAS_CAUSE.LOG_OVF set; 879 aclk cycles,
59 to 65 s of CPU time). Its third round (LOG_CORR 0) was run at seed 1 on that drop count,
which counted every dropped report whatever its class: it failed, ERRLOG_STATUS 0x00060400
(OVERFLOW, OVF_COUNT 6, LEVEL 0) and RAS_CAUSE 0x020 (LOG_OVF) at aclk cycle 1,206. With the
drop points counting only the drops of logged classes (:doc:`ras`, "Drop count") the three
rounds pass at seeds 1 to 3 (round 3: ERRLOG_STATUS 0, RAS_CAUSE 0; 1,199 aclk cycles of the
budget of 1,600, 84 to 92 s of CPU time).

Memory model of the top-level tests
-----------------------------------

``dv/top/hce_tb_axi_read.py`` and ``hce_tb_axi_write.py`` answer the AXI4 manager port. Read
bursts have a latency from the AR handshake to the first R handshake and are served out of
order across IDs, optionally interleaved beat by beat. Write bursts are taken as they come, up
to the configuration's outstanding limit (one more is a protocol error), and each response is
due at the later of a latency after the AW handshake and a latency after the last W beat;
among the due responses one is picked at random. A burst's bytes reach the memory only with
its response, so a completion record written before its data's responses finds the output
buffer without the data. Every channel can stall in runs (READY low on AR, AW and W, valid
gaps on R and B). ``env.set_latency(read=(N, N), write_resp=(N, N))`` with no backpressure is
the specification's N-cycle memory: first read beat N cycles after the AR handshake, write
response N cycles after the last W beat, no other stall.
``hold_responses`` holds the bursts that touch an address range, by a number of cycles or
until ``clear_holds``; a read hold may first let 0 or more beats through (at most all but the
last), so that a burst stops part-way.

Boundary lengths: the set that runs
-----------------------------------

The acceptance names every length within 9 bytes of a block or rate boundary from 0 to 8 KiB
in every mode. Two tests cover it between them:

* ``HceBoundaryLengthsTest``: block multiples k = 0, 1 and 2, all nineteen offsets -9 .. +9, in
  every ``OP_HASH`` mode, plus the SHA-2 length-field spill points.
* ``HceBoundarySweepTest``: the whole set, enumerated: in each of the sixteen ``OP_HASH`` modes
  every length k * B + d (B the mode's block or rate, k * B from 0 to 8192, d from -9 to +9,
  the length in 0 .. 8192), and for SHA-2 the two lengths either side of each length-field
  spill point; SHAKE and cSHAKE step through seven output lengths (the default, 1, the rate
  and either side of it, two rates and one, 600) and cSHAKE through seven N and S lengths
  (empty ones included). That is 20,263 jobs and 82,952,040 message bytes. They are cut into
  numbered slices of equal message bytes (a fixed shuffle, then longest first, dealt forward
  and backward), 150,000 bytes a slice in Secure-boot (554 slices of 36 or 37 jobs) and
  300,000 in Datacenter-RoT (277 slices of 73 or 74 jobs). A simulation runs one slice:
  ``HCE_SWEEP_SLICE`` when set, else slice (HCE_SEED - 1) mod N, so ``make test`` (seeds 1 to
  3) runs slices 0 to 2 and seeds 1 to N together run the whole set.

Cover points
------------

The bound checkers of ``dv/assert`` (those of the common cells, the DMAs, the queue manager,
the completion writer, the CSR block, the key store's load port and the sequencer) carry these
cover properties, counted per instance
when the simulation is built with ``--coverage-user``:

====================================  ===================================================
Checker                               Cover points
====================================  ===================================================
``hce_hs_chk`` (every valid/ready     ``c_transfer`` (a transfer), ``c_stall`` (valid
interface)                            held while not ready)
``hce_fifo_chk`` (every FIFO)         ``c_full``, ``c_push_pop`` (push and pop in one
                                      cycle)
``hce_credit_chk`` (every credit      ``c_exhausted`` (no credit free: the limit),
counter)                              ``c_take_give``
``hce_arb_chk`` (every arbiter)       ``c_contention`` (a grant while another requester
                                      waits)
``hce_order_chk`` (every synchronous  ``c_order_behind`` (a tracked word out with
FIFO and register slice)              another word still held behind it)
``hce_rdma_chk``                      ``c_outstanding_limit``, ``c_r_slverr``,
                                      ``c_r_decerr``
``hce_wdma_chk``                      ``c_outstanding_limit``, ``c_aw_at_limit``,
                                      ``c_b_slverr``, ``c_b_decerr``
``hce_qmgr_queue_chk`` (every queue)  ``c_prefetch_full``, ``c_cq_full``,
                                      ``c_stopped_busy`` (halted or disabled with a job
                                      outstanding), ``c_head_load``, ``c_cq_restart``
``hce_cpl_writer_chk``                ``c_pending_limit``
``hce_csr_chk``                       ``c_abort``
``hce_keys_done_chk``                 ``c_key_done`` (a load port done report)
``hce_seq_own_chk`` (every core)      ``c_own_change`` (the core passes between the
                                      framing unit and the step control)
``hce_seq_pair_chk`` (every core)     ``c_second_waits`` (a lane of a dual-lane pass has
                                      loaded its first block, the other lane not yet)
====================================  ===================================================

The top-level runner builds each simulation with ``hce_cover_report.BUILD_ARGS`` (cover
properties, counted per instance) and runs it with ``hce_cover_report.plusargs(group)`` (one
count file per simulation). ``dv/top/hce_cover_report.py`` merges the counts of every
top-level simulation with ``verilator_coverage`` and writes ``cover_report.txt`` in the build
folder, one line per cover point and instance, HIT or NOT HIT; ``dv/conftest.py`` writes it at
the end of every session that ran a top-level simulation, and fails the session if no counts
exist. In ``make test`` a point not hit is listed, not a failure; ``make coverage`` fails on a
point of the table above that no instance hit (see "Code coverage").

Code coverage
-------------

``make coverage`` runs the ``make test`` suite in the coverage build, then reports. With
``HCE_COVERAGE=1``, ``dv/hce_sim.py`` builds every model under ``build/coverage`` with
Verilator's ``--coverage-line`` and ``--coverage-user``, counted per module over its instances,
and every simulation writes its own count file in its run folder (the cases rerun after a
simulation that a checker stopped write another). ``dv/coverage/exclusions.vlt``, a Verilator
control file read before the sources, turns line coverage off under ``dv/`` (checkers, test
wrappers, RAM models), so that only the RTL is measured, and names each excluded RTL file or
region with its reason on its line: constant functions evaluated only at elaboration, and state
machine defaults that no reachable state takes. ``dv/coverage/hce_coverage.py`` merges the count
files (``verilator_coverage --write``), keeps the line points and the branch points apart
(``--filter-type``) and takes ``verilator_coverage --report summary,hier``'s figures of each:
the total, and per design unit (a module or a parameter set of it), summed per unit folder
(``rtl/<unit>``, the folder of the module's file). verilator_coverage keys a point by its
hierarchy, so a module built in a unit bench and in the top is counted in each. A line point is
a statement block or a case item, a branch point an if or else arm or a ``?:`` arm. The report,
``build/coverage/report/coverage_report.txt``, gives lines and branches per unit and in total,
the exclusions, and every cover point of the table above with the number of cover-report entries
that hit it; ``verilator_coverage --annotate`` marks the uncovered lines of every source with a
point not hit in ``build/coverage/report/annotated``. The target fails when the lines or the
branches in total are under 90 %, when a point of the table was not hit, when a step cannot run,
or when the tests fail. ``COVERAGE_TESTS`` replaces the suite's pytest arguments for a partial
run, whose figures are that subset's. Coverage is not part of the per-landing CI. The figures
measured are in the README.

Bound checkers
--------------

Every simulation binds the checkers of ``dv/assert`` (``dv/assert/all.f`` at the top level; the
unit benches bind their own unit's). A failing assertion stops the simulation. The properties
of the key port's done report, the sequencer's ownership logic and node stack, and the core's
datapath controls:

=================================  ===========================================================
Checker and property               What it checks
=================================  ===========================================================
``hce_keys_done_chk``              ``key_done_o`` is a one-cycle pulse, only for a load port
``a_key_done_owed``,               operation taken and not yet reported; no operation is
``a_key_one_owed``                 taken while one is owed its report (integration guide,
                                   "Key port"); an operation in flight while the engine side
                                   is not ready is dropped without a report (key store
                                   specification, "Intake and crossing")
``hce_seq_own_chk``                the sequencer's open-stream counters never step below zero
``a_open_range``                   or past their maximum, per lane
``hce_seq_own_chk``                a lane's beat valid to the framing unit is held until
``a_pad_valid_held``               taken, across an ownership change of the core too
``hce_seq_own_chk``                the core changes owner only in a cycle after every unit
``a_own_change_idle``              was idle and no framed stream was open
``hce_seq_pair_chk``               no block load to the core names a lane's second block of
``a_second_after_first``           a dual-lane pass while the other lane's first block of it
                                   is not loaded: the core starts the pass only with both,
                                   so the held offer could never be taken
``hce_seq_stack_chk``              no node push starts without room for the node (overflow),
``a_no_overflow``,                 no pop starts below the bottom
``a_no_underflow``
``hce_pad_chk``                    the framing unit's ``idle_o`` is never high while a pass's
``a_idle_no_word_owed``            final words (``msg_last``) are owed to the core: the
                                   sequencer takes the core on that idle
``hce_onehot_chk``                 the state bank's write operations of the core's datapath
``u_bank_op_onehot_chk``           controls (zeroization, Keccak round, SHA-2 start, SHA-2
                                   round, midstate or restore write) are one-hot or zero, as
                                   the bank lanes' AND-OR multiplexers need
=================================  ===========================================================

Each property was run once against a planted fault, on a copy of the repository outside it
(the product is unchanged), Secure-boot, seed 1; each fault was switched on by a plusarg in an
otherwise unchanged build:

=================================  ===========================================  ===============
Property                           Planted fault                                Test: result
=================================  ===========================================  ===============
``a_key_done_owed``                ``key_done_o`` held a second cycle           HceKeyMacTest:
                                   (hce_keys_intake)                            fired
``a_key_one_owed``                 ``key_ready_o`` high while the done report   HceKeyMacTest:
                                   is owed, with a key agent that offers a      fired
                                   second operation at once
``a_open_range``                   the open-stream counter never counts down    HceRandomTraffic
                                   (hce_seq)                                    Test: fired
``a_own_change_idle``              the core changes owner without waiting for   HceChainRandom
                                   idle units (hce_seq)                         Test: fired
``a_no_overflow``                  the dispatcher's stack check passes every    HceTreeSpillTest
                                   tree (hce_disp_seq_check), with a 1,024-     (SHAKE256 case
                                   leaf SHAKE256 tree of 64-byte nodes          only): fired
``u_bank_op_onehot_chk``           a SHA-2 round raised in every Keccak round   HceSmokeSha3Test:
                                   (hce_core_seq)                               fired
``a_idle_no_word_owed``            ``idle_o`` tied high (hce_pad); the older    HceSmokeSha256
                                   ``a_idle_no_open_lane`` fires first on it    Test: fired
                                   and was left out of that copy's checker
``a_pad_valid_held``               lane 0's beat valid to the framing unit      HceRandomTraffic
                                   dropped the cycle after a stall (hce_seq)    Test: fired
``a_once_record`` (reset epochs,   every record's ``sq_index`` one above its    HceSmokeSha256
one-bit results)                   descriptor's (hce_qmgr_cpl)                  Test: fired
``a_once_handed``                  every hand-over's ``sq_index`` 0             HceRandomTraffic
                                   (hce_qmgr_disp)                              Test: the
                                                                                dispatcher's
                                                                                ``a_job_once_in``
                                                                                fired a cycle
                                                                                first
=================================  ===========================================  ===============

``a_second_after_first`` was run against the pass pairing as it was before it held a lane's
second block back (the same copy procedure, Datacenter-RoT, seed 1): it fired in
``HceTreeEccTest`` (core 3, at 12,959 ns, the cycle after lane 0's first block was loaded)
and in ``HceChainLaneJoinTest`` (core 1, at 1,141 ns).

The rewritten common-cell checkers were run the same way in their unit benches
(``dv/common``): the arbiter's grant index inverted in bit 0 (``a_grant`` fired), the credit
counter's ``avail_o`` tied high (``a_credit`` fired), the register slice's output data
reloaded while stalled (``hce_hs_chk`` ``a_valid_held``, payload message, fired). Two FIFO
faults (ready tied high, level off by one when full) were caught first by the FIFO bench's
own checks, so ``a_level_ok`` and ``a_level_exact`` were not seen to fire. ``a_no_underflow``
was not run against a fault.

Speed rules of the checkers. The checkers cost most of a top-level simulation's CPU time, so
they follow three rules, and the build enforces the first:

* A concurrent assertion never reads a large array: Verilator keeps a ``$sampled`` copy of
  every variable an assertion reads and copies it at every evaluation (seven per aclk cycle
  at the top level). Tables are read in a clocked block and the assertion reads a one-bit
  result a cycle later (``hce_qmgr_once_chk`` keeps one reset epoch per submission index, so
  that a reset clears its 512 Ki entries by moving the epoch on). ``dv/hce_sampled_check.py``
  fails every simulation build whose model holds a ``$sampled`` copy over 4 KiB.
* ``disable iff`` reads a checker-local flop, off at the first clock edge (where the random
  initial values may meet a clock edge before the reset), never ``$time``, which costs a
  run-time call per directive and evaluation. Where a checker's state is defined only after a
  reset, the flop is set at the reset's falling edge or at a clock edge while the reset is low,
  never at the falling edge alone: a synchronized reset whose flop starts at 0 is low from time
  0 and, in two-state simulation, never falls, so a checker armed by the falling edge alone
  checks nothing in that simulation (see "Checker start" below).
* Few, wide directives: Verilator checks the assertion enable twice per directive and
  evaluation. ``hce_hs_chk``, bound to several hundred interfaces, has one assertion
  (``a_valid_held``: valid held and payload stable while valid and not ready; its message
  names the rule that failed) and its two cover points.

Checker start. ``hce_ras_chk``, ``hce_ras_scrub_chk``, ``hce_rdma_chk`` and
``hce_cdc_hold_chk`` were armed at their reset's falling edge alone. Where that reset was low
from time 0 (the random initial state decides it per reset flop and seed) they checked nothing
until a reset fell later in the simulation: at the top level every case starts with a reset
(``power_on``), so the first case of each simulation went unchecked (found by reading the
testbench, not measured for later cases), and a unit bench with one reset went unchecked
throughout. They are now armed at the falling edge or at a clock edge
while the reset is low. ``hce_ras_cdc_chk`` and the queue manager's, CSR block's, framing
unit's, sequencer's, engine port's, engine bridge reset and top-port checkers were already
armed at a clock edge while their reset is low; the other checkers are armed at their first
clock edge, reset or not. Measured with a liveness counter and a planted fault, each in a
copy of the design outside the repository, seed 1:

* ``dv/ras`` (``hce_ras_ram_cdc``): with the falling edge alone, the destination side of
  ``hce_cdc_hold_chk`` on the command crossing checked 0 eclk cycles, and a planted fault (a word
  pulse two edges after the destination's reset, with no word held) passed. With the new arming
  that side checked 14,099 cycles, and ``a_dst_from_word`` fired on the fault at 23 ns.
* Top level, Secure-boot, ``ras`` ``HceRasRegsTest`` run alone: with the falling edge alone, the
  three eclk scrub sequencer checkers (context store, key store, node stack) and the destination
  side of the SCRUB_CTRL INTERVAL crossing checked 0 cycles; ``hce_ras_chk``, ``hce_rdma_chk``
  and the prefetch buffer's scrub checker checked 819 aclk cycles only because the random
  initial value of their synchronized reset flop was 1 in that seed. The same fault, on the
  INTERVAL crossing alone (whose word pulse output is unconnected), passed. With the new
  arming those checkers checked 656 to 657 eclk cycles, and ``a_dst_from_word`` fired at 46 ns.

Formal proofs
-------------

``make formal`` (``dv/formal/run.sh``) runs one SymbiYosys job per cell
(``dv/formal/<cell>.sby``) with one task per parameter set, and prints one line per task:
``FORMAL <cell> <parameters> <result> <seconds> s``. Every task is a full proof (``mode
prove``: engine ``abc pdr``, which needs no induction depth, or k-induction for hce_arb_wrr,
below) of safety properties in every reachable state, from a reset in the first cycle, with
every input free after it, a reset at any later cycle included, and a time-out of 300 s. A task that fails, times out, ends undecided or leaves no status fails the
target. It is not part of the per-landing CI.

The design is read by Yosys's ``read_slang``, which takes immediate assertions and clocked
``assert property`` of one expression only: each property is one expression over the present
cycle and explicit registers of the last one. Where a cell's bound checker is written that way,
the wrapper instantiates the checker itself (the same source Verilator runs in every
simulation, its ``disable iff`` flop included), so each of those properties is proved and
simulated as one text; the tracked word's choice is a free input of the proof (``pick_i``)
where the bind tracks the next word as soon as the last has left, and the arbiter's weights are
free constants of the trace. The credit counter's bound checker also flags the user's protocol
errors, which the proof leaves free, so its wrapper checks the same count rules against its own
model; the priority encoder has no bound checker (its rules are checked through the
arbiters'). The parameter sets are those of the cells' instances in the two configurations.

=======================  =====================  ============================================  ======
Cell (wrapper)           Parameter sets         Properties                                    Result
=======================  =====================  ============================================  ======
hce_fifo_sync            Depth 2 FallThrough 1  ``hce_order_chk`` ``a_count``: no push while  proved
(hce_fifo_sync_formal)   (the DMA command       full, no pop while empty, ``level_o`` =
                         FIFOs), Depth 5 and 8  pushes - pops since reset or ``clr_i``,
                         (output and pending    ``wr_ready_o`` not full, ``rd_valid_o`` not
                         FIFOs), Width 4        empty (FallThrough: or a word offered, not
                                                flushed); ``a_order``: a tracked word out in
                                                order and unchanged, a word passed through
                                                an empty FIFO equal to the offered one
hce_reg_slice            Width 1 and 8          ``hce_order_chk``: at most two words, none    proved
(hce_reg_slice_formal)                          out of an empty slice, ``out_valid_o`` while
                                                a word is held, ``in_ready_o`` while fewer
                                                than two, data order
hce_credit_cnt           MaxCredits 2, 5, 32    count equal to the contract's model           proved
(hce_credit_cnt_formal)                         (MaxCredits after reset, take, give, both,
                                                saturation after a protocol error), within
                                                0 .. MaxCredits, ``avail_o``
hce_arb_prio             N 2, 5, 16             every grant bit as the contract gives it      proved
(hce_arb_prio_formal)                           (lowest masked requester, else lowest),
                                                one-hot, ``gnt_valid_o``, ``gnt_idx_o``
hce_arb_rr               N 2, 5, 20 (20: the    ``hce_arb_chk`` ``a_grant``: one-hot or       proved
(hce_arb_formal)         RAS unit's event       zero, only to a requester, valid and index;
                         arbiter at             ``a_turn``: grant unchanged without an ack
                         Datacenter-RoT)        and with the same requests, after an ack the
                                                grant moves on while another requests;
                                                ``a_no_starve``: at most N - 1 acks to
                                                others while a requester waits, and the
                                                grant once it has seen them
hce_arb_wrr              N 2 with 8-bit         ``hce_arb_chk`` as for hce_arb_rr, with       proved
(hce_arb_formal)         weights (the           turns of the weight: the holder keeps the
                         Secure-boot queue      grant for up to its weight of acks (0 counts
                         arbiter), N 3 and      as 1) while it keeps requesting, the grant
                         N 8 with 2-bit         moves on after the last; at most the sum of
                         weights                the other requesters' turns while waiting
hce_fifo_async           Depth 4 and 8,         both sides' ``hce_fifo_chk`` ``a_level_ok``,  see
(hce_fifo_async_formal,  OutReg 0 (the engine   connected as the bind: outside its clear      below
multiclock)              bridges' and RAS       sequence, no push while the write side's
                         crossings' FIFOs),     level is Depth, no pop while the read side's
                         Width 1, two free      is zero, each level within Depth
                         clocks, free resets
=======================  =====================  ============================================  ======

Result (README, "Measured results"; ``make formal``): 18 of the 19 tasks proved, none failed;
hce_fifo_async at Depth 4 proved (90 s, the longest), at Depth 8 undecided at the 300 s
time-out on a loaded machine, so the target fails (README, "Known issues").
Its job is multiclock (each flop on its own free clock) and checks only each
side's occupancy, not the data order across the clocks. ``abc pdr`` does
not decide the weighted arbiter's turn and starvation rules at more than a few requesters
within the time-out, so ``arb_wrr.sby`` proves them by k-induction (``smtbmc bitwuzla``,
depth 4) with the induction aids of ``dv/formal/hce_arb_wrr_aid.sv``: assertions, proved
with the rest, that tie the arbiter's mask and turn count to the checker's turn model and
bound each requester's acks waited plus the acks still owed ahead of it. Those aids read the
arbiter's registers; the properties themselves are the contract's. At N 8 with 8-bit weights
(Datacenter-RoT's queue arbiter) none of bitwuzla, yices and boolector decides the induction
step within 300 s, so that set is not in the job (README, "Known issues").

Mutants
-------

``make mutants`` (``dv/mutants/hce_mutants.py``) plants deliberate one-line faults, the rows of
``dv/mutants/mutants.tsv``, each into a copy of the repository's tracked files under
``build/mutants/<id>/`` (the product's sources are never changed, and no fault is a switch of
the design). The old line must occur exactly once in its file, or the row is an error. The
row's test runs in the copy with its pytest selector: a unit bench group, or one top-level case
on Secure-boot seed 1 (every line drawn is in Secure-boot's elaboration). A mutant is killed
when the test fails by a check (an assertion, a scoreboard or model mismatch, the cycle
watchdog); a build error, a wall-clock time-out, a skipped or expected-failure case or a missing
test is an error, never a kill. A row whose test is a SymbiYosys job (``.sby``) is an
equivalence proof instead: the script writes the mutated file, its module renamed
``<module>_mutant``, beside the unchanged original in the copy, and runs the job's tasks there
(a miter: both modules on the same inputs, k-induction, and a cover that shows the assumptions
leave the design something to do); the row is proved when every task passes, survived on a
counterexample, and an error on any other status (undecided, time-out, a tool missing). The
target fails unless every row is killed, proved or one of at most two waived rows, each with
its reason in the table. It runs two mutants at a time and is not part of lint, test or elab.

The draw. The script's ``lines`` command lists the candidate lines of ``rtl/**/*.sv``
(assignments, conditions, case selectors and items; no comments, declarations, port lists,
instance connections, elaboration checks, generate conditions, reset branches or generated
files) and classes each as control (a condition or case line, or an assignment to a name with
a control word such as valid, ready, state, count, or with a logical operator on its right) or
datapath. Each class was shuffled once by ``shuf`` from a seeded ``openssl`` stream (the
command and seed are in the table's header) and its first 15 usable lines taken in order (of
4,083 control and 3,186 datapath candidates; the 30 rows fall in 23 files of 13 units). Seven
drawn lines were passed over and are named in the header: two bare case labels, two
enumeration constants and three lines whose text occurs more than once in their file. Each
drawn line got one plausible fault: an inverted condition, a wrong constant or reset value, an
off-by-one, swapped operands, a dropped term or a dropped check.

Result (README, "Measured results" and "Known issues"). ``make mutants HCE_JOBS=2`` ran all
30 rows on this revision with the table as it was before c05 and c10 became proofs and c02 a
waiver: 27 killed, 2 waived (c05, c10), 1 survived (c02), no error, so the target failed (1 h
53 min, two rows at a time on a shared machine). Of the 27 kills, 13 are by a top-level
case's check of a record, an output, a register value or a time stamp, 5 by a bound assertion
(one of them in the context store bench), 4 by the engine bench's scoreboard, 3 by a cycle
watchdog (``HceHang``), one (d02) by the common-cell bench's own check, and one (d08) by the
CSR write that ``HceKeyAdminTest`` makes once KEY_STATUS.BUSY reads 0, answered with SLVERR
(the test's CSR write fails on an error response). With the present table, c02, c05 and c10
were run again (``make mutants MUTANTS="c02 c05 c10"``): c05 and c10 proved, c02 waived; the
other 27 rows are unchanged by it (same RTL, tests and selectors). No single run of all 30 rows
with the present table has been made.

Rows not killed by the first tests, and the tests that see them:

* Cases written for those rows, from the specification: ``HceKeyCorrTest`` (grp_key_corr: a
  corrected key store word on a load and on a fetch is counted; otherwise only
  ``HceIndepRasInjectTest``, an expected failure, sees it), ``HceCsrPerfClearTest`` (CLEAR wins
  over an increment in the same cycle), ``HceRingBaseTest`` (ring bases with high address bits set),
  ``HceEclkResetOutputTest`` (an engine reset while an output is open: the lost job's status
  on its own lane), the error log's time stamps bounded by RAS_TIME in ``HceRasLogTest``, the
  CONST parity error's half bit in ``HceParityDetailTest``, and the checker property
  ``a_halt_strobe`` (``hce_qmgr_chk``: no descriptor handed on from the second cycle after a
  dispatcher error strobe, the programming guide's "Halt or continue").
* For c07, ``HceHaltStrobeTest`` (grp_halt): a source read error in a run of SHA3-256 jobs on
  queue 0, the write response of the previous job's output held back by 3,000 cycles, so that
  the failing job's completion waits behind it in the retire path's wait FIFO while its status
  has been taken; QSTATUS.HALTED must read 1 before that response is sent. The fault is killed
  by ``a_halt_strobe`` (a descriptor handed on in the gap).
* For c06, ``HceChainOutputLockTest`` (grp_chain): paired SHA-256 chains of 1 to 3 steps with
  the W channel draining about one beat in 150 cycles, so that one lane's job ends while the
  other lane's output is still going. The fault is killed by the handshake checker of the
  bridge's return FIFO (a beat changed while stalled). ``HceChainOverlapTest`` (paired short
  chains under backpressure of probability 0.6 on every channel) was written for c06 first and
  passes with the fault: there the write side keeps up (a probe on an earlier revision,
  Secure-boot seed 1, saw the two lanes offer output or status in no cycle together).
* For d02, ``cc_pulse_sync_src_wait`` (dv/common): after a source reset alone with the cell
  idle, an event taken on the first or second source edge must be shown 2 to 4 destination
  edges after the third (the contract: the source waits two of its cycles for a sampled
  acknowledge, and a pulse comes 2 to 3 destination cycles after the edge that starts a
  transfer). With the fault the transfer starts on the second edge, and at the slow-source
  ratios the pulse comes before the third.
* Other existing cases that see the fault: ``HceChainBadTest`` (a dropped length check),
  ``HceChainRandomTest`` (the prefix block's bytes), ``HceMalformedTest`` (the dispatcher's
  direct-issue completion), ``HceRasInjectTest`` (the write buffer's poison bit), the engine
  bench's abort-output groups (an abort taken before a squeeze request starts).
* Proved equivalent (two), each by a SymbiYosys job in ``dv/mutants`` that the script runs
  for the row (``make mutants MUTANTS=c05``, ``MUTANTS=c10``):

  - c05, the error log's head record reset to all ones (``ras_log_c05.sby``,
    ``hce_ras_log_miter``). hce_ras_log and the mutant, at Secure-boot's parameters, start from
    the same power-up state (every register and record RAM word equal, values free; the head
    record alone free in each), are reset in the first cycle and then get the same free inputs,
    resets included. Asserted in every later cycle: every output equal, every register other
    than the head record equal, and the head record equal while the head register is full. The
    set is inductive: k-induction at depth 4 passes (41 s), and the cover task reaches a
    record loaded into the head register (step 4). The head record reaches an output only
    through ``head_o = head_valid_q ? head_q : 0``, and the valid flag is set only by the load
    that writes the record, which is why its reset value never shows. (eqy had not decided it:
    with the SECDED RAM in the design it made one partition per bit; with the RAM a black box
    and the head register unmatched, the head output's partition failed its induction step from
    a state that reset never reaches.)
  - c10, R beats taken on RVALID alone (``rdma_c10.sby``, ``hce_rdma_miter``). hce_rdma and
    the mutant at Secure-boot's parameters (64-bit data, 2 bursts in flight, 512-byte buffer,
    3 clients) on the same inputs, reset in the first cycle, with one assumption on the
    inputs: the AXI4 rule that a subordinate asserts RVALID only after the read's address
    handshake (AMBA AXI and ACE Protocol Specification, "Dependencies between channel
    handshake signals"; it also keeps RVALID low in reset). Asserted in every later cycle,
    reset cycles included: the mutant's R-beat enable equals the original's, with two helpers
    for the induction (an AR handshake since reset means RREADY is high; ARVALID is low while
    RREADY is low). k-induction at depth 4 passes (13 s) and the cover task reaches an R beat
    taken (step 4). That net is the only one the faulty line drives and the rest of the two
    files is the same text, so from the same power-up state the two copies take the same R
    beats and agree cycle for cycle; the proof is under the assumption only (without it the
    job fails in its base case, as a check of the miter showed).

  Checks of the c05 miter, run once by hand and not kept: a mutant that also shows the head
  record without its valid flag fails the base case at step 1, and one that drops the
  cleared-read guard (``rd_drop_q``) of the head load is not proved (its induction fails).
* Waived (one; README, "Known issues"): c02. A clear request of the read side seen in the
  write side's settle state is taken one write cycle later, from the run state, where
  ``wr_ready_o`` is already low while the request is seen, so the clear ends one write cycle
  later; where the request has fallen again by then (a short read reset whose read side took
  the request the write side had just finished), the repeated clear is skipped, both pointers
  having been cleared by that request. Either way no word written once the FIFO is ready again
  is lost or repeated (both shown by reading the RTL, not by a tool), and the contract gives a
  clear "a few cycles of each clock per phase", so no test written from it can tell the two
  apart; the fault is not equivalent cycle for cycle, so no equivalence checker can prove it.
  Run on the mutant (a copy of the common cells through ``HCE_COMMON_RTL``), all passed:
  ``cc_fifo_async_reset`` and ``cc_fifo_async_edges`` on seeds 1 and 2 and ``cc_fifo_async``
  on seeds 1 to 8 at the three ``OutReg`` = 0 sets (1 to 6 and 1 to 2 at the two
  ``OutReg`` = 1 sets; the run was stopped at its time limit there), 52 simulations; and a
  probe, not kept in the suite, of the reset rounds at Depth 4 with the read clock 4 and 1.7
  times faster and 2 times slower than the write clock (seed 1), which counted the changed case
  43, 82 and 95 times (the request fallen one write cycle later in 3, 1 and 0 of them) and
  passed every check, as the original does at the first ratio (40 times, 3 fallen). The
  ``make formal`` job of hce_fifo_async (occupancy rules, free clocks and resets) proves the
  mutant at Depth 4 and did not decide Depth 8 within its 300 s limit (the README's measured
  results give the same for the original).

Checks not run in Verilator
---------------------------

Verilator is two-state: an X or Z never reaches a checker, so ``$isunknown`` can never fail in
it. The checkers therefore carry no X or Z property. The sign-off check that the block leaves
reset with every control output known is done on the synthesized netlist, started from X in
Icarus (four-state): "Synthesized netlist" below.

Synthesized netlist (``dv/netlist``, ``make netlist-sim``)
----------------------------------------------------------

``make netlist-sim`` simulates the Secure-boot netlist that ``make synth`` writes (the flow's
``1_2_yosys.v`` in ``build/syn_top/secure_boot/``; ``NETLIST=<path>`` names another) in Icarus
13, gate by gate, with the ASAP7 standard-cell models of the flow's platform (the RVT files and
``empty.v``) and the behavioural RAM macro models of ``dv/macros`` for the macro instances. The
cells have no delays (the models' timing checks do not run in Icarus): it checks function and X
behaviour, not timing. cocotb drives it with the top-level environment of ``dv/top`` (the
memory model on cocotbext-axi, AxiLiteMaster, the software driver, both scoreboards, the cycle
watchdog); the bound checkers are not in the netlist, and Icarus does not take ``bind``. It is
not part of CI and runs after ``make synth``. A missing netlist or cell model, a failed build,
a test that fails or a test that does not run fails the target. Each test runs in a
simulation of its own:

=========================  ======================================================================
Test (class)               What it runs and checks
=========================  ======================================================================
HceNetlistResetTest        Every flop, RAM macro word and net X at time 0; both reset ports low
                           for 16 aclk cycles with both clocks running, erst_ni released, arst_ni
                           3 aclk cycles later; then 400 aclk cycles idle. From the release on,
                           at every aclk falling edge: the control outputs (AXI4 awvalid,
                           wvalid, bready, arvalid, rready; AXI4-Lite awready, wready, bvalid,
                           arready, rvalid; ``key_ready_o``, ``key_done_o``, ``irq_cq_o``,
                           ``irq_err_o``) are 0 or 1, and the fields a valid qualifies are known
                           while it is high (every AW and AR field; wstrb, wlast and the strobed
                           bytes of wdata; bresp; rdata and rresp; ``key_done_code_o`` and
                           ``key_done_slot_o``). A data output may be X while its valid is low.
HceNetlistSha256Test       Every flop without a reset first given a random 0 or 1 (seeded from
                           ``HCE_SEED``; RAM macro words stay X), then the reset above and one
                           64-byte SHA-256 job on queue 0 with FLAG_IRQ: CSR set-up, ring and
                           descriptor in memory, doorbell, digest checked against hashlib, record
                           against the queue model, the queue interrupt and IRQ_STATUS; the
                           control-output check above runs through it
=========================  ======================================================================

The random values stand for the value a powered-up flop holds, as ``--x-initial unique`` does in
the Verilator simulations. From the all-X start the job cannot run: the read DMA splitter's
progress register ``addr_q`` (no reset, a datapath register) is X until its first load, and the
netlist computes that load through cells that read ``addr_q`` on several paths (the page
incrementer merged with the hold multiplexer), which cancel for a 0 or 1 but give X for an X, so
the job's second read burst leaves with X in ``m_axi_araddr_o`` while ``m_axi_arvalid_o`` is
high (README, "Known issues"); a probe that ran the job test without the random values saw the
check report that X, and the memory model end the test at the handshake. Status: both pass on the netlist of this revision (seed 1; the
README's measured results give the times).
