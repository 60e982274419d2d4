"""Every length within 9 bytes of every block or rate boundary from 0 to 8 KiB, every mode.

The specification's acceptance for bulk jobs names random messages of 0 to 8 KiB hashed on all
queues at once under AXI backpressure, including every length within 9 bytes of a block or
rate boundary, in all twelve fixed-output modes, SHAKE and cSHAKE. The set is enumerated, not
drawn (sweep_jobs):

* for each of the sixteen OP_HASH modes with block or rate B bytes, every length k * B + d
  with k * B from 0 to 8192 and d from -9 to +9, kept where it lies in 0 .. 8192; the SHA-2
  modes also take the two lengths either side of each length-field spill point
  (k * B + B - F - 1 and k * B + B - F, F the 8- or 16-byte length field);
* SHAKE and cSHAKE output lengths step through OUT_LENS (the mode's default, 1 byte, the rate
  and either side of it, two rates and one byte, 600 bytes) as the message length grows, and
  cSHAKE's N and S lengths through CUST_LENS (empty N and S included: SP 800-185 section 3.3
  makes that SHAKE).

That is about 20,000 jobs and 80 MB of messages, far more than one simulation of the top level
runs. The set is cut into numbered slices, each its own simulation: the jobs in a fixed order (a
shuffle from the constant ORDER_SEED, then longest first), dealt to the N slices in turn,
forward then backward, so that each slice has about the same message bytes, a mix of modes and
lengths from the shortest to the longest. N is the number of slices of SLICE_BYTES message bytes
in the configuration (smaller in Secure-boot, which has one core and a 64-bit bus). A run takes
slice HCE_SWEEP_SLICE when that is set, else slice (HCE_SEED - 1) mod N, so that seeds 1 to N
together run every job once; each run prints its slice. Message contents, buffer offsets, cSHAKE
strings, the queue order and the AXI timing come from the seed. Each job goes to a queue in
random order, with random latency, backpressure and valid gaps on all five AXI4 channels; every
digest is checked against hashlib (cSHAKE with N or S: pycryptodome) by the digest scoreboard
and the queue model.
"""

import os
import random
import time

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_test_base import SEED, HceBaseTest

MAX_LEN = 8192
SPAN = 9
# Fixed order of the whole set before it is cut into slices: a constant, so that every run,
# whatever its seed, cuts the same slices.
ORDER_SEED = 0x48434553
# Message bytes per slice: about 100,000 aclk cycles of traffic in Secure-boot (1.4 message
# bytes per cycle) and 50,000 in Datacenter-RoT (6 bytes per cycle), as measured.
SLICE_BYTES_MULTI_CORE = 300_000
SLICE_BYTES_ONE_CORE = 150_000


def _out_lens(mode):
    """Output lengths an XOF job steps through (0: the mode's default length)."""
    rate = qm.BLOCK_BYTES[mode]
    return (0, 1, rate - 1, rate, rate + 1, 2 * rate + 1, 600)


# (N bytes, S bytes) a cSHAKE job steps through.
CUST_LENS = ((0, 0), (0, 1), (4, 0), (1, 8), (12, 40), (0, 200), (40, 3))


def boundary_lengths(mode):
    """Every length of the sweep for one mode, ascending."""
    block = qm.BLOCK_BYTES[mode]
    lengths = set()
    for base in range(0, MAX_LEN + 1, block):
        for d in range(-SPAN, SPAN + 1):
            if 0 <= base + d <= MAX_LEN:
                lengths.add(base + d)
        if mode in qm.SHA2_MODES:
            field = 8 if block == 64 else 16
            for spill in (base + block - field - 1, base + block - field):
                if spill <= MAX_LEN:
                    lengths.add(spill)
    return sorted(lengths)


def sweep_jobs():
    """The whole set in slice order: (mode, message length, output length, N, S lengths)."""
    jobs = []
    for mode in qm.HASH_MODES:
        outs = _out_lens(mode) if mode in qm.XOF_MODES else (0,)
        for i, length in enumerate(boundary_lengths(mode)):
            n_len, s_len = CUST_LENS[i % len(CUST_LENS)] if mode in qm.CSHAKE_MODES else (0, 0)
            jobs.append((mode, length, outs[i % len(outs)], n_len, s_len))
    random.Random(ORDER_SEED).shuffle(jobs)
    return jobs


def slice_count(jobs, slice_bytes):
    """Number of slices of about slice_bytes message bytes each."""
    return max(1, -(-sum(job[1] for job in jobs) // slice_bytes))


def slice_jobs(jobs, count, index):
    """Slice `index` of `count`: the jobs longest first, dealt to the slices in turn, forward
    then backward (0 .. N-1, N-1 .. 0, ...), so that every slice has about the same message
    bytes and lengths from the longest to the shortest."""
    ranked = sorted(jobs, key=lambda job: -job[1])
    return [job for rank, job in enumerate(ranked)
            if (rank % count if rank // count % 2 == 0 else count - 1 - rank % count) == index]


class HceBoundarySweepTest(HceBaseTest):
    """One slice of the enumerated boundary sweep on all queues at once."""

    max_cycles = 540_000

    def _slice(self):
        """(slice index, slice count, the slice's jobs)."""
        multi = self.env.cfg.num_cores > 1
        jobs = sweep_jobs()
        count = slice_count(jobs, SLICE_BYTES_MULTI_CORE if multi else SLICE_BYTES_ONE_CORE)
        chosen = os.environ.get("HCE_SWEEP_SLICE", "").strip()
        index = int(chosen, 0) if chosen else (int(SEED, 0) - 1) % count
        if not 0 <= index < count:
            raise ValueError(f"HCE_SWEEP_SLICE={chosen}: this configuration has slices 0 to "
                             f"{count - 1}")
        return index, count, slice_jobs(jobs, count, index)

    async def body(self):
        env = self.env
        cfg = env.cfg
        env.set_latency(read=(0, 16), write=(0, 16), write_resp=(0, 16))
        env.set_backpressure(0.1, max_run=3)
        env.rd.interleave = True
        index, count, picked = self._slice()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        all_jobs = [env.gen.hash_job(mode, length, out_len, n_len=n_len, s_len=s_len)
                    for mode, length, out_len, n_len, s_len in picked]
        env.rng.shuffle(all_jobs)
        jobs = {q: all_jobs[q::cfg.num_queues] for q in range(cfg.num_queues)}
        self.report(f"{self.get_type_name()} ({cfg.name}): slice {index} of {count} "
                    f"(HCE_SWEEP_SLICE={index}): {len(all_jobs)} jobs, "
                    f"{sum(d.src_len for d in all_jobs)} message bytes")
        start_cycle = HceTbClock.cycle()
        start_cpu = time.process_time()
        await self.run_traffic(jobs, max_batch=8, max_gap=0)
        cycles = HceTbClock.cycle() - start_cycle
        cpu = time.process_time() - start_cpu
        self.report(f"{self.get_type_name()} ({cfg.name}): slice {index} of {count}: "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked; "
                    f"{cycles} aclk cycles in {cpu:.0f} CPU s ({cycles / max(cpu, 1e-3):.0f} "
                    f"cycles per CPU second)")
