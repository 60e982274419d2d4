"""One lane of a paired core aborted by disabling its queue; the other lane completes.

Every core runs SHA-512 jobs from the last queue, then one 4 KiB SHA-256 job is queued on
every queue, so that they pair across queues (hce_pair_abort_base). Once a pair runs, the
queue of one of its two jobs (at random among those not on the last queue, which also holds
the SHA-512 jobs) is disabled in the middle of a block. The architecture specification
("Engine job interface and dual-lane pairing", "Abort (per lane)") says disabling a queue
aborts the lanes whose jobs came from that queue: that job ends with ST_ABORTED and 0 output
bytes; its partner in the other lane and every other job complete with the right digest
(hashlib). The queue is then enabled again, and one more job on it and two further jobs must
complete normally.
"""

import hce_queue_model as qm
from hce_pair_abort_base import HcePairAbortBase
from hce_tb_regs import HceRegs


class HcePairDisableTest(HcePairAbortBase):
    """Queue disable aborts one lane of a pair; the partner's digest is right."""

    max_cycles = 30_000

    async def pair_body(self):
        env = self.env
        drv = env.driver
        await self.start_jobs()
        pair = await self.running_pair()
        victim = None
        if pair is not None:
            choices = [h for h in pair if h.queue != self.filler_queue]
            if self.require(choices and pair[0].queue != pair[1].queue,
                            f"the running pair ({self.pair_text(pair)}) has no two jobs of "
                            f"different queues that can be aborted apart"):
                victim = env.rng.choice(choices)
                exp = env.model.queues[victim.queue].outstanding[victim.sq_index]
                self.expect_aborted(exp)
                await env.csr.qwrite(victim.queue, HceRegs.QCTRL,
                                     HceRegs.qctrl_value(enable=False))
        await drv.wait_all(max_idle=20_000)
        if victim is not None:
            await env.csr.qwrite(victim.queue, HceRegs.QCTRL, HceRegs.qctrl_value())
            await drv.submit(victim.queue, [env.gen.hash_job(qm.MODE_SHA256, 300)])
        for q in range(min(2, env.cfg.num_queues)):
            await drv.submit(q, [env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 500))])
        await drv.wait_all(max_idle=20_000)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): "
                    f"{'pair ' + self.pair_text(pair) if pair else 'no pair'}, aborted lane "
                    f"{victim.lane if victim else '-'}; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
