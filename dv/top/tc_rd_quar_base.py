"""Base of the read quarantine tests: read bursts that stop part-way and are quarantined, and
the jobs that must still run behind them.

Written from the RAS unit microarchitecture ("Response time-outs", "Quarantine"), the read DMA
microarchitecture ("Reservation", "Response time-outs") and the programming model ("Response
time-outs", "Error statuses"). A quarantined read slot keeps its AXI ID, credit and buffer area
until its late response arrives; with at most NumSlots - NumClients slots quarantined (7 at
Datacenter-RoT, 1 at Secure-boot; the RAS reference model's TimeoutModel) the reservation still
gives every client a slot, so the block goes on at lower throughput, and the late response is
dropped and frees the slot.

The memory answers every burst 10 to 30 aclk cycles after its AR handshake (10 to 100 in
the tests that say so), ready bursts oldest first, so that a burst that is not held gets its
first beat within 100 + 2 + 15 x 16 cycles (behind 16 beats of every other burst in flight)
and its later beats one per cycle after it; TIMEOUT_CTRL is 0x0004_2828 (PRESCALE 4, RD_LIMIT
and WR_LIMIT 40 ticks): a time-out comes 39 to 40 ticks (624 to 640 cycles) after a burst's
last progress, past that bound, so only a held burst times out. A held burst returns its first
0 or 1 beats (at random, at most all but its last) and then stops; its other beats are held
until the test releases them. Every random choice (lengths, buffer addresses, the held byte,
the beats before the stop, the memory latency) comes from the test's generator, seeded by
HCE_SEED, which the report prints. Every wait has an aclk cycle bound, under the test's
watchdog.
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_ras_model as rm
from hce_ras_test_base import LOG_SETTLE_CYCLES, HceRasTestBase
from hce_sw_driver import HceHang
from hce_test_base import SEED

RD_LIMIT = 40
WR_LIMIT = 40
PRESCALE = 4
TIMEOUT_CTRL = RD_LIMIT | WR_LIMIT << 8 | PRESCALE << 16     # 0x0004_2828
READ_LATENCY = (10, 30)
WRITE_LATENCY = (10, 30)
BURST_BEATS = 16             # a read burst never crosses a window of 16 beats (read DMA)
MAX_READ_ID = 15
RING_LOG2 = 5                # 32-entry rings
# aclk cycles without a record that end a wait for the jobs behind the quarantine: a job of
# these tests takes at most a few thousand cycles, so this is a hang.
MAX_IDLE = 20_000
# aclk cycles to wait for the held bursts, once released, to leave the memory model.
RELEASE_CYCLES = 4_000
POLL = 50


class HceRdQuarBase(HceRasTestBase):
    """Held read bursts, their time-out and quarantine, the jobs behind, the release."""

    read_latency = READ_LATENCY

    async def start_quar(self, queues):
        env = self.env
        self.listen()
        env.set_latency(read=self.read_latency, write=WRITE_LATENCY)
        # Ready bursts oldest first: the bound on a burst's first beat above.
        env.rd.reorder = False
        await self.setup_queues(queues=queues, sq_log2=RING_LOG2, cq_log2=RING_LOG2)
        await self.clear_all()
        await self.wr("TIMEOUT_CTRL", TIMEOUT_CTRL)
        self.tmodel = rm.TimeoutModel(env.cfg, RD_LIMIT, WR_LIMIT, PRESCALE)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): HCE_SEED={SEED}, "
                    f"TIMEOUT_CTRL 0x{TIMEOUT_CTRL:08x}, read latency {self.read_latency} aclk "
                    f"cycles, quarantine room {self.tmodel.rd_quar_max} read slots")

    @property
    def window_bytes(self):
        return BURST_BEATS * self.env.cfg.axi_bytes

    def windows_of(self, desc):
        """The read bursts of a source: the 16-beat windows its bytes touch."""
        w = self.window_bytes
        return list(range(desc.src_addr // w, (desc.src_addr + desc.src_len - 1) // w + 1))

    def hold(self, desc, windows):
        """Hold the burst of each window of desc's source (a random byte of the source in
        it) after 0 or 1 beats, for ever, until release()."""
        env = self.env
        w = self.window_bytes
        held = []
        for win in windows:
            lo = max(desc.src_addr, win * w)
            hi = min(desc.src_addr + desc.src_len, (win + 1) * w)
            byte = env.rng.randrange(lo, hi)
            beats = env.rng.randint(0, 1)
            env.rd.hold_responses(byte, 1, None, beats=beats)
            held.append(f"0x{byte:x} after {beats} beat(s)")
        self.report(f"held bursts ({len(held)}): " + ", ".join(held))

    @staticmethod
    def timed_out(exp):
        """A job whose source read times out: ST_RD_TIMEOUT, no output, an interrupt."""
        exp.status = qm.ST_RD_TIMEOUT
        exp.out_bytes = 0
        exp.output = b""
        exp.irq = True

    async def wait_jobs(self, exps, max_idle, what):
        """Wait until every one of exps has its record; max_idle aclk cycles without any
        record is a hang."""
        env = self.env
        start = last = env.driver.now()
        seen = len(env.driver.records)
        while any(e.sq_index in env.model.queues[e.queue].outstanding for e in exps):
            if len(env.driver.records) != seen:
                seen = len(env.driver.records)
                last = env.driver.now()
            elif env.driver.now() - last > max_idle:
                raise HceHang(f"{self.get_type_name()}: {what}: no record for {max_idle} aclk "
                              f"cycles (aclk cycle {env.driver.now()}); {self.bus_text()}; "
                              f"outstanding: {env.driver.outstanding_text()}")
            await ClockCycles(env.clk, POLL)
        self.report(f"{what}: done in {env.driver.now() - start} aclk cycles")

    def bus_text(self):
        """The read side of the bus at a hang: whether the design still issues bursts."""
        env = self.env
        reads = [cycle for cycle, kind, _, _ in env.driver.bus_history if kind == "read"]
        last = reads[-1] if reads else None
        return (f"read memory: {len(env.rd.pending)} bursts pending ({env.rd.held_pending()} "
                f"held), {env.rd.bursts_served} served, last AR handshake at aclk cycle {last}")

    async def timeout_status(self):
        value = await self.rd("TIMEOUT_STATUS")
        return value & 0x1F, (value >> 16) & 1

    async def expect_quar(self, what):
        """TIMEOUT_STATUS against the time-out model: RD_QUAR, and STUCK only once the
        quarantine room was used up."""
        quar, stuck = await self.timeout_status()
        self.report(f"{what}: TIMEOUT_STATUS RD_QUAR {quar} STUCK {stuck}")
        self.expect_eq(f"{what}: TIMEOUT_STATUS.RD_QUAR", quar, self.tmodel.rd_quar)
        self.expect_eq(f"{what}: TIMEOUT_STATUS.STUCK", stuck, int(self.tmodel.stuck))

    def check_detail(self, exp, records):
        """The timed-out job's record names AXI_RD, TIMEOUT, its queue, job_valid (the read
        DMA microarchitecture's "Not built": the detail of a read error has no address)."""
        mine = [r for q, r in records if q == exp.queue and r.sq_index == exp.sq_index]
        if len(mine) != 1:
            self.error(f"q={exp.queue} sq_index={exp.sq_index}: {len(mine)} records, "
                       f"expected 1")
            return
        got = rm.ErrWord.unpack(mine[0].detail)
        want = rm.ErrWord(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT, 0, exp.queue, True, 0)
        if (got.src, got.cls, got.queue, got.job_valid) != (want.src, want.cls, want.queue,
                                                             want.job_valid):
            self.error(f"detail of {mine[0].describe()}: {got.describe()}, expected "
                       f"{want.describe()} (any address)")

    async def release(self):
        """Let the held responses come; the design drops them and frees their slots."""
        env = self.env
        env.rd.clear_holds()
        start = env.driver.now()
        while env.rd.held_pending():
            if env.driver.now() - start > RELEASE_CYCLES:
                self.error(f"released bursts still not served after {RELEASE_CYCLES} aclk "
                           f"cycles ({env.rd.held_pending()} left)")
                break
            await ClockCycles(env.clk, POLL)
        await ClockCycles(env.clk, POLL)
        for _ in range(self.tmodel.rd_quar):
            self.tmodel.late_response(False)
        await self.expect_quar("after the late responses")

    async def check_log(self, timeouts):
        """One AXI_RD TIMEOUT log record per time-out, each naming a different read AXI ID;
        AXI_CNT counts the time-outs and no SLVERR or DECERR; RAS_CAUSE.TIMEOUT is set and
        AXI_STUCK is not."""
        await ClockCycles(self.env.clk, LOG_SETTLE_CYCLES)
        log = await self.read_log()
        got = [(r.err.src, r.err.cls) for r, _ in log]
        ids = [r.err.addr for r, _ in log]
        if got != [(rm.RAS_SRC_AXI_RD, rm.RAS_CLASS_TIMEOUT)] * timeouts:
            self.error(f"log {[r.err.describe() for r, _ in log]}, expected {timeouts} AXI_RD "
                       f"TIMEOUT record(s)")
        elif len(set(ids)) != len(ids) or max(ids) > MAX_READ_ID:
            self.error(f"log AXI IDs {ids}: not {timeouts} different read IDs")
        self.expect_eq("AXI_CNT", await self.rd("AXI_CNT"), timeouts << 16)
        cause = await self.rd("RAS_CAUSE")
        if not cause & rm.CAUSE["TIMEOUT"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: TIMEOUT not set")
        if cause & rm.CAUSE["AXI_STUCK"]:
            self.error(f"RAS_CAUSE 0x{cause:03x}: AXI_STUCK set with quarantine room")

    async def later_traffic(self, queues, n=3, max_len=600):
        """Random hash jobs on the queues after the release, all ST_OK with their digests."""
        env = self.env
        for q in queues:
            await self.submit(q, [env.gen.random_hash_job(qm.HASH_MODES, max_len=max_len)
                                  for _ in range(n)])
        await env.driver.wait_all(max_idle=MAX_IDLE)
