Common cells (rtl/common)
=========================

The common cells are the only place where the design builds a RAM, a clock gate, a
synchronizer or a clock or reset crossing, and they hold the small reusable blocks (FIFOs,
arbiters, credit counter, register slice, SECDED code) that every unit uses. File list
``rtl/common/common.f``, in dependency order; it needs ``rtl/pkg/hce_pkg.sv`` first (for
``secded_check_bits`` and ``clog2_min1``). Checkers: ``dv/assert/hce_hs_chk.sv``,
``hce_fifo_chk.sv``, ``hce_order_chk.sv``, ``hce_credit_chk.sv``, ``hce_onehot_chk.sv`` and
``hce_arb_chk.sv``, bound to the cells by ``dv/assert/hce_common_bind.sv`` (list
``dv/assert/assert.f``).

Conventions for every cell: active-low asynchronous reset ``rst_ni`` (one per clock domain),
control state reset, datapath and storage registers without reset and with explicit enables,
parameters checked at elaboration with a message that names the fault. A valid/ready handshake
moves a word on a rising edge where valid and ready are both high; valid, once high, stays high
and the payload stays stable until the word moves (checked by ``hce_hs_chk`` on every
handshake port of the cells).

Technology wrappers
-------------------

RAMs, clock gates and synchronizers are used only through these cells, so that a port to
another technology changes only ``rtl/common``:

