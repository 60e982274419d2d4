"""INJ_PAR of every core armed across a reset of the engine domain alone.

Programming model ("Reset of one domain alone": after erst_ni alone the registers keep their
state) and RAS unit microarchitecture ("Injection": the injection is applied at the next
write of the chosen word, once, and DONE is set). With no job running, INJ_PAR of every core
is armed with GROUP BANK, KIND DATA, WORD0 0, BIT 3; erst_ni alone is pulsed with no traffic
(tc_reset_mac_base.pulse_domain_reset). Afterwards every INJ_PAR still reads ARM 1, DONE 0.
SHA-256 jobs of 200 bytes then run on every queue, four per core: the injection of each core
is applied once (each INJ_PAR reads DONE 1, ARM 0 afterwards), every job ends ST_OK or, where
the flipped lane was used, ST_STATE_PARITY with source BANK, class PARITY and its core in the
detail, at most two per core (a dual-lane pair); once DONE is cleared, a second round of jobs
ends ST_OK everywhere and PAR_CNT does not move.
"""

import hce_queue_model as qm
import hce_ras_model as ram
import tc_indep_ras_base as rb
from tc_ras_arm_reset_base import HceRasArmResetBase

BIT = 3
WORD0 = 0
JOBS_PER_CORE = 4
PAIR_LANES = 2


class HceRasArmEresetTest(HceRasArmResetBase):
    """Parity injection armed across an engine-domain reset: applied once, as armed."""

    max_cycles = 60_000

    async def arm_body(self):
        env = self.env
        cfg = env.cfg
        cores = range(cfg.num_cores)
        addrs = [self.par_addr(c) for c in cores]
        fails = []
        env.driver.record_listeners.append(
            lambda q, rec, cycle: fails.append((q, rec)) if rec.status != qm.ST_OK else None)
        await self.arm_par_all(ram.PAR_GRP_BANK, ram.PAR_INJ_DATA, BIT, WORD0)
        await self.expect_armed(addrs, "INJ_PAR before the engine reset")
        await self.engine_reset()
        await self.expect_armed(addrs, "INJ_PAR after the engine reset (registers keep their "
                                       "state)")
        per_queue = -(-JOBS_PER_CORE * cfg.num_cores // cfg.num_queues)
        await self.run_sha256(per_queue, alt_status=(qm.ST_STATE_PARITY,))
        per_core = {}
        for q, rec in fails:
            f = rb.word_fields(rec.detail)
            per_core[f["core"]] = per_core.get(f["core"], 0) + 1
            if rec.status != qm.ST_STATE_PARITY or f["src"] != rb.SRC["BANK"] or \
                    f["cls"] != rb.CLS_PARITY or rec.out_bytes:
                self.error(f"q={q} sq_index={rec.sq_index}: status "
                           f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))} detail "
                           f"0x{rec.detail:08x} ({f}) out_bytes {rec.out_bytes}; expected "
                           f"ST_STATE_PARITY, source BANK, class PARITY, no output")
        for core, count in per_core.items():
            if count > PAIR_LANES:
                self.error(f"core {core}: {count} jobs ended ST_STATE_PARITY, an injection "
                           f"applied once ends at most {PAIR_LANES}")
        for core in cores:
            value = await env.csr.read(self.par_addr(core))
            if value & rb.INJ_ARM or not value & rb.INJ_DONE:
                self.error(f"INJ_PAR[{core}] reads 0x{value:08x} after "
                           f"{JOBS_PER_CORE * cfg.num_cores} SHA-256 jobs: expected DONE 1, "
                           f"ARM 0 (applied once)")
                await env.csr.write(self.par_addr(core), 0)
            await env.csr.write(self.par_addr(core), rb.INJ_DONE)
        par0 = await env.csr.read(rb.PAR_CNT)
        fails.clear()
        await self.run_sha256(per_queue)
        par1 = await env.csr.read(rb.PAR_CNT)
        if fails or (par1 & 0xFFFF) != (par0 & 0xFFFF):
            self.error(f"second round: records {[(q, hex(r.status)) for q, r in fails]}, "
                       f"PAR_CNT 0x{par0:x} -> 0x{par1:x}: expected every job ST_OK and no "
                       f"parity error")
        await env.driver.check_and_clear_irqs()
