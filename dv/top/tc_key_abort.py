"""CTRL.ABORT of MAC jobs: the key handshake is abandoned without a deadlock.

From the key store microarchitecture ("Abort and the key handshake"): an engine whose job is
aborted while its key request is out keeps the request until it is taken, discards the
response and ends the job; the key store's user register of that engine is cleared by the
job's end, so a later zeroization of the slot drains at once. Each of three rounds loads a slot,
puts two long MAC jobs on every queue (HMAC-SHA-512 and KMAC256 over 2 to 4 KiB, and short
HMAC-SHA-256 jobs whose key requests are likely to be out), writes CTRL.ABORT after a random
100 to 2,000 aclk cycles and waits for every record: a job running in an engine may end with
ST_ABORTED and 0 output bytes (the programming model's abort rule, as tc_abort.py applies it),
every other job as the queue model says. Then the slot is zeroized over the port, which must
report within 20,000 cycles (no user register left set), and a job on a freshly loaded slot
must give the right MAC. The test fails unless some MAC job was aborted.
"""

from cocotb.triggers import ClockCycles

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_regs import HceRegs

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)


class HceKeyAbortTest(HceKeyTestBase):
    """CTRL.ABORT of MAC jobs, then the slot drains and keys work again."""

    max_cycles = 80_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        self.start_keys()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        aborted = 0

        def count(q, rec, cycle):
            nonlocal aborted
            if rec.status == qm.ST_ABORTED:
                aborted += 1

        drv.record_listeners.append(count)
        for rnd in range(3):
            slot = rng.randrange(cfg.num_keys)
            self.expect(f"round {rnd} load",
                        await self.load(slot, self.random_key(rng.randint(1, 64)), ALL_MODES), 0)
            for q in range(cfg.num_queues):
                descs = [self.mac_desc(qm.MODE_SHA512, slot, rng.randint(2048, 4096), 0),
                         self.mac_desc(qm.MODE_SHA256, slot, rng.randint(0, 64), 0),
                         self.mac_desc(qm.MODE_KMAC256, slot, rng.randint(2048, 4096), 64)]
                await drv.submit(q, descs)
            await ClockCycles(env.clk, rng.randint(100, 2000))
            for q in range(cfg.num_queues):
                for exp in env.model.queues[q].outstanding.values():
                    exp.may_abort = True
            await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
            await drv.wait_all()
            reason = await env.key.zeroize(slot, max_cycles=20_000)
            self.expect(f"round {rnd} zeroize after the abort", reason, 0)
            self.slot_emptied(slot)
        reason = await env.key.zeroize(0, max_cycles=20_000)
        self.expect("zeroize of slot 0", reason, 0)
        self.slot_emptied(0)
        self.expect("load after the rounds", await self.load(0, self.random_key(32), ALL_MODES),
                    0)
        await drv.submit(0, [self.mac_desc(qm.MODE_SHA256, 0, 300, 0)])
        await drv.wait_all()
        if aborted == 0:
            drv.errors.append(f"{self.get_type_name()}: no MAC job was aborted")
        await drv.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {aborted} aborted; "
                    f"{env.cpl_sb.summary()}")
