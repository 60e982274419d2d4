"""Base of the single-domain reset tests under MAC traffic: keys, records, resubmission.

Programming model ("Reset of one domain alone", "Accounting", "Keys and MAC jobs") and key
store microarchitecture ("Reset", "As built"). Keys are loaded into up to four slots (over the
port and the CSRs, one of them LOAD_LOCK), and HMAC, KMAC and KMACXOF jobs with a few OP_HASH
jobs among them run on every queue with memory latency and backpressure; at a random point
one domain's reset is asserted alone (`domain`, "eclk" or "aclk"), while MAC jobs are in the
engines:

* eclk alone: every job in an engine ends ST_ABORTED with out_bytes 0; descriptors not yet in
  an engine run after the reset and, their key slots being empty, a MAC job among them ends
  ST_KEY_EMPTY with its output buffer untouched (an OP_HASH job ST_OK); every descriptor gets
  exactly one record on the same rings (the completion scoreboard fails a second one), at least
  one job ended ST_ABORTED, and RAS_CAUSE.ERESET is set.
* aclk alone: no job that started before the reset writes memory or a record after it (every
  write permission is revoked, so the memory model fails such a write); the queues are set up
  again on fresh rings and every descriptor without a record is submitted again.

Then, in both cases: KEY_SLOT_VALID and KEY_SLOT_LOCKED read 0 (the reset emptied every slot
and cleared every lock), an OP_HASH job on every queue ends ST_OK, a MAC job on a slot loaded
before the reset ends ST_KEY_EMPTY, the same keys are loaded again (the formerly locked slot
included), and the resubmitted descriptors and a round of new MAC jobs on every queue end
ST_OK with MACs that the queue model and the digest scoreboard check against cryptography,
the standard library's hmac, pycryptodome and the openssl command line.
"""

from cocotb.triggers import ClockCycles, FallingEdge, Timer

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_regs import HceRegs

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
CAUSE_ERESET = 1 << 9
RAS_CAUSE = HceRegs.RAS_BASE + 0x04
# aclk cycles with no record that end a wait for a few short jobs
SHORT_IDLE = 10_000


async def pulse_domain_reset(env, domain, cycles=12):
    """Pulse the reset of one domain ("eclk" or "aclk") alone under traffic (the bus reset
    low for `cycles` aclk cycles). Returns, for the bus reset, the descriptors of each queue
    that have no record (for the engine reset, none)."""
    dut = env.dut
    rng = env.rng
    if domain == "eclk":
        dut.erst_ni.value = 0
        await ClockCycles(dut.eclk_i, rng.randint(4, 40))
        await FallingEdge(dut.eclk_i)
        dut.erst_ni.value = 1
        return {}
    env.driver.stop_head_updates()
    await env.csr.master.wait()
    await Timer(rng.randint(1, 1999), unit="ps")
    # No await between this list and the reset: no record can come in between.
    resubmit = {q: [e.desc for e in sorted(st.outstanding.values(), key=lambda e: e.sq_index)]
                for q, st in enumerate(env.model.queues)}
    dut.arst_ni.value = 0
    env.driver.forget()
    await ClockCycles(env.clk, cycles)
    await FallingEdge(env.clk)
    dut.arst_ni.value = 1
    await ClockCycles(env.clk, 40)
    return resubmit


