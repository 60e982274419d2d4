"""AXI errors on a descriptor read, a data read and an output write.

SLVERR and DECERR are injected on chosen address ranges: the whole submission slot of one
descriptor (ST_DESC_SLVERR / ST_DESC_DECERR), one byte inside a message buffer and inside a
cSHAKE customization string (ST_RD_SLVERR / ST_RD_DECERR), and the first byte of an output
buffer (ST_WR_SLVERR / ST_WR_DECERR). The queues continue after an error (HALT_ON_ERR = 0):
every other descriptor, on the same queue and on the other queues, must finish correctly, and
QSTATUS reports the status of the last error completion.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest
from hce_tb_memory import AXI_SLVERR, AXI_DECERR
from hce_tb_regs import HceRegs


class HceAxiErrorsTest(HceBaseTest):
    """Bus errors end exactly the affected job."""

    max_cycles = 47_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        mem = env.mem
        gen = env.gen
        env.set_latency(read=(0, 20), write=(0, 20))
        env.set_backpressure(0.1)
        await self.setup_queues(sq_log2=5, cq_log2=4)
        nq = cfg.num_queues
        kinds = ["desc_slverr", "desc_decerr", "rd_slverr", "rd_decerr", "cust_slverr",
                 "wr_slverr", "wr_decerr", "rd_slverr"]
        last_err = {}
        for q in range(nq):
            good_before = [gen.random_hash_job(qm.HASH_MODES, max_len=2000) for _ in range(3)]
            await env.driver.submit(q, good_before)
        for i, kind in enumerate(kinds):
            q = i % nq
            mode = qm.MODE_CSHAKE256 if kind.startswith("cust") else \
                env.rng.choice((qm.MODE_SHA256, qm.MODE_SHA3_512, qm.MODE_SHA384,
                                qm.MODE_SHAKE256))
            desc = gen.hash_job(mode, env.rng.randint(64, 3000), n_len=3, s_len=20)
            resp = AXI_DECERR if kind.endswith("decerr") else AXI_SLVERR
            if kind.startswith("desc"):
                slot = env.model.sq_slot_addr(q, env.model.queues[q].sq_tail)
                mem.add_fault(slot, qm.DESC_BYTES, resp, False)
            elif kind.startswith("rd"):
                mem.add_fault(desc.src_addr + env.rng.randrange(desc.src_len), 1, resp, False)
            elif kind.startswith("cust"):
                mem.add_fault(desc.cust_addr + 1, 1, resp, False)
            else:
                mem.add_fault(desc.dst_addr, 1, resp, True)
            exp = (await env.driver.submit(q, [desc]))[0]
            last_err[q] = exp.status
            good_after = [gen.random_hash_job(qm.HASH_MODES, max_len=1500) for _ in range(2)]
            await env.driver.submit(q, good_after)
        await env.driver.wait_all()
        for q, status in last_err.items():
            qstatus = await env.csr.qread(q, HceRegs.QSTATUS)
            got = (qstatus >> HceRegs.QSTATUS_ERR_LSB) & 0xFF
            if got != status or qstatus & HceRegs.QSTATUS_HALTED:
                env.driver.errors.append(
                    f"{self.get_type_name()}: q={q} QSTATUS 0x{qstatus:08x}: expected last "
                    f"error {qm.STATUS_NAMES[status]} and not halted")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")
