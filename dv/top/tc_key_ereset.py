"""A key port LOAD in flight at a reset of the engine domain alone: one done report, ready low
until it, and the port usable after the zero fill.

Key store microarchitecture ("Operations": every operation, taken or refused, gives one done
report; "Reset": the engine reset empties every slot and the RAM is zero-filled before the
next operation is taken) and integration guide ("Key port": key_ready_o stays low from the
handshake until the operation's done report, and during the zero fill after reset). On a
sparse grid of twelve points (the four corners and eight inside) and on eight points drawn
from the seed, a LOAD of a 64-byte key with policy HMAC-SHA-256 and every queue is handed over
the port, and erst_ni alone goes low 0 to 11 aclk cycles after the handshake, for 5 to 24
aclk cycles. From the handshake on, every aclk
cycle is watched: exactly one key_done_o pulse must come for the operation (taken or refused,
its slot the one sent) within 2,000 aclk cycles, none more in the next 300, and key_ready_o
must stay low until that pulse. Then, once key_ready_o is high again, the slot is loaded over
the port with a new key (taken) and an HMAC-SHA-256 job on it must give the MAC of the
cryptography library (the digest scoreboard). The seed is printed at the start.
"""

import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import hce_key_model as km
import hce_queue_model as qm
from hce_key_agent import KEY_OP_LOAD
from hce_key_test_base import HceKeyTestBase

# (aclk cycles from the handshake to erst_ni low, aclk cycles erst_ni is held low): a sparse
# grid of the corners and eight inside points, then points drawn from the seed.
GRID = ((0, 5), (0, 24), (11, 5), (11, 24), (1, 9), (2, 17), (3, 12), (4, 20), (5, 7),
        (6, 14), (8, 10), (9, 22))
DELAYS = (0, 11)
LENGTHS = (5, 24)
RANDOM_POINTS = 8
KEY_BYTES = 64
POLICY = km.policy_word((qm.MODE_SHA256,))
DONE_WAIT = 2000      # aclk cycles from the handshake in which the done report must come
QUIET_AFTER = 300     # aclk cycles after it with no second report
MAC_BYTES = 100


class HceKeyEresetTest(HceKeyTestBase):
    """LOAD over the key port cut by an engine-domain reset."""

    max_cycles = 100_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        self.report(f"{self.get_type_name()} ({cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        self.start_keys()
        await self.setup_queues(queues=[0], sq_log2=3, cq_log2=3)
        codes = {}
        rng = env.rng
        points = list(GRID) + [(rng.randint(*DELAYS), rng.randint(*LENGTHS))
                               for _ in range(RANDOM_POINTS)]
        for n, (delay, length) in enumerate(points):
            slot = n % cfg.num_keys
            code = await self._point(slot, delay, length)
            codes[code] = codes.get(code, 0) + 1
            await self.wait_key_ready()
            self.expect(f"delay {delay} length {length}: LOAD of slot {slot} after the reset",
                        await self.load(slot, self.random_key(KEY_BYTES), POLICY), 0)
            await env.driver.submit(0, [self.mac_desc(qm.MODE_SHA256, slot, MAC_BYTES, 0)])
            await env.driver.wait_all(max_idle=20_000)
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(points)} points {points}, "
                    f"done codes {codes} (None: no report), {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} MACs and digests checked")

    async def _point(self, slot, delay, length):
        """One LOAD cut by the reset; returns its done code (None without a report)."""
        env = self.env
        dut = env.dut
        clk = env.clk
        what = f"delay {delay} length {length}: LOAD of slot {slot}"
        await self.wait_key_ready()
        await env.key.send(KEY_OP_LOAD, slot, self.random_key(KEY_BYTES), POLICY)
        # The handshake was at the rising edge just seen; erst_ni falls `delay` cycles on.
        watch = {"done": [], "ready_early": None, "cycle": 0}

        async def monitor():
            while watch["cycle"] < DONE_WAIT + QUIET_AFTER:
                await RisingEdge(clk)
                watch["cycle"] += 1
                if int(dut.key_done_o.value):
                    watch["done"].append((watch["cycle"], int(dut.key_done_code_o.value),
                                          int(dut.key_done_slot_o.value)))
                elif not watch["done"] and int(dut.key_ready_o.value) and \
                        watch["ready_early"] is None:
                    watch["ready_early"] = watch["cycle"]
                if watch["done"] and watch["cycle"] > watch["done"][0][0] + QUIET_AFTER:
                    return

        task = cocotb.start_soon(monitor())
        if delay:
            await ClockCycles(clk, delay)
        dut.erst_ni.value = 0
        await ClockCycles(clk, length)
        await FallingEdge(dut.eclk_i)
        dut.erst_ni.value = 1
        for s in range(env.cfg.num_keys):
            self.slot_emptied(s)
        await task
        done = watch["done"]
        if not done:
            self.error(f"{what}: no key_done_o within {DONE_WAIT} aclk cycles of the "
                       f"handshake" + (f" (key_ready_o high again {watch['ready_early']} "
                                       f"cycles after it)" if watch["ready_early"] else ""))
            return None
        if len(done) > 1:
            self.error(f"{what}: {len(done)} key_done_o pulses for one operation: {done}")
        cycle, code, got_slot = done[0]
        if code != 0:
            # A refused operation's report sets ERR_CAUSE.KEY, which sets IRQ_STATUS.ERR (key
            # store specification, "Operations").
            self.env.driver.err_seen = True
        if got_slot != slot:
            self.error(f"{what}: the done report names slot {got_slot}")
        if watch["ready_early"] is not None:
            self.error(f"{what}: key_ready_o high {watch['ready_early']} cycles after the "
                       f"handshake, before the done report at cycle {cycle}")
        return code

    def error(self, text):
        self.env.driver.errors.append(f"{self.get_type_name()}: {text}")
