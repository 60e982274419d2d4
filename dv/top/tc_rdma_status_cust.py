"""cSHAKE jobs with N and S and KMAC jobs with a one-beat S, their sources failing on every
beat, after other traffic.

Read DMA microarchitecture ("Output streams"; the checks are tc_rdma_status_base's): after a
round of random hash jobs on every queue, cSHAKE128 and cSHAKE256 OP_HASH jobs whose N and S
(at a 64-byte boundary) together fill one, two or three whole bus beats, in several splits
between N and S, and KMAC128 and KMAC256 OP_MAC jobs (a 32-byte key loaded over the key port)
whose S is one bus beat, each with a source that answers DECERR on every R beat (183 bytes at
a 256-byte boundary, or a random length at a random offset), interleaved with random hash
jobs. Every failing job must end ST_RD_DECERR with no output; every other job ST_OK with the
digest of hashlib.
"""

import hce_queue_model as qm
from tc_rdma_status_base import HceRdmaStatusBase

SRC_BYTES = 183
KEY_SLOT = 0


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
        await self.load_mac_key(KEY_SLOT)
        await self.run_traffic_round(2)
        jobs = []
        for i, (n_len, s_len) in enumerate(self._splits()):
            if s_len == 0:
                s_len = self.beat() - n_len
            mode = (qm.MODE_CSHAKE128, qm.MODE_CSHAKE256)[i % 2]
            aligned = i % 3 != 2
            jobs.append(self.cust_job(mode, SRC_BYTES if aligned else rng.randint(1, 600),
                                      n_len, s_len, rng.choice((16, 32, 100)),
                                      src_aligned=aligned))
        for i, mode in enumerate((qm.MODE_KMAC128, qm.MODE_KMAC256) * 2):
            aligned = i < 2
            jobs.append(self.cust_job(mode, SRC_BYTES if aligned else rng.randint(1, 600),
                                      0, self.beat(), 32, key_slot=KEY_SLOT,
                                      src_aligned=aligned))
        for i, desc in enumerate(jobs):
            await self.run_failing(i % nq, [desc])
            if i % 3 == 2:
                await self.run_traffic_round(1)
        await self.run_traffic_round(1)
