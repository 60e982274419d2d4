Write DMA and completion writer (hce_wdma, hce_cpl_writer)
==========================================================

The write DMA is the block's AXI4 write manager. It takes write commands (a byte range at any
alignment) and packed byte streams from ``NumSources`` sources, cuts them into INCR bursts,
realigns the bytes onto the bus with ``WSTRB``, keeps up to ``NumOutstanding`` bursts in
flight and reports one done per command, with its first error, after every write response of
the command. Source 0 is the completion writer (``hce_cpl_writer``), which writes the 16-byte
completion records; source 1 + c is the output of core c, driven by the dispatcher's retire
path (the jobs' outputs and a tree job's node stack spills, each a command of its own). Both
run on ``aclk`` (500 MHz).

Files: ``rtl/wdma/hce_wdma_pkg.sv`` (burst plan entry, AXI encodings, limits),
``hce_wdma.sv`` (top: arbitration, AW, W, idle), ``hce_wdma_src.sv`` (one per source: command
FIFOs, burst buffer), ``hce_wdma_split.sv`` (burst splitter), ``hce_wdma_align.sv``
(realigner), ``hce_wdma_pack.sv`` (source 0's packer, in place of the realigner),
``hce_wdma_resp.sv`` (slots, write responses, done), ``hce_cpl_writer.sv``. File
list ``rtl/wdma/wdma.f``; it needs ``rtl/pkg/hce_pkg.sv`` and the common cells first.
Checkers: ``dv/assert/hce_wdma_chk.sv`` (bound to ``hce_wdma``) and
``dv/assert/hce_cpl_writer_chk.sv`` plus one ``hce_hs_chk`` per interface (bound to
``hce_cpl_writer``), all by ``dv/assert/hce_wdma_bind.sv``; see "Checkers" below.

Parameters
----------

``hce_wdma``: ``DataWidth`` (64 or 128: 128 in Datacenter-RoT, 64 in Secure-boot),
``NumOutstanding`` (1 to 8: 8 in Datacenter-RoT, 2 in Secure-boot), ``NumSources`` (2 to 5:
the completion writer and 1 to 4 cores), ``AxProt`` (``AWPROT``, default 010). Each is checked
at elaboration, as is the width of the ``source`` field of ``wr_done_t``.

``hce_cpl_writer``: ``PendDepth`` (2 or more; at the top level 8 in Datacenter-RoT and 4 in
Secure-boot, "Sizing"), the number of records between intake and the write DMA's done.

Internal constants (``hce_wdma_pkg`` and the modules): 16 beats per burst at most, write IDs
``0x20 + slot``, a burst buffer per source (below), a 4-entry ready FIFO of buffered bursts
per source, a 3-beat prefetch FIFO per source, an order FIFO of ``NumOutstanding + 2``
entries and a done FIFO of 4 entries per source.

Burst buffer sizes (``hce_wdma_src`` parameters ``BufBeats`` and ``MaxBurstBeats``, set per
source by ``hce_wdma``):

* Core sources: 32 beats, two full 16-beat bursts, one filling while the other is sent, so a
  long XOF output keeps the W channel busy. 32 x 144 data and strobe bits plus check bits in
  Datacenter-RoT, 32 x 72 plus check bits in Secure-boot.
* Source 0, the completion writer: its only commands are a 16-byte record at a 16-byte aligned
  address (Datacenter-RoT: one 1-beat burst) or one 8-byte half of a record at an 8-byte
  aligned address (Secure-boot, "Record atomicity": two 1-beat bursts per record). A record
  has one burst in the write DMA at a time: at Secure-boot its second half is written only
  after the first half's response, when the first half's beat has left the buffer. The buffer
  holds four records' bursts, 4 beats in both configurations: the completion writer has at
  most ``PendDepth`` records between intake and done (8 and 4), and a beat leaves the buffer
  when it is read into the prefetch FIFO (3 entries, the next beats to send), so four buffered
  records let records go out back to back; at Secure-boot every record in flight has
  room for its burst. The bound checker (``a_cpl_cmd_shape``) fails a source-0 command that is
  not inside one aligned record slot, since the buffer could not hold a longer burst.

Sizing
------

What each storage structure of more than about 256 flops must cover, from the specification's
figures (8 outstanding writes in Datacenter-RoT, 2 in Secure-boot; 128- or 64-bit bus), and
the depth that follows (``make synth-bus`` measures the result, README's measured results):

* Core burst buffers (32 beats each): a burst is offered only when all of its beats are
  buffered, so that its W beats follow its AW without a gap (a port behaviour kept), so one
  whole 16-beat burst must fit, and a second one fills while the first is sent, so that a long
  XOF output keeps the W channel busy: 2 x 16 beats. The depth follows from the burst length,
  not from the outstanding count. 32 x 153 bits in Datacenter-RoT (macros, four
  ``fakeregfile_32x46`` tiles each); 32 x 80 bits in Secure-boot, in the macros as well
  (``ForceMacro`` of the RAM wrapper, set by ``hce_wdma_src`` for a buffer
  of 32 beats or more, which fills a tile's 32 words): two tiles per core.
* Source 0 buffer: four records' bursts (above), 4 x 153 or 4 x 80 bits in flops; a macro
  tile would hold 32 words of which 4 are used, no smaller than the flops. ``make synth-bus``
  at Secure-boot, 8 beats (two per record, more than a record ever has in the buffer) and 4:
  4,610 and 4,283 flops, 3,870.1 and 3,627.2 um2; setup +831.1 and +856.2 ps, register to
  register +877.6 and +862.3 ps, hold +48.3 ps in both.
* Prefetch FIFO per source (3 x 145 or 3 x 73 bits): a beat is counted from its buffer read
  until it leaves the FIFO, the RAM's two cycles (read, decode register) and the cycle it is
  taken (the FIFO passes a decoded word through while empty), so three entries keep one W beat
  per cycle, which a burst's gapless W beats need; fewer would put gaps into WVALID.
* Ready FIFO per source (4 buffered bursts) and the command FIFOs (2 commands of address and
  length): the ready FIFO lets short bursts (records, digests) queue behind each other while
  earlier ones wait for their grant; the command FIFOs are the common FIFO's smallest depth.
* Order FIFO (``NumOutstanding + 2`` entries) and the slot table: the outstanding writes.
* Completion writer, Secure-boot: its hold FIFO (``PendDepth`` records' address, bytes 0..7
  and queue, 131 bits each) and the result, phase and kind FIFOs beside it (8 + 11 + 2 bits a
  record) keep every record from intake until its second half's done. Each record has one
  write in flight at a time, first bytes 8..15 and then, after that write's response, bytes
  0..7, so the records alone fill both of the write DMA's 2 slots only while at least
  2 x (2 T + I + P) / (2 T) records are live, where T is a write's slot time (AW to B), I the
  cycles from intake to the first half's AW and P those from its B to the second half's AW
  ("Latency and throughput": I = 3, the splitter and the packer into the buffer, then the
  ready FIFO and the grant; P = 5, the done FIFO and the result FIFO, then the same 3). That
  is 2 + 8 / T records: 4 for T = 4 cycles, 2.36 at the 20-cycle memory of the latency
  figure (T about 22). The shortest T is 3 (the grant, the W beat 2 cycles later, a response
  in the next cycle), where 4 records give 4 / 4.67 = 86 % of the bus's record rate.
  ``PendDepth`` is therefore ``2 x NumOutstanding`` = 4 at Secure-boot (``hce_top``): with
  more, the extra records only wait for a slot inside the write DMA, and the record rate stays
  the bus's, one record per T. ``make synth-bus`` at Secure-boot: 1,529 flops and 1,159.0 um2
  at 8 records, 908 flops and 685.2 um2 at 4 (setup +1,002.0 and +1,030.0 ps, hold +103.9 and
  +100.8 ps). Run with four records and the 4-beat source 0 buffer below: the top-level groups
  memory, basic, errors, rd_quar, rdma_status, aw_wait, aw_wait_memory, cpl_atomic, halt,
  wr_timeout, ctx_smoke, key_mac_b2b and the RAS groups at Secure-boot seed 1 (every case
  passed but the expected failure of ``ras-detail-log``), with the halt bound (0 / 3 / 10
  descriptors), the 1 KiB session update (1,448 cycles) and the 16 back-to-back MACs (7,202
  cycles) as before. Datacenter-RoT writes a record as one beat and keeps only its queue per record
  (``PendDepth`` = 8, 3 bits each). The queue manager's own pending FIFO (8) stays; with the
  writer full it simply holds its next record.

Ports and handshakes
--------------------

Every interface is valid/ready: a transfer happens on a clock edge where both are high, and
the producer holds valid and the payload until it does. Ports are grouped as follows.

``hce_wdma``

* ``cmd_valid_i[s]``/``cmd_ready_o[s]``/``cmd_i[s]`` (``wr_cmd_t``: ``addr``, ``len`` in bytes,
  ``source``, which is ignored: the port decides, and ``job``, the queue and ``sq_index`` of
  the job whose output it is, 0 from the completion writer). ``len`` = 0 is allowed and
  finishes with no AXI traffic. The job goes with the command through the splitter into each
  of its bursts (``burst_t.job``) and, at the grant, into the burst's slot (a register per
  slot, written at allocation), so that the slot's B and time-out events name it.
* ``src_valid_i[s]``/``src_ready_o[s]`` with ``src_data_i[s]`` (64 bits, byte 0 in bits 7:0),
  ``src_keep_i[s]`` (a byte count, 8 on every beat but the last, 1 to 8 on the last) and
  ``src_last_i[s]`` (the beat with the command's final byte). The stream carries exactly the
  bytes of the commands, in command order. A source beat may be offered before its command;
  it is taken only once the command has been taken.
* ``done_valid_o[s]``/``done_ready_i[s]``/``done_o[s]`` (``wr_done_t``: ``source`` and
  ``status``, ``err_addr``): one per command, in command order per source, with ``ST_OK``,
  ``ST_WR_SLVERR``, ``ST_WR_DECERR`` or ``ST_ECC_WRBUF``; ``err_addr`` names the first failing
  burst (its AWID, 0x20 + slot, for a response error; the source in bits 10:8 for a buffer
  error, whose beat is in the RAS log record) and is 0 with ``ST_OK``.
* AXI4 AW, W and B (all signals of the three channels). AW and W come from register slices;
  ``m_axi_bready_o`` is tied high (every B is taken at once).
* RAS: the INJ_WRBUF command (``ras_inj_wr_i``/``ras_inj_wmask_i`` for the next burst-buffer
  write, ``ras_inj_rd_i``/``ras_inj_rmask_i`` for the next read, of any source's buffer: every
  source that accesses its buffer in the first cycle after arming takes it, which two sources
  rarely do in one cycle), ``ras_inj_done_o``; one registered event per source
  (``ras_buf_valid_o[s]``/``ras_buf_ev_o[s]``: WRBUF, CORR or UNCORR, the beat in bits 4:0 and
  the source in bits 10:8) per buffer read that corrected or could not correct a word; and
  one event per B with SLVERR or DECERR (``ras_b_valid_o``/``ras_b_ev_o``: AXI_CPL for a burst
  of the completion writer, from a per-slot register written at allocation, else AXI_WR with
  the slot's job: ``job_valid``, queue and ``sq_index``; the address is the BID). The buffer codeword holds a bus beat and its strobes: 153 bits
  (144 + 9) in Datacenter-RoT, 80 (72 + 8) in Secure-boot.
* RAS time-outs: ``ras_to_tick_i`` (the RAS unit's tick, one every 2^TIMEOUT_CTRL.PRESCALE
  aclk cycles) and ``ras_wr_limit_i`` (TIMEOUT_CTRL.WR_LIMIT, 0 off) in;
  ``ras_wr_quar_o`` (slots quarantined), ``ras_stuck_o`` (a time-out that found
  ``NumOutstanding - 1`` slots quarantined already) and the time-out event
  (``ras_to_valid_o``/``ras_to_ev_o``: AXI_WR with the slot's job, or AXI_CPL for the
  completion writer's burst with none, class TIMEOUT, the AWID) out. The event's word 0 is the
  timed-out job's completion detail and its ``sq_index`` that job's.
* ``idle_o``: registered, high when no command, beat, burst or done is anywhere in the unit
  (a quarantined slot's burst still counts: it is on the bus).

``hce_wdma_timeout`` (response time-outs, RAS unit microarchitecture "Response time-outs")
  Per slot an AW flag and a WLAST flag, set by the burst's AW and WLAST handshakes on the bus
  (``AWVALID`` and ``AWREADY`` with the slot from ``AWID``; ``WVALID``, ``WREADY`` and
  ``WLAST`` with the slot that the W register slice carries with each beat) and cleared at
  allocation, and an 8-bit tick counter, cleared at allocation. AXI4 lets the subordinate wait
  for both the AW and the last W handshake before ``BVALID`` (AMBA AXI and ACE Protocol
  Specification, section A3.3.1), and W runs ahead of AW here ("W channel"), so the slot waits
  for its B only once both flags are set: counting starts in the cycle after the later of the
  two handshakes, and a subordinate that takes the W data and holds ``AWREADY`` low does not
  time the burst out. The first tick after that only arms the counter; each later tick counts
  until the B. At WR_LIMIT counted ticks without a B the slot times out (the lowest due slot in
  a cycle; the others stay due): the response tracking retires it as if its B had come, with
  ``ST_WR_TIMEOUT`` (a completion record's write ends as a failed record write), and the
  event goes to the RAS unit. A slot that retires with its B still missing is quarantined: it
  stays busy, so its AXI ID is not used again, until the late B arrives, whose response is
  dropped and which frees the slot. The delay from the later of the AW and WLAST handshakes to
  the time-out (``tout_o``, the slot's retire flag) is between WR_LIMIT and WR_LIMIT + 1
  ticks: WR_LIMIT x 2^PRESCALE + 3 to (WR_LIMIT + 1) x 2^PRESCALE + 2 aclk cycles when no other
  slot is due in the same cycles, one cycle more per lower slot taken first.

``hce_cpl_writer``

* ``cpl_valid_i``/``cpl_ready_o`` with ``cpl_addr_i`` (the ring slot address), ``cpl_i``
  (``cpl_t``, 128 bits, record byte 0 in bits 7:0) and ``cpl_queue_i``, from the queue manager.
* ``wr_cmd_*`` and ``wr_src_*`` to write DMA source 0. Datacenter-RoT: one command of 16
  bytes per record and two 8-byte source beats (bytes 0..7, then 8..15 with last), one bus
  beat. Secure-boot: two commands per record, each with one 8-byte source beat (last): bytes
  8..15 at the slot address + 8, then bytes 0..7 at the slot address, or a command of 0 bytes
  and no beat when the first write failed ("Record atomicity").
* ``wr_done_*`` from write DMA source 0, one per command.
* ``done_valid_o``/``done_ready_i`` with ``done_queue_o`` and ``done_status_o``: the record is
  in memory (``ST_OK``) or its write failed, in record order.

Structure
---------

::

   one per source s                                          shared
   ---------------------------------------------------       ------------------------------
   cmd --+--> command FIFO --> split --> plan FIFO --+
         +--> lane FIFO --+                          |
                          v                          v
   src ----> align s1 --> align s2 --> buffer write (SECDED RAM, 32 beats)
      (source 0: pack ------------->)
                                         |        |
                                         |        +--> ready FIFO ---> round-robin grant
                                         |                             + slot + done credit
                                         |                               |            |
                                         v                               v            v
                             buffer read --> prefetch FIFO -----> W mux <-- W queue   AW reg --> AW
                                                                    |
                                                                    +--> W reg --> W

   B --> slot match, order FIFO heads, first error --> slot table, done FIFO --> done[s]

Per source (``hce_wdma_src``)
  A command is written into two 2-entry FIFOs: the splitter's (address and length) and the
  realigner's (start lane and a zero-length flag). Both pass a command through while they are
  empty (``hce_fifo_sync`` with ``FallThrough``): an idle splitter or realigner starts on it
  in the cycle it is taken, and it is stored only if its consumer is busy. The splitter writes
  one plan entry per burst into a 2-entry plan FIFO. The realigner turns the byte stream into
  bus beats with strobes; source 0, whose commands start on a bus beat, has a packer instead
  ("Alignment"). Beats are written into the SECDED burst buffer (``hce_secded_ram``, two-port, 32
  words of data and strobes) against a beat credit counter (``hce_credit_cnt``); when the last
  beat of the plan's head burst is written, the burst enters the ready FIFO, and only then is
  it offered to the arbiter. Beats are read back in write order, ahead of any grant, into the
  4-beat prefetch FIFO: a source's bursts are granted in that source's order, so the head of
  its prefetch FIFO is always the next beat the W channel will ask of it. A credit is
  returned when a read word leaves the RAM.

Arbitration and AW (``hce_wdma``)
  A source requests when its ready FIFO holds a burst, its order FIFO has room and, for the
  last burst of a command, it holds a done credit (below). ``hce_arb_rr`` grants one burst per
  cycle in round-robin order when a slot is free, the AW register slice can take the address
  and the W queue has room. The grant takes the lowest free slot, writes
  ``{0x20 + slot, address, AWLEN}`` into the AW slice, ``{source, slot, AWLEN}`` into the W
  queue (``NumOutstanding`` entries) and the burst into the source's order FIFO. Zero-length
  commands at the head of the ready FIFO retire in order without a grant.

W channel
  The W queue sends whole bursts in grant order, which is AW order (the AW register slice is
  first in, first out), without waiting for the AW handshake: AXI4 forbids a manager to wait
  for ``AWREADY`` before asserting ``WVALID``, and lets a subordinate wait for ``WVALID``
  before asserting ``AWREADY`` (AMBA AXI and ACE Protocol Specification, section A3.3.1), so a
  manager that held W for its AW would deadlock behind such a subordinate. A burst is granted
  only with room in the two-entry AW register slice, so W runs at most two bursts ahead of
  its AW handshake. The beats of a burst follow back to back, because the burst was in the
  buffer before it was granted. Each beat is taken from the prefetch FIFO of the burst's
  source and passes through the W register slice; ``WLAST`` marks beat ``AWLEN``. An
  interconnect that routes W by the AW it has seen must therefore accept W ahead of AW, as
  AXI4 requires of it.

Responses (``hce_wdma_resp``)
  See "Response tracking".

Burst split
-----------

With ``BeatBytes`` = DW/8 (16 or 8), a 16-beat block is 256 or 128 bytes. The splitter cuts the
range ``[addr, addr + len)`` at every multiple of the block size. Each burst therefore has 1
to 16 beats and, because the block size divides 4 KiB, never crosses a 4 KiB boundary; only
a command's first burst may start inside a beat and only its last may end inside one.
``AWADDR`` is the burst's first byte rounded down to the beat, ``AWSIZE`` the full bus width,
``AWBURST`` INCR, ``AWCACHE`` 0010, ``AWLOCK``, ``AWQOS`` and ``AWREGION`` 0.

The splitter holds the next burst's block number, its byte offset in the block, the bytes
left and the bytes from the offset to the block's end; each cycle it gives one burst (the
remainder when it ends inside this block, else up to the block's end) and steps to the next
block. Its critical path is the 32-bit subtraction of the bytes left, registered directly.
Example, DW = 128, ``addr`` = 0x0FF5, ``len`` = 300: bursts at 0x0FF0 (1 beat, bytes
0x0FF5..0x0FFF), 0x1000 (16 beats) and 0x1100 (2 beats, the last ending at 0x1120).

Alignment
---------

Byte i of a command goes to lane ``(addr + i) mod BeatBytes`` (a bit slice, as ``BeatBytes``
is a power of two). The realigner (``hce_wdma_align``) is two pipeline stages:

Stage 1 (keep mask and rotate)
  The source beat's bytes past ``keep`` are cleared and their strobes built from the count
  (a 4-bit compare per byte), and the beat is rotated by the running lane, which comes from a
  register: lane j takes source byte ``(j - lane) mod BeatBytes``, a 16-to-1 (DW = 128) or
  8-to-1 (DW = 64) byte multiplexer with its select from flops. The running lane advances by
  ``keep`` each beat (a 5- or 6-bit add) and is loaded with the command's start lane.

Stage 2 (merge and emit)
  Lanes at and above the stage-1 lane are merged with the lanes held from earlier beats (one
  2-to-1 multiplexer per lane; held lanes always lie below the stage-1 lane). When the beat
  fills the bus beat, the merged beat goes to the output register and the rotated lanes below
  the stage-1 lane (the bytes that wrapped round) become the held lanes of the next bus beat;
  otherwise the merged lanes are held. At the command's last beat the partial beat goes out;
  if the last source beat also wrapped, stage 2 spends one more cycle on the spill while
  stage 1 holds.

A variable rotate of a 128-bit beat, the strobe generation and the merge in one cycle would
be a long path at 2.0 ns; split this way, stage 1 is a keep decode and four multiplexer
levels and stage 2 one multiplexer level, each into registers. The realigner accepts one
source beat per cycle. Lanes without a strobe carry known (cleared or stale source) bytes.

Source 0 (``hce_wdma_pack``, ``hce_wdma_src`` parameter ``FullBeats``): every command of the
completion writer starts on a bus beat (``a_cpl_cmd_shape``), so byte i goes to lane
i mod ``BeatBytes`` and no rotate or merge is needed. Source beats fill the bus beat from lane
0 up (two per beat in Datacenter-RoT, one in Secure-boot); the one that fills it or ends the
command loads the output register with the beats held before it, its strobes from the keep
counts. A record's bus beat is in the buffer one cycle after its last source beat instead of
two, and the packer has no rotate multiplexers.

Response tracking
-----------------

* ``BRESP``, ``BID`` and ``BVALID`` are used in their handshake cycle (``BREADY`` is always
  high): the BID is compared with each busy slot's ID, the response marks its slot done and
  stores the code at the handshake edge, and an order FIFO head that waits for that slot
  retires at the same edge, so its done is valid in the next cycle. A response for a slot that
  is not in flight (one left from before a reset) is ignored, and the checker flags it.
* Each slot also records whether any of its W beats left the buffer with an uncorrectable
  SECDED error. Such a beat is sent with ``WSTRB`` = 0, so memory keeps its old bytes.
* Each source has an order FIFO of its granted bursts (slot and a last-of-command flag) and
  its zero-length commands. The head retires as soon as its slot has its response; retiring
  frees the slot and folds the burst's outcome into the command's first error, in burst
  (address) order: ``ST_ECC_WRBUF`` for a buffer error, else ``ST_WR_SLVERR`` for SLVERR,
  ``ST_WR_DECERR`` for DECERR, else ``ST_OK`` (OKAY and EXOKAY). When the command's last burst
  retires, one done enters the source's done FIFO. Responses of different IDs may return in
  any order; done keeps command order per source because retirement follows the order FIFO.
* Done credits: each source holds 4 done credits (``hce_credit_cnt``). The last burst of a
  command is granted, or a zero-length command retired, only with a credit; the done
  handshake returns it. The done FIFO therefore always has room when a command ends, and a
  slot is never held waiting for a done consumer. This removes a deadlock: the dispatcher
  takes a core's done only together with the job's completion, which needs the completion
  writer's write (source 0); without the credits a core whose done is not taken could keep
  every slot busy and block that write.

Completion ordering
-------------------

A completion record is written only after the write responses of all of its job's data:

1. The write DMA gives a core's done only after every burst of the command has its B
   response and the command's last burst has been granted (checked by ``a_done_after_b``).
2. The dispatcher's retire path offers the job's completion only with that done (a job that
   wrote output waits for it) and takes the done together with the completion.
3. The queue manager turns the completion into a record and hands it to ``hce_cpl_writer``,
   which issues its write command to source 0; its AW follows that command.

In Datacenter-RoT ``hce_cpl_writer`` takes a record when its 2-entry command FIFO, its
2-entry record FIFO and its pending-queue FIFO (``PendDepth``) all have room; the command (16 bytes
at the slot
address, source 0) comes from the command FIFO and the two source beats from the record FIFO,
both passing the record through while empty, so source 0 sees the command and the first beat
in the cycle the record is taken. The
record's queue waits in the pending FIFO until source 0's done, which then goes out through a
register slice with the write status. Records are written and reported in the order taken.
A record's own write error is reported to the queue manager in ``done_status_o``.

Record atomicity
----------------

Software may poll a slot's phase bit (byte 4) instead of CQ_TAIL (programming guide,
"Completion record"), so the bytes of a record must be in memory, as another reader sees it,
no later than its phase. AXI gives another reader no order among the beats of one burst, nor
between two bursts before the first one's write response; what it does give is that an
aligned transfer no larger than the system's single-copy atomicity size is seen whole (AMBA
AXI and ACE Protocol Specification, "Single-copy atomicity size"). The completion writer
therefore writes:

* Datacenter-RoT (128-bit bus): the record as one aligned 16-byte burst of one full-width beat.
  It is seen whole where the path to the completion rings keeps a 16-byte aligned write
  single-copy atomic (integration guide); this costs no cycle.
* Secure-boot (64-bit bus): a record needs two beats, so it is written phase last. The first
  command writes bytes 8..15 (``out_bytes``, ``detail``) at the slot address + 8; when its
  done arrives, which the write DMA gives only after the burst's write response, the second
  writes bytes 0..7 (tag, opcode, status, phase, queue, ``sq_index``) at the slot address.
  Each is one aligned 8-byte beat. If the first write fails (SLVERR, DECERR, time-out or an
  uncorrectable buffer beat), the second command has 0 bytes: the write DMA ends it in order
  with no bus traffic, so the slot keeps its old phase, and the record's done carries the
  first write's status. The record costs one write round trip more (about 25 aclk cycles with
  a 20-cycle memory); Secure-boot has no latency limit.

``gen_phase_last`` in ``hce_cpl_writer``: a record is taken when fewer than ``PendDepth``
records are in flight, the command and beat FIFOs (2 entries each, passed through while
empty) have room and no second half is waiting; its first command and beat are issued at
once, and its address, bytes 0..7 and queue wait in a hold FIFO. Each issued command's part
(first or second) goes into a kind FIFO that names the part of each done. A first part's
done writes its status into a result FIFO and is always taken (every FIFO has room for
``PendDepth`` records), so the dones of source 0, and its done credits, never wait behind the
queue manager; the head of the result FIFO and of the hold FIFO then issue the second part,
which takes priority over a new record. A second part's done goes, with the first part's
status if that failed, to the done register.

Latency and throughput
----------------------

==========================================================  ===========================
Step                                                        aclk cycles
==========================================================  ===========================
Command taken to the splitter's first plan entry            1 (splitter; the command FIFO
                                                            is passed through while empty)
Source beat taken to the buffer write                       2 (realigner stages)
Source 0: last source beat taken to the buffer write        1 (packer)
Last beat of a burst written to AWVALID                     2 (ready FIFO, grant into AW
                                                            register)
Grant to ``AWVALID``                                        1 (AW register)
Grant to the first ``WVALID``, whatever AWREADY does        2 (W queue, W register); 3
                                                            when the beat was written in the
                                                            cycle before the grant (buffer
                                                            read and decode)
B handshake to ``done_valid_o``                             1 (slot match and retire in the
                                                            handshake cycle, done FIFO)
``wr_done`` to the completion writer's done                 0 (of the record's last write)
Record taken to source 0's command (completion writer)      0 (pass-through)
Secure-boot: first write's ``wr_done`` to the second        1 (result FIFO, command FIFO
command                                                     passed through)
==========================================================  ===========================

The first W beat of a burst whose last beat has only just been written waits for the buffer
read (RAM read and decode; the prefetch FIFO passes the decoded beat through while empty).
Through the completion writer a record adds no cycle before the command (its command and
record FIFOs pass a record through while empty; the record comes from the queue manager's
output register) and none after the done: its report to the queue manager is valid in the
cycle after the record's last write response, so that IRQ_STATUS.CQ is set at the next edge
and the interrupt line one cycle later, within the CSR periphery specification's bound
("Interrupt coalescing"). No make target measures the unit's latency alone; the block's
64-byte SHA-256 latency is 315 aclk cycles against the limit of 320 (README, "Measured
results"; ``make test``, ``HceLatencyTest``, whose handshake log shows the digest's last W
beat 2 cycles after its AW, its B 20 cycles later, the record's AW 8 cycles after that B and
the record's W beat 2 cycles after its AW). The write steps are above the architecture
specification's latency allocation ("Cycle budgets": 5 cycles for a 32-byte command to AW and
W, 21 for the write response, 26 for the completion record); see "Not built".

Throughput: one source beat per cycle per source (sources run in parallel); one W beat per
cycle across bursts and sources, as bursts are buffered and their first beats prefetched
before the grant; one grant per cycle; up to ``NumOutstanding`` bursts in flight.

Timing at 2.0 ns
----------------

Every output of the unit to AXI comes from a register (AW and W slices; ``BREADY`` constant).
``AWREADY`` and ``WREADY`` go to one register slice's enable each and, through a slot decode
of the slice output's registered ``AWID`` or slot, to the time-out's AW and WLAST flags. The B channel goes into
registers through the response match: a 6-bit compare of the BID per slot, each order FIFO
head's 8-to-1 slot select of that match, the head's pop and the enables it drives (order FIFO
pointers, first-error registers, done FIFO, slot table), the response code through the
head's first-error select into the done FIFO, and the time-out pick's due flags; no path goes
from a B input to an output. The write DMA's done to the completion writer comes from the done
FIFO's registers, and the writer's report to the queue manager is an AND of FIFO flags, so the
interrupt path from the write response to IRQ_STATUS is that one register (the done FIFO) and
a few gates in each of the writer, the queue manager and the coalescing logic. The deepest
paths by construction: the grant (ready FIFO head, request, the
round-robin arbiter's two lowest-set-bit isolations, slot availability, then the one-hot
multiplexer into the AW slice, W queue and order FIFO); the realigner's stage 1 (above); the
buffer's SECDED encode on the write and decode on the read (a separate cycle after the RAM);
the W source multiplexer (5-to-1, 145 bits) from the decode register, through the prefetch
FIFO's pass-through multiplexer, into the W slice. One path leaves the unit
unregistered: ``src_ready_o`` depends on the burst buffer's write condition (plan FIFO head,
beat count compare, credit and ready FIFO room) through the realigner's two stage enables,
about a dozen gate levels before it reaches the dispatcher. A register slice at the source
input would cut it at the cost of one cycle.

Synthesis (README, "Measured results"; ``make synth-bus``, aclk 500 MHz, ASAP7 slow corner,
ports at 20 % of the period), worst setup slack with port delays (register to register):
write DMA (``bash syn/bus/run.sh hce_wdma <config>``, one of the runs of ``make synth-bus``)
at Secure-boot +864.5 ps (+864.5), 24,201 cells, 4,289 flops, 3,627 um2 with two macros; at
Datacenter-RoT +732.3 ps (+732.3), 86,379 cells, 14,836 flops, 15,155 um2 with twelve macros,
the worst path in both a source's buffer RAM macro through the SECDED decode into its
uncorrectable flag; hold +48.3 ps in both. Completion writer (not rerun with the write DMA's
last change) at Secure-boot
+1,002.0 ps (+1,386.4), 8,263 cells, 1,529 flops, 1,159 um2, and at Datacenter-RoT
+1,068.2 ps (+1,508.6), 2,499 cells, 427 flops, 349 um2.

Reset
-----

Control state (FIFO pointers, counters, slot table, FSM flags) is reset asynchronously by
``rst_ni``; data registers have enables and no reset. A reset under traffic empties every
FIFO and frees every slot at once: commands, beats and dones in flight are lost, and the
users of the unit (dispatcher, completion writer, queue manager) are reset by the same aclk
reset. The AXI4 rules require the subordinate side to be reset with the manager; if the
interconnect is not, a B response of a burst issued before the reset may arrive afterwards.
One that arrives while its slot is free is ignored; one that arrives after its slot has been
reused would be taken as the new burst's response. The integration guide's reset rule (both
sides reset together) avoids this.

Checkers
--------

``hce_wdma_chk`` (bound to every ``hce_wdma``; the grant strobes are connected from inside the
unit by the bind file):

* Valid held until ready, payload known and stable while stalled (``hce_hs_chk``) on every
  command, source and done port and on AW, W and B.
* Source beats packed: keep 1 to 8, 8 on every beat but the last; done names its own source
  and a write status; done only for a command taken and not yet done.
* AW: INCR, full width, beat-aligned, not locked, at most 16 beats, inside one 4 KiB page, ID
  in ``0x20 .. 0x20 + NumOutstanding - 1`` and not already in flight; B only for an ID in
  flight; at most ``NumOutstanding`` bursts in flight (AW handshake to B handshake).
* W: W burst n belongs to AW n, whichever comes first: with its AW accepted, ``WLAST`` on
  beat ``AWLEN`` and on no other (``a_wlast_beat``); a W burst that ends before its AW has
  its beat count compared with that AW's ``AWLEN`` at the AW handshake (``a_w_aw_order``) and
  at most 16 beats; no W burst begins more than two bursts ahead of its AW handshake, the AW
  register slice's depth (``a_w_lead``). ``hce_top_port_chk`` checks the same at the block's
  port (``a_wlast``, ``a_w_aw_order``, ``a_w_lead``).
* Done after every B: each granted burst carries its source and command number from the grant
  through the AW slice to its ID; at a source's done, no burst of that or an earlier command
  is between grant and B, and the command's last burst has been granted
  (``a_done_after_b``); a burst whose B timed out counts as answered (its ID stays in flight,
  quarantined, until the late B). The done status is a write status, ``ST_WR_TIMEOUT``
  included (``a_done_status``).
* Time-out start: each slot is followed from the later of its AW and WLAST handshakes (the ID
  of a WLAST from the AW order), counting ticks after it. A slot times out only with
  WR_LIMIT + 1 ticks after that start by the cycle before and no B of its burst
  (``a_wr_to_start``); a slot whose count is complete, with no B, no time-out yet and WR_LIMIT
  unchanged since its start, makes some slot time out in the next cycle, the pick taking one
  due slot per cycle (``a_wr_to_due``). Cover points ``c_wr_to_aw_late`` (an AW handshake that
  is the later one) and ``c_wr_to_rise`` (a time-out). Run in ``wr_timeout``, ``ras``
  (``HceRasTimeoutTest``), ``aw_wait`` and ``aw_wait_memory`` at Secure-boot, seed 1.
* Grant strobes one-hot; ``idle_o`` only with nothing in flight.

``hce_cpl_writer_chk``: in Datacenter-RoT one command per record, 16 bytes at the record's
address, source 0, in order, and two full source beats per record, last on the second only;
in Secure-boot per record a first command of 8 bytes at the address + 8, in record order, and
a second at the address, of 8 bytes or of 0 after a failed first, only after the first's
write done (``a_phase_after_rest``), one full last beat per command; a write done only for an
issued command; a done to the queue manager only after the record's last write done, with
the first failing status; at most ``PendDepth`` records pending.

The common cells inside (FIFOs, credit counters, arbiter, register slices) carry their own
bound checkers (``dv/assert/hce_common_bind.sv``).

Verification status
-------------------

The unit has no testbench of its own; it is exercised by the top-level tests (``dv/top``),
whose builds bind the unit's checkers (``hce_wdma_chk.sv``, ``hce_cpl_writer_chk.sv``) with
the rest of ``dv/assert/all.f``. Every case below passes in ``make test`` (seed 1, Secure-boot);
``make test-full`` has not been run on this design.

* ``memory``: ``HceWriteStressTest`` (write responses out of order, up to the outstanding
  limit in flight, latencies of thousands of cycles, outputs split into short bursts) and
  ``HceBufferOffsetsTest``.
* Write-channel order: ``aw_wait`` (``HceTrafficAwWaitsWTest``: ``AWREADY`` waits for
  ``WVALID``; ``HceTrafficWEarlyTest``: W bursts that begin before their AW) and
  ``aw_wait_memory`` (``HceWriteStressAwWaitsWTest``, ``HceBufferOffsetsWEarlyTest``); the
  bound checkers hold W bursts begun ahead of their AW to their limit of 2.
* Record atomicity: ``cpl_atomic`` (``HceCplAtomicTest``: records read at their phase flip,
  none torn; ``HceCplFailRecoverTest``: failed record writes recovered over more than three
  passes of a four-record ring).
* Response time-outs and record errors: ``wr_timeout`` (``HceWrTimeoutCountTest``,
  ``HceWrTimeoutLogTest``), ``control`` (``HceRecordErrorsTest``), ``ras`` (``HceRasAxiTest``,
  ``HceRasTimeoutTest``).
* ``basic``, ``traffic``, ``errors``, ``iso_ring`` and ``perf`` (``HceLatencyTest``).

Not covered: coverage, formal proofs of the unit's own control, and a measurement of the
completion writer's hold FIFO against the outstanding writes of Secure-boot.

Not built
---------

* The AXI_CPL event names the burst's AXI ID, not the completion slot that the RAS unit
  document gives, and no job (the queue manager's report of the failed record names it); the
  buffer (WRBUF) events carry no job identity (``job_valid`` = 0).
* Bursts are cut at 16-beat address blocks, not at 16 beats from the start: a command that
  starts inside a block gives a short first burst. Merging a short first burst with the next
  is not done.
* No write interleaving and no ``AWQOS`` priority: W bursts follow AW order, and arbitration
  is plain round robin per burst with no weight per source.
* The done credits limit each source to 4 commands whose last burst was granted and whose done
  was not taken.
* A stale B response after a reset of the block alone is not filtered by ID epoch (see
  "Reset").
* Latency is above the architecture specification's write allocation ("Latency and
  throughput"). The cycles that could still go: a bypass of the buffer RAM for a beat written
  in the cycle before its read (about 2: the RAM read and the decode register, which the
  SECDED protection and the RAS injection of the buffer would then have to cover on the
  bypass). The command FIFOs are passed through when empty, and so is the prefetch FIFO.
* The completion record is not prepared while its job's data is written: its command reaches
  source 0 only after the dispatcher has taken the data's done (see "Completion ordering").
  Preparing it earlier needs the dispatcher to offer the completion when the job's output
  command is issued (with the engine status), the queue manager and completion writer to pass
  it on tagged with the core whose done releases it, and source 0 to hold the buffered record
  out of arbitration until that core's done, patching the status on a write error; none of it
  is built.
