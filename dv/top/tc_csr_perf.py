"""Performance counters against the queue model's counts of the same traffic.

From the CSR periphery specification ("Performance counters", "Planned registers"); the
expected counts come from the descriptors the test submits and the queue model's descriptor
checks (dv/model), never from the design:

* Out of reset and after PERF_CTRL.CLEAR every counter of the configuration reads 0 (LO and
  HI), PERF_CTRL reads ENABLE = 1.
* Random traffic on every queue at once, under AXI4 backpressure: SHA-224/256 jobs with and
  without FLAG_NO_PAIR, other modes, descriptors that fail their checks (reserved mode).
  JOBS[q] equals the records of queue q (every status); PAIR_ELIG equals the dispatched jobs
  the model finds eligible for pairing (OP_HASH, SHA-224/256, FLAG_NO_PAIR clear, checks
  passed); PAIRED is even and at most PAIR_ELIG. STALL_RD, STALL_WR and STALL_DISP are above 0
  (backpressure on AR, AW and W; more jobs than cores) and every cycle counter is at most the
  cycles the traffic took; the BUSY counters of the cores together are above 0.
* Writing 1 to CLEAR zeroes the counters; with PERF_CTRL.ENABLE = 0 no counter moves while
  jobs run.
* Two SHA-256 jobs of one length behind one doorbell on an idle block go as a pair:
  PAIR_ELIG = PAIRED = 2.
* LO then HI reads of one counter give one value (the HI word is the shadow of the last LO
  read); the traffic here stays below 2^32, so HI reads 0 throughout: the shadow's copy of
  non-zero high bits is not reached by this test.
BYTES[q] is not built (its offsets answer SLVERR, checked here).
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from hce_test_base import HceBaseTest

PERF_CTRL = 0x300
PERF_ENABLE = 1 << 0
PERF_CLEAR = 1 << 1
STALL_DISP = 0x308
PAIR_ELIG = 0x310
PAIRED = 0x318
STALL_RD = 0x320
STALL_WR = 0x328
SLVERR = 2
BAD_MODE = 7           # a mode_e value no engine implements: ST_BAD_MODE
OTHER_MODES = [qm.MODE_SHA512, qm.MODE_SHA384, qm.MODE_SHA3_256, qm.MODE_SHAKE128]


def jobs_addr(q):
    return 0x340 + 8 * q


def bytes_addr(q):
    return 0x380 + 8 * q


def busy_addr(c):
    return 0x3C0 + 8 * c


class HceCsrPerfTest(HceBaseTest):
    """Counter values after known traffic."""

    max_cycles = 21_000

    def _error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")

    async def _counter(self, addr):
        lo = await self.env.csr.read(addr)
        hi = await self.env.csr.read(addr + 4)
        return hi << 32 | lo

    async def _all(self):
        cfg = self.env.cfg
        names = {"STALL_DISP": STALL_DISP, "PAIR_ELIG": PAIR_ELIG, "PAIRED": PAIRED,
                 "STALL_RD": STALL_RD, "STALL_WR": STALL_WR}
        names.update({f"JOBS[{q}]": jobs_addr(q) for q in range(cfg.num_queues)})
        names.update({f"BUSY[{c}]": busy_addr(c) for c in range(cfg.num_cores)})
        return {name: await self._counter(addr) for name, addr in names.items()}

    def _expect_zero(self, what, values):
        for name, value in values.items():
            if value:
                self._error(f"{what}: {name} reads {value}, expected 0")

    def _eligible(self, desc):
        return (desc.opcode == qm.OP_HASH and desc.mode in (qm.MODE_SHA224, qm.MODE_SHA256)
                and not desc.flags >> qm.FLAG_NO_PAIR & 1
                and self.env.model.check_fields(desc) == qm.ST_OK)

    def _random_job(self):
        env = self.env
        rng = env.rng
        r = rng.random()
        if r < 0.55:
            flags = 1 << qm.FLAG_NO_PAIR if rng.random() < 0.25 else 0
            return env.gen.hash_job(rng.choice([qm.MODE_SHA224, qm.MODE_SHA256]),
                                    rng.randint(0, 400), flags=flags)
        desc = env.gen.hash_job(rng.choice(OTHER_MODES), rng.randint(0, 300))
        if r > 0.9:
            desc.mode = BAD_MODE
        return desc

    async def body(self):
        env = self.env
        csr = env.csr
        cfg = env.cfg
        rng = env.rng
        await self.setup_queues()
        if await csr.read(PERF_CTRL) != PERF_ENABLE:
            self._error("PERF_CTRL out of reset is not ENABLE = 1")
        self._expect_zero("out of reset", await self._all())
        for q in range(cfg.num_queues):
            resp = (await csr.raw_read(bytes_addr(q)))[1]
            if resp != SLVERR:
                self._error(f"BYTES[{q}] (not built) read answers {resp}, expected SLVERR")
        # Random traffic on every queue under backpressure.
        env.set_backpressure(0.2, max_run=3)
        jobs = {q: [self._random_job() for _ in range(rng.randint(6, 12))]
                for q in range(cfg.num_queues)}
        start = HceTbClock.cycle()
        await self.run_traffic(jobs, max_gap=50)
        elapsed = HceTbClock.cycle() - start
        # The backpressure stays on: clearing a channel's pause generator in the middle of a
        # pause leaves that channel paused (cocotbext-axi keeps the last pause value).
        got = await self._all()
        for q, descs in jobs.items():
            if got[f"JOBS[{q}]"] != len(descs):
                self._error(f"JOBS[{q}] {got[f'JOBS[{q}]']}, the queue model has {len(descs)} "
                            f"records")
        elig = sum(self._eligible(d) for descs in jobs.values() for d in descs)
        if got["PAIR_ELIG"] != elig:
            self._error(f"PAIR_ELIG {got['PAIR_ELIG']}, the model finds {elig} eligible jobs")
        if got["PAIRED"] % 2 or got["PAIRED"] > got["PAIR_ELIG"]:
            self._error(f"PAIRED {got['PAIRED']} is odd or above PAIR_ELIG {got['PAIR_ELIG']}")
        for name in ("STALL_DISP", "STALL_RD", "STALL_WR"):
            if not 0 < got[name] <= elapsed:
                self._error(f"{name} {got[name]}, expected 1 to {elapsed} (the traffic's "
                            f"cycles)")
        busy = [got[f"BUSY[{c}]"] for c in range(cfg.num_cores)]
        if sum(busy) == 0 or max(busy) > elapsed:
            self._error(f"BUSY {busy}, expected a sum above 0 and each at most {elapsed}")
        rate = got["PAIRED"] / got["PAIR_ELIG"] if got["PAIR_ELIG"] else 0.0
        self.report(f"PERF {self.get_type_name()} ({cfg.name}): {elapsed} cycles, "
                    f"{sum(len(d) for d in jobs.values())} jobs, PAIR_ELIG {got['PAIR_ELIG']}, "
                    f"PAIRED {got['PAIRED']} (rate {rate:.2f}), STALL_DISP {got['STALL_DISP']}, "
                    f"STALL_RD {got['STALL_RD']}, STALL_WR {got['STALL_WR']}, BUSY {busy}")
        # CLEAR; ENABLE = 0; then a pair on an idle block.
        await csr.write(PERF_CTRL, PERF_ENABLE | PERF_CLEAR)
        if await csr.read(PERF_CTRL) != PERF_ENABLE:
            self._error("PERF_CTRL after CLEAR is not ENABLE = 1 (CLEAR reads 0)")
        self._expect_zero("after PERF_CTRL.CLEAR", await self._all())
        # ENABLE = 0 freezes every counter.
        await csr.write(PERF_CTRL, 0)
        before = await self._all()
        await self.run_traffic({q: [self._random_job() for _ in range(3)]
                                for q in range(cfg.num_queues)})
        after = await self._all()
        for name, value in after.items():
            if value != before[name]:
                self._error(f"PERF_CTRL.ENABLE = 0: {name} moved from {before[name]} to {value}")
        await csr.write(PERF_CTRL, PERF_ENABLE)
        # A pair on an idle block, counted from 0.
        await csr.write(PERF_CTRL, PERF_ENABLE | PERF_CLEAR)
        length = rng.randint(0, 300)
        pair = [env.gen.hash_job(qm.MODE_SHA256, length) for _ in range(2)]
        await env.driver.submit(0, pair)
        await env.driver.wait_all()
        for name, exp in (("PAIR_ELIG", 2), ("PAIRED", 2), ("JOBS[0]", 2)):
            value = await self._counter({"PAIR_ELIG": PAIR_ELIG, "PAIRED": PAIRED,
                                         "JOBS[0]": jobs_addr(0)}[name])
            if value != exp:
                self._error(f"two SHA-256 jobs behind one doorbell: {name} {value}, "
                            f"expected {exp}")
        await ClockCycles(env.clk, 4)
