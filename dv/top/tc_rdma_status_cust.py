"""cSHAKE jobs with N and S and KMAC jobs with a one-beat S, their sources failing on every
beat, after other traffic.

Read DMA microarchitecture ("Output streams"; the checks are tc_rdma_status_base's): after a
round of random hash jobs on every queue, cSHAKE128 and cSHAKE256 OP_HASH jobs whose N and S
(at a 64-byte boundary) together fill one, two or three whole bus beats, in several splits
between N and S, and KMAC128 and KMAC256 OP_MAC jobs (a 32-byte key loaded over the key port)
whose S is one bus beat, each with a source that answers DECERR on every R beat (183 bytes at a
256-byte boundary, or a random length at a random offset), interleaved with random hash jobs;
then three rounds of random ones on every queue at once (N and S of 0 to 3 beats at a 64-byte
boundary, sources of 1 to 1,000 bytes at any offset, failing on every beat with DECERR or
SLVERR). Every failing job must end ST_RD_DECERR (ST_RD_SLVERR) with no output; every other job
ST_OK with the digest of hashlib.
"""

import hce_queue_model as qm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from tc_rdma_status_base import HceRdmaStatusBase

SRC_BYTES = 183
KEY_SLOT = 0
RANDOM_ROUNDS = 3
RANDOM_PER_QUEUE = 3
RANDOM_MODES = (qm.MODE_CSHAKE128, qm.MODE_CSHAKE256, qm.MODE_KMAC128, qm.MODE_KMAC256)


class HceRdmaStatusCustTest(HceRdmaStatusBase):
    """cSHAKE with N and S, KMAC with a one-beat S, failing sources, after traffic."""

    max_cycles = 60_000

    def _splits(self):
        """(n_len, s_len) pairs whose sum is a whole number of beats."""
        beat = self.beat()
        rng = self.env.rng
        return [(1, beat - 1), (3, beat - 3), (beat, beat), (beat - 1, beat + 1),
                (5, 3 * beat - 5), (rng.randint(1, beat - 1), 0)]

    async def status_body(self):
        env = self.env
        rng = env.rng
        nq = env.cfg.num_queues
        beat = self.beat()
        await self.load_mac_key(KEY_SLOT)
        await self.run_traffic_round(2)
        # (mode, n_len, s_len, source aligned): cSHAKE with N and S of whole beats, then KMAC
        # with a one-beat S.
        plan = []
        for i, (n_len, s_len) in enumerate(self._splits()):
            if s_len == 0:
                s_len = beat - n_len
            plan.append(((qm.MODE_CSHAKE128, qm.MODE_CSHAKE256)[i % 2], n_len, s_len,
                         i % 3 != 2))
        for i, mode in enumerate((qm.MODE_KMAC128, qm.MODE_KMAC256) * 2):
            plan.append((mode, 0, beat, i < 2))
        for i, (mode, n_len, s_len, aligned) in enumerate(plan):
            # Each job is built just before it runs, so that the model sees its fault range.
            desc = self.cust_job(mode, SRC_BYTES if aligned else rng.randint(1, 600), n_len,
                                 s_len, rng.choice((16, 32, 100)),
                                 key_slot=KEY_SLOT if mode in qm.KMAC_MODES else 0,
                                 src_aligned=aligned)
            await self.run_failing(i % nq, [desc])
            if i % 3 == 2:
                await self.run_traffic_round(1)
        # Random ones: N and S of 0 to 3 beats (not both empty; N empty for KMAC), sources of
        # any length and offset, several in flight on every queue at once.
        for _ in range(RANDOM_ROUNDS):
            for q in range(nq):
                descs = []
                for _ in range(RANDOM_PER_QUEUE):
                    mode = rng.choice(RANDOM_MODES)
                    n_len = 0 if mode in qm.KMAC_MODES else rng.randint(0, 2 * beat)
                    s_len = rng.randint(0 if n_len else 1, 3 * beat)
                    descs.append(self.cust_job(mode, rng.randint(1, 1000), n_len, s_len,
                                               rng.choice((8, 32, 64)),
                                               key_slot=KEY_SLOT if mode in qm.KMAC_MODES
                                               else 0, src_aligned=rng.random() < 0.5,
                                               resp=rng.choice((AXI_DECERR, AXI_SLVERR))))
                descs += self.traffic(1)
                await self.submit_jobs(q, descs)
            await env.driver.wait_all(max_idle=20_000)
        await self.run_traffic_round(1)