* ``hce_ram_1p`` and ``hce_ram_2p`` hold a behavioural array in simulation and for arrays of at
  most 4,096 bits (the flow's ``SYNTH_MEMORY_MAX_BITS``). When the synthesis flow defines
  ``HCE_ASAP7_MACROS``, an array of more than 4,096 bits is built from ASAP7 macros by
  ``hce_ram_1p_tiles`` (single-port ``fakeram7_*`` macros, through ``hce_ram_1p_macro``) or
  ``hce_ram_2p_tiles`` (1R1W ``fakeregfile_*`` macros, through ``hce_ram_2p_macro``). The tiling
  picks at elaboration the one macro size with the least area, counting an allowance per tile
  for halo and pin access, tiles in depth (upper address bits select the row) and in width
  (the last column padded), and keeps the wrapper's read timing (see each RAM below).
* ``hce_clk_gate`` is a latch-based gate in simulation and the ASAP7 ``ICGx1_ASAP7_75t_R`` cell
  under ``HCE_ASAP7_MACROS``.
* ``hce_sync_2ff``, ``hce_pulse_sync``, ``hce_cdc_hold``, ``hce_rst_sync`` and
  ``hce_fifo_async`` carry every clock and reset crossing; no other module samples a signal of
  another domain.

The macro and tile variants are simulated on behavioural models of the macros in
``dv/macros`` (the platform's Verilog models of the macros are not usable as simulation
models). ``hce_fakeram_model`` (single port, no write mask: ``clk``, ``ce_in``, ``we_in``,
``addr_in``, ``wd_in``, ``rd_out``) and ``hce_fakeregfile_model`` (1R1W with a bit mask:
``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``, ``rclk``, ``ren_in``,
``raddr_in``, ``rdata_out``) are written from the macros' LEF and Liberty pin lists; one thin
module per macro named in the wrappers' tables (``fakeram7_64x21`` ... ``fakeregfile_128x64``)
sets depth and width, generated with the widths read from each macro's LEF by
``dv/macros/gen_macro_models.py`` (file list ``dv/macros/macros.f``). Behaviour the macro
views leave open is driven as X so that a wrapper relying on it fails: ``rd_out`` on a write
cycle, the written bits of a read of the word written at the same edge, and any address past
the last word. The common-cell RAM tests run the macro variant with ``HCE_ASAP7_MACROS`` on
these models (see "Verification").

hce_ram_1p: single-port synchronous RAM
---------------------------------------

Function
  One read or one write per cycle at ``addr_i`` while ``req_i`` is high; ``we_i`` selects a
  write of ``wdata_i``.
Parameters
  ``Depth`` (words, at least 2), ``Width`` (bits per word, at least 1); derived ``AddrW``.
Ports
  ``clk_i``; ``req_i``, ``we_i``, ``addr_i``, ``wdata_i``; ``rdata_o``. No reset.
Latency
  ``rdata_o`` holds the addressed word from the cycle after a read (``req_i`` and not
  ``we_i``) and keeps it until the next read; a write or an idle cycle does not change it.
  A read returns the data of the last write to that address, including a write in the cycle
  just before.
Handshakes
  None. An address at or above ``Depth`` is not allowed; contents are undefined until written.

hce_ram_2p: two-port (1R1W) synchronous RAM
-------------------------------------------

Function
  A write (``wr_en_i``, ``wr_addr_i``, ``wr_data_i``) and a read (``rd_en_i``, ``rd_addr_i``)
  in the same cycle, one clock.
Parameters
  ``Depth`` (at least 2), ``Width`` (at least 1); derived ``AddrW``.
Ports
  ``clk_i``; write port; read port with ``rd_data_o``. No reset.
Latency
  ``rd_data_o`` the cycle after ``rd_en_i``, held until the next read. A read of the address
  written in the same cycle returns the old word; a read in the next cycle returns the new one.
  The tiled variant delays each write one cycle in a write buffer and forwards the buffered
  word to a read of its address, because the macro's result for a read and a write of one
  address on one edge is not specified; the timing seen at the ports is the same.
Handshakes
  None; addresses below ``Depth`` only; contents undefined until written.

hce_secded_pkg, hce_secded_enc, hce_secded_dec: SECDED code
-----------------------------------------------------------

Function
  A Hsiao single-error-correcting, double-error-detecting code for any data width. The check
  width R is ``hce_pkg::secded_check_bits(DataWidth)``, the smallest R with
  2^(R-1) >= DataWidth + R (7 for 27 to 57 data bits, 8 for 58 to 120, 9 for 121 to 247). Data column
  i of the parity-check matrix is the i-th odd-weight vector of weight three or more over the
  check bits, in order of weight and then value; check bit j has the unit column. The
  codeword is ``{check, data}`` with the check bits of a fixed mask inverted
  (``hce_secded_pkg::inv_mask``, the lowest-weight mask found at elaboration), so that neither
  the all-zero nor the all-one word is a codeword: a RAM that reads back all zeros or all ones
  reports an uncorrectable error. Elaboration fails where no such mask exists.
Decoder
  Syndrome zero: clean. Syndrome equal to a data column: that data bit is flipped back and
  ``err_corr_o`` is set. Syndrome of weight one: an error in a check bit, data unchanged,
  ``err_corr_o`` set. Any other non-zero syndrome (every double-bit error, the all-zero and the
  all-one word): ``err_uncorr_o`` set and the data is not usable.
Parameters
  ``DataWidth`` (1 to ``hce_secded_pkg::MaxDataW`` = 1024); derived ``CheckW``, ``CodeW``.
Ports
  Encoder ``data_i`` to ``code_o``; decoder ``code_i`` to ``data_o``, ``err_corr_o``,
  ``err_uncorr_o``.
Latency
  Combinational. Handshakes: none.

The design uses the code at 64 and 128 bits (descriptor prefetch buffer banks), 66 and 130
(read buffer: data and a 2-bit response) and 72 and 144 (write buffer: data and byte strobes),
for the two AXI data widths.

hce_secded_ram: SECDED RAM with error injection
-----------------------------------------------

Function
  ``DataWidth``-bit words stored with their check bits in ``hce_ram_2p`` (``TwoPort`` = 1) or
  ``hce_ram_1p`` (``TwoPort`` = 0: one port, a write has it; a read in the same cycle is not
  allowed and is flagged by the bound checker). Reads are decoded and registered with their
  status and address.
Error injection
  Codeword-wide masks (data bits first, then the check bits). While ``inj_wr_i`` is high a
  write stores its codeword XOR ``inj_wmask_i`` (the error stays until the word is rewritten);
  while ``inj_rd_i`` is high a read taken in that cycle decodes the stored codeword XOR
  ``inj_rmask_i`` (the mask is registered with the read and applied at the RAM output, before
  the decoder; the RAM keeps the right word). ``inj_wdone_o`` and ``inj_rdone_o`` pulse in the
  cycle a masked write or read is taken, so an injector that holds its mask from arm to done
  (the RAS unit's ``hce_ras_inj``) injects exactly one access. One flipped bit reads back
  corrected (``rd_corr_o``), two uncorrectable (``rd_uncorr_o``), as the code guarantees.
Parameters
  ``Depth`` (at least 2), ``DataWidth``, ``TwoPort``; derived ``AddrW``.
Ports
  ``clk_i``, ``rst_ni``; write port ``wr_en_i``, ``wr_addr_i``, ``wr_data_i``; read request
  ``rd_en_i``, ``rd_addr_i``; response ``rd_valid_o``, ``rd_data_o``, ``rd_corr_o``,
  ``rd_uncorr_o``, ``err_addr_o`` (the address of this response, so the failing address with
  either flag); ``inj_wr_i``, ``inj_wmask_i``, ``inj_rd_i``, ``inj_rmask_i``, ``inj_wdone_o``,
  ``inj_rdone_o``.
Latency
  The response is two cycles after ``rd_en_i`` (RAM read, then decode and output register),
  one response per cycle, in order. Collisions follow the RAM used.
Handshakes
  None; a read and a write are taken every cycle with ``TwoPort`` = 1.

hce_sync_2ff: two-flop synchronizer
-----------------------------------

Function
  ``d_i`` sampled by two flops of ``clk_i``; the first may go metastable and is read only by
  the second. A bus is safe only where at most one bit changes between samples (Gray code or a
  level held until acknowledged).
Parameters
  ``Width`` (at least 1), ``ResetValue`` (both stages while ``rst_ni`` is low).
Ports
  ``clk_i``, ``rst_ni`` (destination domain), ``d_i``, ``q_o``.
Latency
  ``q_o`` follows ``d_i`` after two to three rising edges (two in simulation, which has no
  metastability). Handshakes: none.

hce_pulse_sync: pulse synchronizer
----------------------------------

Function
  Carries single-cycle events from one clock domain to another with a four-phase
  request/acknowledge over two ``hce_sync_2ff`` cells. An event raises the source request; the
  destination gives one ``dst_pulse_o`` cycle on the request's rising edge and returns the
  synchronized request as the acknowledge; the source lowers the request on the acknowledge
  and is idle again once the acknowledge has fallen. Events that arrive while a transfer is
  under way are merged into one pending event, sent next: close events may merge, none is
  lost, so a burst of N events gives 1 to N destination pulses, the last of them after the
  burst's last event. After its reset the destination ignores a request already high: an
  event in flight across a reset of the destination alone is dropped, never duplicated, and a
  reset of either domain alone gives no destination pulse. A request raised before the
  destination's first rising edge after the release of its reset is one the destination finds
  already high (it cannot tell the two apart), and may be dropped too. After its reset the
  source waits two of its cycles for a sampled acknowledge; an event in the first
  2 + 3 x (destination period / source period) source cycles after the release of a source
  reset may still merge into a transfer that started before the reset and be shown before it
  (software-visible events such as abort are not sent during reset recovery).
Parameters
  None.
Ports
  ``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``; ``dst_clk_i``, ``dst_rst_ni``,
  ``dst_pulse_o``.
Latency
  2 to 3 destination cycles from the source edge that starts a transfer. A transfer keeps the
  source busy for about 6 destination plus 6 source cycles; events closer together than that
  are merged, so users send only events that tolerate merging (counts must travel through
  ``hce_fifo_async`` or a Gray-coded counter).
Handshakes
  None at the ports (events are single-cycle strobes).

hce_cdc_hold: word crossing
---------------------------

Function
  Carries one word at a time from one clock domain to another. A source handshake loads the
  word and a valid bit into the hold register (``cdc_hold_q``) and flips the request toggle;
  the toggle crosses through ``hce_sync_2ff``, and on the edge after the destination sees it
  change, the destination copies the hold register into its own register (``dst_data_o``) and
  pulses ``dst_valid_o`` (only where the valid bit is set). The destination's seen toggle
  crosses back through ``hce_sync_2ff`` as the acknowledge; once it equals the request the
  transfer ends in the source (``src_ack_o`` pulse, the valid bit cleared and, with
  ``ClearOnAck``, the data zeroed, so that a key leaves the source flops as soon as it has
  arrived). The hold register changes only while no transfer is in flight, so the one path
  between the domains, from ``cdc_hold_q`` to the destination register, carries a word that
  has been stable for at least two destination cycles; the SDC bounds it like a synchronizer
  input. It replaces any reading of another domain's register on a synchronized flag: the
  word, its valid bit and the capture are inside the cell.
Reset rules
  Each side resets alone. After a source reset the source waits two of its cycles, until its
  synchronized acknowledge shows the destination's toggle; a toggle left by the old request is
  then seen by the destination with the valid bit clear and only acknowledged, so the source
  is ready again after one round trip. After a destination reset the destination takes the
  synchronized toggle as it finds it for three cycles without a transfer: a word in flight
  across a destination reset is dropped (its source still sees the acknowledge), never
  delivered twice. A word taken while the source is reset may be captured in the destination
  with the valid bit or data changing; users whose source may reset alone discard what arrives
  around it (the key store's bus-domain wipe, the RAS unit's disarm).
Parameters
  ``Width`` (at least 1), ``ClearOnAck`` (0 or 1, default 0).
Ports
  Source ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``, ``src_ready_o``, ``src_data_i``,
  ``src_ack_o``; destination ``dst_clk_i``, ``dst_rst_ni``, ``dst_clr_i`` (zero the destination
  register), ``dst_valid_o``, ``dst_data_o``.
Latency
  Source handshake to ``dst_valid_o`` 3 to 4 destination edges; the acknowledge 2 to 3 source
  edges after that; one word per round trip (about 6 destination plus 4 source cycles). A
  user that holds ``src_valid_i`` high re-sends its word at every round trip, which makes the
  cell a quasi-static bus crossing that recovers by itself after a destination reset (the
  scrubbers' INTERVAL).
Handshakes
  ``src_valid_i``/``src_ready_o`` valid/ready (the word is taken at the handshake);
  ``dst_valid_o`` and ``src_ack_o`` single-cycle pulses.
Users
  The key store's operation (aclk to eclk, ``ClearOnAck`` = 1: the hold register is the intake
  register) and its done report (eclk to aclk), the RAS unit's injection commands of the eclk
  RAMs and of every core's parity (aclk to eclk, one word at each change of ARM), and the eclk
  scrubbers' INTERVAL (aclk to eclk, re-sent). Every instance is named ``u_<name>_hold``
  (``syn/top/hce_top.sdc`` finds the hold registers as ``*_hold.cdc_hold_q*``).

hce_rst_sync: reset synchronizer
--------------------------------

Function
  ``rst_no`` falls as soon as ``rst_ni`` falls, without a clock edge, and rises on the second
  rising ``clk_i`` edge after ``rst_ni`` rises, so that every flop of the domain leaves reset
  on one edge with full recovery time.
Ports
  ``clk_i``, ``rst_ni`` (asynchronous request), ``rst_no``. Parameters: none.
Latency
  Assertion through the flop reset (no clock); release after two edges. Handshakes: none.

hce_clk_gate: clock gate
------------------------

Function
  ``clk_o`` is ``clk_i`` while the enable (``en_i`` or ``test_en_i``), captured by a latch that
  is transparent while ``clk_i`` is low, is high: the gated clock can neither glitch nor
  shorten a high phase. ``test_en_i`` forces the clock on for scan.
Ports
  ``clk_i``, ``en_i`` (launched from rising edges of ``clk_i``), ``test_en_i``, ``clk_o``.
Latency
  An ``en_i`` change launched at a rising edge takes effect at the next rising edge.
  Handshakes: none.

hce_fifo_sync: synchronous FIFO
-------------------------------

Function
  ``Depth`` words in a flop array; ``rd_data_o`` comes from the array at the read pointer.
  ``wr_ready_o`` is not full and does not depend on ``rd_ready_i``; a push and a pop in one
  cycle are both taken whenever the FIFO is neither full nor empty. ``clr_i`` empties the
  FIFO on the next edge (a push in the same cycle is dropped). With ``FallThrough`` = 0
  ``rd_data_o`` never comes from ``wr_data_i`` (no combinational path through the FIFO). With
  ``FallThrough`` = 1 an empty FIFO passes the offered word through (``rd_valid_o`` =
  ``wr_valid_i``, ``rd_data_o`` = ``wr_data_i``) and stores it only if it is not taken in
  that cycle; ``level_o`` counts stored words. The read and write DMAs' command FIFOs use it,
  so that an idle splitter starts on a command in the cycle it is offered.
Parameters
  ``Width`` (at least 1), ``Depth`` (at least 2, any value), ``FallThrough`` (0 or 1, default
  0); derived ``LevelW``, ``PtrW``.
Ports
  ``clk_i``, ``rst_ni``, ``clr_i``; write ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``; read
  ``rd_valid_o``, ``rd_ready_i``, ``rd_data_o``; ``level_o`` (words held).
Latency
  A word pushed on one edge is at ``rd_data_o`` with ``rd_valid_o`` from the next cycle; with
  ``FallThrough`` = 1, into an empty FIFO, in the cycle it is offered. Reset: empty.
Handshakes
  Valid/ready on both sides.

hce_fifo_async: asynchronous FIFO
---------------------------------

Function
  ``Depth`` words (a power of two, at least 4) between two clock domains, each with its own
  reset. Gray-coded pointers cross through ``hce_sync_2ff``; the flop array is written in the
  write domain and read in the read domain only after the pointer that covers a word has
  crossed.
Reset rules
  Either reset alone empties the FIFO through a four-phase clear over level signals (no reset
  crosses a domain; every output changes on its own clock), at any moment and any ratio of the
  two clocks: the write side, after its reset or on a clear request of the read side, holds
  ``wr_ready_o`` low and raises a request that carries a tag bit, new for each request (after
  a write reset, the inverse of the tag the read side shows once a sample taken after the
  reset has crossed); the read side, while it sees the request, holds ``rd_valid_o`` low,
  clears its pointer, copies the tag and then acknowledges; the write side takes only an
  acknowledge with its own tag, so never one left from an earlier request (a read reset that
  forced the acknowledge low, or a write reset while the read side still acknowledged), then
  clears its pointer and drops the request; the read side runs again one cycle after it sees
  the request low, when the write pointer sampled with that level has arrived, and the write
  side two cycles after it sees the acknowledge low. Words still in the FIFO when a reset
  starts are dropped; for a few read cycles after a write reset starts, words written before
  it may still be read. Every word written after the FIFO is ready again is delivered.
Parameters
  ``Width`` (at least 1), ``Depth``, ``OutReg`` (0 or 1, default 0); derived ``AddrW``,
  ``PtrW``. With ``OutReg`` = 1 the read side has an output register: ``rd_data_o`` and
  ``rd_valid_o`` come from flops (the storage read multiplexer ends in that register and the
  consumer's logic starts at a flop), the FIFO holds ``Depth + 1`` words, and the register
  reloads in the cycle it is read, so throughput is unchanged; it is emptied with the storage
  when the write side requests a clear.
Ports
  Write side ``wr_clk_i``, ``wr_rst_ni``, ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``; read
  side ``rd_clk_i``, ``rd_rst_ni``, ``rd_valid_o``, ``rd_ready_i``, ``rd_data_o``.
Latency
  A word written on a ``wr_clk_i`` edge can be taken on the fourth or fifth ``rd_clk_i`` edge
  after it (fifth or sixth with ``OutReg`` = 1). With both sides always ready and ``Depth``
  of 8 or more, one word moves per cycle of the slower clock. A clear takes a few cycles of
  each clock per phase (each level crosses a two-flop synchronizer).
Handshakes
  Valid/ready on both sides. Flags: ``wr_ready_o`` low when full, ``rd_valid_o`` low when
  empty, as each side sees the other's pointer. Inside: the clear request and acknowledge are
  a four-phase handshake with a tag bit; the read side's clear request is held until it
  acknowledges a request.

hce_inc_prefix: parallel-prefix incrementer
-------------------------------------------

Function
  ``sum_o = a_i + 1`` modulo ``2^Width`` and ``carry_o`` (``a_i`` all ones). The carry into
  bit i, the AND of bits i-1 to 0, comes from a Kogge-Stone network of two-input ANDs
  (``log2(Width)`` levels). The whole-block synthesis maps a plain ``+ 1`` of a wide operand
  into a ripple chain (one gate per bit); the queue manager's ring addresses and the read DMA
  splitter's page number and byte count use this cell instead. A decrement is
  ``~(~x + 1)`` on it.
Parameters
  ``Width`` (at least 2).
Latency and handshakes
  Combinational; none.

hce_arb_prio, hce_arb_rr, hce_arb_wrr: arbiters
-----------------------------------------------

``hce_arb_prio`` (combinational)
  Grants the lowest requester inside ``mask_i`` or, when none is inside, the lowest requester
  overall. Each lowest-set-bit isolation is ``x & -x`` (one carry chain). Ports ``req_i``,
  ``mask_i``, ``gnt_o`` (one-hot or zero), ``gnt_idx_o``, ``gnt_valid_o`` (any request).
  Used by the two round-robin arbiters.
``hce_arb_rr`` (round robin)
  The mask holds the requesters at and after the next one in turn; ``ack_i`` (taken only while
  ``gnt_valid_o``) moves it just past the granted requester. A requester that keeps requesting
  is granted within N acks.
``hce_arb_wrr`` (weighted round robin)
  As ``hce_arb_rr``, but the granted requester keeps the grant for up to ``weight_i`` of its
  acks (a weight of 0 counts as 1) while it keeps requesting; then, or as soon as it stops
  requesting, priority moves on in round-robin order. ``weight_i`` may change in any cycle
  (the queue manager's ``WEIGHT`` field is written while its queue runs): each ack is counted
  against the weight given with it, with the acks the holder already has in its present turn,
  so a weight lowered to or below those acks ends the turn at the holder's next ack, and a
  raised weight lengthens the present turn.
Parameters
  ``N`` (requesters, 1 to 16), ``WeightW`` (``hce_arb_wrr``, at least 1); derived ``IdxW``
  (``hce_pkg::clog2_min1(N)``).
Ports
  ``clk_i``, ``rst_ni``, ``req_i``, ``weight_i`` (``hce_arb_wrr``), ``ack_i``, ``gnt_o``,
  ``gnt_idx_o``, ``gnt_valid_o``.
Latency
  The grant is combinational from ``req_i`` and the mask; mask and count move on the edge of an
  ack. Handshakes: ``ack_i`` says that the granted requester was served this cycle.

hce_credit_cnt: credit counter
------------------------------

Function
  Counts free credits, ``MaxCredits`` out of reset; ``take_i`` uses one, ``give_i`` returns
  one, both in one cycle leave the count unchanged. A take without a credit or a give past
  ``MaxCredits`` is a protocol error of the user (flagged by the bound checker); the count
  then saturates instead of wrapping.
Parameters
  ``MaxCredits`` (at least 1); derived ``CountW``.
Ports
  ``clk_i``, ``rst_ni``, ``take_i``, ``give_i``, ``avail_o`` (count not zero), ``count_o``.
Latency
  ``count_o`` and ``avail_o`` change on the edge after ``take_i`` or ``give_i``.
  Handshakes: none.

hce_reg_slice: register slice
-----------------------------

Function
  Two-entry skid buffer on a valid/ready interface: ``out_valid_o``, ``out_data_o`` and
  ``in_ready_o`` all come from flops, so no combinational path crosses the slice; a word
  taken while the output stalls waits in the skid register, so the slice takes a word every
  cycle while the output drains.
Parameters
  ``Width`` (at least 1).
Ports
  ``clk_i``, ``rst_ni``; input ``in_valid_i``, ``in_ready_o``, ``in_data_i``; output
  ``out_valid_o``, ``out_ready_i``, ``out_data_o``.
Latency
  One cycle from a taken input word to ``out_valid_o``; one word per cycle without
  backpressure. Reset: empty.
Handshakes
  Valid/ready on both sides.

Bound checkers
--------------

``hce_common_bind.sv`` binds, to every instance of the cell:

* ``hce_hs_chk`` on each valid/ready port of ``hce_fifo_sync``, ``hce_fifo_async`` and
  ``hce_reg_slice``: valid known, valid held until ready, payload known and stable while
  stalled. It is held in reset while the cell flushes (``clr_i``, or a side of the
  asynchronous FIFO during its clear sequence), because a flush drops a valid word on purpose.
* ``hce_fifo_chk`` on both FIFOs: no push while full, no pop while empty, level within
  0 .. ``Depth``; for the synchronous FIFO also the level step (push - pop), ``clr_i``
  emptying it and the flags matching the level. On the asynchronous FIFO each side is checked
  on its own clock with its own view of the level, outside its clear sequence.
* ``hce_order_chk`` on ``hce_fifo_sync`` and ``hce_reg_slice``: the words held counted from
  the two handshakes alone, no word in while full or out while empty (except a word passed
  through an empty FIFO with ``FallThrough``), ready and valid exact, the FIFO's ``level_o``
  equal to the count, and a tracked word (the next one taken once the last has left) out in
  order and unchanged.
* ``hce_credit_chk`` on ``hce_credit_cnt``: no take without a credit, no give past
  ``MaxCredits``, count within 0 .. ``MaxCredits``, ``MaxCredits`` after reset, moving by
  give - take (unchanged after a protocol error), ``avail_o``.
* ``hce_onehot_chk`` and ``hce_arb_chk`` on ``hce_arb_rr`` and ``hce_arb_wrr``: the grant is
  known, one-hot or zero, only to a requester, given whenever a requester asks, with
  ``gnt_idx_o`` naming it; unchanged while no ack is taken and the requests do not change;
  turns of up to the weight in acks while the holder keeps requesting, and moved on after
  the last (``hce_arb_rr`` is bound with weights of 0: turns of one ack); a requester that
  keeps requesting sees at most the sum of the other requesters' turn lengths of acks to
  others (N - 1 for ``hce_arb_rr``), then the grant. A weight change: the turn rules follow
  the arbiter's rule above (each ack counted against the weight given with it, with the acks
  already in the turn, and the turn's end decided at that ack), so they are checked in every
  cycle; the wait counts start again at a weight change, and the wait rule is not checked in
  the cycle of the change, where the new weights meet counts made under the old ones.
* ``hce_onehot_chk`` on ``hce_secded_ram`` with one port: a read and a write never in one
  cycle.
* ``hce_cdc_hold_chk`` on ``hce_cdc_hold`` (``hce_cdc_hold_bind.sv``): no word taken while one is
  in flight, the hold register stable while its word is in flight, an acknowledge only for a
  word in flight, a taken word held with its valid bit, source valid held until ready; in the
  destination, a word shown for one cycle, equal to the hold register while that still holds
  it, and only where the hold register held a word; cover points for a delivery and for a
  source waiting.

Properties use only ``|->``, ``|=>``, ``$past`` and ``$stable`` (no ``or``, ``within`` or
``[->N]`` sequences, which Verilator accepts without checking).

Verification
------------

``dv/common/test_common.py`` runs one Verilator simulation per cell and parameter set, with the
checkers above bound, on fixed seeds; each cocotb module holds one test, and expected values
come from the cell's interface rules written into a Python model in the test, never from the
design. Every test has a simulated-time watchdog (cocotb ``timeout_time``).

==================  ===============================================  =========================
Cell                What the test checks                             Parameter sets
==================  ===============================================  =========================
hce_fifo_async      order, no loss, no duplication; full and empty   Width 16/24, Depth 4, 8,
(cc_fifo_async)     flags (exactly Depth words, Depth + 1 with       16; OutReg 1 at Depth 4
                    OutReg, with the read side stalled); latency 4   and 16
                    to 5 read edges (5 to 6 with OutReg); resets of
                    either or both sides under traffic; steady
                    throughput; six fixed clock ratios (either side
                    faster, up to 4.4:1, jitter) and three random
                    cc_fifo_async_reset: resets of one side close
                    together (a read reset then a write reset,
                    trains of write resets, both together,
                    write-read-write), read clock 4 to 12 times
                    slower; after each, every word written once
                    ready again is read. cc_fifo_async_edges: a
                    fixed interleaving of both clocks and resets
                    (write resets on read edges while the read side
                    acknowledges the clear before), then 40 words
                    in order with free clocks
hce_secded_enc/dec  every single-bit error position corrected and    DataWidth 32, 64, 66, 72,
(cc_secded)         flagged with the right data; every pair of       128, 130, 144
                    positions flagged uncorrectable, never
                    corrected; all-zero and all-one words
                    uncorrectable
hce_secded_ram      two-cycle latency; one- and two-bit write and    one and two ports
(cc_secded_ram)     read masks and their done pulses; err_addr_o;
                    rewrite clears; back-to-back reads
hce_ram_1p/2p       read-after-write, read data held through writes  Depth 16, 100, 512
(cc_ram_1p/2p)      and idle cycles, same-cycle collision (2p: old
                    data)
hce_ram_1p/2p,      the same checks on the macro variant             1p: 512 x 72, 256 x 130,
macro variant       (``HCE_ASAP7_MACROS``, tiles on the models of    1024 x 66; 2p: 64 x 130,
                    ``dv/macros``)                                   32 x 144, 256 x 66
hce_fifo_sync       queue model, level, flags, clr_i, throughput;    Depth 2, 3, 5, 8;
                    with FallThrough the offered word passing an     FallThrough 1 at Depth 2
                    empty FIFO in the same cycle                     and 5
hce_arb_rr          round-robin model, one-hot, no grant without     N 1, 2, 3, 5, 8, 16
                    request, fairness within N acks
hce_arb_wrr         weighted model, runs of exactly the weight       N 2, 3, 5
(cc_arb_wrr)        (weights constant between resets).               (WeightW 4, 8, 8)
                    cc_arb_wrr_weight: weights written during        N 2, 8 with WeightW 8
                    turns under random requests and acks (the        (the queue arbiter's),
                    holder's weight lowered below, to and above      N 3 with WeightW 2
                    the acks it used, raised, set to 0, in an ack
                    cycle, while it does not request, after its
                    turn), the grants against the model with the
                    weight given with each ack; two busy
                    requesters with a large weight lowered to 2
                    or 3 after 4 to 8 acks and raised again
hce_credit_cnt      count and avail against a model, reset mid-run   MaxCredits 1, 5, 16
hce_reg_slice       order, no loss, registered outputs, one word     Width 1, 37
                    per cycle, random valid/ready
hce_sync_2ff,       reset value, two-edge latency, asynchronous      Width 1 and 4
hce_rst_sync        assertion, release on the second edge
hce_pulse_sync      one pulse of one cycle per event spaced a        ten clock ratios
                    whole transfer (8 destination plus 8 source      (either side faster up
                    cycles) apart, within 2 to 4 destination edges   to 9.7:1, near-equal,
                    (cc_pulse_sync); bursts of 1 to 8 events at      jitter, three random)
                    random gaps give 1 to N pulses, one after the
                    last event, and never fewer pulses than bursts
                    once quiet (cc_pulse_sync_burst); a reset of
                    either domain alone, idle, in flight and just
                    after the destination pulse, gives no pulse
                    without an event and never more pulses than
                    events; an event after the reset is shown
                    after it, except one taken before the first
                    destination edge after a destination reset
                    (may be dropped) or, after a source reset that
                    follows an event, within the first 2 + 3 x
                    (destination period / source period) source
                    cycles (may merge into the transfer under way,
                    which must then be shown); events are sent
                    both within and after that window, and the
                    excepted ones are counted and reported
                    (cc_pulse_sync_reset); after a source reset
                    alone with the cell idle, an event taken on
                    the first or second source edge is shown 2 to
                    4 destination edges after the third, none
                    earlier (cc_pulse_sync_src_wait)
hce_clk_gate        gated edge exactly when the enable of the        one
                    cycle before was high, no glitch or short phase
==================  ===============================================  =========================

``hce_cdc_hold`` has no bench of its own in ``dv/common``: it runs, with its checker bound,
in the top-level groups that use it (``keys``, ``key_points``, ``key_drain``, ``indep_keys``,
``indep_zeroize``, ``ras``, the reset groups), at the fixed clocks of the top-level testbench
only; other clock ratios and resets at every phase of a transfer are not run.
