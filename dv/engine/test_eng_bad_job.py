"""Engine test: opcodes the engine does not run yet, and an output length over the digest.

OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE and undefined opcodes end with ST_BAD_OPCODE and no
output, their stream consumed; a fixed-output job with out_len above the digest size ends with
ST_BAD_LENGTH and no output without hanging. Normal jobs run between. OP_CHAIN and OP_TREE run
in the engine's chain and tree sequencer, which takes their descriptor view as the dispatcher
checked it (sequencer document, "Built in this release"): they are tested at the top level (groups
seq, chain, tree), not here.
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngBadJobTest(EngBaseTest):
    SEED = 113

    async def body(self):
        items = []
        for op in (hm.OP_INIT, hm.OP_UPDATE, hm.OP_FINAL, hm.OP_SQUEEZE, 0x09, 0x7F):
            items.append(self.job(hm.MODE_SHA256, self.rng.randrange(0, 300), opcode=op))
            items.append(self.job(hm.MODE_SHA256, self.rng.randrange(0, 300)))
        for mode in (hm.MODE_SHA256, hm.MODE_SHA512, hm.MODE_SHA3_512):
            items.append(self.job(mode, 50, out_len=hm.digest_bytes(mode) + 1))
            items.append(self.job(mode, 50))
        await self.run_jobs(items)
