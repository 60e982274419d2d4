# Abacus-HCE

A hash and MAC offload IP block in SystemVerilog: SHA-2 (FIPS 180-4), SHA-3 and SHAKE
(FIPS 202), cSHAKE and KMAC (NIST SP 800-185) and HMAC-SHA2 (FIPS 198-1) on up to four unified
SHA-2/Keccak cores, fed from descriptor rings in memory over an AXI4 manager and programmed over
AXI4-Lite.

```
            aclk (bus)                                            eclk (engine)
 AXI4-Lite ─► CSR ─► queue manager ─► dispatcher ─► engine bridge ═╪═► framing ─► core ─► squeeze
                          │  ▲            │  ▲      (async FIFOs)  ═╪═◄───────────────────┘
                          ▼  │            ▼  │                      |
 AXI4 AR/R ◄──────── read DMA          write DMA ──────► AXI4 AW/W/B
                                          ▲
                                 completion writer        irq_cq_o[q], irq_err_o
```

## Features

Built, and run end to end by `make test` (see "Known issues" for what is not built or fails):

- Unified core (doc/core.rst): one 25 x 64-bit state bank shared by SHA-2 and Keccak, one
  SHA-2 round per cycle with precomputed h + K + W and carry-save sums, the carry split at bit
  32 for two SHA-224/256 lanes, one Keccak-f[1600] round per cycle with the next rate block
  absorbed in one cycle, a block buffer, one shared constant ROM read a cycle ahead. Passes
  overlap: the next pass's configuration waits in a second register, its first block is
  collected during the present compression or permutation, and a new job starts in the last
  chaining-update cycle (SHA-2) or the capture cycle (Keccak) of the one before. Each lane of a
  dual-lane pair is its own job: a one-lane pass joins the other lane's running pass at a block
  boundary, each lane's block words are taken with a ready of their own, and each lane's final
  state is offered with its own valid/ready; a second chaining register set takes
  a new job's IV, a midstate (one cycle) or restore words while the previous pass finishes.
  Parity on every bank lane (the adder lanes' parity computed from the value written, in its
  write cycle) and on the chaining, block buffer, precompute, constant and squeeze
  capture registers, with injection. Abort is per lane. A Keccak pass with no block offers a
  restored XOF state at once. After a job ended by a key zeroization, and after reset, the
  bank, both chaining register sets, the precompute registers and the block buffer are
  zeroized.
- Framing unit (doc/pad.rst): Merkle-Damgard padding with 64- and 128-bit lengths, pad10*1
  with the SHA-3, SHAKE and cSHAKE suffixes, bytepad, left_encode and right_encode for cSHAKE,
  KMAC and KMACXOF, HMAC inner and outer key blocks, any byte length and alignment, one job
  state machine, header register and output buffer per lane; a freed lane takes its next
  SHA-224/256 job while the other lane's job runs. Squeeze unit (doc/squeeze.rst): one request queue
  per lane, truncation, XOF output of any length with re-permutation, byte order, output
  backpressure, output that starts at a saved byte position of a rate block and reports where
  it stopped, per-lane zeroization, key zeroization before the first output beat (the capture
  of a cut job is cleared).
- Chain and tree sequencer (doc/seq.rst), one per core: OP_CHAIN (1 to 255 steps) and OP_TREE
  (2 to 4,096 leaves, node height and index patched) in the plain and XMSS forms for SHA-256,
  SHA-512 and SHAKE256 (the XMSS form's PRF calls and F or H one after another in lane 0), a
  one-block template patched per step (one template image per core, a share for each SHA-256
  lane), a prefix block compressed once, or the chaining value of a saved session read from
  the context store (SEQ_PRE_CTX), its
  midstate loaded into the core in one cycle at every step, each padded block loaded into the
  core's block buffer in one cycle, a SECDED node stack with the RAS unit's injection,
  scrubbing and error reports (a double-bit error ends that tree job with ST_ECC_STACK and the
  failing word in the record's detail), which spills the nodes past its 64 words to the job's
  spill area through the write DMA and refills them through the core's lane 1 read client (a
  failed spill write or refill read ends the job with its status); the dispatcher checks every
  chain and tree field before any read.
- Context store and multi-part sessions (doc/ctx.rst): 64 (Datacenter-RoT) or 4 (Secure-boot)
  slots of SECDED SRAM (ASAP7 macros), OP_INIT, OP_UPDATE, OP_FINAL and OP_CLEAR for every
  mode: SHA-2, SHA-3, SHAKE, cSHAKE and the keyed sessions HMAC-SHA2, KMAC and KMACXOF (the
  key fetched at OP_INIT and, for HMAC's outer pass, at OP_FINAL, never stored in the slot;
  the key slot's load count checked at every later part, ST_KEY_CHANGED, and every keyed part
  a user of its key slot for zeroization), OP_FINAL with FLAG_KEEP_CTX and any number of
  OP_SQUEEZE parts continuing an XOF from its saved squeeze position (packed output beats from
  any position), restore and commit over the core's restore and state read ports with the
  partial block replayed and the 128-bit byte count loaded, one holder per slot with
  ST_CTX_BUSY across queues; CTRL.ABORT or a queue disable at any cycle of a part (restore,
  replay, hand-over, pass or its absence, commit) ends it either ST_ABORTED with the slot as
  it was or, once its end is decided, with its own status and its whole effect, with no
  orphan core pass or squeeze command; a restore that the core does not take gives the
  shared RAM port up after 8 idle cycles. The dispatcher spreads
  parts over the cores with context affinity (a part on the core that still holds its state
  skips the restore; PERF_CTX_MULTI and PERF_CTX_RESIDENT count them), and a part whose slot
  is busy with an earlier job of its queue waits in the queue's park register while the
  queue's other jobs go on.
- Key store (doc/keys.rst): 16 or 2 slots of SECDED storage with length, policy (algorithms and
  queues), lock and load count, loaded over the sideband key port or write-only CSRs (key
  registers read 0: no path to the read data), HMAC and KMAC keys fed to the framing unit,
  zeroization that waits for or ends the slot's users (ST_KEY_ZEROIZED, no output written)
  and reports done only once their completion records are written.
- RAS unit (doc/ras.rst): an error log of 32 records in SECDED storage with overflow count,
  correctable and uncorrectable counters per RAM, the cause register and error interrupt,
  injection of one or two bits into the descriptor prefetch buffer, read buffer, write buffer,
  error log, key store, context store and every core's node stack (the eclk RAMs through one
  parameterized crossing cell) and into every core parity group, the detail word in the
  completion record, read and write response time-outs with quarantine (a descriptor fetch
  that times out ends ST_DESC_TIMEOUT), background scrubbing of the descriptor prefetch buffer
  (aclk) and of the context store, key store and node stacks (eclk). A failed completion-record
  write halts its queue, sets LAST_ERR to its ST_CPL_* status, QERR.CPL_FAIL and CPL_FAIL_IDX,
  and is logged once with its completion slot and sq_index.
- Dispatcher (doc/disp.rst): a window of four checked jobs that pairs two SHA-224/256 jobs of
  the same or different queues into one core's two lanes (a lone job waits for a partner at
  most 64 aclk cycles with nothing submitted behind it and 320 while a submitted descriptor
  may be its partner, and not while a core is idle with nothing behind it), keeps each
  queue's order, carries lane 1's read commands, read errors and returns, and ends only the
  jobs of a disabled queue. Descriptor checks run ahead of its input register (at
  Datacenter-RoT from an input stage that registers the job port), each window
  job keeps its own copy of its context slot's entry, the park choice is registered, and the
  job records of the window, the issue stage and the park registers move a cycle after the
  pick. The queue manager holds a queue whose head is fenced while it has jobs in flight, or whose
  oldest window job waits for its context slot, so that the window holds jobs that can run;
  each read client takes the commands of two jobs, so that a busy lane never stops issue to
  the others.
- Bus side: queue manager with up to eight submission and completion rings, doorbells,
  weighted round-robin, a SECDED prefetch buffer of four descriptors per queue, a completion
  slot reserved at dispatch (a full completion ring stops only its own queue), early error
  strobes for the halt-or-continue policy, restart (doc/qmgr.rst); read DMA with up to 16
  outstanding 16-beat bursts against read-buffer credits, 4 KiB splitting, reordering by ID,
  realignment and poison (doc/rdma.rst); write DMA with up to eight outstanding bursts, W
  sent without waiting for its AW handshake (AXI4), and a completion writer that writes each
  record after the write responses of its data, as one beat on the 128-bit bus and phase last
  (bytes 8..15, then after their write response bytes 0..7) on the 64-bit bus, so that
  software polling the phase never reads a half-written record, and reports each record to the
  queue manager in the cycle after its write response (doc/wdma.rst); engine bridges of
  asynchronous FIFOs that end every job in flight with ST_ABORTED on a reset of the engine
  domain alone (doc/disp.rst).
