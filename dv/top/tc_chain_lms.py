"""Known answer at the top level: RFC 8554, Appendix F, Test Case 2, from chain and tree jobs.

The second-level LMS key of the test case (LMS_SHA256_M32_H5 with LMOTS_SHA256_N32_W8; its
SEED, I and the public key's T[1] typed into dv/tests/fixtures/rfc8554_test_case_2_level2.json
from RFC 8554, Appendix F). The descriptor settings are those of doc/seq.rst, "LMS and LM-OTS":

* LM-OTS chains (RFC 8554, section 4.3, Algorithm 1): chains i = 0, 1, ... of leaf 0, two
  per core (eight at Datacenter-RoT, two at Secure-boot), run on the engine as chain jobs of
  255 steps, SHA-256, no prefix, the 55-byte template I || u32str(q) || u16str(i) ||
  u8str(j) || tmp with j (1 byte) at 22, i (2 bytes) at 20 and the chain value at 23; each
  x_q[i] follows Appendix A (SHA-256 of I || u32str(q) || u16str(i) || u8str(0xff) || SEED).
  Each chain's end is also computed here with hashlib, one hash per step, and must match. The
  other chains of leaf 0 and those of the other 31 leaves are computed here with hashlib (all
  1,088 chains on the engine would take millions of simulated cycles).
* The leaves T[2^h + q] = H(I || u32str(2^h + q) || u16str(D_LEAF) || K) and each K are
  computed with hashlib (hash jobs in the scheme), leaf 0 from the engine's chain ends.
* The 32-leaf tree runs on the engine as a tree job: the 86-byte template
  I || u32str(r) || u16str(D_INTR) || left || right, the node number r (4 bytes) at 16 with
  index base 2^h, the children at 22 and 54. Its root must be T[1] of the test case.
"""

import hashlib
import json

import hce_queue_model as qm
import hce_seq_model as sm
import hce_sim
from tc_chain_base import HceSeqTestBase

FIXTURE = hce_sim.ROOT / "dv" / "tests" / "fixtures" / "rfc8554_test_case_2_level2.json"
# RFC 8554, sections 4.3 and 5.3: domain separation constants.
D_PBLC = 0x8080
D_LEAF = 0x8282
D_INTR = 0x8383


def _be(value, width):
    return value.to_bytes(width, "big")


def _chain_end(ident, q, i, x, steps):
    """RFC 8554, Algorithm 1: tmp = H(I || u32str(q) || u16str(i) || u8str(j) || tmp)."""
    for j in range(steps):
        x = hashlib.sha256(ident + _be(q, 4) + _be(i, 2) + _be(j, 1) + x).digest()
    return x


class HceChainLmsTest(HceSeqTestBase):
    """RFC 8554 Test Case 2, second-level public key, on the engine."""

    max_cycles = 200_000

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        v = json.loads(FIXTURE.read_text())
        ident, seed = bytes.fromhex(v["I"]), bytes.fromhex(v["SEED"])
        n, w, p, h = v["n"], v["w"], v["p"], v["h"]
        steps = 2 ** w - 1
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        xs = [hashlib.sha256(ident + _be(0, 4) + _be(i, 2) + b"\xff" + seed).digest()
              for i in range(p)]
        jobs = {q: [] for q in range(cfg.num_queues)}
        for i, x in enumerate(xs[:2 * cfg.num_cores]):
            spec = sm.ChainSpec(tmpl_len=23 + n, n=n, ctr_off=22, ctr_bytes=1, cv_off=23,
                                cidx_off=20, cidx_bytes=2, cidx_val=i, start_ctr=0,
                                step_count=steps)
            jobs[i % cfg.num_queues].append(gen.seq_job(qm.OP_CHAIN, qm.MODE_SHA256, spec, x,
                                                        ident + _be(0, 4) + bytes(3 + n)))
        _, exps = await self.submit_all(jobs, max_idle=100_000)
        ends = {}
        for exp in exps:
            view = gen.seq_view(exp.desc)
            i = view.spec.cidx_val
            want = _chain_end(ident, 0, i, xs[i], steps)
            got = env.mem.read(exp.desc.dst_addr, n)
            self.require(got == want, f"LM-OTS chain q=0 i={i}: the engine wrote {got.hex()}, "
                         f"hashlib gives {want.hex()}")
            ends[i] = got
        leaves = []
        for q in range(2 ** h):
            ys = [ends[i] if q == 0 and i in ends else _chain_end(ident, q, i, hashlib.sha256(
                ident + _be(q, 4) + _be(i, 2) + b"\xff" + seed).digest(), steps)
                for i in range(p)]
            k = hashlib.sha256(ident + _be(q, 4) + _be(D_PBLC, 2) + b"".join(ys)).digest()
            leaves.append(hashlib.sha256(ident + _be(2 ** h + q, 4) + _be(D_LEAF, 2) + k)
                          .digest())
        spec = sm.TreeSpec(leaf_count=2 ** h, tmpl_len=22 + 2 * n, n=n, idx_off=16, idx_bytes=4,
                           idx_base=2 ** h, left_off=22, right_off=22 + n)
        tree = gen.seq_job(qm.OP_TREE, qm.MODE_SHA256, spec, b"".join(leaves),
                           ident + bytes(4) + _be(D_INTR, 2) + bytes(2 * n))
        await self.submit_all({0: [tree]})
        root = env.mem.read(tree.dst_addr, n)
        self.require(root.hex() == v["T1"], f"LMS root from the engine {root.hex()}, RFC 8554 "
                     f"Test Case 2 gives T[1] = {v['T1']}")
        verdict = "matches" if root.hex() == v["T1"] else "differs from"
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(exps)} LM-OTS chains of {steps} "
                    f"steps on the engine and a {2 ** h}-leaf tree; root {verdict} T[1]; "
                    f"{env.cpl_sb.summary()}")
