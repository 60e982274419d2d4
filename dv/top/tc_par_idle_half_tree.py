"""Base of the tests of a chaining-register parity injection into one half, then a split
SHA-256 tree job (HALF: 0 the lower half, lane 0's; 1 the upper half, lane 1's).

Written from the RAS unit microarchitecture ("Injection", "Parity of the core's registers",
"Acceptance per injection", "Error word and record", "Registers"), the programming model
("Chain and tree jobs": a SHA-256 plain-form tree job without FLAG_NO_PAIR runs the two halves
of its tree in the two lanes of one core) and the sequencer microarchitecture ("Tree
reduction order": part 0, the leaves [0, K) with K the largest power of two below N, in lane 0,
part 1, the leaves [K, N), in lane 1, then the root in lane 0; a last single leaf is carried,
not hashed).

Each case, on an idle engine: INJ_PAR of every core is armed with GROUP CHAIN, KIND
PAR_INJ_CHECK and (WORD0, BIT) one of (0, 32 x HALF) (word 0's half) and a random word 1 to 7
with a random bit of the same half; then one OP_TREE in SHA-256, plain form,
no prefix, FLAG_NO_PAIR clear, of 3 to 8 leaves (random) runs on queue 0. The tree is the only
job, so its core is the only one that writes a chaining register; every other core must keep
its command armed (a command for a core that runs no job stays armed until software disarms
it).

Acceptance. The chosen half belongs to one lane. The lane that the specification's order
gives a node to reads its half, so the injection must be taken by the tree and end it:
ST_STATE_PARITY, no output, detail {CHAIN, PARITY, the tree's core, job_valid, queue 0,
address bit 4 the half, a word of the injected word's register}, one error log record with
that word and the tree's sq_index, PAR_CNT 1, RAS_CAUSE.PARITY, ERR_CAUSE.RAS, INJ_PAR DONE 1
and ARM 0 on the tree's core. Lane 0 always has a node (part 0 is a perfect subtree of at
least two leaves, and the root); lane 1 has none when N - K is 1 (3 or 5 leaves). Only there,
and only when the pairing monitor also saw the tree start no block in that lane, the tree may
instead end ST_OK with the model's root while the command stays armed (DONE 0, nothing logged
or counted); then one SHA-512 job (whole core, both halves of every chaining word) must take
it and end ST_STATE_PARITY with the same checks on its core. A tree that ends ST_OK while its
core's injection reads DONE is a lost injection and fails.

Roots and node schedules come from the sequencer model (dv/model/hce_seq_model.py), SHA-512
digests from hashlib through the digest scoreboard.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from hce_ras_test_base import INJ_ARM
from tc_par_idle_half_base import CASE_IDLE_CYCLES, CHAIN_WORDS, HALF_BITS, HceParIdleHalfBase

LEAVES = (3, 8)                 # the tree sizes drawn from
FOLLOW_BYTES = 300              # the SHA-512 job that takes a command left armed
QUEUE = 0


class HceParIdleHalfTreeBase(HceParIdleHalfBase):
    """CHAIN injection into half HALF, then a split SHA-256 tree of 3 to 8 leaves."""

    max_cycles = 20_000
    HALF = 0

    def injections(self, rng):
        base = self.HALF * HALF_BITS
        return [(0, base), (rng.randint(1, CHAIN_WORDS - 1), base + rng.randrange(HALF_BITS))]

    def _spec_lane_nodes(self, desc):
        """Nodes per lane of the tree by the specification's order (the sequencer model)."""
        env = self.env
        spec = self.env.gen.seq_view(desc).spec
        leaves = [env.mem.read(desc.src_addr + i * spec.n, spec.n)
                  for i in range(spec.leaf_count)]
        template = env.mem.read(spec.tmpl_addr, spec.tmpl_len)
        _, parts, _ = sm.tree_root(qm.MODE_SHA256, spec, leaves, template, cfg=env.cfg,
                                   flags=desc.flags)
        return [part.nodes for part in parts]

    async def run_case(self, word, bit):
        env = self.env
        leaves = env.rng.randint(*LEAVES)
        drv = env.driver
        cores = range(env.cfg.num_cores)
        half = self.half_of(bit)
        what = f"CHAIN word {word} bit {bit} (half {half}), tree of {leaves} leaves"
        await self.start_case()
        armed = {}
        for core in cores:
            await self.arm_chain(core, word, bit)
            armed[core] = await self.inj_value(core)
        desc = env.gen.random_tree_job(qm.MODE_SHA256, leaves, pre_choices=[sm.SEQ_PRE_NONE],
                                       cfg=env.cfg)
        desc.out_len = env.gen.seq_view(desc).spec.n
        lane_nodes = self._spec_lane_nodes(desc)
        spec_reads = lane_nodes[half] > 0
        first = len(drv.records)
        since = self.mon.mark()
        exp = self.write_job(QUEUE, desc)
        if spec_reads:
            self.expect_parity(exp)
        else:
            exp.alt_status = (qm.ST_STATE_PARITY,)
        await drv.doorbell(QUEUE)
        await drv.wait_all(max_idle=CASE_IDLE_CYCLES)
        rec = self.record_of(exp, first)
        hdr = self.mon.header_of(exp.queue, exp.sq_index, since)
        if hdr is None or rec is None:
            self.error(f"{what}: the tree's engine header or record was not seen")
            await self.disarm_all()
            return
        core = hdr.core
        seen = [self.lane_blocks(since, core, lane) for lane in (0, 1)]
        where = (f"core {core}, nodes per lane by the specification {lane_nodes}, block "
                 f"starts per lane seen {seen}")
        may_stay = not spec_reads and not seen[half]
        if rec.status == qm.ST_OK and may_stay:
            await self.check_still_armed(f"{what} ({where})", core, armed[core])
            await self._follow(what, word, half, armed)
        else:
            await self.check_parity_end(f"{what} ({where})", exp, rec, core, word, half)
            await self._others_armed(what, armed, {core})
        await self.disarm_all()
        self.report(f"{self.get_type_name()}: {what}: "
                    f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))}, {where}")

    async def _follow(self, what, word, half, armed):
        """The command left armed is taken by a SHA-512 job, which reads both halves."""
        env = self.env
        drv = env.driver
        first = len(drv.records)
        since = self.mon.mark()
        exp = (await drv.submit(QUEUE, [env.gen.hash_job(qm.MODE_SHA512, FOLLOW_BYTES)]))[0]
        self.expect_parity(exp)
        await drv.wait_all(max_idle=CASE_IDLE_CYCLES)
        hdr = self.mon.header_of(exp.queue, exp.sq_index, since)
        if hdr is None:
            self.error(f"{what}: the SHA-512 job's engine header was not seen")
            return
        await self.check_parity_end(f"{what}, then a SHA-512 job on core {hdr.core}", exp,
                                    self.record_of(exp, first), hdr.core, word, half)
        await self._others_armed(what, armed, {hdr.core})

    async def _others_armed(self, what, armed, used):
        """Cores that ran no job keep their command armed."""
        for core, value in armed.items():
            if core in used:
                continue
            inj = await self.inj_value(core)
            if inj != value or not inj & INJ_ARM:
                self.error(f"{what}: INJ_PAR[{core}] 0x{inj:08x} on a core that ran no job, "
                           f"expected it still armed (0x{value:08x})")