- CSR block and periphery (doc/csr.rst, doc/periphery.rst, doc/registers/registers.rst): SLVERR
  on unmapped, read-only and refused accesses, AxPROT rules, CFG_LOCK, ERR_CAUSE behind the
  error interrupt (ERR_CAUSE.CPL and KEY_USE set when the record's write completes), refused
  ring SIZE and base writes with QERR.CFG_REFUSED, QERR (CPL_FAIL, CQ_NOROOM, CPL_FAIL_CNT) and
  CPL_FAIL_IDX per queue, interrupt coalescing per completion queue, performance counters,
  IP_ID and the capability registers.
- Common cells (doc/common.rst): RAM wrappers with ASAP7 macro mapping and behavioural macro
  models for simulation (dv/macros), SECDED encoder, decoder and RAM with write and read mask
  injection, Gray-code asynchronous FIFO, synchronous FIFO, synchronizers, pulse and reset
  synchronizers, a word crossing (hold register, toggle and acknowledge: every word that
  crosses between the clocks), clock gate, arbiters, credit counter, register slice,
  parallel-prefix incrementer.
- Synthesis (syn/): one top-level SDC, `make synth` of the whole block in both configurations,
  `make synth-core`, `make synth-ctx`, `make synth-seq`, `make synth-disp` and `make synth-bus`
  for the core, the context store, the sequencer, the dispatcher and the bus-side units (queue
  manager, read DMA, write DMA, completion writer) alone, OpenSTA at the ASAP7 slow corner; every crossing constrained by the
  common cells' instance names, and a run fails on a missing cell, report line or negative
  slack.
- Software (sw/): the register header generated from rtl/csr/hce_regs.rdl (`make regs`;
  `make lint` fails when it or the register document is stale) and a C driver with key,
  session, chain and tree descriptor builders and the programming guide's recovery from a
  failed completion-record write, run by the top-level group `key_driver` through ctypes.

The specification is in doc/ (reStructuredText): architecture.rst, programming.rst,
integration.rst, registers/registers.rst (generated by `make regs`), testplan.rst and one
document per unit. The reference models are in dv/model with their own tests.

## Configurations

| Parameter           | Datacenter-RoT (main) | Secure-boot |
|---------------------|-----------------------|-------------|
| Cores               | 4                     | 1           |
| Queues              | 8                     | 2           |
| Contexts            | 64                    | 4           |
| Key slots           | 16                    | 2           |
| AXI data width      | 128                   | 64          |
| Outstanding reads   | 16                    | 2           |
| Read buffer         | 4 KiB                 | 512 bytes   |
| Tree stack entries  | 256                   | 64          |

Select with `hce_top #(.Config(hce_pkg::CONFIG_DATACENTER_ROT))` or `CONFIG_SECURE_BOOT`.
The tree stack is split evenly across the cores (64 entries of 64 bits per core).

## Quick start

```
make test     # creates .venv (cocotb, pyuvm, cocotbext-axi, ...) on first use; every unit test
              # on seed 1 and every top-level group once (the per-landing run)
make test-full  # every unit test and top-level group on every configuration and seed 1 to 3
make lint     # Verilator -Wall and slang on both configurations, Verible format check, driver
make elab     # Yosys read_slang of the whole design: no latch, loop, undriven or multi-driven net
make synth    # OpenROAD flow synthesis of the whole block, both configurations, OpenSTA at the
              # ASAP7 slow corner (aclk 500 MHz, eclk 400 MHz); make synth-core, synth-ctx,
              # synth-seq, synth-disp and synth-bus: the core, the context store, the
              # sequencer, the dispatcher and the bus-side units alone
make pnr      # OpenROAD flow layout of Secure-boot unit by unit (syn/pnr), each unit to a
              # routed layout checked at the slow and fast corners (not part of CI; PNR_UNITS=
              # names some units; doc/integration.rst, "Layout")
make mutants  # the 30 deliberate one-line RTL faults of dv/mutants/mutants.tsv, each planted in
              # a copy under build/mutants/ and run against its test or its SymbiYosys
              # equivalence proof (not part of CI)
make netlist-sim  # after make synth: the Secure-boot netlist in Icarus with cocotb (dv/netlist):
              # control outputs known after reset from X, one 64-byte SHA-256 job (not part of
              # CI; NETLIST=<path> names another netlist)
make coverage # the make test suite in the coverage build (build/coverage): the RTL's line and
              # branch coverage per unit and in total, the test plan's cover points; fails
              # under 90 % or on a point not hit (not part of CI; COVERAGE_TESTS for a subset)
```

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, gcc, Python 3.11, and ccache
where it is installed (the builds use it when it is on PATH and compile without it otherwise;
`HCE_CCACHE=0` turns it off; .ci/run installs it with apt-get when missing); the OpenROAD
flow scripts with the ASAP7 platform (`$FLOW_HOME`) for `make synth` and `make pnr`, and Icarus Verilog 13 with
the platform's cell models for `make netlist-sim`. The pinned Python packages
are in dv/requirements.txt. `make test` runs all tests in parallel, one pytest-xdist worker per
core (`HCE_JOBS`), with `HCE_BUILD_DIR` (default `build/`) holding one build folder per DUT and
configuration, shared by its simulations, and ccache's folder in `$TMPDIR/hce-ccache`
(`CCACHE_DIR`; sources are passed to Verilator by their paths in the repository, so that
checkouts share it). `make test` runs each top-level group on one configuration and seed
(dv/top/test_top.py, `choice()` and `QUICK`: Secure-boot seed 1 unless the group needs
Datacenter-RoT) and `make test-full` the whole cross (`HCE_SUITE=full`); `HCE_SEED=N` (or a
list `1,2`) replaces the seeds of either, as a failure's message names them. Every top-level
test case is its own pytest item (`-k 'ras-secure_boot-s1-HceRasInjectTest'` runs one), and
the cases that fail because of a known issue are listed per case, configuration and seed in
dv/top/known_failures.py with the tag of their line below: those are strict expected
failures, so a listed case that passes fails the run, and every other case must pass.
The Datacenter-RoT top build, the longest, compiles on all cores while every other build
and simulation runs at nice 10 (`HCE_PRIORITY_BUILDS` names the builds that do so).
`make lint` and `make elab`
have one target per configuration (`make -j4 lint` runs them at once); `.ci/run` runs lint and
elab beside `make test`.

## Measured results

Each figure names the make target that measured it; the limits are the specification's (the
back-to-back and pairing limits are the project's own targets for the overlapped engine).
Every test writes its figure as a `PERF <metric> <value> <unit> limit <limit>` line and fails
if the limit is missed; `make test` repeats every such line, with its seed, in its closing
summary. Figures are seed 1. A figure marked "measured on an earlier revision" was not
measured again on this revision.

| Figure | Measured | Limit | Measured by |
|---|---|---|---|
| SHA-512, eclk cycles per 1024-bit block per core (steady state, 4 KiB jobs) | 81.0 | 88 | `make test` (dv/engine, `test_eng_perf_sha512`) |
| Dual-lane SHA-256, eclk cycles per two 512-bit blocks per core, engine | 65.0 | 72 | `make test` (dv/engine, `test_eng_perf_sha256x2`) |
| SHAKE256, eclk cycles per 1088-bit block per core | 24.0 | 28 | `make test` (dv/engine, `test_eng_perf_shake256`) |
| Back-to-back one-block jobs, the engine alone (not at the block's ports), eclk cycles per job: SHA-256 / SHA-256 pair / SHA-512 / SHA3-256 | 65 / 65 / 81 / 26 | 68 / 70 / 86 / 28 | `make test` (dv/engine, `test_eng_perf_b2b_*`) |
| Dual-lane SHA-256 at the top level, eclk cycles per block pair per core (eight and more concurrent 4 KiB jobs, all queues) | 65.79 | 72 | `make test` (dv/top, `HcePairThroughputTest`, Datacenter-RoT) |
| Dual-lane SHA-256 with every lane filled, eclk cycles per block pair per core, worst of six seeded rounds of 24 jobs of 4 KiB on eight queues (`top_pair_lane_fill_eclk_per_pair`) | 65.07 (rounds 64.99 to 65.07) | 72 | `make test` (dv/top, `HcePairLaneFillTest`, Datacenter-RoT) |
| Pairing rate, sixteen queued 1 KiB SHA-256 jobs | 100 % | at least 90 % | `make test` (dv/top, `HcePairRateTest`, Datacenter-RoT) |
| Pairing rate, sixteen 1 KiB SHA-256 jobs on one queue published with one SQ_TAIL write, lowest of eight rounds at seeded random addresses (`top_pair_rate_min`) | 100 % | at least 90 % | `make test` (dv/top, `HcePairRateSeedsTest`, Datacenter-RoT) |
| Pairing rate and aclk cycles from the first submission to the last record, random mixed-mode workload (`top_pairing_rate_mixed`, `top_pair_mixed_cycles`) | 23.27 %, 21,552 cycles | none | `make test` (dv/top, `HcePairMixedRateTest`, Datacenter-RoT) |
| 64-byte SHA-256, aclk cycles from doorbell to completion record, idle engine, 20-cycle memory (first read beat 20 cycles after AR, write response 20 cycles after the last W beat) | 316 | 320 | `make test` (dv/top, `HceLatencyTest`, Datacenter-RoT) |
| Read data valid, four concurrent 4 KiB SHAKE256 jobs, 100-cycle memory | 87.7 % | at least 75 % | `make test` (dv/top, `HceReadBandwidthTest`, Datacenter-RoT) |
| 16 SHA-256 chains of 15 steps with a cached midstate, eclk cycles from doorbell to the last record (`top_chain_16x15_eclk`), chains paired in the two lanes, 68 eclk cycles a paired step | 2,358 / 2,425.2 | 2,500 | `make test` (dv/top, `HceSeqChainPerfTest` / `HceChainPerfTest`, Datacenter-RoT) |
| Chain pairing rate, the same workload (`top_chain_pairing_rate`) | 100 % | none | `make test` (dv/top, `HceChainPerfTest`, Datacenter-RoT) |
| One 4,096-leaf SHA-256 tree (n = 16, cached midstate), eclk cycles per node (`top_tree_sha256_eclk_per_node`), leaf pairs in lane 1, nodes above in lane 0 | 38.7 / 38.69 | 40 | `make test` (dv/top, `HceSeqTreePerfTest` / `HceTreePerfTest`, Datacenter-RoT, the groups' simulation budget of 230,000 aclk cycles) |
| Tree pairing rate, the same tree (`top_tree_pairing_rate`) | 98.88 % | none | `make test` (dv/top, `HceTreePerfTest`, Datacenter-RoT) |
| 1 KiB `OP_UPDATE` of a SHA-256 session with restore and save, aclk cycles from doorbell to record (`top_ctx_update_cycles`), with / without affinity | Datacenter-RoT 1,442 / 1,469; Secure-boot 1,448 / 1,448 | none (design budget 1,435, doc/ctx.rst) | `make test` (dv/top, `HceCtxPerfTest`, Datacenter-RoT; `HceCtxSmokeTest`, Secure-boot) |
| RAS injection cases run in `grp_ras` (`ras_injections_run`: four per SECDED RAM but the key store, the bank's three parity kinds; the key store and the other parity groups run in `grp_indep_ras` and `grp_indep_parity`) / descriptors without a completion record (`ras_jobs_lost`) | 27 / 0 (both configurations, seed 1) | 26 / 0 | `make test` (dv/top, `HceRasSummaryTest`, Secure-boot) |
| Halt bound: descriptors of a halting queue completed after the failing one, source read error / mode error / descriptor error | 10 / 3 / 0 | 15 (the job window less one, programming guide) | `make test` (dv/top, `HceHaltBoundTest`, Secure-boot) |
| Other cores busy while one lane streams a 256 KiB job, share of the long job's run (`top_lane_stall_other_busy`) | 96.0 % | none | `make test` (dv/top, `HceLaneStallTest`, Datacenter-RoT) |
| 16 back-to-back HMAC-SHA-256 jobs of 64 bytes on one queue, one doorbell, 20-cycle memory, aclk cycles from the doorbell to the last record (`top_mac_b2b_cycles`), Secure-boot / Datacenter-RoT | 7,202 / 1,904 (Datacenter-RoT measured on an earlier revision) | none | `make test` (dv/top, `HceKeyMacB2bTest`, Secure-boot; Datacenter-RoT by `make test-full`) |
| Key load over the sideband port, handshake to `key_done_o`, slot with no user | 26 aclk (measured on an earlier revision) | none | `make test` (dv/top, `tc_key_mac`, Datacenter-RoT) |
| Top-level model speed, aclk cycles per CPU second with every checker bound (`top_aclk_cycles_per_cpu_s`), Secure-boot / Datacenter-RoT | 2,588 (8 cores shared with `make test` at six workers and a layout run; 4,219 at four workers with two synthesis runs on an earlier revision, 9,520 on an earlier revision on a less loaded machine) / 3,159 (earlier revision) | none | `make test` (dv/top, `HceSimSpeedTest`, Secure-boot; Datacenter-RoT by `make test-full`, seed 1) |
| RTL line / branch coverage (Verilator's line and branch points per design unit and bench, doc/testplan.rst, "Code coverage"), partial run: the unit tests of dv/common, dv/seq, dv/ctx (less its `sess_qabort_tests` simulation) and dv/engine and 19 of the Secure-boot top-level groups (`boundary`, `control`, `csr_access`, `csr_coal`, `csr_perf`, `eclk_reset`, `errors`, `halt`, `iso`, `key_driver`, `keys`, `mac`, `memory`, `pair_reuse`, `pairing`, `ras_floor`, `reset`, `sweep`, `traffic`), seed 1, stopped at a 30-minute limit (155 items passed, 1 expected failure, none failed); the whole suite was not run | 86.0 % (4,812 of 5,596) / 82.1 % (6,799 of 8,284); lowest units seq 59.5 / 48.4 %, top 66.7 / 91.7 %, ras 90.2 / 78.3 %, common 88.4 / 93.8 %; 23 of the test plan's 25 cover points hit (not `c_own_change`, `c_second_waits`) | 90 % / 90 %, every point hit (not met on this partial run) | `make coverage` (`COVERAGE_TESTS` for the subset) |
| `.ci/run` on a clean clone, HOME unset, 8 cores, ccache filled by earlier builds of the same sources | passed in 11 min 47 s; `make test` 11 min 28 s (641 passed, 2 expected failures) | aim: 10 minutes (not met) | `.ci/run` |
| Boundary sweep slice (`HceBoundarySweepTest`): one of 277 Datacenter-RoT slices of 300,000 message bytes / one of 554 Secure-boot slices of 150,000 bytes; the whole enumeration is 20,263 jobs, 82,952,040 bytes | 51,957 aclk cycles, 109 s CPU / 103,861 aclk cycles, 71 s CPU (measured on an earlier revision) | none | `make test` (dv/top, `grp_sweep`, slice = seed - 1, or `HCE_SWEEP_SLICE`) |
| Verilator lint CPU time per configuration, Datacenter-RoT / Secure-boot | 128 s / 44 s (measured on an earlier revision) | none | `make lint-verilator` (run with `--stats`) |
| SymbiYosys proofs of the common control cells (hce_fifo_sync, hce_reg_slice, hce_credit_cnt, hce_arb_prio, hce_arb_rr, hce_arb_wrr, hce_fifo_async), each at two or three parameter sets (doc/testplan.rst, "Formal proofs") | 18 of 19 proved, none failed, hce_fifo_async at Depth 8 undecided at the 300 s limit, so the target fails (measured on an earlier revision) | every set proved (not met) | `make formal` |
| Mutants, 30 one-line RTL faults (doc/testplan.rst, "Mutants") | 27 killed, 2 proved equivalent (c05, c10), 1 waived (c02): the full run on this revision with the previous table (27 killed, c02 survived, c05 and c10 waived), then c02, c05 and c10 with this table | every row killed or proved, at most two waived | `make mutants HCE_JOBS=2` (1 h 53 min on 8 shared cores), `make mutants MUTANTS="c02 c05 c10"` |
| Unified core alone, eclk 400 MHz, ASAP7 slow corner: worst setup slack; hold; cells, area | +207.5 ps, from `abort_i` into the parity bits of bank lanes 16, 2 and 8; hold +78.9 ps; 78,100 cells, 9,877 um2 | 0 or more (aim: 5 % of the period, +125 ps) | `make synth-core` |
| Chain and tree sequencer alone (the same in both configurations), eclk 400 MHz, slow corner, ports at 20 % of the period: worst setup slack; hold; flops, cells, area | +876.2 ps (the core's squeeze valid, an input, into the template image; lane 0's job record to the core's command port +886.7 ps); hold +86.7 ps; 7,864 flops (7,820 per module in `build/syn_seq/modules.txt`), 189,097 cells, 20,885 um2 with three `fakeram7_64x25` macros | 0 or more | `make synth-seq` |
| Context store alone, Datacenter-RoT, eclk 400 MHz, slow corner, ports at 20 % of the period: worst setup slack; hold; cells, area | +849.1 ps (port to port, `ras_ctx_scrub_i` to `ctx_ras_inj_done_o`; +1,108.7 ps into the macros); hold +67.2 ps; 62,068 cells, 22,100 um2 with four `fakeram7_2048x39` macros | 0 or more | `make synth-ctx` |
| Dispatcher alone, aclk 500 MHz, slow corner, ports at 20 % of the period: worst setup slack with port delays / register to register; hold; cells, area | Secure-boot +645.2 / +849.4 ps, 44,697 cells, 6,285 um2; Datacenter-RoT +537.9 / +790.3 ps, 84,195 cells, 11,806 um2; hold +77.4 / +78.2 ps; worst with port delays in both: a write DMA done through the completion arbitration to the completion port (port to port); Secure-boot's job port through the descriptor check into the input slice +708.4 ps; Datacenter-RoT's job port into the input stage +1,273.5 ps and the stage through the check into the input slice +975.6 ps (register to register); register to register: Datacenter-RoT a park register's index into the slot table's decrement, Secure-boot a window job's record through the pick into the per-queue job counts | 0 or more (aim: 5 % of the period, +100 ps) | `make synth-disp` |
| Queue manager alone, aclk 500 MHz, slow corner, ports at 20 % of the period: worst setup slack with port delays (register to register); hold; flops, cells, area | Secure-boot +350.2 ps (+887.7), hold +48.4 ps, 4,136 flops, 24,293 cells, 3,779 um2 with 4 macros; Datacenter-RoT +452.6 ps (+705.0), hold +48.4 ps, 7,025 flops, 53,686 cells, 8,390 um2 with 12 macros; worst with port delays in both: a queue configuration input through the dispatch grant to the injection done output (port to port) | 0 or more (aim: +100 ps) | `make synth-bus` |
| Read DMA alone, as above | Secure-boot +530.8 ps (+791.7), hold +48.4 ps, 4,772 flops, 27,960 cells, 4,323 um2 with 2 macros; Datacenter-RoT +266.4 ps (+438.8), hold +55.3 ps, 16,942 flops, 99,502 cells, 15,185 um2 with 6 macros | 0 or more (aim: +100 ps) | `make synth-bus` |
| Write DMA alone, as above | Secure-boot +864.5 ps (+864.5), hold +48.3 ps, 4,289 flops, 24,201 cells, 3,627 um2 with 2 macros; Datacenter-RoT +732.3 ps (+732.3), hold +48.3 ps, 14,836 flops, 86,379 cells, 15,155 um2 with 12 macros; the worst path in both a source's buffer RAM macro through the SECDED decode into its uncorrectable flag | 0 or more (aim: +100 ps) | `make synth-bus` (`syn/bus/run.sh hce_wdma <config>`) |
| Completion writer alone, as above | Secure-boot +1,030.0 ps (+1,423.6), hold +100.8 ps, 908 flops, 4,768 cells, 685 um2; Datacenter-RoT +1,068.2 ps (+1,508.6), hold +104.0 ps, 427 flops, 2,499 cells, 349 um2 | 0 or more | `make synth-bus` |
| RAS unit alone, aclk 500 MHz, slow corner, ports at 20 % of the period: worst setup slack with port delays (register to register); hold; flops, cells, area | Secure-boot +536.3 ps (+536.3), hold +48.3 ps, 3,706 flops, 24,062 cells, 3,769 um2 with 2 macros (the error log); Datacenter-RoT +236.6 ps (+236.6), hold +66.9 ps, 7,995 flops, 48,915 cells, 6,671 um2; worst in both from the intake's event register (`ev_q`) into RAS_CAUSE (`cause_q`) and the error interrupt; the engine-side crossings sit in `hce_top`, outside this run | 0 or more (aim: +100 ps) | `make synth-ras` |
| Framing unit (`hce_pad`), session control (`hce_pad_sess`) and squeeze unit (`hce_squeeze`) alone, eclk 400 MHz, slow corner, ports at 20 % of the period: worst setup slack with port delays (register to register); hold; flops, cells, area | framing unit +901.5 ps (+1,418.8), hold +76.7 ps, 2,511 flops, 18,057 cells, 2,442 um2; session control +1,194.0 ps (+1,676.8), hold +79.0 ps, 1,098 flops, 6,936 cells, 942 um2; squeeze unit +852.7 ps (+1,608.6), hold +77.8 ps, 2,316 flops, 25,844 cells, 3,265 um2 | 0 or more | `make synth-eng` |
| Whole block, Secure-boot, flat synthesis, slow corner, ideal clocks: worst setup slack aclk / eclk; hold; crossings (synchronizer, FIFO storage, word crossing hold register); cells, area | aclk +241.6 ps (the dispatcher's issue kind into a read DMA splitter's request slice; then +246.0 ps from a window candidate through the pick into the per-core slot jobs, `dec_slot_o`); the queue manager's job FIFO read pointer through the descriptor check into the dispatcher's input slice +559.9 ps / eclk +473.9 ps (a bank lane into the bank's parity); hold +28 / +47 ps; crossings +1,555 / +534 / +1,384 ps; 508,957 cells, 67,529 um2 (budget 40,000 um2, not met), 14 RAM macros; revision 1f9d176 (this revision's RTL but for the engine reset handshake's move into `hce_rst_seen_cdc`, the same flops); 31 minutes of synthesis | 0 or more | `make synth` (`syn/top/run.sh secure_boot`: `TIMING`, `HOLD`, `CDC`, `UNIT` lines) |
| Secure-boot synthesized netlist (508,957 cells, 14 RAM macros; the flat synthesis above) in Icarus 13, zero-delay cell models: reset from all-X, the control outputs and the fields their valids qualify known on every aclk cycle after it (`HceNetlistResetTest`, 407 cycles) / one 64-byte SHA-256 job on queue 0, digest against hashlib, record against the model, interrupt (`HceNetlistSha256Test`, 41,096 flops without reset given random values first, 133 left X) | pass / pass (357 aclk cycles); 5 min 52 s in all (compile 22 s; 124 s and 206 s per simulation, 12 and 6 aclk cycles per CPU second) | none | `make netlist-sim` (`NETLIST=` the netlist of this revision's `syn/top/run.sh secure_boot`) |
| Whole block, Datacenter-RoT, flat synthesis, as above | aclk -142.4 ps, not met (TNS -2,951 ps: a window candidate through the pick into the per-core slot jobs, `dec_slot_o` and `cj_q`); the dispatcher's input stage through the descriptor check into its input slice +677.9 ps, the job port into the input stage +1,404.4 ps / eclk +0.5 ps (a pass register into the precompute parity); hold +28 / +47 ps; crossings +1,564 / +469 / +1,354 ps; 1,756,235 cells, 238,290 um2, 48 RAM macros; the RTL of revision c02a086 with the core of this revision (before the write DMA's time-out start, the RAS unit's engine-side drop counters and `hce_rst_seen_cdc`); 2 h 38 min of synthesis on 8 cores shared with the tests and other runs (6.6 GB) | 0 or more | `make synth` (`syn/top/run.sh datacenter_rot`) |
| Secure-boot layout, completion writer (`hce_cpl_writer`, aclk 500 MHz), stock OpenROAD flow from RTL to the finished layout, ASAP7, hold repair to a 20 ps margin, ports at 20 % of the period, propagated clocks, extracted parasitics: setup WNS / TNS and hold WNS / TNS at the slow (WC) and fast (BC) corners; router violations; cells, area, utilization; run time | WC setup +618.3 ps / 0 (the beat FIFO's level register `u_beat_fifo.level_o` to the write command port `wr_cmd_o`), hold +83.9 ps / 0; BC setup +1,047.9 ps / 0, hold +27.4 ps / 0 (the same figures as without the hold repair margin: no hold path of this unit was under 20 ps); 0 router violations, 5,118 signal nets all routed; 4,768 cells (685.2 um2) synthesized, 5,336 instances and 723.2 um2 laid out at 42.7 % utilization; 7.5 min of flow steps (22.3 min on a more loaded machine) | every net routed, 0 violations, no negative slack | `make pnr PNR_UNITS=hce_cpl_writer` (`build/pnr/hce_cpl_writer/pnr.log`) |
| Secure-boot layout, CSR block (`hce_csr`, aclk 500 MHz), as above | WC setup +241.4 ps / 0 (the AXI4-Lite write address held flag `u_axil.aw_held_q` to the RAS register write port `csr_ras_we_o`), hold +65.0 ps / 0; BC setup +747.4 ps / 0, hold +18.3 ps / 0; 0 router violations, 12,979 signal nets all routed; 10,501 cells (1,450.0 um2) synthesized, 13,406 instances and 1,630.3 um2 laid out at 45.2 % utilization; 18.5 min of flow steps, the router's peak 5.0 GB on 4 threads | as above | `make pnr PNR_UNITS=hce_csr` |
| Secure-boot layout, the core's RAS crossing (`hce_ras_cdc`, aclk 500 MHz and eclk 400 MHz, the block's crossing bounds), as above | WC setup +1,213.0 ps / 0 (the injection done synchronizer `u_done_sync` to `a_par_done_o`), hold +62.3 ps / 0; BC setup +1,395.4 ps / 0, hold +17.2 ps / 0 (the error FIFO's aclk read pointer `u_ev.u_fifo.rd_gray_q[2]` into the first flop of its eclk synchronizer); 0 router violations, 1,759 signal nets all routed; 1,398 cells (214.5 um2) synthesized, 1,887 instances and 244.2 um2 laid out at 46.0 % utilization; 3.2 min of flow steps | as above | `make pnr PNR_UNITS=hce_ras_cdc` |
| Secure-boot layout, the engine-RAM scrubber (`hce_ras_escrub`, both clocks), as above | WC setup +1,223.5 ps / 0 (a scrub pass synchronizer to `a_pass_o`), hold +63.7 ps / 0; BC setup +1,383.7 ps / 0, hold +17.8 ps / 0; 0 router violations, 1,296 signal nets all routed; 1,041 cells (148.1 um2) synthesized, 1,427 instances and 166.8 um2 laid out at 46.0 % utilization; 3.3 min of flow steps | as above | `make pnr PNR_UNITS=hce_ras_escrub` |
| Secure-boot layout, the key store's RAM error crossing (`hce_ras_ram_cdc`, `hce_ras_ram_cdc_key`, both clocks), as above | WC setup +1,213.1 ps / 0 (the error FIFO's output register `u_ev.a_data_o` to the error port `a_ev_o`), hold +64.6 ps / 0; BC setup +1,395.4 ps / 0, hold +18.2 ps / 0; 0 router violations, 2,305 signal nets all routed; 1,785 cells (265.2 um2) synthesized, 2,507 instances and 304.6 um2 laid out at 46.2 % utilization; 3.8 min of flow steps | as above | `make pnr PNR_UNITS=hce_ras_ram_cdc_key` |
| Secure-boot layout, the context store's RAM error crossing (`hce_ras_ram_cdc_ctx`), as above | WC setup +1,192.8 ps / 0 (`u_ev.a_data_o` to `a_ev_o`), hold +63.6 ps / 0; BC setup +1,387.9 ps / 0, hold +16.0 ps / 0 (the command word crossing's `src_pend_q` into its output register; the error FIFO's aclk read pointer `rd_gray_q` into the first flop of its eclk synchronizer, which failed at -0.2 ps without the hold repair margin, +19.9 ps, read on the same database); 0 router violations, 2,585 signal nets all routed; 2,137 cells (311.1 um2) synthesized, 2,803 instances and 346.1 um2 laid out at 45.2 % utilization; 4.1 min of flow steps | as above | `make pnr PNR_UNITS=hce_ras_ram_cdc_ctx` |
| Secure-boot layout, the node stack's RAM error crossing (`hce_ras_ram_cdc_stk`), as above | WC setup +1,193.0 ps / 0 (`u_ev.a_data_o` to `a_ev_o`), hold +64.5 ps / 0; BC setup +1,390.5 ps / 0, hold +17.4 ps / 0 (the command word crossing's hold register `cdc_hold_q` into its output register; the error FIFO's read pointer into its synchronizer, -1.8 ps without the margin, +21.9 ps, read on the same database); 0 router violations, 2,269 signal nets all routed; 1,756 cells (260.8 um2) synthesized, 2,471 instances and 299.4 um2 laid out at 46.3 % utilization; 4.2 min of flow steps | as above | `make pnr PNR_UNITS=hce_ras_ram_cdc_stk` |
| Secure-boot layout, the framing unit's session control (`hce_pad_sess`, eclk 400 MHz), as above | WC setup +881.1 ps / 0 (the register `base_lo_q` to the session port `sess_o`), hold +65.7 ps / 0; BC setup +1,290.2 ps / 0, hold +18.4 ps / 0; 0 router violations, 10,387 signal nets all routed; 6,936 cells (941.9 um2) synthesized, 10,036 instances and 1,147.3 um2 laid out at 49.0 % utilization; 11.6 min of flow steps | as above | `make pnr PNR_UNITS=hce_pad_sess` |

The latency is counted from the doorbell's AXI4-Lite W handshake to the write response of the
completion record. `make synth` times the flat netlist with ideal clocks and no placement; the
recovery of the two synchronized resets is printed apart (`RECOVERY` lines) and left to the
layout flow (doc/integration.rst, "Reset tree"). The cover points of the bound checkers are
listed, hit or not hit, in `build/cover_report.txt` after `make test`; `make coverage` fails
on a cover point of the test plan's table that it did not hit (doc/testplan.rst, "Code
coverage").

## Known issues

One line and a reason each. Work lands with these; a release has none of them.

Chain and tree sequencer (doc/seq.rst):
- `tree-spill`: `HceTreeSpillTest` (`grp_tree_spill`) fails on its SHA-256 tree of 4,096 leaves of
  32 bytes: it expects the spill transfers of the two-part schedule, but the split schedule as built
  keeps lane 0's nodes in all 64 stack words and never spills (doc/seq.rst, "Built in this
  release"); that tree also needs about 413,000 aclk cycles at Secure-boot, more than the case's
  200,000 without a record, so its SHA-512 and SHAKE256 trees (which, run alone, spill and refill
  as the model says) are not reached.
- `grp_tree_spill_ereset` needs 103,000 to 108,000 aclk cycles per case at Datacenter-RoT (seeds 1
  to 3, budget 260,000) and 207,000 to 215,000 at Secure-boot: each case runs a 1,023-node tree to
  its spill and, after the reset, one such tree per core. At a load average of 20 on 8 cores,
  Datacenter-RoT runs of it reached the simulation's wall-clock limit of 600 s (they passed with
  `HCE_SIM_TIMEOUT=1700`); `make test` runs it at Secure-boot only.
- `grp_xmss` derives each case's idle allowance and budget from its jobs' specified work and
  needs 483,822 to 730,949 aclk cycles at Datacenter-RoT (seeds 1 to 3) and 921,878 at
  Secure-boot (seed 1; 16 XMSS-form trees on one core). At a load average of 22 on 8 cores the
  Datacenter-RoT tree case took 720 to 740 s of wall-clock time (325 s CPU) at seeds 1 and 2,
  and Secure-boot's seed-3 chain case 271 s (87 s CPU), over or near the simulation's wall-clock
  limit of 600 s (the runs passed with `HCE_SIM_TIMEOUT=3000`); `make test` runs the group at
  Secure-boot seed 1 only.
- The XMSS form in SHA-256 runs its calls one after another in lane 0, not the next step's PRF
  calls in lane 1 beside F in lane 0 (doc/seq.rst, "XMSS form"): about four SHA-256 compressions
  of time a step (six with a two-block template) instead of two dual-lane passes; no specified
  limit covers it.
- A SHA-256 plain-form chain or tree job with `SEQ_PRE_CTX` is neither paired nor split (lane 0
  alone), and waits in the dispatcher's window instead of a park register where a part of its
  queue would park (doc/seq.rst, "Built in this release"); no specified limit covers it.
- `HceSeqAbortTest` (`grp_seq_abort`) needs 219,988 to 365,665 aclk cycles at Datacenter-RoT (seeds
  1 to 3, budget 440,000): two long jobs on every queue in each of two rounds give each core the work
  of Secure-boot's one core, and at a load average of 15 on 8 cores it ran 599 aclk cycles per
  wall-clock second, at which its seed 3 would reach the simulation's wall-clock limit of 600 s.
- A split SHA-256 tree runs its leaf pairs in lane 1 and the nodes above in lane 0, not the
  specification's two halves, so the model's tree pairing rate is not the RTL's; the 4,096-leaf tree
  cases need about 198,000 aclk cycles (earlier revision), so `grp_seq_perf` and `grp_tree_perf`
  have a Datacenter-RoT budget of 230,000 cycles against the others' 180,000.
- A chain step costs 4 eclk cycles above the 64 rounds, not the allocated 3: the block load in the
  capture cycle and a block start from the second chaining set in `ST_LOAD` are not built.
- The pass counters of the pairing rates are not built: the tests measure the rates from the core's
  block takes.
- Two paired SHA-256 chain jobs whose steps start differently (one from a `SEQ_PRE_MEM` midstate,
  one from the IV) run no dual-lane pass after the prefix pass, and the pass pairing holds lane 1's
  command while lane 0 has a pass in flight (doc/seq.rst, "Built in this release"): a lane-1 step
  waited 337 eclk cycles in `HceTreeEccTest` (Datacenter-RoT, earlier revision); no specified limit
  covers it and no test measures it.
- The sequencer has 7,820 flops (`make synth-seq`), 1.7 times the core's 4,510 (`make synth-core`,
  earlier revision), against the aim of at most half (doc/seq.rst, "Storage and area"): the template
  image (2,048 flops), the leaf buffer (1,096), the node FIFO (1,042), the value and midstate
  registers (1,536) and the XMSS form's key and left-child registers (1,024) are read whole in one
  cycle by the loads and the patch, and SECDED RAM in their place needs prefetched word-serial
  reads and an error path and RAS injection per RAM, none of which is built.
- The node FIFO holds 8 nodes of 16 bytes but 5 of 24 and 4 of 32 (LMS trees), so a split tree of n
  above 16 bytes pairs less often.
- A core runs framed jobs or chain and tree jobs, never both at once: ownership changes only when
  the framing unit, core and squeeze unit are idle.
- The node stack's scrubber has the lowest priority and waits while node operations follow each
  other with no free cycle; its read, correct and write-back logic repeats the context store's.

Context store and sessions (doc/ctx.rst):
- `top_ctx_update_cycles` is 1,442 aclk cycles with affinity and 1,469 without at Datacenter-RoT
  and 1,448 at Secure-boot (`make test`), above the design budget of 1,435 in doc/ctx.rst (no
  specification limit); the dispatcher's input stage at Datacenter-RoT made the part without
  affinity 28 cycles slower (1,441 before it).
- The slot's byte count of a cSHAKE, KMAC or KMACXOF session leaves out the bytepad prefixes
  (doc/ctx.rst says it includes them); nothing reads it for Keccak modes. An HMAC session's count
  includes its key block, as the inner hash's length field needs.
- The dispatcher's affinity hint takes an output part with `FLAG_KEEP_CTX` as the end of its
  session, so the next `OP_SQUEEZE` restores from the slot (a lost skip, not a wrong result).
- A commit holds the context RAM port while it waits for the core to be idle (bounded only because
  the core is idle at a commit), and no top-level test makes a restore stall long enough to give up
  the port (`c_restore_paused` is hit by the context store bench only).
- After the commit of a keyed OP_INIT or OP_UPDATE the core keeps the session's key-dependent inner
  state until its next pass (no path reads it out). `grp_ctx_keyed_race` races zeroization, reload
  and abort at a few delays per part, not cycle by cycle, and cannot tell a part cut as a key user
  from one whose key request found the slot closing (both end `ST_KEY_ZEROIZED`; doc/ctx.rst, "Keyed
  sessions").

Key store and CSR periphery (doc/keys.rst, doc/periphery.rst):
- A MAC job's key request waits until the previous MAC job on its engine has left the engine (one
  user register per engine), so its key fetch and first block do not overlap the previous job's
  outer pass and output: `top_mac_b2b_cycles` (16 HMAC-SHA-256 jobs of 64 bytes, one queue) is
  7,202 aclk cycles at Secure-boot, 450.1 a job against about 406 of core time (doc/keys.rst).
- At an eclk far below aclk, a MAC job aborted in the few cycles after its key response, with the
  key store's acceptance crossing full behind the acceptance of the earlier job at its ring
  position, could end before that acceptance reaches eclk; its retiring register would then take
  the earlier job's record number, and a zeroization of its slot could report before the aborted
  job's record (the job writes no output; found by reasoning, not seen; doc/keys.rst,
  "Acceptance crossing"). `key_slow_eclk` `HceKeyAbortAcceptTest` sweeps CTRL.ABORT over those
  cycles (33 delays from the job's source read, the crossing full, a zeroization after each
  abort) and passes at Secure-boot and Datacenter-RoT, seed 1, without seeing it: every record
  names its job, the aborted job writes nothing, the done report comes after its record wherever
  it held its key, and the key store's checker saw no retiring register freed by another job's
  record. The race remains open: the job was handed on 11 to 16 eclk cycles after the earlier
  job's output response, after that job's record, and from outside an abort that the race hits
  looks like one before the key request.
- The word crossing cell (hce_cdc_hold) has no bench of its own: it runs with its checker in the
  top-level groups at the testbench's clocks (500 and 400 MHz; `grp_key_slow_eclk` runs eclk 16
  times slower than aclk). In the RAS crossings a disarm followed by a
  new ARM within one round trip arrives in eclk as the new command alone, which could fire
  `hce_ras_cdc_chk a_cmd_stable` (not seen, not analysed).
- The key store's eclk side takes the engines' reset, so its bus-reset wipe of the engine user
  registers never fires: dead logic, kept until the reset rules are settled (doc/keys.rst).
- A job that the squeeze unit's own notice ends (a zeroization after the framing unit released the
  key, before the first output beat) leaves its last pass's state in the core until a later pass
  overwrites it; the core zeroization after a cut job stalls the next job on that engine until the
  cut pass is discarded (not measured).
- HMAC-SHA-384/512 keys of 65 to 128 bytes are refused (`KEY_REF_LENGTH`), the specification's
  limit; the framing unit does not itself refuse KMAC with `n_len` not zero (the dispatcher's check
  does).
- The per-queue BYTES performance counters are not built (their offsets answer SLVERR and
  CAP_FEAT.PERF reads 0); STALL_DISP also counts cycles where a job waits for a partner or a fence;
  the counters' HI words and saturation are not exercised; PERF_CTRL does not stop or clear the
  dispatcher's two affinity counters.
- Records are reported to the queue manager one per cycle, in order: where several records' write
  responses are in before the oldest one's (responses out of order), the k-th record behind it is
  reported k cycles after it, so that record's interrupt can miss the periphery specification's
  2-cycle bound by k cycles (found by reading the write DMA's retire logic; no test has records'
  write responses out of order while their interrupts are timed).

RAS unit (doc/ras.rst):
- The context store's scrub holds the RAM port 3 cycles (4 with a write-back): a job transfer may
  wait up to 4 eclk cycles for it, against the specification's bound of 1.
- The CORR, UNCORR and PARITY counters count only the engine-side reports that cross to aclk, not
  every event as doc/ras.rst ("Event crossings") specifies (the Gray-coded count crossing is not
  built): `grp_ras_ovf` prints CNT_KEY.CORR 10 for its 16 scrub reports at Datacenter-RoT seed 1,
  6 of them dropped at the full crossing (not checked there).
- `ras-detail-log`: A record's detail word and its error-log record differ for write-buffer events
  (`grp_indep_ras`: the WRBUF two-bit case): the write DMA's buffer events name no job, so the log
  lacks the job's queue and submission index. A descriptor fetch's read error (and its
  ST_ECC_RDBUF) has address 0 in the detail while its log record has the AXI ID or {slot, beat}:
  the queue manager does not carry the read DMA's failing address to the completion.
- OVF_COUNT's engine-side drops (3-bit Gray counters per drop point) are exact only while eclk
  runs at most 6 times faster than aclk and aclk sees every reset of the engine domain alone (an
  aclk period shorter than three eclk periods), though the integration guide allows any ratio:
  a throwaway bench of `hce_ras_ram_cdc` at eclk 16 times aclk missed drops, and one with short
  engine-domain resets at eclk 6 times aclk counted one drop too many. Drops not yet sampled in
  aclk when the engine domain resets alone are lost (the same bench, at the rated clocks).
- OVF_COUNT's engine-side CORR drops around a write of RAS_CTRL.LOG_CORR: a CORR report dropped
  in eclk is classed by LOG_CORR as eclk sees it (2 to 3 eclk cycles after the write), while the
  same report, had it crossed, would be classed at the intake 6 to 7 aclk cycles after its drop,
  so for the reports of that window OVF_COUNT can count a CORR drop whose event would not have
  been logged, or miss one that would (found by reasoning, not probed; doc/ras.rst "Drop count").

Engine and dispatcher:
- A lone SHA-224/256 job waits up to 320 aclk cycles (`PAIR_WAIT_FETCH_CYCLES`) whenever a
  descriptor is submitted behind it, whatever its mode, because the dispatcher does not know a
  descriptor's mode before its input register (doc/disp.rst, "Lone wait"); the cost to a mixed
  workload is not measured.
- The pick places a lane job without knowing how long the jobs ahead of it in the lane run: where no
  core has room in both lanes, a job of a waiting pair goes alone to a lane with room, and a long
  job queued there behind another long one can set the end of a mixed workload
  (`HcePairMixedRateTest`: 21,552 aclk cycles, no limit).
- The dispatcher's input stage at Datacenter-RoT lowered the random mixed workload's pairing rate
  from 33.29 % to 23.27 % and lengthened it from 20,898 to 21,552 aclk cycles
  (`HcePairMixedRateTest`, seed 1; no limit); the cause is not analysed.
- A SHA-2 state offered from the chaining registers while the core goes on takes every registered
  parity check of its job lane into its error flag until it is captured, also the checks of a later
  job in that lane, so such a check could end the sound offered job with `ST_STATE_PARITY` (found by
  reading the core's offer logic; no test probes it).
- A queue held at the queue manager (a fenced head with jobs in flight, or a context-stalled oldest
  job) may still have up to five jobs (seven at Datacenter-RoT, with the dispatcher's input stage)
  already past the hand-over arrive in the window behind the held one; the queue manager's per-slot fence flags carry no SECDED.
- A queue disable does not end a job whose header is still in the bridge's FIFO or whose squeeze
  command has been offered; such a job completes normally.
- Parity reporting (found by reading the RTL, not seen in a test): a core report of a framed job
  lane's next pass that comes before the previous job's offered state is taken goes with the
  previous job's status and is dropped unless that status is `ST_STATE_PARITY` (the later job's
  parity status then leaves with no report and counts as a lost event in OVF_COUNT, with no log
  record); a bank report of a
  SHA-224/256 pass names lane 1 also while lane 1 is idle and stays there until a whole-core state
  is taken or a split tree starts, so the next failing lane-1 job reports that bank word.
- Parity coverage: an event is logged when its job lane's status leaves the engine, not for a lane
  that ends aborted; the second chaining register set and the save port carry none; a check failing
  in a pass's last cycle also ends an overlapped pass in the same halves; bank-group PAR_INJ_DATA
  flips the lane's parity bit, not a data bit; the CONST group reports address 0; one report per
  cycle per engine; the framing unit ignores a feedback beat's poison, so an HMAC job whose inner
  digest fails parity runs its outer pass before ending `ST_STATE_PARITY`.
- The squeeze unit's Keccak beat shifts two capture words, or the carry word and word 0, by the byte
  position; the unit is timed only in the flat synthesis, and the carry word's parity failure path
  has no test (no injection reaches it).
- With a random initial state (Verilator seed 7) `a_parity_only_injected` (hce_core_chk) fired
  before reset on an earlier revision; it has not been run again (seeds 1 to 3 do not show it).

Resets and errors:
- The halt bound is the structure's (the job window less one: min(16, SQ entries) - 1 descriptors of
  a halting queue may complete after the failing one, programming guide), not a tighter one: a
  source read error strobes the halt at the engine's status of the job, after its whole stream.
- A completion record's write burst that times out raises `irq_err_o` up to 329 aclk cycles
  after the later of its AW and WLAST handshakes (WR_LIMIT 4, PRESCALE 6: the time-out is due 256
  to 320 cycles after it, and a data burst's interrupt followed within 321 in the same runs), at
  Secure-boot seed 3 of `HceWrTimeoutBLateTest`; the record's report path to the RAS unit adds
  cycles that are not analysed, and that case checks only the lower bound for record bursts.
- A read or write response from before a reset of the block that arrives after it can be taken for a
  new burst with the same ID: the interconnect must be reset with the block (doc/integration.rst).
- Pulse synchronizer: an event in the first 2 + 3 x (destination period / source period) source
  cycles after a reset of the source domain alone may merge into a transfer that began before the
  reset (doc/common.rst).
- A duplicate completion record was seen once on an earlier revision and its cause was never found;
  with the one-record-per-index checker bound, 2,000 descriptors on Secure-boot and 3,200 on
  Datacenter-RoT (rings of 4 entries, `grp_iso_ring` with `HCE_RING_JOBS`) did not show it.

Timing, area and flow:
- Flat synthesis (`make synth`) of Datacenter-RoT misses aclk by 142.4 ps (TNS -2,951 ps; the
  RTL of revision c02a086 with this revision's core): the dispatcher window's pick, from a
  candidate's record through the choice into the per-core list of slot jobs in flight
  (`hce_disp_slots` `cj_q`, whose head drives `dec_slot_o`), 50 cell levels in one aclk cycle,
  while the dispatcher alone meets (`make synth-disp`, +790.3 ps register to register). The slot
  table's increment for a dispatched part is registered (one edge later); the list's push at a
  dispatch is not. The descriptor check meets (+677.9 ps from the input stage); Secure-boot
  meets (+241.6 ps; +246.0 ps on the same pick path).
- Flat Datacenter-RoT eclk meets by 0.5 ps only (a pass register of core 2 into its precompute
  parity; the chaining registers into bank lane 16's parity +17.5 ps), with no margin, where the
  core alone has +207.5 ps (`make synth-core`): the flat netlist's mapping of the core's adders
  and parity trees is slower than the unit's.
- The Secure-boot flat synthesis is 67,529 um2 against the area budget of 40,000 um2 (not met),
  and no area budget per unit is written.
- Flat synthesis of Datacenter-RoT takes 1 h 20 min to 2 h 38 min (machine load), over the
  one-hour aim per configuration of `make synth`.
- `make test` takes 11 min 28 s in `.ci/run` on 8 cores (641 cases), over the ten-minute aim of the
  per-landing checks; which groups set its length on a full machine is not measured.
- The 64-byte latency has 4 cycles of margin (316 of 320 aclk cycles, `make test`): the
  dispatcher's input stage, the engine bridge's return slice and the read DMA's request slice on each of the job's two reads cost a
  cycle each, the completion record is not prepared while the digest is written, and the last W
  beat of the digest and the record's W beat wait 2 cycles after their AW for the burst buffer's
  read and decode (doc/wdma.rst, "Not built").
- The read DMA's request slices cost 387 flops at Secure-boot and 1,386 at Datacenter-RoT, and the
  write DMA's job identity per burst slot about 1,050 flops at Datacenter-RoT (`make synth-bus`).
- Bus-side storage is sized as in doc/qmgr.rst, doc/wdma.rst and doc/rdma.rst ("Sizing"); flop
  counts from an earlier `make synth-bus`: the read DMA's per-client command FIFOs (395 flops each,
  nine clients at Datacenter-RoT), the write DMA's per-source prefetch FIFOs (three entries, about
  440 each), the queue manager's two-entry job FIFO (about 1,060) and the completion writer's
  Secure-boot hold FIFO (8 records, about 1,050, its need against 2 outstanding writes not
  measured); a SECDED RAM in macros keeps about three codewords of flops beside its tiles (779
  beside each Datacenter-RoT core write buffer).
- The engine bridges do not use the asynchronous FIFO's output register.
- Secure-boot reads each prefetched descriptor in four cycles from two macro RAMs: a job is offered
  5 cycles after its grant and the slot is freed at the grant, three cycles before its last read
  (the checker's `a_no_landing_on_read` watches for a landing into it); no Secure-boot latency
  figure is measured.
- The macro variant of the RAM wrappers is simulated by the common-cell RAM tests only.
- `make pnr` (Secure-boot laid out unit by unit, doc/integration.rst, "Layout") has been run on 8 of
  its 21 units, so the release's layout sign-off has not passed. On this revision, with the flow
  settings' hold repair margin of 20 ps: the node stack's RAM error crossing
  (`hce_ras_ram_cdc_stk`), the context store's RAM error crossing (`hce_ras_ram_cdc_ctx`), the key
  store's RAM error crossing (`hce_ras_ram_cdc_key`), the core's RAS crossing (`hce_ras_cdc`), the
  engine-RAM scrubber (`hce_ras_escrub`), the session control (`hce_pad_sess`), the completion
  writer (`hce_cpl_writer`) and the CSR block (`hce_csr`) pass. Not run, past the about 15,000 cells
  a layout can take beside the other builds on the 23 GB machine used (60,000 cells need about 18
  GB; the CSR block's router peaked at 5.0 GB on 4 threads): the write DMA (24,229 cells, from the
  synthesis step of `make pnr`'s own configuration), the RAS unit (24,237), the engine bridge
  (20,879), the key store (21,637), the context store (16,551), the framing unit (18,057) and the
  squeeze unit (25,844), and the queue manager, read DMA, dispatcher, unified core and chain and
  tree sequencer (about 24,000, 29,000, 45,000, 78,000 and 190,000 cells in their own unit
  syntheses; the last two need a larger machine). Not run for time: the dispatcher's spill unit
  (7,554 cells). The glue of `hce_top` (reset synchronizers, gates between units) and of
  `hce_engine` (the multiplexers between its units) is in no unit and is not laid out. The layout
  constraints bound a two-clock unit's FIFO storage and hold registers only where they find those
  cells by name; a renamed cell would be left without its bound instead of failing the run (in each
  two-clock unit laid out on this revision the final constraints bound its synchronizers' first
  flops, and its FIFO storage and word crossing hold registers where it has them).
- `netlist-x-start`: From the all-X start the Secure-boot netlist of an earlier revision could not
  run a job: the read DMA splitter's `addr_q` (hce_rdma_split, then without reset) is loaded
  through cells that also read it on paths that cancel only for a 0 or 1, so the job's second read
  burst left with X in `m_axi_araddr_o` while `m_axi_arvalid_o` was high (seed 1). `addr_q` and
  `rem_q` now have a reset; no job has been run from the all-X start since, `make netlist-sim`'s
  job test gives the flops without reset random values first, and other registers without reset
  have not been searched for the same.
- `make netlist-sim` runs the Secure-boot netlist only, on zero-delay cell models (function and X
  behaviour, not timing), one job, and about 6 aclk cycles per CPU second.
- `make mutants`: c02 survives and is waived, one of at most two waivers (the
  asynchronous FIFO's clear request seen in the settle state taken one write cycle later, or a
  repeated clear skipped with both pointers already cleared; the contract bounds a clear only
  as a few cycles of each clock per phase, so no test can tell, and it is not equivalent cycle
  for cycle). c05 and c10 are proved equivalent by SymbiYosys jobs that the script runs for
  them (dv/mutants/ras_log_c05.sby, rdma_c10.sby), c10 only under the AXI4
  rule that RVALID follows the read's address handshake, assumed on the inputs. The full run of
  all 30 rows on this revision used the table before that change (c05 and c10 waived, c02
  without a waiver): 27 killed, 2 waived, 1 survived (c02), no error, so it failed; c02, c05
  and c10 were then run with this table (`make mutants MUTANTS="c02 c05 c10"`): 2 proved,
  1 waived. No single run of all 30 rows with this table has been made.
- `make coverage` has not been run over the whole suite. On a partial run (measured results) lines
  are 86.0 % and branches 82.1 %, under the 90 % target, and `c_own_change` and `c_second_waits`
  were not hit; the chain and tree groups, the RAS groups and the Datacenter-RoT groups did not run
  in it. Not hit there: the sequencer's chain and tree paths (hce_seq_ctl, hce_seq_val,
  hce_seq_patch, hce_seq_nfifo), the RAS log's clear and read-pointer paths and the RAS control
  writes (hce_ras_log, hce_ras), the key use checks of a closing session and of a policy refusal
  (hce_keys_use), the write DMA's time-out and quarantine (hce_wdma_timeout), the queue manager's
  ECC landing status and write-back (hce_qmgr_disp) and the core's chaining-register writes
  (hce_core_chain). Points are counted per design unit and bench: verilator_coverage keys a point by
  its hierarchy, so a module built in a unit bench and in the top is counted in each, and a
  sequencer idle in the engine and session benches counts as not hit there.
- `make formal` fails (earlier revision): hce_fifo_async at Depth 8 is not decided within the 300 s
  limit (alone, with a 900 s limit, it was proved in 210 s); hce_arb_wrr is not proved at N 8 with
  8-bit weights (Datacenter-RoT's queue arbiter) and its proof holds the weights constant over a
  trace (the turn and wait rules across a weight change run in simulation only: `cc_arb_wrr_weight`,
  group `queue_weight`), hce_cdc_hold and hce_pulse_sync have no proof, and hce_fifo_async's proof
  checks each side's occupancy, not the data order across the clocks.
- The arbiters' contract gives N 1 to 16 (doc/common.rst), but the RAS unit's event arbiter has 20
  requesters at Datacenter-RoT; hce_arb_rr elaborates and is proved at N 20.
- Of the checker properties, `a_no_starve`, hce_order_chk's `a_count` and hce_credit_chk's reset and
  saturation steps were seen to fire on planted faults only in the proofs, not in a bench; the node
  stack's `a_no_underflow` has not been run against a planted fault, and the FIFO assertions have
  not been seen to fire on one.
- With ccache off `make test` took 20 min 48 s on an earlier revision (the suite's CPU alone needs
  over 16 minutes of 8 cores), over the ten-minute aim; the 2-core figure (aim: 40 minutes) is not
  measured. `make test-full` ran at seed 2 on this revision less its last test changes
  (`HCE_SEED=2`, both configurations: 773 passed, 10 expected failures, 4 failed: three
  engine-reset cases by a key store checker property added during the integration and withdrawn,
  which pass at seed 2 without it, and a context model test whose generator drew a length its own
  check refuses, mended and passing at seeds 1 to 5); seed 1 of `make test-full` ran on an earlier
  revision only and seed 3 is not run, so their entries may be incomplete.
- The boundary acceptance (every length within 9 bytes of every block or rate boundary up to 8 KiB,
  every mode, all queues under backpressure) is enumerated in 277 / 554 slices, but only slice 0
  runs in `make test` and slices 0 to 2 in `make test-full`: the whole set, about 20 CPU-hours, runs
  only with `HCE_SEED=1,...,N` and has not been run.
- Simulation of the Datacenter-RoT top is bound by the Verilator model (measured results; profile of
  an earlier revision: 29 % sequential logic, 22 % combinational, 11.5 % assertion-enable checks,
  most for the 1,751 cover directives, 3.4 % sampling, 21 % Python).
- Verilator's loop breaking spends about 45 s of CPU of each Datacenter-RoT verilation (earlier
  revision) on `hce_seq_img.rot_stage`, `hce_disp_win.cand_part` and `hce_csr.wr_qsel` (packed stage
  arrays read as combinational loops).
- Two testbench expectations read design registers: `tc_indep_ras_base` takes a lost record's index
  and status from CPL_FAIL_IDX and LAST_ERR (then checks the status against the expected one), and
  `tc_ras_inject` accepts detail address 0 for read-buffer errors, as the RAS specification's list
  of what is not built allows.
- Repeated code that `duplicates --change` reports and that is not factored out: the completion
  writer's two record forms repeat their command FIFO and done logic, the session abort phases test
  repeats the part abort test's session checks, the per-slot tick counters of hce_rdma_timeout and
  hce_wdma_timeout, the reset-arming block of the coalescing and performance-counter checkers, the
  scrub read-correct-write-back of the context store and node stack, the write DMA source's two
  instances of its packer and realigner (one interface, chosen by `FullBeats`), the halt strobe
  test's job set-up (tc_halt_strobe, from tc_halt_bound's), the engine's and the sequencer's
  node stack port lists; the queue manager's `cq_full_o` is unused.
