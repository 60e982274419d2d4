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
  (2 to 4,096 leaves, node height and index patched) in the plain form for SHA-256, SHA-512 and
  SHAKE256, a one-block template patched per step (one template image per core, a share for
  each SHA-256 lane), a prefix block compressed once and its
  midstate loaded into the core in one cycle at every step, each padded block loaded into the
  core's block buffer in one cycle, a SECDED node stack with the RAS unit's injection,
  scrubbing and error reports (a double-bit error ends that tree job with ST_ECC_STACK and the
  failing word in the record's detail); the dispatcher checks every chain and tree field
  before any read.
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
  jobs of a disabled queue. Descriptor checks run ahead of its input register, each window
  job keeps its own copy of its context slot's entry, and the park choice is registered. The
  queue manager holds a queue whose head is fenced while it has jobs in flight, or whose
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
  software polling the phase never reads a half-written record (doc/wdma.rst); engine bridges of asynchronous FIFOs that end every job in flight with
  ST_ABORTED on a reset of the engine domain alone (doc/disp.rst).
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
make mutants  # the 30 deliberate one-line RTL faults of dv/mutants/mutants.tsv, each planted in
              # a copy under build/mutants/ and run against its test (not part of CI)
```

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, gcc, Python 3.11, and ccache
where it is installed (the builds use it when it is on PATH and compile without it otherwise;
`HCE_CCACHE=0` turns it off; .ci/run installs it with apt-get when missing); the OpenROAD
flow scripts with the ASAP7 platform (`$FLOW_HOME`) for `make synth`. The pinned Python packages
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
summary. Figures below are seed 1.

| Figure | Measured | Limit | Measured by |
|---|---|---|---|
| SHA-512, eclk cycles per 1024-bit block per core (steady state, 4 KiB jobs) | 81.0 | 88 | `make test` (dv/engine, `test_eng_perf_sha512`) |
| Dual-lane SHA-256, eclk cycles per two 512-bit blocks per core, engine | 65.0 | 72 | `make test` (dv/engine, `test_eng_perf_sha256x2`) |
| SHAKE256, eclk cycles per 1088-bit block per core | 24.0 | 28 | `make test` (dv/engine, `test_eng_perf_shake256`) |
| Back-to-back one-block jobs, the engine alone (not measured at the block's ports), eclk cycles per job: SHA-256 / SHA-256 pair / SHA-512 / SHA3-256 | 65 / 65 / 81 / 26 | 68 / 70 / 86 / 28 | `make test` (dv/engine, `test_eng_perf_b2b_*`) |
| Dual-lane SHA-256 at the top level, eclk cycles per block pair per core (eight and more concurrent 4 KiB jobs, all queues) | 65.79 (65.0 before the read DMA's request slices, seed 1; seeds 2 and 3: 65.0 and 65.56) | 72 | `make test` (dv/top, `HcePairThroughputTest`, Datacenter-RoT) |
| Pairing rate, sixteen queued 1 KiB SHA-256 jobs | 100 % | at least 90 % | `make test` (dv/top, `HcePairRateTest`, Datacenter-RoT) |
| Pairing rate, sixteen 1 KiB SHA-256 jobs on one queue published with one SQ_TAIL write, lowest of eight rounds at seeded random addresses (`top_pair_rate_min`) | 100 % | at least 90 % | `make test` (dv/top, `HcePairRateSeedsTest`, Datacenter-RoT, seed 1) |
| Pairing rate and aclk cycles from the first submission to the last record, random mixed-mode workload (printed, no limits) | 48.99 %, 19,070 cycles (seeds 1 to 8: 48.99 / 32.35 / 80.00 / 79.29 / 80.33 / 43.46 / 56.89 / 60.11 %; 19,070 / 17,730 / 14,440 / 12,539 / 14,160 / 14,273 / 20,917 / 25,483 cycles, 138,612 in all) | none | `make test` (dv/top, `HcePairMixedRateTest`, Datacenter-RoT, seed 1; seeds 1 to 8 with `HCE_SEED=1,2,3,4,5,6,7,8`) |
| 64-byte SHA-256, aclk cycles from doorbell to completion record, idle engine, 20-cycle memory (first read beat 20 cycles after AR, write response 20 cycles after the last W beat) | 320 (318 before the read DMA's request slices: the descriptor fetch and the data read each reach AR one cycle later) | 320 | `make test` (dv/top, `HceLatencyTest`, Datacenter-RoT) |
| Read data valid, four concurrent 4 KiB SHAKE256 jobs, 100-cycle memory | 87.6 % (87.7 % before the read DMA's request slices) | at least 75 % | `make test` (dv/top, `HceReadBandwidthTest`, Datacenter-RoT) |
| 16 SHA-256 chains of 15 steps with a cached midstate, eclk cycles from doorbell to the last record (`top_chain_16x15_eclk`), chains paired in the two lanes, 68 eclk cycles a paired step | 2,363 / 2,425.2 | 2,500 | `make test` (dv/top, `HceSeqChainPerfTest` / `HceChainPerfTest`, Datacenter-RoT, seed 1) |
| Chain pairing rate, the same workload (`top_chain_pairing_rate`, printed, no limit) | 100 % | none | `make test` (dv/top, `HceChainPerfTest`, Datacenter-RoT, seed 1) |
| One 4,096-leaf SHA-256 tree (n = 16, cached midstate), eclk cycles per node (`top_tree_sha256_eclk_per_node`), leaf pairs in lane 1, nodes above in lane 0 | 38.7 / 38.69 | 40 | `make test` (dv/top, `HceSeqTreePerfTest` / `HceTreePerfTest`, Datacenter-RoT, seed 1, the groups' simulation budget of 230,000 aclk cycles) |
| Tree pairing rate, the same tree (`top_tree_pairing_rate`, printed, no limit; the model's two-half figure 99.98 %) | 98.88 % | none | as above (`HceTreePerfTest`) |
| 1 KiB `OP_UPDATE` of a SHA-256 session with restore and save, aclk cycles from doorbell to record (`top_ctx_update_cycles`), with / without affinity | 1,441 / 1,441 | none | `make test` (dv/top, `HceCtxPerfTest`, Datacenter-RoT, seed 1) |
| RAS injection cases run (`ras_injections_run`) / descriptors without a completion record (`ras_jobs_lost`) | 19 (not met) / 0 | 26 / 0 | `make test` (dv/top, `HceRasSummaryTest`, Secure-boot, seed 1, expected failure) |
| Halt bound: descriptors of a halting queue completed after the failing one, source read error / mode error / descriptor error, Secure-boot | 8 / 3 / 0 (9 / 4 / 0 before the Secure-boot prefetch buffer's four reads per descriptor) | 15 (the job window less one, programming guide) | `make test` (dv/top, `HceHaltBoundTest`, Secure-boot, seed 1) |
| Other cores busy while one lane streams a 256 KiB job, share of the long job's run (`top_lane_stall_other_busy`) | 97.9 % | none | `make test` (dv/top, `HceLaneStallTest`, Datacenter-RoT, seed 1) |
| Key load over the sideband port, handshake to `key_done_o`, slot with no user (operation and report through the word crossing cell) | 26 aclk | none | `make test` (dv/top, `tc_key_mac`, Datacenter-RoT, seed 1) |
| Unified core alone, eclk 400 MHz, ASAP7 slow corner: worst setup slack (per-lane jobs, registered per-lane word readies, per-lane offers, second chaining set, register parity with injections taken only by the chosen half's lane, bank parity of the adder lanes stored in their write cycle) | +207.5 ps, from `abort_i` into the parity bits of bank lanes 16, 2 and 8 (78,100 cells, 9,877 um2; hold +78.9 ps) | 0 or more (aim: 5 % of the period, +125 ps) | `make synth-core` |
| Dispatcher alone, aclk 500 MHz, slow corner, ports at 20 % of the period: worst setup slack with port delays / register to register, Secure-boot and Datacenter-RoT | +392.4 / +618.8 ps (48,358 cells, 6,566 um2) and +371.7 / +563.4 ps (84,684 cells, 11,411 um2); hold +82.3 / +80.3 ps; worst with port delays: the job port through the descriptor check into the input register; register to register: Secure-boot the per-queue job count through the pick into the window registers, Datacenter-RoT a window job through the pick into the window's slot table entries | 0 or more (aim: 5 % of the period, +100 ps) | `make synth-disp` |
| Queue manager alone, aclk 500 MHz, slow corner, ports at 20 % of the period: cells, flops, area, worst setup slack with port delays (register to register), Secure-boot / Datacenter-RoT, after sizing to bandwidth (before: Secure-boot 49,593 cells, 8,798 flops, 7,233 um2, +502.4 ps (+878.4); Datacenter-RoT 53,554 cells, 6,997 flops, 8,295 um2, -12.9 ps (+291.3), a CSR configuration input to `cq_noroom_q`) | 24,812 cells, 4,119 flops, 3,796 um2 with four `fakeregfile_32x46` tiles, +325.6 ps (+865.7; worst: a CSR configuration input through the dispatch grant to `ras_inj_done_o`) / 53,225 cells, 7,006 flops, 8,258 um2 with twelve tiles, +424.2 ps (+690.3); the Datacenter-RoT datapath is that of before (one read per descriptor), and its worst path before, into the queue's no-room flag, is in logic not changed: the slack moved with the netlist's mapping | 0 or more (aim: 5 % of the period, +100 ps) | `make synth-bus` |
| Read DMA alone, aclk 500 MHz, slow corner, as above, Datacenter-RoT, after sizing the output FIFOs (before: 90,771 cells, 15,112 flops, 13,875 um2, +169.7 ps (+345.6)); Secure-boot (`OutDepth` stays 5), the same before and after: 23,835 cells, 3,912 flops, 3,693 um2, +380.3 ps (+720.6) | 83,679 cells, 13,807 flops, 12,886 um2, +90.5 ps (+251.8), on the same path as before (a slot's item through the drain grant to `ras_inj_done_o`; unrelated paths moved by as much between the two runs) | 0 or more (aim: +100 ps) | `make synth-bus` |
| Write DMA alone, aclk 500 MHz, slow corner, as above, Secure-boot, after moving the core burst buffer into macros (before: 39,025 cells, 6,899 flops, 5,413 um2, +878.3 ps (+1,052.2)); Datacenter-RoT (in macros already), the same before and after: 87,484 cells, 14,747 flops, 15,189 um2, +749.2 ps | 26,223 cells, 4,509 flops, 3,851 um2 with two `fakeregfile_32x46` tiles, +832.4 ps (+832.4) | 0 or more (aim: +100 ps) | `make synth-bus` |
| Completion writer alone, aclk 500 MHz, slow corner, as above, Secure-boot / Datacenter-RoT (not changed; the same before and after) | 8,766 cells, 1,553 flops, 1,195 um2, +1,032.5 ps / 2,569 cells, 451 flops, 362 um2, +1,068.2 ps | 0 or more | `make synth-bus` |
| Read DMA alone, Datacenter-RoT, aclk 500 MHz, slow corner, ports at 20 % of the period, this revision (output FIFOs sized, the slot free registered, a request slice per splitter): worst setup slack with port delays / register to register | +348.2 / +523.0 ps (88,617 cells, 15,018 flops, 13,711 um2 with six macros; hold +55.3 ps; worst path a slot's read pointer through the drain grant to `ras_inj_done_o`); the command port to the slot table's burst description: +927.1 ps, from the AXI credit count (before the request slices +391.2 ps, from `cmd_i`); the command port through the burst arithmetic into the request slice +556.9 ps. Before the request slices: +270.6 / +499.7 ps (83,422 cells, 13,632 flops, 12,868 um2); with the sized FIFOs but before the slot free was registered, +90.5 / +251.8 ps (table row above) | 0 or more (aim: 5 % of the period, +100 ps) | `make synth-bus` (`syn/bus/run.sh hce_rdma datacenter_rot`) |
| Context store alone, Datacenter-RoT, eclk 400 MHz, slow corner: worst setup slack on data paths | +900.7 ps (60,927 cells, 21,896 um2 with four fakeram7_2048x39 macros; hold +67.2 ps), before the session-abort and port-release changes | 0 or more | `make synth-ctx` |
| Chain and tree sequencer alone (the same in both configurations), eclk 400 MHz, slow corner, ports at 20 % of the period: worst setup slack; flops, cells, area (one template image per core, lane 1's value register sized for SHA-256, popped stack words patched in place, a node FIFO of 16 words; before, the pairing sequencer with two images: 9,815 flops, 173,040 cells, 19,748 um2, +818.3 ps) | +808.9 ps register to port, +909.6 ps from the core's offered lanes into the image; 6,465 flops, 155,357 cells, 17,289 um2 with three `fakeram7_64x25` macros (before the pass pairing's block order: +721.0 ps, 6,463 flops, 152,196 cells, 16,820 um2) (the core it drives: 4,510 flops, 78,657 cells, 9,907 um2, `make synth-core`) | 0 or more | `make synth-seq` (flops per module in `build/syn_seq/modules.txt`) |
| Whole block, Secure-boot, flat synthesis of this revision, slow corner, ideal clocks: worst setup slack aclk / eclk; hold aclk / eclk; crossings (synchronizer, FIFO storage, word crossing hold register) | +29 ps (under the +100 ps aim: the queue manager's dispatch pipeline into the dispatcher's input slice) / +322 ps; hold +28 / +47 ps; crossings +1,554 / +520 / +1,355 ps; 502,069 cells, 66,988 um2 (budget 40,000 um2, not met; the core with its framing unit, squeeze unit and sequencer 24,386 flops, 4,770 more than before the independent lanes and the pairing sequencer) | 0 or more | `make synth` (`syn/top/run.sh secure_boot`: `TIMING`, `HOLD`, `CDC`, `UNIT` lines) |
| Whole block, Secure-boot, flat synthesis, slow corner, ideal clocks, of the revision after the session control's chunked count and the bus-side sizing and before the independent lanes and the pairing sequencer: worst setup slack aclk / eclk; hold aclk / eclk; crossings (synchronizer, FIFO storage, word crossing hold register) | +134 ps / +490 ps; hold +28 / +47 ps; crossings +1,702 / +562 / +1,355 ps; 428,306 cells, 58,764 um2 (budget 40,000 um2, not met), 9 RAM macro groups (the revision before the chunked count increment: +145 / -24 ps, 466,396 cells, 63,732 um2) | 0 or more | `make synth` (`syn/top/run.sh secure_boot`: `TIMING`, `HOLD`, `CDC`, `UNIT` lines) |
| Whole block, Datacenter-RoT, flat synthesis, slow corner, ideal clocks, of the revision before the chunked count increment, the bus-side sizing and the registered slot free | aclk -332 ps (TNS -100,114 ps: the read DMA's slot reservation, now registered), eclk -709 ps (TNS -18,914 ps: the session control's count increment, now chunked); hold +28 / +47 ps; crossings +1,652 / +449 / +1,782 ps; 1,352,054 cells, 194,272 um2, 56 RAM macros (not met; the run exits 1) | 0 or more | `make synth` (`syn/top/run.sh datacenter_rot`) |
| Whole block, Secure-boot, flat synthesis, slow corner: worst setup slack aclk / eclk, on the earlier revision without the sequencer, context store, key store, RAS unit and CSR periphery | +397 ps / +850 ps (210,710 cells, 29,520 um2; hold met) | 0 or more | `make synth` (`TIMING secure_boot` lines) |
| Whole block, Datacenter-RoT, flat synthesis, slow corner, on that earlier revision | +81 ps / +435 ps (584,156 cells, 84,909 um2, 30 RAM macros; hold met) | 0 or more | `make synth` (`TIMING datacenter_rot` lines) |
| Top-level model speed, aclk cycles per CPU second (`top_aclk_cycles_per_cpu_s`), Datacenter-RoT / Secure-boot, with every checker bound | 612 / 1,789 to 1,836 (420 / 1,439 before the checker rewrite, same test and load) | none | `make test` (dv/top, `HceSimSpeedTest`; Datacenter-RoT by `make test-full`) |
| `.ci/run` on a clean clone, HOME unset, 8 cores, ccache holding the builds of this revision's work branches (the simulation models' C++ mostly cached), machine otherwise lightly loaded | passed in 8 min 6 s; `make test` 7 min 48 s (581 passed, 19 expected failures) | aim: 10 minutes | `.ci/run` |
| `.ci/run` on a clean clone, HOME unset, 8 cores, ccache off (`HCE_CCACHE=0`: every build compiled from scratch), the Datacenter-RoT top as the priority build | passed in 21 min 20 s; `make test` 20 min 48 s (541 passed, 25 expected failures; 7,386 s user and 356 s system CPU, so at least 16 minutes of 8 cores); Datacenter-RoT top build 377 s (Verilator 172 s, C++ 206 s), Secure-boot top build 467 s | aim: 10 minutes | `.ci/run` |
| `.ci/run` on a clean clone, HOME unset, 8 cores, ccache holding builds of earlier revisions, before the priority build | 14 min 45 s in all; `make test` 14 min 8 s (539 passed, 25 expected failures, 2 failed in the slot table bench, fixed after it); Datacenter-RoT top build 642 s (Verilator 178 s, C++ 464 s) | aim: 10 minutes | `.ci/run` |
| `make test-full` (every group on both configurations, seeds 1 to 3) | not run on this revision | none | `make test-full` |
| Boundary sweep slice (`HceBoundarySweepTest`): one of 277 Datacenter-RoT slices of 300,000 message bytes / one of 554 Secure-boot slices of 150,000 bytes; the whole enumeration is 20,263 jobs, 82,952,040 bytes | 51,957 aclk cycles, 109 s CPU / 103,861 aclk cycles, 71 s CPU (whole set about 30,000 and 40,000 CPU s) | none | `make test` (dv/top, `grp_sweep`, slice = seed - 1, or `HCE_SWEEP_SLICE`) |
| Verilator lint CPU time per configuration, Datacenter-RoT / Secure-boot | 128 s / 44 s | none | `make lint-verilator` (run with `--stats`) |
| SymbiYosys proofs of the common control cells (hce_fifo_sync, hce_reg_slice, hce_credit_cnt, hce_arb_prio, hce_arb_rr, hce_arb_wrr, hce_fifo_async), each at two or three parameter sets: full proofs, one line per set (doc/testplan.rst, "Formal proofs") | 18 of 19 proved, none failed; about 5 min wall for all 19 on the loaded machine (longest proved 90 s, hce_fifo_async at Depth 4); hce_fifo_async at Depth 8 undecided at the 300 s limit (see "Known issues"), so the target fails | every set proved, none failed or undecided (not met) | `make formal` |

The latency is counted from the doorbell's AXI4-Lite W handshake to the write response of the
completion record. `make synth` times the flat netlist with ideal clocks and no placement; the
recovery of the two synchronized resets is printed apart (`RECOVERY` lines) and left to the
layout flow (doc/integration.rst, "Reset tree"). The cover points of the bound checkers are
listed, hit or not hit, in `build/cover_report.txt` after `make test`.

## Known issues

One line and a reason each. Work lands with these; a release has none of them.

Chain and tree sequencer (doc/seq.rst):
- `tree-spill`: Node stack spill and refill are not built: a tree whose stack would not fit the core's 64
  stack words ends with `ST_BAD_OPCODE` (`tc_tree_spill` in `grp_tree`, expected failure); its
  SHA-256 case spills only as a tree split over the two lanes, so it also needs in-flight
  pairing. In both configurations (64 stack words per core) `HceTreeErrorsTest`'s 4,096-leaf
  SHAKE256 trees end `ST_BAD_OPCODE` too, and `HceTreeSpillTest`'s SHA-256 tree gets no record
  (seed 1). At Datacenter-RoT seed 1 that tree's wait uses the rest of the group's simulation
  budget of 180,000 aclk cycles, so `HceTreeAbortTest` and `HceChainLmsTest`, which run after
  it in the same simulation, start with one cycle left and fail by the watchdog.
- `seq-xmss-prectx`: The XMSS form and `SEQ_PRE_CTX` are not built and end with `ST_BAD_OPCODE` (`grp_xmss`,
  expected failure).
- Chain jobs pair and SHA-256 trees split over both lanes (the targets are met, see the
  measured results), but a split tree runs its leaf pairs in lane 1 and the nodes above them in
  lane 0 instead of the specification's two halves, so the model's tree pairing rate is not
  the RTL's. The 4,096-leaf tree cases (`HceSeqTreePerfTest` in `grp_seq_perf`,
  `HceTreePerfTest` in `grp_tree_perf`) need 197,963 aclk cycles, so their groups have a
  Datacenter-RoT simulation budget of 230,000 cycles (dv/top/test_top.py) against the 180,000
  of the others. A chain step costs 4 eclk cycles above the 64 rounds, not the allocated 3
  (the block load in the capture cycle and a block start from the second chaining set in
  `ST_LOAD` are not built). The pass counters of the pairing rates are not built: the tests
  measure the rates from the core's block takes.
- Two paired SHA-256 chain jobs whose step passes start differently (one with a `SEQ_PRE_MEM`
  prefix, its steps from the midstate, the other without, from the IV) run no dual-lane pass
  after the prefix pass, and the pass pairing sends lane 0's command first whenever both lanes
  offer one and holds lane 1's while lane 0 has a pass in flight (doc/seq.rst, "Built in this
  release"), so lane 1's next step waits until lane 0's job has ended: at Datacenter-RoT
  seed 1 in `HceTreeEccTest` a lane-1 chain step waited 337 eclk cycles (five of lane 0's
  passes). No specified limit covers it; no test measures it.
- The sequencer is larger than the core it drives: 6,465 flops and 17,289 um2 alone
  (`make synth-seq`) against the core's 4,510 flops and 9,907 um2 (`make synth-core`), where the
  aim is at most half the core's flops (doc/seq.rst, "Storage and area"). The template image
  (2,048 flops) and the midstate registers feed the core's one-cycle block and midstate loads;
  the leaf buffer (1,096), the node FIFO (1,042) and the value registers are read in place by
  the patch in one cycle; moving them into SECDED RAM behind the wrappers needs word-serial
  reads prefetched during the compression and a SECDED error path and RAS injection for each
  new RAM, none of which is built. The node FIFO holds 8 nodes of 16 bytes but 5 of 24 and 4
  of 32 bytes (LMS trees), so a split tree of n above 16 bytes pairs less often than with the
  8 entries of 32 bytes before: `HceTreeRandomTest` (random trees of n up to 32, Datacenter-RoT
  seed 1) took 99,647 aclk cycles against 96,849 before the FIFO change, with the same
  results; the tree and chain targets' figures did not change.
- `seq-abort`: `tc_seq_abort` (`HceSeqAbortTest` in `grp_seq`) is slow, not hung: at
  Secure-boot seed 1 it passed in 280,827 aclk cycles (116 s of CPU); at Datacenter-RoT it
  needs more cycles than the simulation's cycle budget allows at that model's speed (it used to
  reach the 600 s wall-clock limit in its first round), so it fails there by the watchdog
  (expected failure on Datacenter-RoT, run by `make test-full`).
- `seq-abort-headers`: `HceChainAbortTest` (`grp_chain`) and `HceTreeAbortTest` (`grp_tree`)
  fail at Secure-boot seed 1: each waits for both of its jobs (a SHA-512 and a SHA-256 chain or
  tree on two queues) to show their headers at the engines before the abort, which one core
  does not do (a SHA-512 chain or tree takes the whole core, so a SHA-256 job waits behind it),
  and ends after 20,000 aclk cycles; the SHA-512 tree also ends `ST_BAD_OPCODE` (see `tree-spill`). Not analysed
  further.
- A core runs framed jobs or chain and tree jobs, never both at once: ownership changes only
  when the framing unit, core and squeeze unit are idle.
- The node stack's scrubber has the lowest priority and waits while node operations follow
  each other with no free cycle; its read, correct and write-back logic repeats the context
  store's.

Context store and sessions (doc/ctx.rst):
- `top_ctx_update_cycles` is 1,440 aclk cycles with affinity and 1,441 without at
  Datacenter-RoT (no specification limit; the design budget in doc/ctx.rst is 1,435).
- The slot's byte count of a cSHAKE, KMAC or KMACXOF session leaves out the bytepad prefixes
  (doc/ctx.rst says it includes them); nothing reads it for Keccak modes. An HMAC session's
  count includes its key block, as the inner hash's length field needs.
- The dispatcher's affinity hint takes an output part with `FLAG_KEEP_CTX` as the end of its
  session, so the next `OP_SQUEEZE` restores from the slot (a lost skip, not a wrong result).
- A commit still holds the context RAM port while it waits for the core to be idle (bounded
  only because the core is idle at a commit), and no top-level test makes a restore stall
  long enough to give up the port (`c_restore_paused` is hit by the context store bench
  only).
- `top_ctx_update_cycles` at Secure-boot is 1,450 aclk cycles with and without affinity
  (`HceCtxSmokeTest`, seed 1; 1,448 before the read DMA's request slices).
- Keyed sessions: after the commit of a keyed OP_INIT or OP_UPDATE the core keeps the
  session's key-dependent inner state until its next pass (no path reads it out; the save
  buffer and, at the session's end, the slot are zeroized). `grp_ctx_keyed_race` zeroizes,
  reloads and aborts keyed parts at 2 or 3 delays per part at Secure-boot and 1 or 2 at
  Datacenter-RoT (seeds 1 to 3), not cycle by cycle; from the top level it cannot tell a part
  that a zeroization cut as a user of the key slot from one whose key request found the slot
  closing (both end `ST_KEY_ZEROIZED`), so it checks that the done report follows only the
  records of raced parts that ended `ST_OK` (doc/ctx.rst, "Keyed sessions").
- `ctx-abort-noblock-budget`: At Datacenter-RoT `grp_ctx_abort_noblock` needs more aclk
  cycles than its simulation's budget (`SIM_CYCLES` 180,000 for the group's three cases):
  its last case, `HceCtxAbortNoblockSqueezeTest`, starts with 37,228 cycles left and ends by
  the watchdog (seed 1, expected failure, run by `make test-full`); its two earlier cases pass
  every round, and at Secure-boot the whole group passes.
- `ctx-reset-budget`: `HceCtxResetTest` (`grp_ctx`) does not finish within its own budget
  of 20,000 aclk cycles at Datacenter-RoT (64 slots, seed 1: jobs still running when the
  watchdog ends it, not a hang), on this revision and on the revision before the session-abort
  changes alike (expected failure, run by `make test-full`); not analysed further.

Key store and CSR periphery (doc/keys.rst, doc/periphery.rst):
- Back-to-back MAC jobs on one engine do not overlap: the second job's key request waits until
  the first job's completion record has been written (one user and one retiring register per
  engine, so that a zeroization's done report follows the records of the jobs that used the
  key); the cost was not measured. A record whose job identity (queue, sq_index) is reused by
  a later descriptor before the first one's record (a ring smaller than the jobs in flight)
  may free the first job's retiring register with the later record.
- The word crossing cell (hce_cdc_hold) has no bench of its own in dv/common: it runs with its
  checker in the top-level groups at the testbench's two clocks only. In the RAS crossings a
  disarm followed by a new ARM within one round trip arrives in eclk as the new command alone,
  which could fire `hce_ras_cdc_chk a_cmd_stable` (not seen; not analysed).
- The key store's eclk side now takes the engines' reset, so its bus-reset wipe of the engine
  user registers no longer fires: dead logic, kept until the reset rules are settled
  (doc/keys.rst).
- A job that the squeeze unit's own notice ends (a zeroization after the framing unit released
  the key, before the first output beat) leaves its last pass's state in the core until a later
  pass overwrites it: the core may already run the next job, and clearing it there would cost
  every MAC job its overlap. The core zeroization after a cut job stalls the next job on that
  engine until the cut pass is discarded (not measured).
- HMAC-SHA-384/512 keys of 65 to 128 bytes are refused (`KEY_REF_LENGTH`), the
  specification's limit; the framing unit does not itself refuse KMAC with `n_len` not zero
  (the dispatcher's check does).
- The per-queue BYTES performance counters are not built (their offsets answer SLVERR and
  CAP_FEAT.PERF reads 0); STALL_DISP also counts cycles where a job waits for a partner or a
  fence; the counters' HI words and saturation are not exercised; PERF_CTRL does not stop or
  clear the dispatcher's two affinity counters.
- `irq-coal-latency`: An uncoalesced completion interrupt rises 6 aclk cycles after the record's write response,
  against the 2 (+1) of the periphery specification (`grp_indep_coal`, expected failure): four
  of the cycles are in the write DMA's and completion writer's report path.

RAS unit (doc/ras.rst):
- `ras-injection-floor`: `ras_injections_run` is 19 in `grp_ras` against 26 (`HceRasSummaryTest`
  fails on its PERF line, Secure-boot seed 1), and `HceRasFloorTest` (`grp_ras_floor`) fails:
  its four node stack cases never take their injection command (stack_single_wr,
  stack_single_rd, stack_double_wr, stack_double_rd; Secure-boot seed 1).
- The context store's scrub holds the RAM port 3 cycles (4 with a write-back): a job transfer
  may wait up to 4 eclk cycles for it, against the specification's bound of 1.
- One INJ_STACK command serves every core: two cores' masked accesses in the same cycle both
  take it and set DONE once. Context store and node stack reports name the job of the last
  lane-0 header the engine took, which is right because the session control and the chain
  and tree sequencer take no other header while their job runs.
- `ras-detail-log`: A record's detail word and its error-log record differ for read DMA and
  buffer events (`grp_indep_ras`, expected failure; Secure-boot seed 1: the RDBUF and WRBUF
  two-bit cases and the error log case, whose job ends with an AXI_RD SLVERR): the log lacks
  the job's queue and submission index, because the read DMA does not know a beat's job and
  the write DMA's buffer (WRBUF) events name none, and the detail of a read error has address
  0 (of a WRBUF error, the source without the beat). The write DMA's B and time-out events
  name their job (each burst slot keeps its command's job).
  Built neither: a job register per read burst slot written at the burst's issue from a job
  field of the read command (the dispatcher's and the queue manager's fetch commands), read
  at the R beat and at the drain of each beat, and the error word's address carried with a
  beat's read error status to the retire path.
- An engine-side report that finds its crossing register or FIFO full is dropped and not
  counted in OVF_COUNT.
- `ras-axi-dma-job`: `grp_indep_ras_axi` (failed record writes, time-outs) stays an expected
  failure: read DMA events name no job (Secure-boot seed 1: a descriptor read with SLVERR is
  logged with job_valid 0), and a later case did not finish within the simulation's budget of
  540,000 aclk cycles (not analysed).

Engine and dispatcher:
- A lone SHA-224/256 job waits up to 320 aclk cycles (`PAIR_WAIT_FETCH_CYCLES`) whenever a
  descriptor is submitted behind it, whatever that descriptor's mode: the dispatcher does not
  know the mode of a descriptor before its input register (doc/disp.rst, "Lone wait"); the cost
  to a mixed workload's latency was not measured (`HcePairMixedRateTest` prints its rate and
  its elapsed cycles, not the share of the wait).
- The pick places a lane job without knowing how long the jobs ahead of it in the lane run:
  where no core has room in both lanes, a job of a waiting pair goes alone to a lane with room,
  and a long job queued there behind another long one can set the end of a mixed workload.
  `HcePairMixedRateTest` on seeds 1 to 8 takes 138,612 aclk cycles in all, 5.0 % more than
  with a pick in which a pair of one queue waits for a core with room in both lanes (132,031),
  which misses the dual-lane SHA-256 target (97 eclk cycles per block pair per core) where two
  jobs of one queue wait while lanes beside running jobs stay empty.
- A SHA-2 state offered from the chaining registers while the core goes on (beside a
  going-on lane, or at an overlapped start) takes every registered parity check of its job
  lane into its error flag until it is captured, also the checks of a later job in that lane
  (a joined job's first block, the next pass's rounds): such a check could end the offered,
  sound job with `ST_STATE_PARITY` beside the failing one. Found by reading the core's offer
  logic; no test probes it.
- A queue held at the queue manager (a fenced head with jobs in flight, or a context-stalled
  oldest job) may still have up to five jobs already past the hand-over arrive in the window
  behind the held one; the queue manager's per-slot fence flags carry no SECDED.
- A queue disable does not end a job whose header is still in the bridge's FIFO or whose
  squeeze command has been offered; such a job completes normally.
- Parity: a core report of a framed job lane's next pass (started in overlap, or joined,
  while the lane's previous job's state is still offered) that comes before that state is
  taken from the core goes with the previous job's status and is dropped there unless that
  status is `ST_STATE_PARITY` (the next job's detail then names BANK with address 0, and no
  log record or PAR_CNT count is made for it; not seen in a test; chain and tree jobs run
  one job per lane at a time and are not affected); a bank report of a SHA-224/256 pass
  names lane 1 also while lane 1 is idle and waits in lane 1's registers until a whole-core
  state is taken or a split tree starts: the next lane 1 job, if it fails parity, reports
  that bank word instead of its own (found by reading the RTL, not seen in a test); a parity
  event is logged when its job lane's status leaves the engine, not in the cycle of the
  check, and not for a job lane that ends aborted; the second chaining register set and the
  save port carry none; a registered check failing in a pass's last cycle also ends an
  overlapped pass in the same halves; bank-group
  PAR_INJ_DATA flips the lane's parity bit, not a data bit; the CONST group reports address 0;
  one report per cycle per engine (a coinciding capture report is dropped); the framing unit
  ignores a feedback beat's poison, so an HMAC job whose inner digest fails parity runs its
  outer pass before ending with `ST_STATE_PARITY`.
- The squeeze unit's Keccak beat shifts two capture words, or the carry word and word 0, by
  the byte position (any start offset, packed beats); the squeeze unit has not been
  synthesized since, and the carry word's parity failure path has no test (no injection
  reaches it).
- A random initial state (Verilator seed 7) made `a_parity_only_injected` (hce_core_chk) fire
  before reset on an earlier revision; not rerun; seeds 1 to 3 do not show it.

Resets and errors:
- The halt bound is the structure's (the job window less one: min(16, SQ entries) - 1
  descriptors of a halting queue may complete after the failing one, programming guide), not
  a tighter one: a source read error strobes the halt at the engine's status of the job, after
  its whole stream, not at its first poisoned beat.
- A write burst's response time-out counts from its WLAST, which may lead its AW handshake: a
  subordinate that takes the W data and then holds AWREADY low for the whole time-out also
  times the burst out (doc/wdma.rst).
- The queue model's `record_lost` (dv/model) halts the queue only under HALT_ON_ERR, where the
  programming guide halts it on every failed record write; no test reads the model's halt after
  a lost record, so no check depends on it.
- A read or write response from before a reset of the block that arrives after it can be taken
  for a new burst with the same ID: the interconnect must be reset with the block
  (doc/integration.rst).
- Pulse synchronizer: an event in the first 2 + 3 x (destination period / source period) source
  cycles after a reset of the source domain alone may merge into a transfer that began before
  the reset (doc/common.rst).
- The duplicate completion seen once on an earlier revision was not reproduced with the
  one-record-per-index checker bound (2,000 descriptors on Secure-boot, 3,200 on Datacenter-RoT,
  rings of 4 entries, `grp_iso_ring` with `HCE_RING_JOBS`); its cause was never found.

Timing, area and flow:
- Flat synthesis run times: on a machine loaded by the test runs of several work branches (load
  20 to 40 on 8 cores), `syn/top/run.sh secure_boot` took about 30 minutes and
  `syn/top/run.sh datacenter_rot` about 1 hour 50 minutes (1 hour 25 minutes in ABC), so the
  one-hour target per configuration of `make synth` is met for Secure-boot only.
- Flat Secure-boot synthesis of this revision (`syn/top/run.sh secure_boot`, measured results)
  meets both clocks, aclk with +29 ps only, under the 5 % aim, and is 66,988 um2 against the
  area budget of 40,000 um2 (not met): the independent lanes and the pairing sequencer added
  4,770 flops to the core (24,386 flops with its framing unit, squeeze unit and sequencer), and
  8,224 um2 against the revision below. The sequencer was reduced since (`make synth-seq`:
  9,815 to 6,465 flops, 19,748 to 17,289 um2); no flat synthesis of it was run.
- Flat Secure-boot synthesis (`syn/top/run.sh secure_boot`) of the revision after the session
  control's chunked count increment and the bus-side sizing, and before the independent lanes,
  the pairing sequencer, the CSR split, the asynchronous FIFO's tagged clear and the read DMA's
  registered slot free: aclk +134 ps, eclk +490 ps, hold +28 / +47 ps, crossings met, timed
  with the SDC that bounds the word crossing's merged pending flag (timed with the SDC before
  that, eclk missed by 3 ps on that flop, `u_keys.u_op_hold.src_pend_q` to
  `dst_data_o`, a crossing that the SDC's name lookup missed). Area 58,764 um2 against the
  area budget of 40,000 um2 for Secure-boot (not met), and no area budget per unit is written
  yet; the flat netlist keeps only some unit names, so the `UNIT` table puts 374,329 cells
  under the top.
- A flat Datacenter-RoT synthesis (`syn/top/run.sh datacenter_rot`) of the revision before the
  read DMA's registered slot free missed aclk by 332 ps on the slot reservation (a slot's read
  pointer through the drain arbiter, the slot free and the freed slot's client lookup into
  `resv_spare_q`) and by 4 ps on the same free into the slot credit counter. Both now start
  from the slot table's registered free (doc/rdma.rst, "Reservation timing"); this is measured
  on the read DMA alone only (`make synth-bus`), where the old reservation path had 650 ps
  more margin than in the flat netlist.
- The flat Datacenter-RoT synthesis (`syn/top/run.sh datacenter_rot`) of the revision before
  the read DMA's request slices and the framer's chunked word count missed aclk by 171 ps (TNS
  -12,600 ps) and eclk by 45 ps (TNS -143 ps; hold met): aclk from the dispatcher's job
  register through the read DMA's command port, the splitter's pass-through and burst
  arithmetic and the issue multiplexer into the slot table's burst description
  (`u_disp.u_win.iss_job_o` to `u_rdma.u_slots.beats_q`, -170.8 ps; an earlier netlist also had
  `len_q` into the AR slice's skid register, -155 ps), eclk in the framer's single-cycle 122-bit
  word count increment (`fr_wcnt_q`, -44.7 ps). Both are now cut, the first by the splitter's
  request slice (doc/rdma.rst, "Command split"), the second by the count's 6-bit low chunk and
  registered carry (doc/pad.rst, "Byte packer and framer"); they are measured on the read DMA
  alone (`make synth-bus`: the command port to the slot table +391.2 ps before, with the 400 ps
  port delay; after, the slot table's burst description +927.1 ps from registers and the
  burst arithmetic into the request slice +556.9 ps from the port) and on a trial synthesis of
  the framer alone (not a make target; the count's register-to-register slack +1,705 ps before,
  +1,745 ps after), not by a new flat synthesis. That flat netlist mapped the old command port
  path 1.8 times slower than the read DMA alone (2,020 ps of logic against 1,139 ps), so the
  flat margins are smaller than these.
- The same flat netlist's other eclk misses are in the core and not changed: the chaining
  update's copy of the SHA-224/256 split flag (`w32_rep_o[4]`, buffered to about 60 loads)
  through the chaining adders' carry split, the adder mapped as a ripple chain and the half
  parity tree into a bank lane's parity bit (`u_dp.u_bank.par_q_o[20]`, -40.0 ps); bank lanes
  through the round's adder and a parity tree mapped as a chain of about 25 XOR gates into
  `par_q_o[20]` and `par_q_o[16]` (-20.7 and -19.9 ps); the sequencer state into the precompute
  register's parity (`u_dp.pre_par_q`, -9.4 ps). The core alone meets eclk (`make synth-core`,
  +91.6 ps): the flat synthesis maps the prefix adders and parity trees as chains. A fix
  belongs in the chaining update and the round (a copy of the split flag per adder, or the
  parity of the adder lanes predicted from the operands a cycle ahead); the bank and the
  datapath multiplexer hold only the parity select after those trees.
- The 64-byte latency has no margin (320 of 320, Datacenter-RoT seed 1; the engine bridge's
  return slice adds one cycle, and the read DMA's request slice one cycle to each of the job's
  two reads, the descriptor fetch and the data); the completion record is not prepared while
  the digest is written. Sending W
  without waiting for its AW did not shorten it (318 again before the request slices): the first W
  beat of the digest and of the record waits 3 cycles after AW for the burst buffer's
  prefetch, which a bypass for a burst written the cycle before would save.
- The engine bridges do not use the asynchronous FIFO's output register.
- The bus-side sizing (the Secure-boot prefetch buffer and the cores' write buffers moved into
  macros, the read DMA's output FIFOs cut to 4 entries in Datacenter-RoT) was measured on the
  units alone (`make synth-bus`: 3,437 um2 less for the queue manager and 1,562 um2 less for
  the write DMA in Secure-boot) and in the flat Secure-boot synthesis above (4,968 um2 less
  than the revision before the chunked count increment).
  Storage of the bus-side units left as it is (doc/qmgr.rst, doc/wdma.rst, doc/rdma.rst,
  "Sizing"): the read DMA's per-client command FIFOs (395 flops each, nine clients in
  Datacenter-RoT, sized by the dispatcher's two jobs per lane), the write DMA's per-source
  prefetch FIFOs (587 flops each in Datacenter-RoT, needed for W beats without gaps), the queue
  manager's two-entry job FIFO (about 1,060 flops), and the completion writer's Secure-boot
  hold FIFO (8 records, about 1,050 flops), whose need against the 2 outstanding writes of
  Secure-boot was not measured. A SECDED RAM in macros still keeps flops beside its tiles:
  the read-injection mask, the decoded read data and the tiling's write buffer, each about a
  codeword wide (779 flops beside each Datacenter-RoT core write buffer of 32 beats); these
  belong to the common RAM cells.
- Secure-boot reads each prefetched descriptor in four cycles from two macro RAMs: a job is
  offered 5 cycles after its grant (2 before), and the slot is freed at the grant, three cycles
  before its last read; a new landing into it needs at least ten cycles (fetch command and read
  data), which the bound checker's `a_no_landing_on_read` watches in the runs. No Secure-boot
  latency figure was measured before or after.
- The macro variant of the RAM wrappers is simulated by the common-cell RAM tests only.
- `make pnr`, the synthesized-netlist simulation and the coverage target do not exist yet.
- `make mutants` (dv/mutants: 30 deliberate one-line RTL faults drawn with `shuf`, 15 control
  and 15 datapath, each planted in a copy and run against its test, a top-level case on
  Secure-boot seed 1 or a unit bench group) fails: 24 of 30 killed, 2 waived, 4 survived, no
  error. Survivors: c02 (the
  asynchronous FIFO's write side requests a clear one cycle later after a read reset seen in
  its settle state; the contract's "about 3 cycles of each clock per phase" allows it), d02
  (the pulse synchronizer trusts its acknowledge one source cycle early after a source reset;
  an event then merges into a transfer started before the reset, which the contract allows in
  the first 2 + 3 x period-ratio source cycles), c07 (without the dispatcher's early error
  strobe a queue halts on the error completion, a cycle or more later; the new checker
  property `a_halt_strobe` saw no descriptor handed on in that gap in `HceHaltBoundTest` or
  `HceHaltRestartTest`), c06 (the sequencer's output lane lock tied off; `HceChainRandomTest`,
  `HceChainLmsTest`, `HceSeqSmokeTest` and `HceChainOverlapTest` pass with it: a probe in
  `HceChainOverlapTest` at Secure-boot seed 1 saw the two lanes offer output or status in no
  cycle together, so no test reaches the case the lock decides). Waived: c05 and c10
  (reasons in the table; not proved by eqy). The rows in files of the error log, key store,
  framing unit, context store, sequencer and write DMA (c01, c05, c06, c13, c14, d01, d03,
  d06, d11, d13, d15) match their old lines as text and become errors where those lines change.
- `make formal` does not decide hce_fifo_async at Depth 8 (two free clocks and free resets):
  abc pdr reaches the 300 s limit in the run of all 19 sets on the loaded machine (Depth 4
  is proved in 90 s); the same task run alone, in a copy of the job with a 900 s limit, was
  proved in 210 s, so the proof is near the limit rather than failing. Until it is decided
  within the limit, the target fails.
- `make formal` proves hce_arb_wrr's turn and starvation rules at N 2 with 8-bit weights and
  at N 3 and N 8 with 2-bit weights, not at N 8 with 8-bit weights (Datacenter-RoT's queue
  arbiter): abc pdr and k-induction with bitwuzla, yices or boolector do not decide that set
  within 300 s. hce_cdc_hold and hce_pulse_sync have no proof; hce_fifo_async's proof checks only
  each side's occupancy (its bound checker's rules), not the data order across the clocks.
  hce_arb_prio's exact grant rule is proved but has no bound assertion of its own (the
  arbiters' checker covers its grants). Of the new checker properties, `a_turn`
  (hce_arb_chk) and `a_order` (hce_order_chk) were seen to fire in the dv/common benches on
  planted faults; `a_no_starve`, hce_order_chk's `a_count` and hce_credit_chk's reset and
  saturation steps were seen to fail only in the proofs (the benches make no protocol error,
  so a saturation fault passes them).
- The arbiters' contract gives N 1 to 16 (doc/common.rst), but the RAS unit's event arbiter
  has 20 requesters at Datacenter-RoT (the ERESET events included): hce_arb_rr elaborates and
  is proved at N 20 (that task alone, 7 s), and the contract's range is not updated.
- `make test` meets its ten-minute aim on 8 cores only with ccache holding the builds (7 min
  48 s in `.ci/run` on this revision); on an earlier revision it took 14 min 8 s with ccache
  holding older builds and 20 min 48 s with ccache off, where the suite's CPU (7,741 s) alone
  needs over 16 minutes of 8 cores: the top-level simulations, the unit benches (the engine
  bench about 15 minutes of CPU) and the two top builds. Making the Datacenter-RoT top build
  the priority build cut it from 642 s to 377 s, and the Secure-boot build, which now waits,
  is on the critical path (467 s). The 2-core figure (aim: 40 minutes) was not measured.
  `make test` runs most groups on Secure-boot seed 1 only; `make test-full` (about 330
  simulations) has not been run on this revision, so its per-case expected-failure entries
  for Datacenter-RoT and seeds 2 and 3 come from earlier runs and may be incomplete.
- The boundary acceptance (every length within 9 bytes of every block or rate boundary up to
  8 KiB, every mode, all queues under backpressure) is enumerated in 277 / 554 slices, but
  only slice 0 runs in `make test` (Secure-boot) and slices 0 to 2 in `make test-full`: the
  whole set, about 20 CPU-hours, runs only with `HCE_SEED=1,...,N` and has not been run.
- No X or Z check runs: Verilator is two-state, so the bound checkers carry no `$isunknown`;
  the control-output X check belongs to the Icarus simulation of the synthesized netlist,
  which is not built yet.
- Of the new checker properties, `a_no_underflow` (node stack) was not run against a planted
  fault, and the merged FIFO assertions were not seen to fire on one (the FIFO bench's own
  checks caught the faults first).
- Simulation of hce_top is bound by the Verilator model: 612 aclk cycles per CPU second at
  Datacenter-RoT after the checker rewrite (perf: 29 % sequential logic, 22 % combinational,
  11.5 % assertion-enable checks, most of them the 1,751 cover directives, 3.4 % sampling,
  21 % Python).
- Verilator's loop breaking spends about 45 s of CPU of each Datacenter-RoT verilation on
  `hce_seq_img.rot_stage`, `hce_disp_win.cand_part` and `hce_csr.wr_qsel` (packed stage arrays
  read as combinational loops; one variable per stage would remove it).
- A test run with the new testbench waits (three wake-ups for a long wait instead of one per
  cycle) draws its random stimulus in another order than before, so an earlier revision's
  seed does not reproduce the same stimulus.
- Two testbench expectations still read design registers: `tc_indep_ras_base` takes a lost
  record's index and status from CPL_FAIL_IDX and LAST_ERR (then checks the status against
  the expected one), and `tc_ras_inject` accepts detail address 0 for read-buffer errors, as
  the RAS specification's list of what is not built allows.
- The dispatcher's descriptor check now follows the queue manager's SECDED decode in the same
  aclk cycle; `make synth-disp` stands a 400 ps input delay in for the decode, and no flat
  synthesis of this revision has timed the joined path.
- Repeated code that `duplicates --change` reports and that is not yet factored out: the
  completion writer's two record forms repeat their command FIFO and done logic in two
  generate branches, the session
  abort phases test repeats the part abort test's session checks; the per-slot tick counters of hce_rdma_timeout and hce_wdma_timeout, the reset-arming block of
  the coalescing and performance-counter checkers, the scrub read-correct-write-back of the
  context store and node stack; the queue manager's `cq_full_o` is unused.
