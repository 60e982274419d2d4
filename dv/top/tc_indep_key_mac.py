"""Keyed MACs with random keys over both load paths, against the outside libraries.

Key store microarchitecture ("Load port", "CSR path", "Key path into the engine") and the
programming model (keys, MAC jobs). Each round loads random keys of 4 to 64 bytes into random
slots, half over the sideband load port and half over the key registers, then runs OP_MAC jobs
in every MAC mode (HMAC-SHA-224/256/384/512/512-224/512-256, KMAC128/256, KMACXOF128/256) with
random messages, output lengths and customization strings on every queue. Every record must be
ST_OK with the output that cryptography (HMAC), pycryptodome (KMAC) or the openssl command line
(KMAC and KMACXOF) gives, and the queue model's prediction. KEY_SLOT_VALID must show the
loaded slots. The next round loads new keys into the same slots over the other path, so a stale
key fails. After the traffic every key register is read with every AxPROT: the write-only ones
read 0 (OKAY) to a privileged secure read, and every read that is not privileged and secure
answers SLVERR with 0.
"""

import hce_queue_model as qm
import tc_indep_base as ib
from tc_indep_base import HceIndepBase

_HMAC = (qm.MODE_SHA224, qm.MODE_SHA256, qm.MODE_SHA384, qm.MODE_SHA512, qm.MODE_SHA512_224,
         qm.MODE_SHA512_256)
_KMAC = (qm.MODE_KMAC128, qm.MODE_KMAC256, qm.MODE_KMACXOF128, qm.MODE_KMACXOF256)


class HceIndepKeyMacTest(HceIndepBase):
    """Random keyed MACs; key registers read 0."""

    max_cycles = 140_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start()
        await self.setup_queues(sq_log2=4, cq_log2=4)
        slots = rng.sample(range(cfg.num_keys), min(cfg.num_keys, 6))
        policy = ib.policy_word(_HMAC + _KMAC)
        for rnd in range(2):
            for i, slot in enumerate(slots):
                key = bytes(rng.getrandbits(8) for _ in range(rng.choice(
                    [4, 16, 32, 64, rng.randint(4, 64)])))
                await self.load_key(slot, key, policy, via_csr=(i + rnd) % 2 == 1)
            _, valid = await self.raw_read(ib.KEY_SLOT_VALID)
            want = sum(1 << s for s in slots)
            if valid & want != want:
                self.error(f"KEY_SLOT_VALID 0x{valid:04x}, loaded slots 0x{want:04x}")
            jobs = {q: [] for q in range(cfg.num_queues)}
            for q in range(cfg.num_queues):
                for _ in range(12 if cfg.num_queues <= 2 else 5):
                    mode = rng.choice(_HMAC + _KMAC)
                    slot = rng.choice(slots)
                    if mode in _HMAC:
                        out_len = rng.choice([0, 0, rng.randint(1, qm.DIGEST_BYTES[mode])])
                        s_len = 0
                    else:
                        out_len = rng.choice([8, 32, 64, rng.randint(8, 300)])
                        if mode in (qm.MODE_KMACXOF128, qm.MODE_KMACXOF256):
                            out_len = rng.choice([1, 7, 168, 169, rng.randint(1, 600)])
                        s_len = rng.choice([0, 0, 1, rng.randint(1, 40)])
                    jobs[q].append(self.mac_job(mode, slot, rng.randint(0, 1500), out_len,
                                                s_len))
            await self._run(jobs)
        await self._key_reads()
        # The refused reads set ERR_CAUSE.PROT, which sets IRQ_STATUS.ERR (CSR periphery
        # specification, "Error causes").
        _, cause = await self.raw_read(ib.ERR_CAUSE)
        if not cause & (1 << 4):
            self.error(f"ERR_CAUSE 0x{cause:02x}: PROT not set by refused key reads")
        await self.raw_write(ib.ERR_CAUSE, cause)
        env.driver.err_seen = True
        if self.mac_checked == 0:
            self.error("no MAC output was checked against a library")
        await env.driver.check_and_clear_irqs()
        self.report(f"PERF indep_key_mac_checked {self.mac_checked}")
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}")

    async def _run(self, jobs):
        env = self.env
        for q, descs in jobs.items():
            exps = await env.driver.submit(q, descs)
            self.note_mac_jobs(q, descs, exps)
        await env.driver.wait_all()
        ok = env.cpl_sb.by_status.get(qm.ST_OK, 0)
        if ok == 0:
            self.error("no OP_MAC job ended with ST_OK")

    async def _key_reads(self):
        regs = [ib.KEY_DATA0 + 4 * i for i in range(16)] + [ib.KEY_LEN, ib.KEY_POLICY,
                                                             ib.KEY_CMD]
        for addr in regs:
            for prot in (ib.PROT_PRIV_SEC, ib.PROT_PRIV_NONSEC, ib.PROT_USER_SEC,
                         ib.PROT_USER_NONSEC):
                resp, data = await self.raw_read(addr, prot)
                want = ib.RESP_OKAY if prot == ib.PROT_PRIV_SEC else ib.RESP_SLVERR
                if data != 0 or resp != want:
                    self.error(f"key register 0x{addr:03x} read with AxPROT {prot:03b}: "
                               f"0x{data:08x} response {resp}, expected 0 response {want}")
