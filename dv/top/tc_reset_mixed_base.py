"""Base of the single-domain reset tests with sessions, chain jobs and MAC jobs in flight.

Programming model ("Reset of one domain alone", "Accounting", "Multi-part sessions",
"Reset"), context store microarchitecture ("Reset") and key store microarchitecture ("As
built"). A key is loaded over the port; every queue gets a multi-part session of its own slot
(OP_INIT, two OP_UPDATE and OP_FINAL of SHA-256, SHA-512, SHA3-256 or SHAKE128, random chunk
sizes), chain jobs of SHA-256, SHA-512 and SHAKE256 and OP_MAC jobs on the key, with memory
latency and backpressure. At a random point one domain's reset is asserted alone (`domain`,
"eclk" or "aclk") while jobs are in the engines:

* eclk alone: every descriptor submitted before the reset gets exactly one record (a second
  one fails the completion scoreboard and the bound checker): ST_OK with its model output, or,
  for a job the reset ended or one that ran after it on an emptied slot, an error status
  (ST_ABORTED, ST_CTX_INVALID, ST_KEY_EMPTY) with out_bytes 0; at least one ended ST_ABORTED.
* aclk alone: no job that started before the reset writes memory or a record after it (every
  write permission is revoked); the queues are set up again on fresh rings and every
  descriptor without a record is submitted again, predicted by a fresh model (every context
  and key slot empty: the reset of the bus domain alone empties the context store and the key
  store).

Then, in both cases, KEY_SLOT_VALID reads 0 and a clean round runs, every record and output
checked in full: OP_CLEAR on the slots used, new sessions on them whose outputs equal the
one-shot results of hashlib, chain jobs against the sequencer model, and OP_MAC jobs on the key
loaded again against the model, cryptography and hashlib.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
import hce_seq_model as sm
from hce_key_test_base import HceKeyTestBase
from tc_ctx_base import HceCtxTestBase
from tc_reset_mac_base import pulse_domain_reset

SESSION_MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHAKE128)
ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
KEY_SLOT = 0
# aclk cycles with no record that end a wait (the longest job here is a few thousand cycles)
MAX_IDLE = 60_000
# Statuses a job in flight at a reset of one domain may end with instead of its own.
RESET_STATUSES = (qm.ST_ABORTED, qm.ST_CTX_INVALID, qm.ST_KEY_EMPTY)


class HceResetMixedTestBase(HceCtxTestBase, HceKeyTestBase):
    """One domain's reset alone with sessions, chains and MAC jobs in flight."""

    max_cycles = 1_500_000
    domain = None

    def _sessions(self):
        """One session per queue on slot q: its parts in order, and the sessions."""
        env = self.env
        gen = env.gen
        rng = env.rng
        jobs = {}
        sessions = []
        for q in range(env.cfg.num_queues):
            ses = self.new_session(q, q, rng.choice(SESSION_MODES))
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 600)))
            for _ in range(2):
                ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(0, 2000)))
            ses.part(gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 300)))
            jobs[q] = list(ses.parts)
            sessions.append(ses)
        return jobs, sessions

    def _others(self, count):
        """Chain jobs and OP_MAC jobs on the key slot, in random order."""
        env = self.env
        rng = env.rng
        out = []
        for n in range(count):
            if n % 2:
                mode = rng.choice(sm.SEQ_MODES)
                out.append(env.gen.random_chain_job(mode, False, steps=rng.randint(1, 6)))
            else:
                out.append(self.mac_desc(rng.choice(qm.MAC_MODES), KEY_SLOT,
                                         rng.randint(100, 1500)))
        rng.shuffle(out)
        return out

    def _mixed_round(self, per_queue):
        """queue -> descriptors: the queue's session with other jobs between its parts."""
        rng = self.env.rng
        jobs, sessions = self._sessions()
        for q, parts in jobs.items():
            mixed = []
            for part in parts:
                mixed.append(part)
                mixed += self._others(rng.randint(0, per_queue))
            jobs[q] = mixed
        return jobs, sessions

    async def _write_round(self, jobs):
        """Write every descriptor (the rings hold them all) and ring the doorbells."""
        drv = self.env.driver
        exps = []
        for q, descs in jobs.items():
            for desc in descs:
                exps.append(self.write_job(q, desc))
        for q in jobs:
            await drv.doorbell(q)
        return exps

    async def _pulse_reset(self):
        return await pulse_domain_reset(self.env, self.domain)

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        self.start_keys()
        await self.prepare(latency=(0, 30), backpressure=0.1, ring_log2=5)
        key = self.random_key(rng.randint(4, 64))
        self.expect("key load", await self.load(KEY_SLOT, key, ALL_MODES), 0)
        statuses = {}

        def on_record(q, rec, cycle):
            statuses[rec.status] = statuses.get(rec.status, 0) + 1

        drv.record_listeners.append(on_record)
        jobs, _ = self._mixed_round(2 if cfg.num_queues > 2 else 4)
        exps = await self._write_round(jobs)
        for exp in exps:
            # A job in flight at the reset may end aborted, find its session slot or key
            # emptied by the reset (programming guide, "Reset of one domain alone").
            exp.alt_status = RESET_STATUSES
        await ClockCycles(env.clk, rng.randint(1500, 5000))
        before = sum(statuses.values())
        resubmit = await self._pulse_reset()
        self.slot_emptied(KEY_SLOT)
        again = 0
        if self.domain == "eclk":
            await drv.wait_all(max_idle=MAX_IDLE)
            allowed = (qm.ST_OK, qm.ST_ABORTED, qm.ST_CTX_INVALID, qm.ST_KEY_EMPTY)
            for status, count in statuses.items():
                if status not in allowed:
                    self.fail(f"{count} records {qm.STATUS_NAMES.get(status, hex(status))} "
                              f"with the eclk reset alone; expected one of "
                              f"{[qm.STATUS_NAMES[s] for s in allowed]}")
            if not statuses.get(qm.ST_ABORTED):
                self.fail(f"no job ended ST_ABORTED: the reset found no job in an engine "
                          f"({statuses})")
            self.model.reset_engine()
            await drv.check_and_clear_irqs()
        else:
            # The rings start again from index 0 with a fresh model: every slot is empty.
            model = self.model
            model.__init__(cfg, env.mem, env.mem.fault)
            self.start_keys()
            await self.setup_queues(sq_log2=5, cq_log2=5)
            await self.wait_key_ready()
            again = sum(len(d) for d in resubmit.values())
            await self.submit_all({q: d for q, d in resubmit.items() if d}, max_idle=MAX_IDLE)
            await drv.check_and_clear_irqs()
        await self.wait_key_ready()
        self.expect("KEY_SLOT_VALID after the reset", await env.csr.read(km.KEY_SLOT_VALID), 0)
        # Clean round: the slots cleared first (a part that ran after an engine reset may have
        # opened a session the model does not follow), then everything checked in full.
        clears = {q: [env.gen.session_part(qm.OP_CLEAR, qm.MODE_SHA256, q)]
                  for q in range(cfg.num_queues)}
        for exp in await self._write_round(clears):
            exp.alt_status = RESET_STATUSES
        await drv.wait_all(max_idle=MAX_IDLE)
        self.model.reset_engine()
        self.expect("key load after the reset", await self.load(KEY_SLOT, key, ALL_MODES), 0)
        jobs, sessions = self._mixed_round(1 if cfg.num_queues > 2 else 2)
        await self.submit_all(jobs, max_idle=MAX_IDLE)
        checked, unchecked = self.check_sessions(sessions)
        self.require(checked == len(sessions), f"{checked} of {len(sessions)} sessions checked "
                     f"against the one-shot result after the reset ({unchecked} without a "
                     f"library)")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): {self.domain} reset alone with sessions, chains and "
                    f"MAC jobs in flight: {before} records before it, records by status "
                    f"{ {qm.STATUS_NAMES.get(k, k): v for k, v in statuses.items()} }, {again} "
                    f"descriptors submitted again, {checked} sessions checked after it; "
                    f"{env.cpl_sb.summary()}")