class HceResetMacTestBase(HceKeyTestBase):
    """One domain's reset alone under MAC traffic (domain: "eclk" or "aclk")."""

    max_cycles = 540_000
    domain = None

    async def _load_keys(self, keys):
        for n, (slot, key) in enumerate(sorted(keys.items())):
            self.expect(f"load of slot {slot}", await self.load(slot, key, ALL_MODES,
                                                               via_csr=bool(n & 1),
                                                               lock=n == 0), 0)

    def _jobs(self, slots, count):
        rng = self.env.rng
        out = []
        for _ in range(count):
            if rng.random() < 0.2:
                out.append(self.env.gen.random_hash_job(qm.HASH_MODES, max_len=1500))
            else:
                out.append(self.mac_desc(rng.choice(qm.MAC_MODES), rng.choice(slots),
                                         rng.randint(200, 2500)))
        return out

    async def _pulse_reset(self):
        return await pulse_domain_reset(self.env, self.domain)

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        self.start_keys()
        env.set_latency(read=(0, 30), write=(0, 30), write_resp=(0, 30))
        env.set_backpressure(0.1)
        await self.setup_queues(sq_log2=4, cq_log2=4)
        slots = rng.sample(range(cfg.num_keys), min(4, cfg.num_keys))
        keys = {s: self.random_key(rng.randint(4, 64)) for s in slots}
        await self._load_keys(keys)
        statuses = {}
        recorded = set()
        descs = {}

        def on_record(q, rec, cycle):
            statuses[rec.status] = statuses.get(rec.status, 0) + 1
            recorded.add((q, rec.sq_index))
            desc = descs.get((q, rec.sq_index))
            if desc is not None and rec.status == qm.ST_KEY_EMPTY:
                length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
                if env.mem.read(desc.dst_addr, length) != bytes([DST_FILL]) * length:
                    drv.errors.append(f"{name}: q{q}[{rec.sq_index}] ST_KEY_EMPTY but its "
                                      f"output buffer was written")

        drv.record_listeners.append(on_record)
        per_q = 5 if cfg.num_queues > 2 else 8
        for q in range(cfg.num_queues):
            for exp in await drv.submit(q, self._jobs(slots, per_q)):
                # In an engine at the reset: ST_ABORTED; a MAC job not yet in one finds its
                # slot emptied by the reset: ST_KEY_EMPTY (module docstring).
                exp.alt_status = (qm.ST_ABORTED, qm.ST_KEY_EMPTY) if \
                    exp.desc.opcode == qm.OP_MAC else (qm.ST_ABORTED,)
                descs[(q, exp.sq_index)] = exp.desc
        await ClockCycles(env.clk, rng.randint(800, 3000))
        before = len(recorded)
        resubmit = await self._pulse_reset()
        for slot in slots:
            self.slot_emptied(slot)
        if self.domain == "eclk":
            await drv.wait_all(max_idle=40_000)
            for status, count in statuses.items():
                if status not in (qm.ST_OK, qm.ST_ABORTED, qm.ST_KEY_EMPTY):
                    drv.errors.append(f"{name}: {count} records "
                                      f"{qm.STATUS_NAMES.get(status, hex(status))} after the "
                                      f"eclk reset alone; expected ST_OK, ST_ABORTED or "
                                      f"ST_KEY_EMPTY")
            if not statuses.get(qm.ST_ABORTED):
                drv.errors.append(f"{name}: no job ended ST_ABORTED: the reset found no job in "
                                  f"an engine ({statuses})")
            cause = await env.csr.read(RAS_CAUSE)
            if statuses.get(qm.ST_ABORTED) and not cause & CAUSE_ERESET:
                drv.errors.append(f"{name}: RAS_CAUSE 0x{cause:03x}: ERESET not set")
            await drv.check_and_clear_irqs()
        else:
            # The rings start again from index 0: the records after the reset name new
            # descriptors, not the ones submitted before it.
            descs.clear()
            env.model.__init__(cfg, env.mem, env.mem.fault, env.model.supported_opcodes)
            self.start_keys()
            await self.setup_queues(sq_log2=4, cq_log2=4)
        await self.wait_key_ready()
        self.expect("KEY_SLOT_VALID after the reset", await env.csr.read(km.KEY_SLOT_VALID), 0)
        self.expect("KEY_SLOT_LOCKED after the reset", await env.csr.read(km.KEY_SLOT_LOCKED), 0)
        # Unkeyed jobs first, on every queue, so that a hang of the keyed path shows apart.
        # Each of these short jobs ends within a few thousand cycles: a hang shows in 10,000.
        for q in range(cfg.num_queues):
            await drv.submit(q, [env.gen.random_hash_job(qm.HASH_MODES, max_len=300)])
        await drv.wait_all(max_idle=SHORT_IDLE)
        # A slot loaded before the reset is empty (the queue model predicts ST_KEY_EMPTY).
        for exp in await drv.submit(0, [self.mac_desc(qm.MODE_SHA256, slots[0], 100, 0)]):
            descs[(0, exp.sq_index)] = exp.desc
        await drv.wait_all(max_idle=SHORT_IDLE)
        await self._load_keys(keys)
        again = sum(len(d) for d in resubmit.values())
        for q, old in resubmit.items():
            if old:
                await drv.submit(q, old)
        for q in range(cfg.num_queues):
            for exp in await drv.submit(q, self._jobs(slots, 3)):
                descs[(q, exp.sq_index)] = exp.desc
        await drv.wait_all(max_idle=40_000)
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): {self.domain} reset alone under MAC traffic: "
                    f"{before} records before it, records by status "
                    f"{ {qm.STATUS_NAMES.get(k, k): v for k, v in statuses.items()} }, {again} "
                    f"descriptors submitted again; {env.cpl_sb.summary()}")
