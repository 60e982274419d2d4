Read DMA microarchitecture (hce_rdma)
=====================================

The read DMA turns byte-range read commands of its clients into AXI4 INCR read bursts and
returns each client's bytes as a packed stream. It keeps many bursts in flight against
read-buffer credits, accepts read data of different IDs in any order, realigns byte-unaligned
sources and carries SLVERR, DECERR and uncorrectable read-buffer errors as poison with the data.
It runs on ``aclk`` (500 MHz in the reference flow).

Files: ``rtl/rdma/hce_rdma.sv`` (top: issue, AR and R registers, AXI credits, read buffer),
``hce_rdma_split.sv`` (one command splitter per client), ``hce_rdma_slots.sv`` (slot table),
``hce_rdma_resv.sv`` (slot reservation: live slots per client, spare count, issue permission),
``hce_rdma_timeout.sv`` (response time-out counters and quarantine), ``hce_rdma_jobs.sv`` (job and
first error beat per slot, the RAS events), ``hce_rdma_drain.sv`` (per-client slot order, buffer
read, rotation, poison) and ``hce_rdma_pack.sv`` (one packer and output FIFO per client). File
list ``rtl/rdma/rdma.f``; it needs ``rtl/pkg/hce_pkg.sv`` and the common cells first. Checker:
``dv/assert/hce_rdma_chk.sv``, bound by ``dv/assert/hce_rdma_bind.sv``.

Parameters
----------

==================  ==============  ===========  ==================================================
Parameter           Datacenter-RoT  Secure-boot  Meaning
==================  ==============  ===========  ==================================================
``DataWidth``       128             64           AXI data bits; a beat is ``DataWidth / 8`` bytes
``NumOutstanding``  16              2            AXI read bursts in flight (AXI credits)
``BufBytes``        4096            512          read buffer; 16 beats (one slot) per burst
``NumClients``      9               3            1 + 2 x cores (descriptor fetch, core lanes)
``ArProt``          010             010          ``ARPROT`` of every burst
==================  ==============  ===========  ==================================================

Derived: ``NumSlots = BufBytes / (16 x DataWidth / 8)``, 16 in Datacenter-RoT (16 x 256 bytes)
and 4 in Secure-boot (4 x 128 bytes). Elaboration stops with a message when ``DataWidth`` is not
64 or 128, ``NumOutstanding`` is not 1 to 16, ``BufBytes`` is not a multiple of one slot or
gives fewer slots than ``NumOutstanding`` or more than 16, ``NumClients`` is not 1 to 9, or there
are fewer slots than clients (the reservation below needs one slot per client).

Ports and handshakes
--------------------

``clk_i``, ``rst_ni``
  ``aclk`` and its synchronized active-low reset.

