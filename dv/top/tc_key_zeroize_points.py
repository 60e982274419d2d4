"""Zeroization at chosen points of one MAC job: queued, in the last key-dependent block, during
the output.

Programming model ("Keys and MAC jobs") and key store microarchitecture ("Release point", "As
built"): a zeroization before a job's release point (the squeeze unit's first output beat)
ends the job with ST_KEY_ZEROIZED (or ST_KEY_EMPTY while it still waits for its key),
out_bytes 0 and not one byte written at dst; one after it waits for the job, which writes its
whole output with ST_OK. The point is taken from the AXI traffic of the job itself, not from a
delay, so that each case lands where it is meant to:

* queued: 0 to 40 aclk cycles after the doorbell, before the descriptor reaches an engine:
  ST_KEY_EMPTY or ST_KEY_ZEROIZED, output buffer untouched;
* last block: an HMAC job (SHA-256, SHA-384 or SHA-512 over 600 to 2,500 bytes). A first job
  of the same mode and length with no zeroization measures T, the aclk cycles from the
  doorbell to its first output burst's AW handshake; the raced job's zeroization is issued
  T - 120 to T - 60 cycles after its doorbell, in the outer pass's last compressions (one
  compression is 81 aclk cycles for SHA-256, 110 for SHA-512): its release point is still
  ahead, so ST_KEY_ZEROIZED, output buffer untouched;
* output: a KMACXOF job with 0.5 to 3 KiB of output (or an HMAC job), at the AW handshake of
  its first output burst. The write DMA issues a burst's AW only when the whole burst is in
  its buffer, so the job has passed its release point: ST_OK and its whole output (checked
  by the queue model and the digest scoreboard against the libraries).

A job submitted after each zeroization's done report ends ST_KEY_EMPTY. The memory answers
with a fixed latency and no backpressure, so that the points hold on every seed.
"""

from cocotb.triggers import ClockCycles, Event, First

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import HceTbClock

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
MEM_LATENCY = 20
# The raced job's zeroization in the last block: this many aclk cycles before the output AW
# that the calibration job showed.
LEAD = (60, 120)
POINTS = ("queued", "last_block", "output")
ROUNDS_PER_POINT = 3
# What each point allows (programming model, "Keys and MAC jobs").
ALLOWED = {"queued": (qm.ST_KEY_EMPTY, qm.ST_KEY_ZEROIZED),
           "last_block": (qm.ST_KEY_ZEROIZED,),
           "output": (qm.ST_OK,)}


