"""Zeroization waits for the slot's users to drain: the done report comes after their records.

Key store microarchitecture ("Operations": ZEROIZE waits for every user to end; "Users") and
the requirement that zeroization waits for slot users to drain. Each round loads a slot over
the load port and submits, on two queues, long OP_MAC jobs on it (HMAC-SHA-256 and
HMAC-SHA-512 over 2 to 6 KiB, KMAC256 over 2 to 6 KiB: thousands of cycles of source reads),
then zeroizes the slot over the load port after a random delay of 200 to 3,000 aclk cycles,
while jobs hold the key and read their sources. A job that used the key (its record ST_OK or
ST_KEY_ZEROIZED) must have its record written to memory before the key_done_o of the
zeroization; a job that ends ST_KEY_EMPTY never used it and may come after. Every raced job
ends with ST_OK and its whole, correct output, or with ST_KEY_ZEROIZED or ST_KEY_EMPTY, out_bytes
0 and nothing written into its output buffer. The test fails unless some job ended
ST_KEY_ZEROIZED after reading part of its source, so that a report before the end of such a
job's source reads would show.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import HceTbClock

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
USED = (qm.ST_OK, qm.ST_KEY_ZEROIZED)


class HceKeyDrainTest(HceKeyTestBase):
    """The zeroization's done report after the records of the jobs that used the key."""

    max_cycles = 1_200_000
    rounds = 6

    def _long_job(self, slot):
        rng = self.env.rng
        mode = rng.choice([qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_KMAC256])
        return self.mac_desc(mode, slot, rng.randint(2048, 6144),
                             64 if mode == qm.MODE_KMAC256 else 0)

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        self.start_keys()
        env.set_latency(read=(0, 20), write=(0, 20), write_resp=(0, 20))
        await self.setup_queues(sq_log2=4, cq_log2=4)
        written = {}        # (queue, completion slot) -> aclk cycle of the last record write
        raced = {}          # (queue, sq_index) -> descriptor, for jobs raced by a zeroization
        rec_cycle = {}      # (queue, sq_index) -> (status, aclk cycle of its record write)
        seen = {}

        def on_write(addr, length, cycle):
            for q, ring in drv.rings.items():
                if ring.cq_base <= addr < ring.cq_end:
                    written[(q, (addr - ring.cq_base) // qm.CPL_BYTES)] = cycle

        def on_record(q, rec, cycle):
            desc = raced.pop((q, rec.sq_index), None)
            if desc is None:
                return
            ring = drv.rings[q]
            slot = (ring.consumed - 1) % ring.cq_size
            rec_cycle[(q, rec.sq_index)] = (rec.status, written.get((q, slot), cycle))
            seen[rec.status] = seen.get(rec.status, 0) + 1
            where = f"{name}: q={q} sq_index={rec.sq_index} {desc.describe()}"
            if rec.status not in (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY):
                drv.errors.append(f"{where}: status {rec.status:#x} after a zeroization")
            if rec.status != qm.ST_OK:
                length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
                if env.mem.read(desc.dst_addr, length) != bytes([DST_FILL]) * length:
                    drv.errors.append(f"{where}: status {rec.status:#x} but its output buffer "
                                      f"was written")

        env.wr.listeners.insert(0, on_write)
        drv.record_listeners.append(on_record)
        queues = list(range(min(2, cfg.num_queues)))
        late = 0
        for rnd in range(self.rounds):
            slot = rng.randrange(cfg.num_keys)
            key = self.random_key(rng.randint(1, 64))
            self.expect(f"round {rnd} load", await self.load(slot, key, ALL_MODES), 0)
            ids = []
            for q in queues:
                descs = [self._long_job(slot) for _ in range(rng.randint(1, 2))]
                for exp in await drv.submit(q, descs):
                    # Cut by the zeroization or run whole (checked in on_record).
                    exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
                    raced[(q, exp.sq_index)] = exp.desc
                    ids.append((q, exp.sq_index))
            await ClockCycles(env.clk, rng.randint(200, 3000))
            self.expect(f"round {rnd} zeroize", await self.zeroize(slot), 0)
            done = HceTbClock.cycle()
            await drv.wait_all(max_idle=40_000)
            for job in ids:
                status, cycle = rec_cycle.get(job, (None, None))
                if status in USED and cycle >= done:
                    late += 1
                    drv.errors.append(f"{name}: round {rnd}: q={job[0]} sq_index={job[1]} "
                                      f"used the key ({qm.STATUS_NAMES.get(status)}) and its "
                                      f"record was written at aclk cycle {cycle}, after the "
                                      f"zeroization's key_done_o at {done}")
        self.expect("KEY_SLOT_VALID after the zeroizations",
                    await env.csr.read(km.KEY_SLOT_VALID), 0)
        if not seen.get(qm.ST_KEY_ZEROIZED):
            drv.errors.append(f"{name}: raced jobs ended {seen}: no job was cut by a "
                              f"zeroization while it read its source")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): raced jobs by status "
                    f"{ {qm.STATUS_NAMES.get(k, k): v for k, v in seen.items()} }, {late} records "
                    f"of jobs that used the key after the done report; {env.cpl_sb.summary()}")
