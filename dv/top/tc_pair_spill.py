"""Two paired lanes of different lengths, one lane's length field spilling into an extra block.

For each message length at 55, 56, 63, 64, 119 and 120 bytes (and the same plus 128), one
pair with a shorter and one with a longer partner (random lengths, at least one byte apart),
each job SHA-224 or SHA-256 at random. Before each pair every core gets two SHA-512 jobs from
another queue (occupy_cores), so that the pair's two descriptors, written on one queue under
one doorbell, wait in the dispatcher and pair; the next pair follows when both records are in.
At 56 and 120 bytes (modulo 64) the length field no longer fits the last message block and
needs one more block (FIPS 180-4, section 5.1.1), so one lane of the pair runs blocks while
the other has finished (architecture specification, "Passes").

Checked for every pair: both digests (hashlib) and records (queue model); the two jobs ran as
one header pair; at least one compression ran both lanes; and the core started exactly the
padded block count of both messages in lane-blocks (no block lost or run twice).
"""

import hce_queue_model as qm
from hce_pair_test_base import HcePairTestBase, sha256_blocks

LENGTHS = (55, 56, 63, 64, 119, 120)
MODES = (qm.MODE_SHA224, qm.MODE_SHA256)


class HcePairSpillTest(HcePairTestBase):
    """Uneven lengths in a pair; length-field spill in one lane."""

    max_cycles = 150_000

    async def pair_body(self):
        env = self.env
        rng = env.rng
        gen = env.gen
        await self.prepare(latency=(0, 20), backpressure=0.1, ring_log2=4)
        nq = env.cfg.num_queues
        cases = 0
        unpaired = []
        for base in LENGTHS:
            for length in (base, base + 128):
                for partner in (rng.randint(0, length - 1), length + rng.randint(1, 200)):
                    lens = [length, partner]
                    rng.shuffle(lens)
                    q = rng.randrange(nq)
                    await self.occupy_cores((q + 1) % nq)
                    jobs = [(q, gen.hash_job(rng.choice(MODES), lens[0])),
                            (q, gen.hash_job(rng.choice(MODES), lens[1]))]
                    _, paired, hdrs, (blocks, both) = await self.run_pair(jobs)
                    what = f"lengths {lens[0]} and {lens[1]}"
                    cases += 1
                    if not paired:
                        unpaired.append(f"{what} (headers {hdrs})")
                        continue
                    want = sha256_blocks(lens[0]) + sha256_blocks(lens[1])
                    self.require(blocks == want, f"{what}: core {hdrs[0].core} started {blocks} "
                                                 f"lane-blocks, the two messages have {want}")
                    self.require(both >= 2, f"{what}: no compression ran both lanes")
        self.require(not unpaired, f"{len(unpaired)} of {cases} pairs did not run as a header "
                                   f"pair: {', '.join(unpaired[:6])}")
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {cases} pairs, "
                    f"{cases - len(unpaired)} ran paired; {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")