class HceKeyZeroizePointsTest(HceKeyTestBase):
    """Zeroization timed on the job's own bus traffic: all of the output or none of it."""

    max_cycles = 400_000

    def _job(self, point, slot):
        rng = self.env.rng
        if point == "output" and rng.random() < 0.7:
            mode = rng.choice((qm.MODE_KMACXOF128, qm.MODE_KMACXOF256))
            return self.mac_desc(mode, slot, rng.randint(0, 300), rng.randint(512, 3072))
        mode = rng.choice((qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA384))
        return self.mac_desc(mode, slot, rng.randint(600, 2500), 0)

    def _hits(self, desc, addr, beats):
        """An AW burst (address, beats) overlaps desc's output buffer; the address of an
        unaligned buffer's first burst lies below it."""
        length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
        end = addr + beats * self.env.cfg.axi_data_w // 8
        return addr < desc.dst_addr + length and end > desc.dst_addr

    def _untouched(self, desc):
        length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
        return self.env.mem.read(desc.dst_addr, length) == bytes([DST_FILL]) * length

    async def _output_delay(self, q, desc):
        """Run desc (no zeroization) and return the aclk cycles from its doorbell to the AW
        handshake of its first output burst."""
        env = self.env
        seen = []

        def on_aw(addr, beats, cycle):
            if not seen and self._hits(desc, addr, beats):
                seen.append(cycle)

        env.wr.aw_listeners.append(on_aw)
        await env.driver.submit(q, [desc])
        start = HceTbClock.cycle()
        await env.driver.wait_all()
        env.wr.aw_listeners.remove(on_aw)
        return seen[0] - start if seen else None

    async def _round(self, rnd, point):
        env = self.env
        rng = env.rng
        q = rng.randrange(env.cfg.num_queues)
        slot = rng.randrange(env.cfg.num_keys)
        self.expect(f"round {rnd} load", await self.load(slot, self.random_key(rng.randint(1, 64)),
                                                         ALL_MODES, via_csr=bool(rnd & 1)), 0)
        desc = self._job(point, slot)
        delay = None
        if point == "last_block":
            delay = await self._output_delay(q, desc)
            if delay is None:
                env.driver.errors.append(f"{self.get_type_name()}: round {rnd}: the calibration "
                                         f"job's output AW was never seen")
                delay = 0
            desc = self.mac_desc(desc.mode, slot, desc.src_len, 0)
        hit = Event()

        def on_aw(addr, beats, cycle):
            if point == "output" and self._hits(desc, addr, beats):
                hit.set()

        got = []

        def on_record(rq, rec, cycle):
            if rq == q and rec.tag == desc.tag and not got:
                got.append(rec)
                if rec.status != qm.ST_OK and not self._untouched(desc):
                    env.driver.errors.append(f"{self.get_type_name()}: round {rnd} ({point}): "
                                             f"status {rec.status:#x} but its output buffer "
                                             f"was written")

        env.wr.aw_listeners.append(on_aw)
        env.driver.record_listeners.append(on_record)
        exp = (await env.driver.submit(q, [desc]))[0]
        if point != "output":
            exp.alt_status = tuple(s for s in ALLOWED[point] if s != qm.ST_OK)
        if point == "queued":
            await ClockCycles(env.clk, rng.randint(0, 40))
        elif point == "last_block":
            await ClockCycles(env.clk, max(1, delay - rng.randint(*LEAD)))
        else:
            await First(hit.wait(), ClockCycles(env.clk, 20_000))
            if not hit.is_set():
                env.driver.errors.append(f"{self.get_type_name()}: round {rnd} ({point}): the "
                                         f"job's bus traffic for the point was never seen")
        self.expect(f"round {rnd} ({point}) zeroize",
                    await self.zeroize(slot, via_csr=bool(rnd & 2)), 0)
        await env.driver.submit(q, [self.mac_desc(rng.choice(qm.MAC_MODES), slot)])
        await env.driver.wait_all()
        env.wr.aw_listeners.remove(on_aw)
        env.driver.record_listeners.remove(on_record)
        status = got[0].status if got else None
        if status not in ALLOWED[point]:
            names = [qm.STATUS_NAMES[s] for s in ALLOWED[point]]
            env.driver.errors.append(f"{self.get_type_name()}: round {rnd} ({point}) "
                                     f"{desc.describe()}: status "
                                     f"{qm.STATUS_NAMES.get(status, status)}, the "
                                     f"specification allows {names}")
        return status

    async def body(self):
        env = self.env
        self.start_keys()
        env.set_latency(read=(MEM_LATENCY, MEM_LATENCY), write_resp=(MEM_LATENCY, MEM_LATENCY))
        env.set_backpressure(0.0)
        await self.setup_queues(sq_log2=3, cq_log2=3)
        points = [p for p in POINTS for _ in range(ROUNDS_PER_POINT)]
        env.rng.shuffle(points)
        seen = {}
        for rnd, point in enumerate(points):
            status = await self._round(rnd, point)
            key = f"{point}:{qm.STATUS_NAMES.get(status, status)}"
            seen[key] = seen.get(key, 0) + 1
        self.expect("KEY_SLOT_VALID after the zeroizations",
                    await env.csr.read(km.KEY_SLOT_VALID), 0)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): statuses by point "
                    f"{dict(sorted(seen.items()))}; {env.cpl_sb.summary()}")
