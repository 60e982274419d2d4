"""Keyed MACs end to end: HMAC-SHA2 and KMAC/KMACXOF with keys over both load paths.

Every key slot of the configuration is loaded with a random key of 0 to 64 bytes, half over the
sideband load port and half over the KEY_* registers (key store microarchitecture, "Load port"
and "CSR path"). Most slots allow every keyed mode on every queue; one slot allows only
HMAC-SHA-256 and KMAC128 (ST_KEY_POLICY for the other modes) and, in configurations with two
queues or more, one slot refuses queue 0 (ST_KEY_POLICY there). OP_MAC jobs in every keyed mode
(HMAC with the six SHA-2 modes, KMAC128/256, KMACXOF128/256 with random S and output lengths)
run on every queue with random messages, mixed with OP_HASH jobs; then one slot is reloaded with
a new key over the other path and jobs run again. Expected records come from the queue model
(its MACs from dv/model's hash model); the digest scoreboard checks each ST_OK output against
the standard library's hmac and pycryptodome's KMAC (keys of 16 bytes and more, tags of 8 bytes
and more; the model alone below that). The test fails unless both ST_OK and ST_KEY_POLICY
records appear and the digest scoreboard checked MACs.
"""

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)


class HceKeyMacTest(HceKeyTestBase):
    """HMAC and KMAC results with keys from the port and the CSRs."""

    max_cycles = 120_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        self.start_keys()
        await self.setup_queues(sq_log2=5, cq_log2=5)
        nk = cfg.num_keys
        narrow = nk - 1
        no_q0 = 0 if nk > 2 and cfg.num_queues > 1 else None
        for slot in range(nk):
            policy = ALL_MODES
            if slot == narrow:
                policy = km.policy_word([qm.MODE_SHA256], [qm.MODE_KMAC128])
            elif slot == no_q0:
                policy = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES, queues=0xFE)
            reason = await self.load(slot, self.random_key(), policy, via_csr=bool(slot & 1))
            self.expect(f"load of slot {slot}", reason, km.KEY_REF_NONE)
        self.expect("KEY_SLOT_VALID", await env.csr.read(km.KEY_SLOT_VALID), (1 << nk) - 1)
        for rnd in range(2):
            jobs = {q: [] for q in range(cfg.num_queues)}
            per_queue = 10 if cfg.num_queues > 2 else 24
            for q in range(cfg.num_queues):
                for _ in range(per_queue):
                    mode = rng.choice(qm.MAC_MODES)
                    jobs[q].append(self.mac_desc(mode, rng.randrange(nk)))
                    if rng.random() < 0.3:
                        jobs[q].append(env.gen.random_hash_job(qm.HASH_MODES, max_len=600))
            await self.run_traffic(jobs, max_gap=50)
            if rnd == 0:
                # Reload one all-modes slot with a new key over the other path.
                slot = 0
                reason = await self.load(slot, self.random_key(), ALL_MODES, via_csr=True)
                self.expect("reload of slot 0", reason, km.KEY_REF_NONE)
        counts = env.cpl_sb.by_status
        if not counts.get(qm.ST_OK) or not counts.get(qm.ST_KEY_POLICY):
            env.driver.errors.append(f"{self.get_type_name()}: records {env.cpl_sb.summary()}: "
                                     f"expected ST_OK and ST_KEY_POLICY records")
        if env.digest_sb.checked == 0:
            env.driver.errors.append(f"{self.get_type_name()}: no MAC checked by the libraries")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {env.cpl_sb.summary()}; "
                    f"{env.digest_sb.checked} outputs checked by the libraries, "
                    f"{env.digest_sb.unchecked} by the model only; key port transfers "
                    f"{env.key.transfers}, aclk cycles from a load's transfer to its done "
                    f"report {min(env.key.latencies)} to {max(env.key.latencies)} (no user)")
