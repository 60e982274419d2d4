"""Zeroization of short MAC jobs with more jobs queued behind them, at every phase of the job.

Programming model ("Keys and MAC jobs") and engine microarchitecture (the core zeroization
after a cut job): a zeroization before a MAC job's release point ends it with
ST_KEY_ZEROIZED (ST_KEY_EMPTY while it waits for its key), one after it lets the job finish
with ST_OK; the engine then zeroizes the core before it takes the next job's pass command, so
that the jobs queued behind a cut job start on a core that holds none of its key-dependent
state, and finish with their own results. The window this test reaches is a cut job whose
next job's command is already offered while the core still finishes the cut pass: short jobs
(0 to 120 bytes) keep the next job close behind, and the checker hce_engine_int_chk asserts
that no pass command or midstate enters the core before its zeroization (its cover points
c_cmd_owed and c_mid_owed show the window reached).

Each round loads the raced slot, submits one short MAC job on it (HMAC-SHA-256 mostly, also
HMAC-SHA-512 and KMAC128) and, behind it on the same queue, hash jobs of other modes and a MAC
job on the other key slot, as many as keep every core busy; the raced slot is zeroized D aclk
cycles after the doorbell, D swept over the rounds from 0 to the job's measured duration plus
40 (a calibration job per mode, with no zeroization, measures it), with 0 to 7 cycles of
jitter. The raced job may end ST_OK, ST_KEY_ZEROIZED or ST_KEY_EMPTY, and writes nothing at
dst unless ST_OK; every other job ends as the queue model predicts, its output checked against
the libraries by the digest scoreboard. The memory has a fixed latency and no backpressure.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import HceTbClock

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
MEM_LATENCY = 20
ROUNDS = 24
RACED_MODES = (qm.MODE_SHA256, qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_KMAC128)
BEHIND_MODES = (qm.MODE_SHA3_256, qm.MODE_SHA256, qm.MODE_SHAKE128, qm.MODE_SHA512)
ALLOWED = (qm.ST_OK, qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)


class HceKeyZeroizeWindowTest(HceKeyTestBase):
    """Short MAC jobs zeroized at every phase, with jobs queued behind them."""

    max_cycles = 600_000

    def _raced(self, mode, slot):
        rng = self.env.rng
        return self.mac_desc(mode, slot, rng.randint(0, 120),
                             32 if mode in qm.KMAC_MODES else 0)

    def _untouched(self, desc):
        length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
        return self.env.mem.read(desc.dst_addr, length) == bytes([DST_FILL]) * length

    async def _duration(self, q, desc):
        """aclk cycles from the doorbell to the record of desc, run alone."""
        env = self.env
        start = HceTbClock.cycle()
        await env.driver.submit(q, [desc])
        await env.driver.wait_all()
        return HceTbClock.cycle() - start

    def _behind(self, other_slot):
        """Jobs queued behind the raced one: hash jobs of other modes and a MAC job on the
        other key slot, two per core and two more."""
        env = self.env
        rng = env.rng
        jobs = []
        for k in range(2 * env.cfg.num_cores + 2):
            if k == 1 and other_slot is not None:
                jobs.append(self.mac_desc(qm.MODE_SHA256, other_slot, rng.randint(0, 120), 0))
                continue
            mode = BEHIND_MODES[k % len(BEHIND_MODES)]
            jobs.append(env.gen.hash_job(mode, rng.randint(0, 200),
                                         32 if mode in qm.XOF_MODES else 0))
        return jobs

    async def body(self):
        env = self.env
        rng = env.rng
        self.start_keys()
        env.set_latency(read=(MEM_LATENCY, MEM_LATENCY), write_resp=(MEM_LATENCY, MEM_LATENCY))
        env.set_backpressure(0.0)
        await self.setup_queues(sq_log2=4, cq_log2=4)
        q = 0
        raced_slot = 0
        other_slot = 1 if env.cfg.num_keys > 1 else None
        self.expect("load of the raced slot",
                    await self.load(raced_slot, self.random_key(rng.randint(1, 64)), ALL_MODES), 0)
        if other_slot is not None:
            self.expect("load of the other slot",
                        await self.load(other_slot, self.random_key(rng.randint(1, 64)),
                                        ALL_MODES), 0)
        spans = {}
        for mode in set(RACED_MODES):
            spans[mode] = await self._duration(q, self._raced(mode, raced_slot))
        seen = {}
        for rnd in range(ROUNDS):
            mode = RACED_MODES[rnd % len(RACED_MODES)]
            if rnd:
                self.expect(f"round {rnd} load",
                            await self.load(raced_slot, self.random_key(rng.randint(1, 64)),
                                            ALL_MODES, via_csr=bool(rnd & 1)), 0)
            desc = self._raced(mode, raced_slot)
            got = []

            def on_record(rq, rec, cycle, desc=desc, got=got):
                if rq == q and rec.tag == desc.tag and not got:
                    got.append(rec)

            env.driver.record_listeners.append(on_record)
            exps = await env.driver.submit(q, [desc] + self._behind(other_slot))
            # The raced job may end in any of the allowed ways; its digest is checked when
            # it ends ST_OK.
            exps[0].alt_status = tuple(s for s in ALLOWED if s != qm.ST_OK)
            delay = (spans[mode] + 40) * rnd // ROUNDS + rng.randint(0, 7)
            await ClockCycles(env.clk, max(1, delay))
            reason = await self.zeroize(raced_slot, via_csr=bool(rnd & 2))
            self.expect(f"round {rnd} zeroize", reason, 0)
            await env.driver.wait_all()
            env.driver.record_listeners.remove(on_record)
            status = got[0].status if got else None
            if status not in ALLOWED:
                env.driver.errors.append(f"{self.get_type_name()}: round {rnd} {desc.describe()} "
                                         f"zeroized {delay} cycles after its doorbell: status "
                                         f"{qm.STATUS_NAMES.get(status, status)}")
            elif status != qm.ST_OK and not self._untouched(desc):
                env.driver.errors.append(f"{self.get_type_name()}: round {rnd}: status "
                                         f"{qm.STATUS_NAMES[status]} but its output buffer was "
                                         f"written")
            key = qm.STATUS_NAMES.get(status, status)
            seen[key] = seen.get(key, 0) + 1
        if not seen.get(qm.STATUS_NAMES[qm.ST_KEY_ZEROIZED]):
            env.driver.errors.append(f"{self.get_type_name()}: no raced job ended "
                                     f"ST_KEY_ZEROIZED: the window was not reached")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): job spans {spans} aclk; raced "
                    f"statuses {dict(sorted(seen.items()))}; {env.cpl_sb.summary()}")
