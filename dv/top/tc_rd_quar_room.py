"""The whole read quarantine room taken by one client, and jobs on two lanes and another queue
behind it.

The RAS unit microarchitecture ("Quarantine") lets NumSlots - NumClients read slots be
quarantined (16 - 9 = 7 at Datacenter-RoT, 4 - 3 = 1 at Secure-boot; the time-out model's
room) with the block still usable, and "a time-out that finds NumSlots - NumClients slots
quarantined" is the first to set STUCK; the read DMA's reservation gives every client a slot
("Reservation"). On queues qa, qb (and qc where the configuration has more than two queues),
32-entry rings, memory latency 10 to 100 cycles:

1. qa: one SHA-256 job (one lane's client) of room + 2 to room + 4 bursts' worth of bytes
   (16 beats each), so room + 2 to room + 5 bursts; the bursts of `room` random windows of its
   source each return 0 or 1 beats and then stop, their late responses held back. The job
   ends ST_RD_TIMEOUT; TIMEOUT_STATUS.RD_QUAR reads the room and STUCK 0;
2. behind it, while those slots stay quarantined, six batches (two at Secure-boot) one after
   the other, each of:
   on qa and qb four SHA-256 jobs (pairs for the two lanes of a core) and a SHA-512 or
   SHA3-256 job, on qc four SHA-256 jobs and a SHA-512 job, of 1,000 to 3,000 bytes in a
   random order, one SQ_TAIL write per queue. All complete ST_OK with their digests (the
   queue model and hashlib);
3. the late responses are released: dropped, RD_QUAR returns to 0 with STUCK 0, the log holds
   one AXI_RD TIMEOUT record per held burst with different read AXI IDs, AXI_CNT counts them,
   and random jobs on the queues then complete right.
"""

import hce_queue_model as qm
from tc_rd_quar_base import MAX_IDLE, HceRdQuarBase

BEHIND_LEN = (1000, 3000)
# Batches of jobs behind the quarantine, each waited for before the next: each batch places
# jobs on the lanes anew, next to the lane of the quarantined client among them. Secure-boot's
# one core takes about 15,000 aclk cycles a batch, and its one lane client pair meets the
# quarantined client in every batch: two batches there.
BATCHES_MULTI_CORE = 6
BATCHES_ONE_CORE = 2


class HceRdQuarRoomTest(HceRdQuarBase):
    """The quarantine room used up by one client's bursts; jobs behind them."""

    max_cycles = 110_000
    # Slots stay busy longer behind a slower memory: the clients of the jobs behind hold more
    # of them at once, and the spare slots run out more often.
    read_latency = (10, 100)

    async def body(self):
        env = self.env
        rng = env.rng
        records = []
        env.driver.record_listeners.append(lambda q, rec, cyc: records.append((q, rec)))
        queues = rng.sample(range(env.cfg.num_queues), min(3, env.cfg.num_queues))
        await self.start_quar(sorted(queues))
        room = self.tmodel.rd_quar_max
        w = self.window_bytes
        desc = env.gen.hash_job(qm.MODE_SHA256, rng.randrange((room + 2) * w, (room + 4) * w))
        windows = self.windows_of(desc)
        self.report(f"q={queues[0]} SHA-256 {desc.src_len} bytes at 0x{desc.src_addr:x} "
                    f"({len(windows)} bursts), {room} of them held")
        self.hold(desc, sorted(rng.sample(windows, room)))
        exp = (await self.submit(queues[0], [desc]))[0]
        self.timed_out(exp)
        window = self.tmodel.window(False)
        await self.wait_jobs([exp], room * window[1] + MAX_IDLE, "the held job's time-outs")
        for _ in range(room):
            self.tmodel.quarantine(False)
        await self.expect_quar(f"{room} bursts of one client quarantined")
        self.check_detail(exp, records)
        if env.rd.held_bursts != room:
            self.error(f"{env.rd.held_bursts} bursts held, expected {room}")
        batches = BATCHES_MULTI_CORE if env.cfg.num_cores > 1 else BATCHES_ONE_CORE
        for batch in range(batches):
            exps = []
            for i, q in enumerate(queues):
                third = qm.MODE_SHA512 if i == 2 else \
                    rng.choice([qm.MODE_SHA512, qm.MODE_SHA3_256])
                modes = [qm.MODE_SHA256] * 4 + [third]
                rng.shuffle(modes)
                jobs = [env.gen.hash_job(m, rng.randint(*BEHIND_LEN)) for m in modes]
                self.report(f"batch {batch} q={q}: " + ", ".join(
                    f"{qm.MODE_NAMES[d.mode]} {d.src_len}" for d in jobs))
                exps += await self.submit(q, jobs)
            await self.wait_jobs(exps, MAX_IDLE, f"batch {batch} behind the quarantined bursts")
        await self.expect_quar("with the jobs behind done")
        await self.release()
        await self.check_log(room)
        await self.later_traffic(queues)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {env.cpl_sb.summary()}")
