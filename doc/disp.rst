Dispatcher and engine bridge microarchitecture
==============================================

Files: ``rtl/disp/hce_disp.sv`` (dispatcher), ``hce_desc_check.sv`` (descriptor checks),
``hce_disp_retire.sv`` (per-core retire path), ``hce_eng_bridge.sv`` (per-core clock-domain
crossing) and ``hce_beat_dsize.sv`` (bus-to-engine downsizer). All in aclk except the eclk side
of the bridge.

Dispatcher pipeline
-------------------

===========  ==================================================================================
Stage        Work
===========  ==================================================================================
input        ``hce_reg_slice`` on the queue manager's job port (cuts the path from the
             prefetch buffer's SECDED decode).
check, pick  ``hce_desc_check`` (combinational) on the registered job and, in the same cycle,
             the core choice for a job that needs a core: a round-robin choice among idle
             cores, or, if none is idle, among cores with fewer than ``MaxJobs`` (2) jobs in
             flight; a core taking a job header in that cycle is left out, because its retire
             path counts the job only at the next edge. Both results are registered with the
             job in the issue stage. A fenced job, or one for which no core is free, is picked
             later from the issue stage. The choice is locked for the rest of the issue, so a
             change of core state cannot move the job. Context affinity and dual-lane pairing
             replace this choice; the issue stage does not change.
issue        The engine job header (to the core's bridge) and the job record (to the core's
             retire path) go together; the read command of N and S (customization modes with
             ``n_len + s_len > 0``) and then the message's read command go to the read DMA
             client of the core's lane 0, ``last`` on the message command. The stage finishes
             when the header and the message command have been accepted; a new job enters the
             check stage meanwhile.
direct       A job that failed a check, a descriptor read error and ``OP_NOP`` go to a two-entry
             FIFO of completions without a core.
===========  ==================================================================================

A job on an idle core leaves the dispatcher two cycles after it arrives (the input register
cuts the path from the prefetch buffer's SECDED decode, so it stays while the queue manager's
job FIFO passes jobs through when empty); the issue stage sustains one job per two to three
cycles, against a core time of at least 68 eclk cycles (85 aclk) per job.

Retire path, per core
---------------------

The bridge returns the engine's output beats and statuses in engine order through one FIFO, so
that the status of a job always follows its own output beats and precedes the next job's. The
retire path keeps the core's jobs in a FIFO of job records, oldest first:

* The first output beat of the oldest job issues the write DMA command (destination, output
  length); its beats then go to the write DMA source port.
* The status of the oldest job pops its record and the job's first read error (recorded by the
  downsizer at the stream's last beat), and moves the job to a wait FIFO. The status is the read
  error if there was one (the engine reports a poisoned stream only as a read error), else the
  engine's status.
* A job that wrote output waits in the wait FIFO for the write DMA's done (all BRESPs of the
  command); a write error replaces an OK status. Then the completion is offered.

The write DMA command always carries the job's output length, and exactly that many bytes
follow it. The retire path counts the bytes left in a register, with two registered flags (8 or
fewer, 16 or fewer left), so that keep and last of each beat come from flops: every beat but
the last holds 8 bytes and the last holds the rest, whatever the engine's beat said. A status
that arrives before all of the job's output bytes, or an engine stream closed short (both after
an abort during the output), makes the retire path send zero bytes for the rest of the command;
the bytes of a short engine beat past its keep are sent as zeros; engine bytes past the output
length are dropped. No engine data is written after an abort. A completion with a status other
than ``ST_OK`` reports 0 output bytes, as the programming model says. The checker
``hce_disp_retire_chk`` (``dv/assert/hce_disp_bind.sv``) checks the byte count of every write
command, the full-beat rule and the 0 output bytes on error.

Completions of all cores and of the direct FIFO are arbitrated round-robin straight into the
queue manager's completion input slice (no register here; the queue manager keeps that slice).
A grant that is not accepted is held: the arbiter then sees only that source, so valid and
payload stay stable until ready.

Ordering and hazards
--------------------

* A core's jobs complete in dispatch order; jobs of one queue on different cores may complete in
  any order (the programming model allows it).
* The per-job read error FIFO of each lane holds two entries, matching ``MaxJobs``; it is pushed
  when the stream's last beat leaves the downsizer, which is always before the engine's status
  for that job, because the engine consumes the whole stream before it ends a job.
* The bridge's return FIFO takes a status before an output beat offered in the same cycle: the
  engine raises a lane's status only after that lane's last output beat.

Engine bridge
-------------

Per core: a job header FIFO (depth 4), two lane data FIFOs (depth 16, 64-bit engine beats), one
return FIFO (depth 16, output beat or status), all ``hce_fifo_async``; the abort pulse through
``hce_pulse_sync``; the engine's idle level, registered in eclk, through ``hce_sync_2ff``. The
downsizer splits each 128-bit bus beat into one or two 64-bit engine beats, dropping an empty
upper half; the lane crossing carries 8 bytes per eclk cycle, above a core's need (see
:doc:`architecture`, "Clock domains and resets").
