"""Reset with sessions open: every slot is empty afterwards.

Sessions of random unkeyed modes are opened on every slot of the configuration (OP_INIT and
an OP_UPDATE; XOF sessions of every second slot also OP_FINAL with FLAG_KEEP_CTX, so that
slots in the SQUEEZE state are open too). Then the block is reset in both domains together,
as the context store document requires for its tables (doc/ctx.rst, "Reset"), the queues are
set up again, and on every slot an OP_UPDATE, an OP_FINAL and an OP_SQUEEZE of the slot's
mode must end ST_CTX_INVALID (programming model, "Multi-part sessions", "Reset": parts
submitted after the reset find every slot EMPTY), while a new session on each slot, OP_INIT
then OP_FINAL, gives the one-shot digest.
"""

import hce_queue_model as qm
from tc_ctx_base import HceCtxTestBase

MODES = qm.SHA2_MODES + qm.SHA3_MODES + qm.SHAKE_MODES + qm.CSHAKE_MODES
KEEP = 1 << qm.FLAG_KEEP_CTX
# Cycle budget, sized to the work: at most 8 parts per slot (OP_INIT, OP_UPDATE and OP_FINAL
# before the reset, OP_UPDATE, OP_FINAL and OP_SQUEEZE after it, OP_INIT and OP_FINAL of the
# new session), spread over the cores, each allowed PART_CYCLES aclk cycles: the longest part
# here, an OP_UPDATE of 300 bytes behind 63 held ones (5 SHA-256 compressions of 65 eclk, 406
# aclk), takes 133 aclk cycles above its compressions (context store microarchitecture,
# "Cycle budget: top_ctx_update_cycles"), 539 in all, and the rest is margin. Secure-boot:
# 4 slots on 1 core, 20,000 cycles (4,708 measured at seed 1); Datacenter-RoT: 64 slots on 4
# cores, 80,000 (24,030 measured at seed 1).
PARTS_PER_SLOT = 8
PART_CYCLES = 625


class HceCtxResetTest(HceCtxTestBase):
    """Slots empty after reset."""

    @property
    def max_cycles(self):
        cfg = self.env.cfg
        return PART_CYCLES * PARTS_PER_SLOT * cfg.num_ctx // cfg.num_cores

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        jobs = {q: [] for q in range(cfg.num_queues)}
        modes = {}
        for slot in range(cfg.num_ctx):
            mode = rng.choice(MODES)
            modes[slot] = mode
            n_str, s_str = self.random_strings(mode)
            ses = self.new_session(slot, slot % cfg.num_queues, mode, n_str=n_str, s_str=s_str)
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 300)))
            ses.part(gen, qm.OP_UPDATE, rng.randbytes(rng.randint(0, 300)))
            if mode in qm.XOF_MODES and slot % 2:
                ses.part(gen, qm.OP_FINAL, b"", 20, KEEP)
            jobs[ses.queue] += ses.parts
        await self.submit_all(jobs)
        env.driver.forget()
        await env.reset()
        self.model.reset_engine()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        jobs = {q: [] for q in range(cfg.num_queues)}
        fresh = []
        for slot, mode in modes.items():
            q = slot % cfg.num_queues
            jobs[q].append(gen.session_part(qm.OP_UPDATE, mode, slot, rng.randbytes(9)))
            jobs[q].append(gen.session_part(qm.OP_FINAL, mode, slot, rng.randbytes(9)))
            if mode in qm.XOF_MODES:
                jobs[q].append(gen.session_part(qm.OP_SQUEEZE, mode, slot, out_len=10))
        _, exps = await self.submit_all(jobs)
        invalid = sum(1 for e in exps if e.status == qm.ST_CTX_INVALID)
        self.require(invalid == len(exps), f"the model gives {invalid} of {len(exps)} parts "
                     f"ST_CTX_INVALID after the reset")
        jobs = {q: [] for q in range(cfg.num_queues)}
        for slot, mode in modes.items():
            ses = self.new_session(slot, slot % cfg.num_queues, mode)
            ses.part(gen, qm.OP_INIT, rng.randbytes(rng.randint(0, 200)))
            ses.part(gen, qm.OP_FINAL, rng.randbytes(5))
            jobs[ses.queue] += ses.parts
            fresh.append(ses)
        await self.submit_all(jobs)
        checked, _ = self.check_sessions(fresh)
        self.report(f"{self.get_type_name()} ({cfg.name}): {cfg.num_ctx} slots open at the "
                    f"reset, {len(exps)} parts after it ST_CTX_INVALID by the model, {checked} "
                    f"new sessions checked; {env.cpl_sb.summary()}")