Commands, one port per client (``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``)
  Valid/ready; ``cmd_i`` is ``hce_pkg::rd_cmd_t``: a byte address of any alignment, a byte
  length (0 allowed), ``last``, which ends the client's job, and the job the bytes are for
  (``job_valid``, ``job``: queue and ``sq_index``; for the descriptor fetch, the first
  descriptor of the command), which names the job in the RAS events. The port index is the
  client (0 descriptor fetch, 1 + 2c + l core c lane l; core c's lane 1 client also carries the
  node stack refills of a tree job that holds the core, :doc:`seq`, "Spill and refill
  interfaces"); the ``client`` field is not used. A client
  may give several commands per job; their bytes are packed into one stream without gaps.
  A 0-byte command with ``last = 0`` is dropped; with ``last = 1`` it ends the job.

Output streams, one per client (``out_*``)
  ``out_valid_o``, ``out_ready_i``, ``out_data_o``, ``out_keep_o``, ``out_last_o``,
  ``out_poison_o``, ``out_status_o``, ``out_err_addr_o``. Valid/ready, payload stable while
  stalled. Bytes
  ``0 .. keep-1`` of ``out_data_o`` are valid, byte 0 in bits 7:0. Every beat but a job's last
  is full (``keep = DataWidth / 8``); the last beat has 1 to ``DataWidth / 8`` bytes, or 0 for a
  job of no bytes at all. ``out_poison_o`` marks a beat
  with at least one byte from a failed read; ``out_status_o`` then says why
  (``ST_RD_SLVERR``, ``ST_RD_DECERR``, ``ST_ECC_RDBUF``, ``ST_RD_TIMEOUT``), else it is
  ``ST_OK``; ``out_err_addr_o`` (``RD_ERR_ADDR_W`` bits) gives the failing address of those
  poisoned bytes as the RAS error word gives it: {slot, beat} of the buffer word for
  ``ST_ECC_RDBUF``, else the AXI ID. Streams are
  independent: one client's stalled output never stops another's.

AXI4 AR and R (``m_axi_ar*``, ``m_axi_r*``)
  As the integration guide describes: INCR bursts of 1 to 16 beats of full width, beat-aligned
  addresses, no burst across a 4 KiB boundary, ``ARID`` = slot number (0 to ``NumSlots - 1``),
  ``ARCACHE`` = 0010, ``ARPROT`` = ``ArProt``, ``ARLOCK``, ``ARQOS`` and ``ARREGION`` zero.
  ``ARVALID`` and the payload come from a register slice and are held until ``ARREADY``.
  ``RREADY`` is high from the first cycle after reset and never falls: every burst in flight owns
  a whole slot, so the buffer always has room for its beats. R beats of different IDs may
  arrive in any order and interleaved.

RAS (``ras_inj_wr_i``, ``ras_inj_wmask_i``, ``ras_inj_rd_i``, ``ras_inj_rmask_i``, ``ras_inj_done_o``, ``ras_buf_*``, ``ras_axi_*``)
  The RAS unit's INJ_RDBUF command: a codeword mask (``{RRESP, data}`` and the check bits) for
  the next R beat written into the buffer or the next beat drained from it; ``ras_inj_done_o``
  pulses with the masked access. ``ras_buf_valid_o``/``ras_buf_ev_o``: a registered event
  (``ras_event_t``, source RDBUF, class CORR or UNCORR, address ``{slot, beat}``) per drained
  word that was corrected or found uncorrectable. ``ras_axi_valid_o``/``ras_axi_ev_o``: one
  event per burst whose beats had an error response, at its RLAST, with the class of the first
  error beat (SLVERR or DECERR), source AXI_DESC for a burst of the descriptor fetch (client 0,
  from a per-slot client register written at issue) and AXI_RD otherwise, address the AXI ID.
  Both, and the time-out event below, name the job of the burst ("RAS events").

``idle_o``
  No command held, every slot and AXI credit free, nothing in the read pipeline or a packer.

Structure
---------

::

   cmd[c] ─► split[c] ──┐ burst requests            R ─► R register (s1) ─► slot table:
            (4-entry    │                                 write address {RID, beat count}
             FIFO,      │                                            │
             request    │                                            │
             slice)     ▼                                            │
                  issue arbiter (round-robin, ◄── slot credits,      ▼
                  slot reservation)               AXI credits   read buffer (SECDED RAM,
                        │                                       NumSlots x 16 beats,
            ┌───────────┼────────────┐                          {RRESP, data})
            ▼           ▼            ▼                                    │
        AR slice    slot table    order FIFO[c] ─► head slot[c]           │
        (ARID =     (allocate)    (issue order)        │                  │
         slot)                                         ▼                  │
                                         drain arbiter (round-robin) ─► buffer read
                                                       │                  │
                                         fill prediction, rotation amount (s1)
                                                       │                  ▼
                                         byte rotation, poison (s2) ◄─ decoded word
                                                       ▼
                                         beat register (s3) ─► pack[c] ─► out FIFO[c] ─► out[c]

Beside this path, the slot reservation (``hce_rdma_resv``) counts the live slots per client from
the issue grant and the drain's free strobe and gives the issue arbiter each client's permission;
the response time-outs (``hce_rdma_timeout``) and the slot jobs (``hce_rdma_jobs``) read the
issue, the AR handshake, the R register, the slot table and the buffer read, and drive the RAS
outputs and the slot table's time-out and quarantine inputs.

Pipeline and latency
--------------------

Command side, from a command handshake in cycle t:

=====  ===========================================================================================
Cycle  Work
=====  ===========================================================================================
t      command offered and taken; while the splitter's command FIFO is empty the command
       passes through it: its first burst is computed and taken into the splitter's request
       slice (the command is stored only if it needs more bursts or the slice is full)
t+1    burst request from the request slice: issue arbitration, slot allocation, AR into the
       AR register slice; the command's next burst is computed from the progress registers and
       taken into the request slice
t+2    ``ARVALID`` (AR register slice output)
=====  ===========================================================================================

A command that arrives behind another waits in the FIFO and is split from its head. The
request slice (``hce_reg_slice``, two entries) takes a burst in every cycle while its output
drains, so one client can issue a burst per cycle; the issue arbiter grants one burst per cycle
over all clients. After a burst that ends a 4 KiB page the next burst of the same command
follows two cycles after the previous one instead of one:
the page number of the progress register is incremented in a cycle of its own (one cycle per
4 KiB of a client's command, a 16-beat burst every 16 cycles being what the bus needs, so the
read rate does not change).

Data side, from an R handshake in cycle u:

=====  ===========================================================================================
Cycle  Work
=====  ===========================================================================================
u      R beat registered (``RREADY`` is a flop and always high)
u+1    written into the read buffer at {slot = RID, beat = beats received so far}
u+2    the beat's drain item is available; drain arbitration; buffer read issued (stage 0)
u+3    stage 1: RAM output decoded inside the RAM wrapper; rotation amount from the client's
       fill prediction
u+4    stage 2: decoded word from the wrapper's output register; byte rotation; poison, status
u+5    stage 3: rotated beat registered; packer merge; output FIFO write
u+6    ``out_valid_o``
=====  ===========================================================================================

Where the packer holds bytes to merge with the next beat (unaligned data with more bytes to
come), that beat leaves one item later. Each stage moves one beat per cycle, so one client alone
can drain one beat per cycle.

Command split
-------------

``hce_rdma_split`` holds four commands per client (``CmdDepth``: the two commands of each of
two jobs in a lane, so that a second two-command job behind a busy one never stops the
dispatcher's issue to other lanes) and cuts the head command into bursts. A burst
never crosses a window of ``16 x DataWidth / 8`` bytes (256 or 128 bytes); these windows divide
4 KiB, so no burst crosses a 4 KiB boundary (AMBA AXI and ACE Protocol Specification, section
A3.4.1). The first burst of a command starts at the beat that holds its first byte and runs to
the window's end or the command's end; every later burst starts on a window boundary and is 16
beats unless it is the command's last. For each burst the splitter gives the beat-aligned
address, ``ARLEN``, the first valid byte of beat 0, the valid bytes of the last beat, whether it
ends the command and whether it ends the job. The per-burst arithmetic uses only the window
offset (8 or 7 bits); the one 32-bit subtraction (bytes left) feeds only the progress registers.
The next burst's address is the window index inside the 4 KiB page plus one (4 or 5 bits); at
a page end the progress register keeps the page number, and in the next cycle, while the client
offers no burst, the page number (52 bits) is incremented from that register alone. No wide
carry chain starts at the FIFO head or at the client's command register.
A 0-byte ``last`` command gives one burst request without AXI traffic (a close) that takes a slot
so that the job's end passes through the client's slot order like any other burst.

Each burst request (beat address, ``ARLEN``, first byte, last-beat bytes, data, command end,
close and the command's job: 96 bits on the 128-bit bus, 95 on the 64-bit bus) is registered in
the splitter's
request slice before the issue stage sees it. The burst arithmetic from the FIFO head (or the
passed-through command) and the progress registers (the length's zero and window tests, the
end offset's carry chain, ``ARLEN``) ends in the slice's registers, and the issue arbiter, the
grant multiplexer, the slot table's burst description and the AR register slice start from
them; the slice's ready is a flop, so no path runs from the issue grant back into the FIFO or
the progress registers either. Cost: one cycle from a command to its first request, and two
slice entries per client (1,386 flops more in Datacenter-RoT, ``make synth-bus``).

Issue, credits and slots
------------------------

A burst request of client c is granted when the round-robin issue arbiter picks it and:

* the client may take a slot (reservation, below), and
* for an AXI burst (not a close), an AXI credit is free and the AR register slice has room.

The request terms come from registers (the splitter's request slice, the reservation and credit
counts, the AR slice's ready), so the request path is little more than the arbitration.

Slots
  Slot s owns read-buffer beats ``16s .. 16s + 15`` and AXI ID s. A granted burst takes the
  lowest free slot; one slot credit (``hce_credit_cnt``, ``NumSlots`` credits) is taken with
  it. The slot records ``ARLEN``, the first byte of beat 0, the bytes of the last beat, whether
  it ends a command or a job, and counts beats received and items drained. A slot is freed when
  its last item is drained, and its credit returns in the next cycle (below, "Reservation
  timing"); by then every beat of its burst has arrived (an item is drained only after its beat
  is written), so the burst's ``RLAST`` has been seen.

AXI credits
  ``NumOutstanding`` credits (``hce_credit_cnt``): one taken with each AR issued, one returned
  with each burst's ``RLAST`` beat. In Secure-boot the 4 slots let two bursts wait for the drain
  while two more are in flight.

ID reuse
  The ID of a burst is its slot, and a slot is reallocated only after its previous burst's last
  beat has been received and drained, so an ID is never reused while a burst with that ID is
  outstanding. A freed slot can be allocated in the next cycle; its new AR leaves one cycle later,
  after the buffer read of the old burst's last beat.

Reservation
  A client holds a slot from its issue until the drain takes the slot's last item (a live slot;
  the counts are kept in ``hce_rdma_resv``). A client that holds no live slot may take one
  whenever a slot is free; a client that holds live slots takes another only while more slots are
  free than there are clients holding none. A register ``spare_q`` keeps "free slots minus clients
  holding no live slot"; it starts at ``NumSlots - NumClients`` and moves by -2 to +1 per cycle (a
  returned credit raises it by one; a take by a client that holds live slots lowers it by one, and
  so does the end of a client's only live slot unless that client takes a slot in the same cycle).
  So every client can get a slot. Without this rule a client whose output is stalled could hold
  every slot while its consumer waits for another client's data (two lanes of one paired core,
  say), and neither would ever move: a deadlock between credits and slots. With it, a stalled
  client holds at most ``NumSlots - (NumClients - 1)`` slots and every other client progresses at
  least one burst at a time.
Reservation and quarantine
  A timed-out slot ("Response time-outs" below) drains its missing beats as fill items like any
  live slot. Once drained, a slot that is still quarantined is no longer held by its client: that
  client holds no live slot if it has no other, and takes a slot as any client holding none does.
  The slot is out of the pool until its late ``RLAST`` returns its credit. With up to
  ``NumSlots - NumClients`` slots quarantined (the RAS unit's quarantine room) the pool keeps at
  least one slot per client. When a slot leaves the pool while ``spare_q`` is zero (the
  other clients hold every extra slot), ``spare_q`` falls below zero, by at most the slots
  out of the pool: fewer slots may then be free than clients holding none, and such a client
  waits for a slot to drain. While it is below zero, no client that holds a live slot takes
  another, so each slot freed goes to a client holding none (round-robin between them) until the
  extra slots have drained. The extra slots that stay full are those of a lane whose core waits
  for the other lane's data; the descriptor fetch's stream is always taken and a lane's stream
  waits only for its own core, so the slots freed reach the lane that the stalled one waits for.
Reservation timing
  The slot table's free comes late in its cycle (after the drain's arbiter, the last-item and
  quarantine selects), so it is registered before it moves a count: the slot's busy flag clears
  in the cycle of its last drain, and in the next cycle the slot table's registered free returns
  the slot's credit (``free_o``). In that same next cycle ``end_client_q``, the drain's
  one-hot free strobe registered (the client whose slot the drain ended, quarantined or not),
  lowers that client's count. A live slot's credit and its client's count move in the same
  cycle, so ``spare_q`` equals the free credits minus the clients holding no live slot in
  every cycle. Cost: a freed slot counts as a free credit one cycle later than it is drained (it
  may still be allocated in the next cycle when another credit is free).

Reorder by ID
-------------

R beats are written into their slot at the next beat position of that slot: the write address
is {RID, beats received}. Beats of different IDs may come in any order and interleaved; beats of
one ID come in order (AXI4). Each client keeps its slots in issue order: a FIFO of slot numbers,
then a register slice whose output register holds the client's head slot. The drain takes items
only from each client's head slot, in beat order, and pops the head at the slot's last item, so
each client sees its bytes in command order whatever order the memory answered in. The order
FIFO holds ``NumSlots`` entries, enough for every slot.

Drain
-----

A slot offers one item at a time: a data beat once it has arrived, and after the last beat of a
burst that ends a job (or for a close), one flush item. A client requests the drain when its head
slot's item is available and its packer has room: output FIFO level plus the client's items in
stages 1 to 3 below ``OutDepth`` (4 in Datacenter-RoT, 5 in Secure-boot; "Sizing" below).
An item counts against the room from its grant until its beat leaves the output FIFO, at
least four cycles at one beat per cycle: five entries keep a stream at one beat per cycle,
four let four items go back to back and then four in every five cycles. The head slot's item flags are selected per client before the
arbiter, so the pop and free strobes after the grant are one-hot AND-OR terms. The clients share
the buffer's single read port by round-robin.

Realignment
-----------

Each item carries ``lo``, the first valid byte in its beat (the command's first byte offset for
beat 0 of a command's first burst, else 0), and its byte count. The packer keeps ``fill`` bytes
of a partial output beat. Byte ``lo`` of the item must land at byte ``fill`` of the output, so
output byte j takes input byte ``(j + lo - fill) mod DataWidth / 8``.

The rotation and the packer's merge are in different cycles. The drain keeps, per client, a
prediction of the packer's ``fill`` modulo the beat size: it advances by each data item's byte
count in stage 1 and returns to 0 after a job's last data beat and after a flush item, exactly as
the packer's ``fill`` does. Items of one client pass stage 1 in the order they reach the packer,
so stage 1 computes the rotation amount ``lo - fill`` (4 or 3 bits) and registers it. Stage 2
rotates the registered RAM word by that registered amount (a byte multiplexer of ``log2`` beat
bytes levels); stage 3 registers the result. The packer then only merges: bytes below ``fill``
from its hold register, the rest from the rotated beat (a per-byte 2:1 multiplexer selected by a
compare of a register with a constant), and writes its output FIFO.

Packing rules (``hce_rdma_pack``):

* held plus new bytes of at least one beat: a full beat goes out; bytes past it stay held;
* a full beat that ends a command but not the job is held, so that a following 0-byte last
  command marks it last instead of adding an empty beat;
* the data beat that ends a job goes out with ``last`` if its bytes fit in one beat; otherwise
  the full beat goes out and the flush item sends the rest with ``last``;
* a flush item after a closed job sends nothing; one that finds the job open (a 0-byte last
  command) sends the held bytes, possibly none, with ``last``.

Poison
------

The read buffer stores ``RRESP`` with each beat, under the same SECDED code as the data. In stage
2 a data item is poisoned when the buffer word is uncorrectable (``ST_ECC_RDBUF``), else when the
stored ``RRESP`` is DECERR (``ST_RD_DECERR``) or SLVERR (``ST_RD_SLVERR``). The poison flag and
status travel with the bytes: an output beat is poisoned when any of its bytes is, and bytes held
across beats keep their poison and status. A beat's status is taken from the bytes that poison
it (the held bytes' first, else the new item's), so a beat with no poisoned byte is ``ST_OK``:
a full beat held at a command end and sent at the next data item holds none of that item's
bytes, whatever its status. The job's stream always runs to its last beat, so the
consumer sees the whole length and ends the job with the status. A burst with an error response
still returns all its beats, so slots and credits are freed as usual; the read DMA never hangs on
an error. Corrected words give a CORR event and the data is used.

RAS events
----------

``hce_rdma_jobs`` keeps for each slot the job of its burst (``job_valid``, queue, ``sq_index``: 20
bits), written at issue from the burst request, which carries its command's job from the
splitter's command FIFO through its request slice. The read buffer event (RDBUF, at the decoded
word), the AXI event (AXI_DESC or AXI_RD, at the burst's RLAST) and the time-out event (at the
time-out) name that job: ``job_valid``, ``queue`` in the error word and ``sq_index`` in the event.
The read buffer event takes the job with the buffer read (stage 0) and carries it two cycles to
the decoded word, since the slot may be freed by that read and taken by a new burst before the
word is decoded. The descriptor fetch reads consecutive 64-byte ring entries in one command, so
its events name the descriptor that holds the failing beat: the command names its first
descriptor, the splitter gives each burst the descriptor it starts in (the command's plus the
burst's 64-byte offset in the command, from registers: the page offset of the progress register
minus the command's), and the event adds the beat's descriptors into the burst: the first error
beat's for an AXI error (its beat index is kept per slot), the first missing beat's for a time-out
(the slot's received count, which a timed-out slot no longer moves), the word's beat for RDBUF. A
descriptor fetch command is below 4 KiB (at most the prefetch depth of descriptors), so the page
offset is the command offset.

Each poisoned item also carries its failing address (``RD_ERR_ADDR_W`` = 8 bits) from stage 2
to the packer, which keeps the address of the first poisoned bytes of each output beat with
its status (the held bytes' first); ``out_err_addr_o`` gives it. The engine bridge keeps the
first poisoned beat's address of each job's stream with its read status, and the dispatcher's
retire path puts it into the completion record's detail (:doc:`ras`, "Job identity"). The
queue manager does not use it: a descriptor read error's detail has address 0.

Cost: the job in each command FIFO entry (4 per client) and request slice entry (2 per client),
the job per slot, the time-out and read buffer event registers, and the failing address
through stages 2 and 3, the hold register and the output FIFO of each packer. ``make
synth-bus``: Datacenter-RoT 16,942 flops and 15,163 um2 against 15,024 and 13,687 without them
(+1,918 flops, about 1,080 of them in the command FIFOs and request slices, 320 in the slots,
360 in the packers); Secure-boot 5,009 flops against 4,301.

Bandwidth for the 75% target
----------------------------

The specification's limit: four concurrent 4 KiB jobs with a 100-cycle memory latency keep read
data valid on at least 75% of ``aclk`` cycles (Datacenter-RoT, 16 bytes per beat).

* Bytes in flight to cover the latency: 100 cycles x 16 bytes = 1,600 bytes, 6.25 bursts of 256
  bytes, plus about 3 cycles of issue and AR register, 7 bursts.
* A slot is held from allocation through the latency, its 16 beats and the drain of its last
  beat: about 2 + 100 + 16 + 3 = 121 cycles, so one beat per cycle needs 121 / 16 = 7.6 slots
  busy. With four active clients the reservation keeps 5 slots for the five idle clients and
  leaves 11 to the four active ones (8 to a single active client): above 7.6. AXI credits
  (16) are not the limit.
* Issue: one burst per cycle at most, one every 16 cycles needed.
* R channel and read buffer: one beat written and one beat read per cycle (two-port RAM);
  the drain is one beat per cycle over all clients, which equals the bus rate.
* Total: 4 x 4,096 bytes = 1,024 beats; ideally 1,024 cycles after a start-up of about 103
  cycles, 91% of the cycles from the first command to the last beat; at least 75% is met as long
  as the consumers take 12 bytes per cycle in total (the architecture's cycle budgets give
  15.5 bytes per cycle for four SHAKE256 cores).

Sizing
------

What each storage structure of more than about 256 flops must cover, from the specification's
figures, and the depth that follows (``make synth-bus`` measures the result, README's
measured results):

* Read buffer (``BufBytes``: 4 KiB, 16 slots, in Datacenter-RoT; 512 bytes, 4 slots, in
  Secure-boot): 16 beats per outstanding burst (16 or 2 outstanding reads); in Datacenter-RoT
  the 100-cycle memory of the bandwidth target needs about 7.6 slots busy ("Bandwidth for the
  75% target" above). Already in the macros (``fakeregfile`` tiles) in both configurations.
* Output FIFO per client (``OutDepth`` entries of a beat, its byte count, last, poison, status
  and failing address: 149 bits in Datacenter-RoT, 85 in Secure-boot; nine clients in
  Datacenter-RoT, three in Secure-boot): the drain cannot stall, so it grants an item only
  against room, and an item holds its room four cycles. A consumer needs at most a fraction of a beat per cycle
  for bandwidth: four SHAKE256 cores take 15.5 bytes per cycle together at the architecture's
  cycle budgets, about a quarter of a 128-bit beat each, and the bus gives one beat per cycle
  to all clients. What needs one beat per cycle for a single client is the specification's
  64-byte latency (320 ``aclk`` cycles, Datacenter-RoT, 320 measured): the descriptor fetch and
  the job's data read are 64 bytes each, and each must drain without a lost cycle. ``N``
  entries let ``N`` items go back to back, so the depth is the beats of a 64-byte read, capped
  at the five entries that keep one beat per cycle for good: 4 on the 128-bit bus (5 before,
  about 1,270 flops less over nine clients), 5 on the 64-bit bus (8 beats). Longer streams at
  Datacenter-RoT drain at 4 beats in 5 cycles per client, above every consumer's rate.
* Per-client slot order FIFO (``NumSlots`` slot numbers, under 256 flops).
* Command FIFO per client (commands of 117 bits with their job, in ``hce_rdma_split``): a core
  lane client takes every command of the dispatcher's two jobs per lane of two commands each,
  4 entries (468 flops), so that the dispatcher's shared issue stage never waits on a lane busy
  with a long read. The descriptor fetch (client 0) sends one command of 1 to 4 descriptors
  (64 to 256 bytes, at least one burst) at a time from the queue manager's command register,
  and its commands wait only for AXI credits: with ``NumOutstanding`` bursts in flight at most,
  a command queued behind ``NumOutstanding`` others waits a read round trip (20 cycles and
  more), in which the queue manager's register refills the FIFO many times over, so
  ``NumOutstanding`` entries (2 to 4) lose no burst: 4 in Datacenter-RoT, 2 in Secure-boot.
  ``make synth-bus`` at Secure-boot, 4 and 2 entries for client 0: 5,009 and 4,772 flops,
  4,445.4 and 4,323.1 um2; setup +388.0 and +530.8 ps, register to register +683.8 and
  +791.7 ps, hold +48.3 and +48.4 ps. Run with it, with the write DMA's Secure-boot sizing
  (write DMA document, "Sizing"): the top-level groups memory, basic, errors, rd_quar,
  rdma_status, aw_wait, halt and the RAS groups at Secure-boot seed 1, every case passed but
  the expected failure of ``ras-detail-log``, the halt bound unchanged (0 / 3 / 10).
* The packer's hold register (one beat per client) is in ``hce_rdma_pack`` and follows from the
  packing, not from bandwidth.

Timing
------

The paths that set ``aclk`` (2.0 ns) and how they are cut:

* Command intake and split: the burst arithmetic runs from the splitter's FIFO head (or the
  client's command register while the FIFO is empty and passes it through) and progress
  registers into the splitter's request slice: the length tests, the end offset on 8-bit window
  offsets and ``ARLEN``; the window increment is 4 bits and the page increment has a cycle of
  its own (above). Cost: one cycle without a request of that client per 4 KiB page crossed;
  the pass-through saves one cycle per command and the request slice costs one.
* Issue: request terms come from registers (the request slices, reservation and credit flags,
  the AR slice's ready); the 9-way round-robin arbiter, an AND-OR multiplexer of the granted
  burst into the AR register slice and the slot table's burst description, and the slot
  allocation enables.
* Drain: per-slot item flags are compares of registers (no adder); a 16:1 selection by the
  registered head slot, the 9-way arbiter, and one-hot AND-OR terms to the buffer read address,
  the slot counters and the order FIFO pop.
* Reservation and slot credits: the slot free (at the end of the drain path) is registered in
  the slot table before the credit counter, and the drain's free strobe is registered before
  the held and spare counts (above, "Reservation timing"), so that the slot pointers, the drain
  arbiter, the free and the counts are not one path; the spare count's next value is one of
  four computed from its register, selected by the issue grant. Cost: a slot's credit returns
  one cycle later.
* Realignment: split over three registers as above (rotation amount, rotated beat, merged beat).
* SECDED: the RAM wrapper registers the RAM output and registers the decoded word (read latency
  2); the decode has a cycle of its own.
* R input: registered before the buffer write; ``RREADY`` is a flop.

The figures of the whole-block synthesis (``make synth``) are in the README and in
:doc:`integration`; the read DMA alone is synthesized and timed in both configurations by
``make synth-bus`` (ports at 20 % of the period), its figures in the README.

Ordering and hazards
--------------------

* A client's bytes leave in command order; clients are independent.
* An R beat is written at u+1 and its item is available at u+2, after the write: a read never
  meets its own write in the RAM.
* A freed slot's buffer beats are not overwritten before they are read: the last item's read is
  issued in the cycle of the free, and the new burst's first beat arrives at least three cycles
  later.
* Beats with an ID that has no slot, or past the burst's length, are not written (and are
  assertion failures).
* Reset under traffic: every control register is reset; ``RREADY`` is low during reset. AXI has
  no way to cancel a burst, so R beats of bursts issued before the reset can still arrive after
  it. They are dropped while their ID has no slot, but if a new burst has taken that ID by then,
  they would be taken as its data. The interconnect must therefore be drained or reset together
  with the block.

Assertions
----------

``hce_rdma_chk`` (bound to every ``hce_rdma``) checks, as concurrent assertions:

* handshakes (``hce_hs_chk``): AR, R, every client's command and output stream (valid held until
  ready, payload stable and known);
* burst rules: INCR, full-width size, beat-aligned address, ``ARLEN`` at most 15, no 4 KiB
  crossing, ``ARID`` a slot number, at most ``NumOutstanding`` bursts in flight, no ID reused
  while in flight, every R beat for an ID in flight, ``RLAST`` exactly on the burst's last beat,
  ``RREADY`` high out of reset (the in-flight model uses the ports only);
* credits: slot and AXI credits within 0 to their maximum, slot credits plus busy slots (plus a
  slot whose credit returns in that cycle) equal ``NumSlots``, AXI credits plus bursts in flight
  at most ``NumOutstanding``, a burst issued only with a slot credit into a free slot and an AR
  only with an AXI credit, a slot freed only when busy;
* reservation: live slots held per client equal the slot table's busy slots that do not wait
  for a quarantine (plus the ends not yet counted); the spare register equals the free slots
  minus the clients holding no live slot, and is below zero by no more than the slots waiting
  for a quarantine (plus a credit returning in that cycle); a client holding a live slot takes
  another only while the spare register is above zero; a client holding no live slot may take a
  slot whenever one is free; an end is one-hot and of a client that holds a live slot; a cover
  point of a client holding none taking a slot while a drained slot waits for its quarantine;
* one-hot selects: issue grant, drain grant, free strobe (and the free strobe is the granted
  client's);
* the drain's room count (items in flight plus FIFO level at most ``OutDepth``), no write to a
  full order or output FIFO;
* streams: full beats before a job's last, keep within the beat, poison and status agree, a last
  beat only for a job whose last command was taken;
* RAS pulses exclusive; ``idle_o`` only with nothing in flight, no slot busy and no output beat.

The common cells carry their own checkers (FIFOs, register slices, credit counters, arbiters,
SECDED RAM).

What was run
------------

With the slot reservation (``hce_rdma_resv``) and the slot jobs and RAS events
(``hce_rdma_jobs``) in modules of their own: Yosys ``equiv_make``, ``equiv_simple`` and
``equiv_induct`` on the flattened ``hce_rdma`` against the version before the split, at the
Datacenter-RoT and Secure-boot parameters, with the two-port RAM (``hce_ram_2p``) cut out as
ports and the asynchronous resets made synchronous in both, proved every output, register and
RAM port equal (940 and 319 register cells on each side). Every checker bound, the top-level
groups rd_quar, ras, indep_ras_axi, memory and basic at Secure-boot and rd_quar and basic at
Datacenter-RoT, seed 1: all 25 cases passed. Verilator and slang lint, the format check and
``make elab`` in both configurations. ``make synth-bus`` of the read DMA, the version before the
split in brackets (same flow, same day): Datacenter-RoT setup +266.4 ps (+230.8), register to
register +438.8 ps (+297.3), 16,942 flops (16,942); Secure-boot +388.0 ps (+540.8), +683.8 ps
(+779.4), 5,009 flops (5,009). In all four runs the worst path runs from the slot table through
the drain's buffer read to ``ras_inj_done_o``, outside the modules moved.

With the job identity and the failing address: the top-level groups ras, indep_ras and
indep_ras_axi in both configurations at seeds 1, 2 and 3, every checker bound, with the tests
expecting what :doc:`ras` ("Job identity") gives: the job in every AXI_DESC, AXI_RD and RDBUF
log record, the failing burst's AXI ID (the ID that the memory model saw on the bus) in the log
record and in a data read's detail, address 0 in a descriptor read's detail (indep_ras_axi
also with the fetch taking AXI ID 1 while another burst holds ID 0). Every case of ras and
indep_ras_axi passes; indep_ras's RDBUF, ERRLOG, PREFETCH and KEY cases pass and its WRBUF
two-bit case fails (README's known issue ``ras-detail-log``). Verilator and slang lint and the
format check (``make lint-verilator lint-slang lint-format``), ``make elab`` and ``make
synth-bus`` of the read DMA in both configurations (Datacenter-RoT setup +348.9 ps, register
to register +589.5 ps; Secure-boot +491.0 ps, +828.8 ps).

With the reservation counting live slots and the quarantine room capped by the AXI credits,
every checker of ``dv/assert/all.f`` bound: the top-level groups ras and wr_timeout in both
configurations at seed 1 passed (ras's HceRasSummaryTest is an expected failure of the README's
known issues), and grp_indep_ras_axi failed as its known issue says; a development reproduction
(not part of the suite) of one quarantined burst at Secure-boot (RD_LIMIT 40 ticks of 16 cycles,
jobs of 3,000 and 2,000 bytes on the other queue behind it) and of seven quarantined bursts of
one lane at Datacenter-RoT (jobs on two lanes and on two other queues behind them): on the
earlier counting both hung (no record for 60,000 cycles), with this one the jobs finished in
about 5,400 cycles and the quarantine ended with the late responses; Verilator and slang lint,
the format check, ``make elab`` and ``make synth-bus`` of the read DMA in both configurations
(Datacenter-RoT setup +278.9 ps, 15,024 flops; Secure-boot +558.5 ps, 4,301 flops).

With the splitters' request slices, every checker of ``dv/assert/all.f`` bound: the top-level
groups perf, pair_perf, basic, traffic, memory, boundary, rdma_status and errors at
Datacenter-RoT seed 1, and basic, boundary, memory and rdma_status at Secure-boot seed 1, all
passed (64-byte latency 320 ``aclk`` cycles against the limit of 320; read data valid 87.6 %);
pair_perf also at seeds 2 and 3; ``make lint`` and ``make elab``; ``make synth-bus`` of the read
DMA at Datacenter-RoT only (README's measured results). The other groups, the Secure-boot
synthesis of the read DMA and the whole-block synthesis were not run with them.

On an earlier version, with every checker of ``dv/assert/all.f`` bound: every top-level group
of ``make test`` in both configurations on seeds 1, 2 and 3 (the expected failures are the
README's known issues), and the whole-block synthesis of both configurations (``make synth``:
aclk worst setup slack +81 ps in Datacenter-RoT, +397 ps in Secure-boot).
On the earlier version the whole-block synthesis of Datacenter-RoT had the splitter's window
increment on the FIFO head at -480 ps.

On earlier versions:

* Lint: Verilator ``-Wall`` and slang (``lint/slang.flags``) on ``hce_rdma`` alone at
  ``DataWidth`` 128 and 64, ``NumOutstanding`` 16 and 2, with 9, 3 and 1 clients, and on
  ``hce_top`` in both configurations (``make lint-verilator lint-slang``): clean.
* Yosys ``read_slang`` with ``lint/elab_check.ys`` on ``hce_rdma`` alone in both
  configurations: no latch, combinational loop, undriven or multiply driven net.
* The top-level tests run the read DMA in both configurations; their memory model answers
  bursts of different IDs out of order. The top-level read bandwidth test (four 4 KiB SHAKE256
  jobs, 100-cycle memory, Datacenter-RoT) measured read data valid on 89.3% of the cycles of its
  window (limit 75%). The top-level groups basic, errors, traffic and reset were also run with
  this unit's checker bound, in both configurations, without an assertion failure.
* A development harness of the read DMA alone (not part of the project's test suite; its
  memory returns the bursts of different IDs out of order and interleaved, with random latency)
  was run with the checker bound, at Datacenter-RoT and Secure-boot parameters: random
  multi-command jobs of 0 to 700 bytes at random alignment on every client with random output
  backpressure; SLVERR and DECERR ranges (poison and status checked per job); one client's output
  stalled for 4,000 cycles while it holds slots (every other client finished within about 1,200
  cycles; on a copy with the reservation removed they finished only after the stall ended);
  four 4 KiB jobs on four clients with a 100-cycle memory latency and outputs always ready: R
  beats on 1,028 of the 1,212 cycles from the first command to the last beat (84.8%; 82.9% with
  each output ready on 30% of cycles).
  In Secure-boot (two bursts in flight, 64-bit) the same one-job test gives 25%; the 75% limit is
  the specification's for Datacenter-RoT only.

Response time-outs
------------------

As the RAS unit microarchitecture specifies ("Response time-outs", "Quarantine"), in
``hce_rdma_timeout``:

* Each slot has an 8-bit counter of the RAS unit's time-out tick (``ras_to_tick_i``, one every
  2^PRESCALE aclk cycles), cleared at the burst's AR handshake and at each of its R beats (the
  registered R stage), counting while the burst's RLAST is not in. At ``ras_rd_limit_i`` (1 to
  255; 0 disables) the slot times out, the lowest due slot in a cycle.
* A timed-out slot's beats not received become fill items in the slot table: the drain reads
  no buffer word for them and delivers them poisoned with ``ST_RD_TIMEOUT``, so the client's
  stream runs to its end as for an error response. Late beats of the burst are not written.
* The slot stays allocated with its buffer area, AXI ID and AXI credit until the late RLAST
  arrives (quarantine); then it is freed in the next cycle without a drain free (one free per
  cycle, for the slot credit counter). Once its items are drained, the reservation no longer
  counts the quarantined slot as held by its client but as out of the pool, so that client can
  take another slot ("Reservation and quarantine" above).
* One RAS event per time-out (AXI_DESC or AXI_RD, class TIMEOUT, the AXI ID, the burst's job:
  "RAS events" above); the late RLAST
  reports no AXI error. ``ras_rd_quar_o`` gives TIMEOUT_STATUS.RD_QUAR. The quarantine room is
  ``NumSlots - NumClients`` slots (7 in Datacenter-RoT, 1 in Secure-boot), and at most
  ``NumOutstanding - 1`` so that an AXI credit is left (no shipped configuration is limited by
  that); a time-out that finds the room used up gives ``ras_stuck_o`` (AXI_STUCK) and is
  quarantined anyway.
* While a slot is quarantined ``idle_o`` is 0 (a burst is on the bus).

Not built
---------

* No testbench of the read DMA alone is in the project; the development harness above is not
  part of it. The top-level tests bind this unit's checker with every other one.
* The descriptor fetch's failing address is not carried to the completion record (the queue
  manager's detail of a descriptor read error has address 0; the log record has it).
* No QoS or priority between clients beyond round-robin; no early ``RREADY`` throttling.
* The read DMA does not defend against R beats of bursts issued before a reset (see above).
