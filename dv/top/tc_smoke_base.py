"""One descriptor on one queue, end to end: the first check of a new build.

The message is the three bytes "abc" (the example message of FIPS 180-4 and FIPS 202), then one
message of a full block at an unaligned source, each with FLAG_IRQ set, so the queue interrupt
is checked too. The digests are checked by the digest scoreboard against hashlib and the
records by the completion scoreboard against the queue model.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest


class HceSmokeBase(HceBaseTest):
    """Single-descriptor end-to-end check of one mode (set by the subclass)."""

    mode = qm.MODE_SHA256
    max_cycles = 30_000

    async def body(self):
        env = self.env
        await self.setup_queues([0])
        drv = env.driver
        desc = env.gen.hash_job(self.mode, 3, flags=1 << qm.FLAG_IRQ, src_offset=0,
                                dst_offset=0)
        env.mem.write(desc.src_addr, b"abc")
        await drv.submit(0, [desc])
        await drv.wait_all(max_idle=10_000)
        await drv.check_and_clear_irqs()
        block = qm.BLOCK_BYTES[self.mode]
        desc = env.gen.hash_job(self.mode, block, flags=1 << qm.FLAG_IRQ, src_offset=5,
                                dst_offset=3)
        await drv.submit(0, [desc])
        await drv.wait_all(max_idle=10_000)
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()}: {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
