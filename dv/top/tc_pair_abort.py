"""CTRL.ABORT in the middle of a block of a paired core ends both lanes.

Every core runs SHA-512 jobs, then one 4 KiB SHA-256 job is queued on every queue, so that
they pair (hce_pair_abort_base). Once every SHA-256 job's header has reached an engine and
the latest pair has run six paired compressions, CTRL.ABORT is written in the middle of a
block: every job still without a completion record (both lanes of every pair) ends with
ST_ABORTED and 0 output bytes (programming model, "Abort"; architecture specification,
"Abort (per lane)": CTRL.ABORT sets both bits of every core), and no engine data reaches
memory after it (the memory model allows only the output buffers, which may receive zeros).
The six compressions leave every job that finished before the abort time to write its
record. Then two new jobs must complete with the right digests.
"""

import hce_queue_model as qm
from hce_pair_abort_base import HcePairAbortBase
from hce_tb_regs import HceRegs


class HcePairAbortTest(HcePairAbortBase):
    """CTRL.ABORT aborts both lanes of a pair; the engine runs again afterwards."""

    max_cycles = 20_000
    paired_starts = 6

    async def pair_body(self):
        env = self.env
        drv = env.driver
        await self.start_jobs()
        pair = await self.running_pair(
            also=lambda: len(self.mon.headers) - self.since[0] >= self.jobs)
        if pair is not None:
            for st in env.model.queues:
                for exp in st.outstanding.values():
                    self.expect_aborted(exp)
            await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        await drv.wait_all(max_idle=20_000)
        for q in range(min(2, env.cfg.num_queues)):
            await drv.submit(q, [env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(0, 500))])
        await drv.wait_all(max_idle=20_000)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): "
                    f"{'pair ' + self.pair_text(pair) if pair else 'no pair'}; "
                    f"{env.cpl_sb.summary()}, {env.digest_sb.checked} digests checked")
