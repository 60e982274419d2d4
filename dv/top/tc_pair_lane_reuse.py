"""A freed lane takes new work while the other lane of its core still runs a job.

The architecture specification ("Engine job interface and dual-lane pairing") has the engine
take the next job of a lane as soon as that lane's job has ended, while the other lane's job
goes on, and the dispatcher send an eligible job to an empty lane beside a busy one
(dispatcher microarchitecture, "Pick rules", "Lone wait"). Three cases, each on its own pair:

* early: a long SHA-256 job (6 KiB) pairs with a short one (100 bytes) that ends first;
* abort: the partner (4 KiB) is ended by disabling its queue in the middle of a block;
* poison: the partner (3,000 bytes) gets a one-byte SLVERR range in the middle of its data.

Every core first gets two SHA-512 jobs (occupy_cores), so that the long job and its partner
wait in the dispatcher and pair; once the pair runs, short SHA-256 jobs are queued on a queue
other than the partner's. Checked: every digest (hashlib) and record (queue model), that the
two jobs ran as one header pair, and that from one block time after the partner's status to
the long job's status the long job's core started at least two compressions with both lanes
(the freed lane ran a new job beside the long one). The queue model predicts the records;
whether the lane is reused is the specification's rule, never read from the design's results.
"""

import hce_queue_model as qm
from hce_pair_monitor import BOTH_LANES
from hce_pair_test_base import HcePairTestBase
from hce_tb_memory import AXI_SLVERR
from hce_tb_regs import HceRegs

LONG_BYTES = 6144
CASES = (("early", 100), ("abort", 4096), ("poison", 3000))
FOLLOWERS_PER_CORE = 2
FOLLOWER_BYTES = 300
PAIR_WAIT = 20_000
# A compression that starts within one SHA-256 block time (65 eclk cycles, and the capture and
# status steps) of the partner's status may still have been set up before the partner ended.
SETTLE_CYCLES = 80
MIN_REUSED = 2


class HcePairLaneReuseTest(HcePairTestBase):
    """A lane freed early, by an abort or by poison takes new work beside a running job."""

    max_cycles = 120_000

    def _queues(self):
        """(filler, long job, partner, followers) queues: the partner's queue holds nothing
        else, so that its disable ends the partner only."""
        nq = self.env.cfg.num_queues
        if nq > 3:
            return nq - 1, 0, 1, 2
        return 0, 0, 1, 0

    async def _case(self, kind, part_len):
        env = self.env
        drv = env.driver
        rng = env.rng
        filler, long_q, part_q, follow_q = self._queues()
        await self.occupy_cores(filler)
        since = self.mon.mark()
        long_exp = drv.write_descriptor(long_q, env.gen.hash_job(qm.MODE_SHA256, LONG_BYTES))
        part_desc = env.gen.hash_job(qm.MODE_SHA256, part_len)
        if kind == "poison":
            where = part_desc.src_addr + rng.randint(part_len // 3, 2 * part_len // 3)
            env.mem.add_fault(where, 1, AXI_SLVERR, False)
        part_exp = drv.write_descriptor(part_q, part_desc)
        for q in sorted({long_q, part_q}):
            await drv.doorbell(q)
        await self.wait_for(lambda: self.mon.header_of(part_exp.queue, part_exp.sq_index, since)
                            is not None, PAIR_WAIT, f"{kind}: the partner's header")
        partner = self.mon.partner_of(long_exp.queue, long_exp.sq_index, since)
        paired = partner is not None and \
            (partner.queue, partner.sq_index) == (part_exp.queue, part_exp.sq_index)
        self.require(paired, f"{kind}: the long job and its partner did not run as one header "
                             f"pair: the case did not run")
        if kind == "abort":
            self.expect_aborted(part_exp)
            await self.wait_for(lambda: len(self.mon.starts[partner.core]) >
                                since[2][partner.core] + 2, PAIR_WAIT, "abort: two blocks")
            await env.csr.qwrite(part_q, HceRegs.QCTRL, HceRegs.qctrl_value(enable=False))
        cores = env.cfg.num_cores
        await drv.submit(follow_q, [env.gen.hash_job(qm.MODE_SHA256, FOLLOWER_BYTES)
                                    for _ in range(FOLLOWERS_PER_CORE * cores)])
        await drv.wait_all(max_idle=20_000)
        if kind == "abort":
            await env.csr.qwrite(part_q, HceRegs.QCTRL, HceRegs.qctrl_value())
        env.mem.clear_faults()
        return self._reused(kind, since, long_exp, part_exp)

    def _reused(self, kind, since, long_exp, part_exp):
        """Compressions with both lanes on the long job's core between the partner's status
        and the long job's status."""
        hdr = self.mon.header_of(long_exp.queue, long_exp.sq_index, since)
        sts = {(s.queue, s.sq_index): s for s in self.mon.statuses[since[1]:]}
        end_part = sts.get((part_exp.queue, part_exp.sq_index))
        end_long = sts.get((long_exp.queue, long_exp.sq_index))
        if hdr is None or end_part is None or end_long is None:
            self.fail(f"{kind}: header or statuses of the pair not observed")
            return 0
        starts = self.mon.starts[hdr.core][since[2][hdr.core]:]
        both = sum(1 for cycle, mask in starts
                   if end_part.cycle + SETTLE_CYCLES < cycle < end_long.cycle and
                   mask == BOTH_LANES)
        self.require(both >= MIN_REUSED,
                     f"{kind}: core {hdr.core} ran {both} compressions with both lanes between "
                     f"the partner's end (eclk cycle {end_part.cycle}, plus {SETTLE_CYCLES}) "
                     f"and the long job's end ({end_long.cycle}), at least {MIN_REUSED} "
                     f"expected: the freed lane took no new work")
        return both

    async def pair_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        found = {}
        for kind, part_len in CASES:
            found[kind] = await self._case(kind, part_len)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): paired compressions after the "
                    f"partner ended: " + ", ".join(f"{k} {v}" for k, v in found.items()) +
                    f"; {env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
