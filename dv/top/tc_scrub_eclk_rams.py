"""Scrubbing of the engine-side RAMs: an injected single-bit error in an idle key slot, an idle
context slot and a live node stack word is found, corrected and written back.

RAS unit microarchitecture ("Scrubbing", "Injection", "Error word and record"), key store
("Scrubbing and errors") and context store ("Reliability and scrubbing"). Every walk is off
(SCRUB_CTRL.ENABLE 0) while the error is planted with a write injection (INJ_KEY, INJ_CTX,
INJ_STACK: one flipped data bit on the next write of the RAM), RAS_CTRL.LOG_CORR is 1 and
INTERVAL is 16; then only that RAM's walk is enabled:

* key slot: the LOAD of a 64-byte key takes the flip; the KEY walk must set SCRUB_STATUS.FIXED
  and PASS of the key store within the bound of a pass, CNT_KEY must count one CORR and no
  UNCORR, the log must hold one KEY CORR record with job_valid 0 naming a word of that slot;
  then HMAC-SHA-512 and KMAC256 jobs on the slot (the fetch reads all eight words) end ST_OK
  with the libraries' MACs and CNT_KEY still counts one: the word was written back;
* context slot: the commit of an OP_INIT of a SHA-256 session takes the flip; the CTX walk
  (every word of the array is eligible once the zero fill has finished) must set FIXED within
  the bound of a pass (PASS is not waited for: a pass takes over 80,000 cycles at
  Datacenter-RoT), with CNT_CTX and one CTX CORR record naming the slot as above; then
  OP_UPDATE and OP_FINAL give hashlib's digest and CNT_CTX still counts one;
* node stack: the STACK walk is enabled while a 32-leaf SHA-512 tree job (n = 64, a whole
  core, no spill) runs with a 50 to 100 cycle memory, and INJ_STACK is armed at a random point
  of the job (the next push takes the flip). A pushed node is scrubbed only if it is still on
  the stack when the walk reaches it, so the job is repeated, up to three times, until
  SCRUB_STATUS.FIXED of the node stack is set; each root must be the model's (a word
  corrected by the pop instead counts too), and the log must then hold a STACK CORR record
  with job_valid 0.

A case whose injection is never applied (DONE not set) or whose walk never reports is a
failure, not a skip.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_key_test_base import HceKeyTestBase
from hce_ras_test_base import CTRL_LOG_CORR, LOG_SETTLE_CYCLES, HceRasTestBase
from tc_ctx_base import HceCtxTestBase

INTERVAL = 16
SCRUB_BIT = {rm.RAS_SRC_CTX: 1, rm.RAS_SRC_KEY: 2, rm.RAS_SRC_STACK: 3}
FIXED_LSB = 16
KEY_WORD_BITS = 3          # key store address {slot, word}, eight words a slot
CTX_WORD_BITS = 6          # context store address {slot, word}, 64 words a slot
ECLK_PER_ACLK = 1.25       # the specification's clocks: 2.5 ns against 2.0 ns
STACK_ATTEMPTS = 3
ALL_MODES = 0x3F | (0xF << 16) | (0xFF << 24)


class HceScrubEclkRamsTest(HceCtxTestBase, HceRasTestBase, HceKeyTestBase):
    """The key, context and node stack walks find and fix a planted single-bit error."""

    max_cycles = 540_000

    async def _walk(self, src, words, need_pass=True):
        """Enable the walk of one RAM and wait for FIXED (and PASS); returns True when seen."""
        bit = SCRUB_BIT[src]
        await self.wr("SCRUB_STATUS", 0xF << FIXED_LSB | 0xF)
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | 1 << bit)
        want = 1 << (FIXED_LSB + bit) | (1 << bit if need_pass else 0)
        # One scrub read per INTERVAL at each eligible word, one cycle at the others, and a
        # corrected word's write-back: a pass is at most words x (INTERVAL + 2) eclk cycles.
        bound = int(words * (INTERVAL + 2) * ECLK_PER_ACLK) + 2000
        status = 0
        for _ in range(bound // 250 + 1):
            status = await self.rd("SCRUB_STATUS")
            if status & want == want:
                break
            await ClockCycles(self.env.clk, 250)
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        if status & want != want:
            self.error(f"{rm.SRC_NAMES[src]} walk: SCRUB_STATUS 0x{status:08x} after {bound} "
                       f"cycles, expected 0x{want:08x} (FIXED{' and PASS' if need_pass else ''})")
            return False
        return True

    async def _check_log(self, src, slot, word_bits):
        await ClockCycles(self.env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls, r.err.job_valid, r.err.addr >> word_bits) for r, _ in log]
        want = [(src, rm.RAS_CLASS_CORR, False, slot)]
        if got != want:
            self.error(f"{rm.SRC_NAMES[src]}: log {[r.err.describe() for r, _ in log]}, "
                       f"expected one CORR record with job_valid 0 naming slot {slot}")

    async def _plant(self, src, action):
        """Arm a one-bit write injection of `src`, run `action`, require DONE."""
        reg = await self.arm_ram(src, [self.env.rng.randrange(64)], on_read=False)
        await action()
        if not await self.wait_done(reg, max_polls=100, step=50):
            self.error(f"{reg}: DONE not set, the injection was not applied")
            await self.disarm(reg)
            return False
        await self.wr(reg, 1 << 3)
        return True

    async def _key_case(self):
        env = self.env
        rng = env.rng
        slot = rng.randrange(env.cfg.num_keys)
        key = self.random_key(64)

        async def load():
            self.expect("key load", await self.load(slot, key, ALL_MODES), 0)

        if not await self._plant(rm.RAS_SRC_KEY, load):
            return
        if await self._walk(rm.RAS_SRC_KEY, env.cfg.num_keys << KEY_WORD_BITS):
            self.expect_eq("CNT_KEY after the walk", await self.rd("CNT_KEY"), 1)
            await self._check_log(rm.RAS_SRC_KEY, slot, KEY_WORD_BITS)
        jobs = [self.mac_desc(qm.MODE_SHA512, slot, rng.randint(0, 300), 0),
                self.mac_desc(qm.MODE_KMAC256, slot, rng.randint(0, 300), 64)]
        await self.submit_all({0: jobs})
        self.expect_eq("CNT_KEY after the MAC jobs", await self.rd("CNT_KEY"), 1)

    async def _ctx_case(self):
        env = self.env
        rng = env.rng
        ses = self.new_session(rng.randrange(env.cfg.num_ctx), 0, qm.MODE_SHA256)
        ses.part(env.gen, qm.OP_INIT, rng.randbytes(rng.randint(64, 300)))

        async def init():
            await self.submit_all({0: [ses.parts[0]]})

        if not await self._plant(rm.RAS_SRC_CTX, init):
            return
        # The walk reaches the word within one pass (over 80,000 cycles at Datacenter-RoT):
        # FIXED is waited for, not the end of the pass.
        if await self._walk(rm.RAS_SRC_CTX, env.cfg.num_ctx << CTX_WORD_BITS, need_pass=False):
            self.expect_eq("CNT_CTX after the walk", await self.rd("CNT_CTX"), 1)
            await self._check_log(rm.RAS_SRC_CTX, ses.slot, CTX_WORD_BITS)
        ses.part(env.gen, qm.OP_UPDATE, rng.randbytes(rng.randint(1, 300)))
        ses.part(env.gen, qm.OP_FINAL, rng.randbytes(rng.randint(0, 70)))
        await self.submit_all({0: ses.parts[1:]})
        self.check_sessions([ses])
        self.expect_eq("CNT_CTX after the session", await self.rd("CNT_CTX"), 1)

    async def _stack_case(self):
        env = self.env
        rng = env.rng
        drv = env.driver
        env.set_latency(read=(50, 100), write=(0, 20))
        await self.wr("SCRUB_STATUS", 0xF << FIXED_LSB | 0xF)
        await self.wr("SCRUB_CTRL", INTERVAL << 16 | 1 << SCRUB_BIT[rm.RAS_SRC_STACK])
        fixed = False
        applied = 0
        for attempt in range(STACK_ATTEMPTS):
            before = await self.rd("CNT_STACK")
            tree = env.gen.random_tree_job(qm.MODE_SHA512, 32, cfg=env.cfg, n=64,
                                           flags=1 << qm.FLAG_NO_PAIR)
            self.write_job(0, tree)
            await drv.doorbell(0)
            await ClockCycles(env.clk, rng.randint(200, 1500))
            reg = await self.arm_ram(rm.RAS_SRC_STACK, [rng.randrange(64)], on_read=False)
            await drv.wait_all(max_idle=60_000)
            if not await self.wait_done(reg, max_polls=4, step=50):
                await self.disarm(reg)
                continue
            applied += 1
            await self.wr(reg, 1 << 3)
            after = await self.rd("CNT_STACK")
            if (after & 0xFFFF) - (before & 0xFFFF) < 1 or after >> 16 != before >> 16:
                self.error(f"tree attempt {attempt}: CNT_STACK 0x{before:08x} -> "
                           f"0x{after:08x}, expected at least one more CORR and no UNCORR")
            if await self.rd("SCRUB_STATUS") & 1 << (FIXED_LSB + SCRUB_BIT[rm.RAS_SRC_STACK]):
                fixed = True
                break
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        env.set_latency(read=(0, 20), write=(0, 20))
        if not fixed:
            self.error(f"node stack: SCRUB_STATUS.FIXED never set in {STACK_ATTEMPTS} tree jobs "
                       f"with the walk on; the injection was applied in {applied} of them")
            return
        await ClockCycles(env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        if (rm.RAS_SRC_STACK, rm.RAS_CLASS_CORR, False) not in \
                [(r.err.src, r.err.cls, r.err.job_valid) for r, _ in log]:
            self.error(f"node stack: log {[r.err.describe() for r, _ in log]} holds no STACK "
                       f"CORR record with job_valid 0")

    async def seq_body(self):
        env = self.env
        await self.prepare(latency=(0, 20), backpressure=0.0, ring_log2=4)
        self.start_keys()
        await self.wr("SCRUB_CTRL", INTERVAL << 16)
        passed = []
        for name, case in (("key", self._key_case), ("ctx", self._ctx_case),
                           ("stack", self._stack_case)):
            await self.clear_all()
            await self.wr("RAS_CTRL", CTRL_LOG_CORR)
            errors = len(env.driver.errors)
            await case()
            if len(env.driver.errors) == errors:
                passed.append(name)
        await self.wr("RAS_CTRL", 0)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): cases without an error "
                    f"{passed} of key, ctx, stack; {env.cpl_sb.summary()}")
