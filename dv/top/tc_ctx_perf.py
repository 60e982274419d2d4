"""top_ctx_update_cycles: a 1 KiB OP_UPDATE of a SHA-256 session with its restore and save.

The figure of doc/ctx.rst, "Cycle budget: top_ctx_update_cycles": aclk cycles from the
doorbell write to the write response of the completion record of a 1 KiB OP_UPDATE of a
SHA-256 session whose slot holds no partial block, on an idle engine with 20-cycle memory
(first read beat 20 cycles after AR, write response 20 cycles after the last W beat), as the
64-byte latency is counted. The session's OP_INIT absorbs one block (64 bytes). Measured twice
on Datacenter-RoT:

* with affinity: the OP_UPDATE follows the OP_INIT with nothing in between, so the core that
  committed the slot is idle and still holds the state;
* without affinity: between the OP_INIT and the OP_UPDATE a SHA-512 hash job runs on every
  core (two per core), which clears every core's resident slot (doc/ctx.rst, "Context
  affinity").

The specification sets no limit: both figures are printed as
`PERF top_ctx_update_cycles[_no_affinity] <cycles> aclk_cycles limit none`. The session's
digest after both updates is checked against hashlib. The affinity counters are read through
PERF_CTX_MULTI and PERF_CTX_RESIDENT; the first must count the session's four parts.
"""

import cocotb
from cocotb.triggers import RisingEdge

import hce_queue_model as qm
from hce_tb_clock import HceTbClock
from tc_ctx_base import HceCtxTestBase

UPDATE_BYTES = 1024
# The dispatcher's context affinity counters (register description: PERF_CTX_MULTI,
# PERF_CTX_RESIDENT).
PERF_CTX_MULTI = 0x330
PERF_CTX_RESIDENT = 0x338


class HceCtxPerfTest(HceCtxTestBase):
    """OP_UPDATE latency with and without affinity."""

    max_cycles = 20_000

    async def _w_handshake(self):
        """aclk cycle of the next AXI4-Lite W handshake (the doorbell's)."""
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clk)
            if int(dut.s_axil_wvalid_i.value) and int(dut.s_axil_wready_o.value):
                return HceTbClock.cycle()

    async def _measure(self, ses):
        env = self.env
        drv = env.driver
        part = ses.part(env.gen, qm.OP_UPDATE, env.rng.randbytes(UPDATE_BYTES))
        exp = drv.write_descriptor(0, part)
        end = []

        def on_record(q, rec, cycle):
            if q == 0 and rec.sq_index == exp.sq_index:
                end.append(cycle)

        drv.record_listeners.append(on_record)
        w_task = cocotb.start_soon(self._w_handshake())
        await drv.doorbell(0)
        start = await w_task
        await drv.wait_all(max_idle=20_000)
        drv.record_listeners.remove(on_record)
        if not end or exp.status != qm.ST_OK:
            raise AssertionError(f"not measured: the OP_UPDATE has no ST_OK record "
                                 f"({env.cpl_sb.summary()})")
        return end[0] - start

    async def seq_body(self):
        env = self.env
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(20, 20), backpressure=0, ring_log2=4)
        env.set_latency(read=(20, 20), write=(0, 0), write_resp=(20, 20))
        ses = self.new_session(0, 0, qm.MODE_SHA256)
        await self.submit_all({0: [ses.part(gen, qm.OP_INIT, rng.randbytes(64))]})
        with_aff = await self._measure(ses)
        fillers = [gen.hash_job(qm.MODE_SHA512, 256) for _ in range(2 * env.cfg.num_cores)]
        await self.submit_all({0: fillers})
        without = await self._measure(ses)
        await self.submit_all({0: [ses.part(gen, qm.OP_FINAL, rng.randbytes(3))]})
        checked, _ = self.check_sessions([ses])
        self.require_all_ok()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): digest checked: {checked}")
        self.report(f"PERF top_ctx_update_cycles {with_aff:.2f} aclk_cycles limit none")
        self.report(f"PERF top_ctx_update_cycles_no_affinity {without:.2f} aclk_cycles "
                    f"limit none")
        # The dispatcher's affinity counters (context store specification, "Context
        # affinity"), read through the CSRs: multi-part jobs dispatched, and those sent to the
        # core that was their slot's resident core.
        multi = await env.csr.read(PERF_CTX_MULTI)
        resident = await env.csr.read(PERF_CTX_RESIDENT)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): affinity counters: "
                    f"{multi} multi-part jobs dispatched, {resident} on their resident core")
        if multi != 4:
            raise AssertionError(f"PERF_CTX_MULTI {multi}, 4 multi-part jobs dispatched")
