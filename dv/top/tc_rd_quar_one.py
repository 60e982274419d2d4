"""One quarantined read burst, and long jobs of another queue behind it.

The RAS unit microarchitecture ("Quarantine") lets NumSlots - NumClients read slots (1 at
Secure-boot) be quarantined with the block still usable; the read DMA's reservation gives
every client a slot ("Reservation"); the programming model ("Response time-outs") says the
block goes on with the other IDs. With queues 0 and 1 enabled on 32-entry rings:

1. queue 0: one SHA-256 job of 40 to 240 bytes; the read burst that holds a random one of its
   source bytes returns 0 or 1 beats and then stops, its late response held back. The job
   ends ST_RD_TIMEOUT with no output and the detail AXI_RD TIMEOUT of queue 0;
   TIMEOUT_STATUS.RD_QUAR reads 1 and STUCK 0 (the time-out model);
2. queue 1, in one SQ_TAIL write: a SHA-512 job of 3,000 bytes and two SHA-256 jobs of 2,000
   bytes, while the burst stays quarantined. All three complete ST_OK with their digests
   (the queue model and hashlib);
3. the late response is released: it is dropped, RD_QUAR returns to 0 with STUCK 0, the error
   log holds one AXI_RD TIMEOUT record with a read AXI ID, AXI_CNT counts one time-out, and
   random jobs on both queues then complete right.
"""

import hce_queue_model as qm
from tc_rd_quar_base import MAX_IDLE, HceRdQuarBase

SHORT_LEN = (40, 240)
SHA512_LEN = 3000
SHA256_LEN = 2000


class HceRdQuarOneTest(HceRdQuarBase):
    """One read slot quarantined; jobs of another queue behind it; the late response."""

    max_cycles = 60_000

    async def body(self):
        env = self.env
        records = []
        env.driver.record_listeners.append(lambda q, rec, cyc: records.append((q, rec)))
        await self.start_quar([0, 1])
        desc = env.gen.hash_job(qm.MODE_SHA256, env.rng.randint(*SHORT_LEN))
        windows = self.windows_of(desc)
        self.report(f"q=0 SHA-256 {desc.src_len} bytes at 0x{desc.src_addr:x} "
                    f"({len(windows)} bursts)")
        self.hold(desc, [env.rng.choice(windows)])
        exp = (await self.submit(0, [desc]))[0]
        self.timed_out(exp)
        window = self.tmodel.window(False)
        await self.wait_jobs([exp], window[1] + MAX_IDLE, "the held job's time-out")
        self.tmodel.quarantine(False)
        await self.expect_quar("one burst quarantined")
        self.check_detail(exp, records)
        behind = [env.gen.hash_job(qm.MODE_SHA512, SHA512_LEN),
                  env.gen.hash_job(qm.MODE_SHA256, SHA256_LEN),
                  env.gen.hash_job(qm.MODE_SHA256, SHA256_LEN)]
        # One submit call: the three descriptors are written and then one SQ_TAIL write.
        exps = await self.submit(1, behind)
        await self.wait_jobs(exps, MAX_IDLE, "queue 1's jobs behind the quarantined burst")
        await self.expect_quar("with queue 1's jobs done")
        await self.release()
        await self.check_log(1)
        await self.later_traffic([0, 1])
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
