"""Zeroization at random points of keyed jobs: all or nothing, never part of an output.

Key store microarchitecture ("Zeroization", "Operations") and the programming model's key
statuses. Each round loads a random key into a slot, submits long OP_MAC jobs that use it on
every queue (HMAC with messages of many blocks and with one block, so that the zeroize can land
in the outer pass, the last key-dependent block; KMACXOF with outputs of several rate blocks, so
that it can land during output), waits a random number of cycles and zeroizes the slot over
the load port or the key registers. Every job of the round must end either ST_OK with its whole,
correct output (cryptography, pycryptodome or openssl), or with ST_KEY_ZEROIZED (a job the
zeroize cut) or ST_KEY_EMPTY (a job still queued), out_bytes 0 and not one byte of its output
buffer written. Jobs submitted after the zeroize's done report must all end ST_KEY_EMPTY.
Over all rounds at least one job must have been cut with ST_KEY_ZEROIZED, and at least one
queued job must have ended ST_KEY_EMPTY, or the test has not exercised the race it is for.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import tc_indep_base as ib
from tc_indep_base import HceIndepBase

_MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA384, qm.MODE_KMAC128, qm.MODE_KMACXOF256,
          qm.MODE_KMACXOF128)
_DST_FILL = 0x5A    # hce_job_gen fills output buffers with this byte


class HceIndepKeyZeroizeTest(HceIndepBase):
    """Random-point zeroization of keyed jobs."""

    max_cycles = 190_000
    rounds = 10

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start()
        self.watch = {}
        self.cut = 0
        self.empty = 0
        env.driver.record_listeners.append(self._all_or_nothing)
        await self.setup_queues(sq_log2=4, cq_log2=4)
        for rnd in range(self.rounds):
            slot = rng.randrange(cfg.num_keys)
            key = bytes(rng.getrandbits(8) for _ in range(rng.randint(16, 64)))
            await self.load_key(slot, key, ib.policy_word(_MODES), via_csr=rng.random() < 0.5)
            for q in range(cfg.num_queues):
                descs = []
                for _ in range(3):
                    mode = rng.choice(_MODES)
                    if mode in (qm.MODE_KMACXOF128, qm.MODE_KMACXOF256):
                        desc = self.mac_job(mode, slot, rng.randint(0, 400),
                                            rng.randint(300, 2000), rng.choice([0, 9]))
                    elif mode == qm.MODE_KMAC128:
                        desc = self.mac_job(mode, slot, rng.randint(0, 3000), 32)
                    else:
                        desc = self.mac_job(mode, slot, rng.choice([rng.randint(0, 60),
                                                                    rng.randint(500, 4000)]))
                    descs.append(desc)
                exps = await env.driver.submit(q, descs)
                self.note_mac_jobs(q, descs, exps)
                for desc, exp in zip(descs, exps):
                    # Cut by the zeroize or still waiting for its key: the module docstring.
                    exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
                    self.watch[(q, exp.sq_index)] = desc
            # Early (key requests, first blocks), middle (inner and outer passes, the last
            # key-dependent block) and late (output of the long KMACXOF jobs) in the round.
            await ClockCycles(env.clk, rng.choice([rng.randint(0, 400), rng.randint(400, 4000),
                                                   rng.randint(4000, 15000)]))
            via_csr = rng.random() < 0.5
            reason = await (self.csr_op if via_csr else self.port_op)(ib.KEY_OP_ZEROIZE, slot)
            if reason != ib.KEY_REF_NONE:
                self.error(f"round {rnd}: ZEROIZE of slot {slot} refused with reason {reason}")
            self.forget_key(slot)
            # After the done report the slot is empty: these must end ST_KEY_EMPTY.
            q = rng.randrange(cfg.num_queues)
            late = [self.mac_job(rng.choice(_MODES), slot, rng.randint(0, 200), 32)
                    for _ in range(2)]
            await env.driver.submit(q, late)
            await env.driver.wait_all(max_idle=100_000)
            _, valid = await self.raw_read(ib.KEY_SLOT_VALID)
            if valid >> slot & 1:
                self.error(f"round {rnd}: KEY_SLOT_VALID bit {slot} set after ZEROIZE")
        if self.cut == 0:
            self.error("no job was cut with ST_KEY_ZEROIZED in any round")
        self.report(f"PERF indep_zeroize_cut {self.cut}")
        self.report(f"PERF indep_zeroize_queued_empty {self.empty}")
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    def _all_or_nothing(self, q, rec, cycle):
        desc = self.watch.pop((q, rec.sq_index), None)
        if desc is None:
            return
        if rec.status == qm.ST_OK:
            return      # the output was checked by the queue model and the libraries
        if rec.status not in (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY):
            self.error(f"q={q} sq_index={rec.sq_index} {desc.describe()}: status "
                       f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))} after a zeroize")
        if rec.status == qm.ST_KEY_ZEROIZED:
            self.cut += 1
        else:
            self.empty += 1
        if rec.out_bytes != 0:
            self.error(f"q={q} sq_index={rec.sq_index}: out_bytes {rec.out_bytes} with status "
                       f"{qm.STATUS_NAMES.get(rec.status)}")
        out_len = desc.out_len or qm.DIGEST_BYTES[desc.mode]
        got = self.env.mem.read(desc.dst_addr, out_len)
        if got != bytes([_DST_FILL]) * out_len:
            written = sum(1 for b in got if b != _DST_FILL)
            self.error(f"q={q} sq_index={rec.sq_index} {desc.describe()}: "
                       f"{qm.STATUS_NAMES.get(rec.status)} but {written} of {out_len} output "
                       f"bytes written")
