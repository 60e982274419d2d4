"""Zeroization under traffic: mid-job, racing queued jobs, all or nothing.

Each round loads a random slot (alternately over the load port and the CSRs) and submits a long
OP_MAC job that uses it (HMAC-SHA-512 or HMAC-SHA-256 over 1 to 3 KiB, KMAC256 over 1 to 3 KiB,
or KMACXOF128 with 0.5 to 3 KiB of output), followed on the same queue by one or two more jobs
on the same slot, then zeroizes the slot (alternately over the port and the CSRs) after a random
delay of 0 to 40 aclk cycles in every third round (the jobs still queued) and of 0 to 1,500
cycles in the others, so that the zeroization lands before the key request, during
the inner pass, the last key-dependent block, the output, or after the job (key store
microarchitecture, "Zeroization"). Every job submitted before the zeroization's done report ends
either with ST_OK and its whole, correct output (checked against the model and the libraries) or
with ST_KEY_ZEROIZED or ST_KEY_EMPTY, out_bytes 0 and not one byte written into its output
buffer; a job submitted after the done report ends with ST_KEY_EMPTY. The test fails unless
some job ended with ST_KEY_ZEROIZED and some with ST_KEY_EMPTY.
"""

import hce_key_model as km
import hce_queue_model as qm
from cocotb.triggers import ClockCycles
from hce_key_test_base import HceKeyTestBase

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it


class HceKeyZeroizeTest(HceKeyTestBase):
    """Zeroization of a slot in use: no job writes part of its output."""

    max_cycles = 62_000
    rounds = 14

    def long_job(self, slot):
        rng = self.env.rng
        kind = rng.randrange(4)
        if kind == 0:
            return self.mac_desc(qm.MODE_SHA512, slot, rng.randint(1000, 3000), 0)
        if kind == 1:
            return self.mac_desc(qm.MODE_SHA256, slot, rng.randint(1000, 3000), 0)
        if kind == 2:
            return self.mac_desc(qm.MODE_KMAC256, slot, rng.randint(1000, 3000), 64)
        return self.mac_desc(qm.MODE_KMACXOF128, slot, rng.randint(0, 300),
                             rng.randint(500, 3000))

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start_keys()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        seen = {}
        pre = {}            # (q, sq_index) -> descriptor, for jobs raced by a zeroization

        def on_record(q, rec, cycle):
            desc = pre.pop((q, rec.sq_index), None)
            if desc is None:
                return
            seen[rec.status] = seen.get(rec.status, 0) + 1
            where = f"{self.get_type_name()}: q={q} sq_index={rec.sq_index} {desc.describe()}"
            if rec.status not in (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY):
                env.driver.errors.append(f"{where}: status {rec.status:#x} after a zeroization")
            if rec.status != qm.ST_OK:
                out = env.mem.read(desc.dst_addr, max(1, qm.DIGEST_BYTES[desc.mode]
                                                      if not desc.out_len else desc.out_len))
                if out != bytes([DST_FILL]) * len(out):
                    env.driver.errors.append(f"{where}: status {rec.status:#x} but its output "
                                             f"buffer was written")

        env.driver.record_listeners.append(on_record)
        for rnd in range(self.rounds):
            slot = rng.randrange(cfg.num_keys)
            q = rng.randrange(cfg.num_queues)
            key = self.random_key(rng.randint(1, 64))
            self.expect(f"round {rnd} load", await self.load(slot, key, ALL_MODES,
                                                             via_csr=bool(rnd & 1)), 0)
            descs = [self.long_job(slot)] + [self.mac_desc(rng.choice(qm.MAC_MODES), slot)
                                             for _ in range(rng.randint(1, 2))]
            exps = await env.driver.submit(q, descs)
            for exp in exps:
                # Cut or still queued, all or nothing: checked in on_record.
                exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
                pre[(q, exp.sq_index)] = exp.desc
            # Every third round zeroizes right after the doorbell, while the jobs are still in
            # the queue manager or the dispatcher (the race with a queued job); the others at
            # a random point of the long job.
            await ClockCycles(env.clk, rng.randint(0, 40) if rnd % 3 == 0 else
                              rng.randint(0, 1500))
            self.expect(f"round {rnd} zeroize", await self.zeroize(slot, via_csr=bool(rnd & 2)),
                        0)
            # After the done report the slot is empty for every later job.
            await env.driver.submit(q, [self.mac_desc(rng.choice(qm.MAC_MODES), slot)])
            await env.driver.wait_all()
        self.expect("KEY_SLOT_VALID after the zeroizations",
                    await env.csr.read(km.KEY_SLOT_VALID), 0)
        if not seen.get(qm.ST_KEY_ZEROIZED) or not seen.get(qm.ST_KEY_EMPTY):
            env.driver.errors.append(f"{self.get_type_name()}: raced jobs ended {seen}: "
                                     f"expected ST_KEY_ZEROIZED and ST_KEY_EMPTY among them")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): raced jobs by status {seen}; "
                    f"{env.cpl_sb.summary()}")
