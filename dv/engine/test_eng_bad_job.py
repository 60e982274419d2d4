"""Engine test: undefined opcodes, and an output length over the digest.

Undefined opcodes end with ST_BAD_OPCODE and no output, their stream consumed; a fixed-output
job with out_len above the digest size ends with ST_BAD_LENGTH and no output without hanging.
Normal jobs run between. The session opcodes (OP_INIT to OP_CLEAR) need the context store,
which this testbench does not attach: they are tested by the engine-and-context-store bench
(dv/ctx) and at the top level; OP_CHAIN and OP_TREE at the top level (groups seq, chain, tree).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest


@pyuvm.test()
class EngBadJobTest(EngBaseTest):
    SEED = 113

    async def body(self):
        items = []
        for op in (0x0A, 0x7F, 0xFF):
            items.append(self.job(hm.MODE_SHA256, self.rng.randrange(0, 300), opcode=op))
            items.append(self.job(hm.MODE_SHA256, self.rng.randrange(0, 300)))
        for mode in (hm.MODE_SHA256, hm.MODE_SHA512, hm.MODE_SHA3_512):
            items.append(self.job(mode, 50, out_len=hm.digest_bytes(mode) + 1))
            items.append(self.job(mode, 50))
        await self.run_jobs(items)
