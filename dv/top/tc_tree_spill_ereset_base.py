"""Base of the engine-domain reset tests while a tree job spills or refills its node stack.

Programming model ("Reset of one domain alone", "Chain and tree jobs"), sequencer
microarchitecture ("Node stack": window, spill and refill) and RAS specification ("Error word
and record"). Each round runs a SHAKE256 tree of 1,024 leaves of 64 bytes (W = 8 words a node,
C = 8 nodes in the 64 stack words of Secure-boot's core and of each Datacenter-RoT core: the
model's schedule spills one node at pass 1,013 of 1,023 and refills it at the next pass) on
queue 0, with a hash job on every other queue, and asserts erst_ni alone a seeded number of
aclk cycles after the AXI transfer of the tree's spill area that the subclass names (the AW of
the spill write or the AR of the refill read, seen on the bus), while the transfer's words are
in the crossings between the node stack and the write or read DMA. Checks:

* the tree ends ST_ABORTED with out_bytes 0, detail source ERESET, class RESET, job_valid, its
  queue and the core that ran it (pairing monitor), and its output buffer untouched or zeros;
  every other job in flight ends ST_OK with its model output or ST_ABORTED; RAS_CAUSE.ERESET is
  set; no write lands in the tree's spill area after its record (a record is written only
  after the responses of all of its job's writes: requirements, write DMA);
* after the record, on the same queue (so on the same core: a spilling tree holds its core,
  and one such tree per core is submitted, dispatcher microarchitecture, "Core and lane
  choice"): SHAKE256 trees of 1,024 leaves that spill and refill, a small SHA-256 tree and
  hash jobs, and a hash job on every other queue; every record and root against the sequencer
  and queue models, hashes against hashlib, each tree's spill writes and refill reads against
  the model's transfers, and no write into a later job's output buffer or spill area with its
  AW before that job's header reached an engine (a stale spill word of the interrupted tree);
* every descriptor gets its record (the cycle watchdog and the driver's idle limit: no hang).
"""

from cocotb.triggers import Event, First

import hce_queue_model as qm
import hce_seq_model as sm
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS, HceClockCycles, HceTbClock
from tc_chain_base import HceSeqTestBase
from tc_reset_mac_base import CAUSE_ERESET, RAS_CAUSE, pulse_domain_reset

TREE_MODE = sm.MODE_SHAKE256
TREE_LEAVES = 1024
TREE_N = 64
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
# Error word fields (RAS specification, "Error word and record").
SRC_ERESET = 20
CLS_RESET = 7
# Delays in aclk cycles from the spill area's transfer to the reset, one drawn per round.
DELAYS = (0, 1, 2, 3, 5, 8, 12, 20, 32)
# aclk cycles a wait for records may go without one: a tree of 1,023 SHAKE256 nodes, each one
# permutation (about 28 eclk cycles, the specification's SHAKE256 block figure) and its pass,
# at most about 40 eclk cycles a node: 40,920 eclk or 51,150 aclk cycles (about 50,000
# measured), and after the reset one such tree on every core at once with the jobs behind them
# waiting (about 55,000 measured at Datacenter-RoT): twice the first figure.
TREE_IDLE = 100_000


class HceTreeSpillEresetBase(HceSeqTestBase):
    """erst_ni alone at a seeded delay after a spill area transfer of a running tree."""

    max_cycles = 540_000
    trigger = None              # "spill" (AW of the spill write) or "refill" (AR of the read)
    rounds = {"secure_boot": 2, "datacenter_rot": 1}

    async def wait_trigger(self, hit, seen):
        """Wait for the spill area transfer that sets the reset's time (seen["cycle"])."""
        await First(hit.wait(), HceClockCycles(self.env.clk, TREE_IDLE * 2))

    def spill_tree(self):
        return self.env.gen.random_tree_job(TREE_MODE, TREE_LEAVES, False, cfg=self.env.cfg,
                                            n=TREE_N)

    def model_spills(self, exp):
        res = self.model.seq_results[(exp.queue, exp.sq_index)]
        kinds = [kind for kind, _, _ in res.spill_events]
        return kinds.count("spill"), kinds.count("refill")

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=4)
        aw_log = []            # (addr, end, aclk cycle) of every AW
        env.wr.aw_listeners.append(
            lambda addr, beats, cycle: aw_log.append((addr, addr + beats * cfg.axi_bytes,
                                                      cycle)))
        others = list(range(1, cfg.num_queues))
        for rnd in range(self.rounds[cfg.name]):
            delay = rng.choice(DELAYS)
            # ---- the tree to interrupt, with a hash job on every other queue ----
            tree = self.spill_tree()
            view = env.gen.seq_view(tree)
            area = (view.spec.spill_addr, view.spec.spill_addr + view.spec.spill_len)
            seen = {"cycle": None}
            hit = Event()

            def on_aw(addr, beats, cycle, area=area, seen=seen, hit=hit):
                if self.trigger == "spill" and seen["cycle"] is None and \
                        addr < area[1] and addr + beats * cfg.axi_bytes > area[0]:
                    seen["cycle"] = cycle
                    hit.set()

            def on_ar(addr, length, cycle, area=area, seen=seen, hit=hit):
                if self.trigger == "refill" and seen["cycle"] is None and \
                        addr < area[1] and addr + length > area[0]:
                    seen["cycle"] = cycle
                    hit.set()

            env.wr.aw_listeners.append(on_aw)
            env.rd.ar_listeners.append(on_ar)
            since = self.mon.mark()
            texp = self.write_job(0, tree)
            spills, refills = self.model_spills(texp)
            self.require(spills > 0 and refills > 0,
                         f"round {rnd}: the model gives the tree {spills} spills and {refills} "
                         f"refills; the round does not reach the spill path")
            exps = [texp] + [self.write_job(q, env.gen.random_hash_job(qm.HASH_MODES, 3000))
                             for q in others]
            for q in range(cfg.num_queues):
                await drv.doorbell(q)
            for exp in exps[1:]:
                exp.alt_status = (qm.ST_ABORTED,)
            await self.wait_trigger(hit, seen)
            env.wr.aw_listeners.remove(on_aw)
            env.rd.ar_listeners.remove(on_ar)
            if seen["cycle"] is None:
                self.fail(f"round {rnd}: no {self.trigger} transfer of the tree's spill area "
                          f"seen within {TREE_IDLE * 2} aclk cycles")
                await drv.wait_all(max_idle=TREE_IDLE)
                continue
            if delay:
                await HceClockCycles(env.clk, delay)
            if texp.sq_index not in self.model.queues[0].outstanding:
                self.fail(f"round {rnd}: the tree's record came before the reset")
            self.expect_aborted(texp)
            rec = {}

            def on_record(q, r, cycle, texp=texp, rec=rec):
                if q == 0 and r.sq_index == texp.sq_index and r.tag == tree.tag:
                    rec["rec"] = r
                    rec["cycle"] = cycle
                    self.report(f"{name} ({cfg.name}): round {rnd}: the tree's record "
                                f"{r.describe()} at aclk cycle {cycle}")

            drv.record_listeners.append(on_record)
            reset_at = HceTbClock.cycle()
            self.report(f"{name} ({cfg.name}): round {rnd}: erst_ni low at aclk cycle "
                        f"{reset_at}, {delay} aclk cycles after the {self.trigger} transfer at "
                        f"{seen['cycle']}")
            await pulse_domain_reset(env, "eclk")
            await drv.wait_all(max_idle=TREE_IDLE)
            drv.record_listeners.remove(on_record)
            self.model.reset_engine()
            core = self._check_interrupted(rnd, texp, tree, rec, since, area, aw_log)
            cause = await env.csr.read(RAS_CAUSE)
            self.require(cause & CAUSE_ERESET, f"round {rnd}: RAS_CAUSE 0x{cause:03x}: ERESET "
                         f"not set after the engine-domain reset")
            await drv.check_and_clear_irqs()
            # No write of the interrupted tree after its record: its spill area is closed.
            env.mem.revoke_write(("spill", area[0]))
            self.spill_areas.pop(area[0], None)
            cores = await self._after_reset(rnd, aw_log, core)
            self.report(f"{name} ({cfg.name}): round {rnd}: the tree interrupted on core "
                        f"{core}; spilling trees after the reset on cores {cores}")
        self.report(f"{name} ({cfg.name}): {env.cpl_sb.summary()}")

    def _check_interrupted(self, rnd, texp, tree, rec, since, area, aw_log):
        env = self.env
        r = rec.get("rec")
        hdr = self.mon.header_of(0, texp.sq_index, since)
        if r is None:
            self.fail(f"round {rnd}: no record of the interrupted tree")
            return hdr.core if hdr is not None else None
        detail = r.detail
        want_core = hdr.core if hdr is not None else None
        fields = {"src": detail >> 27, "cls": (detail >> 24) & 7, "job_valid": (detail >> 18) & 1,
                  "queue": (detail >> 19) & 7, "core": (detail >> 16) & 3}
        want = {"src": SRC_ERESET, "cls": CLS_RESET, "job_valid": 1, "queue": 0,
                "core": want_core}
        self.require(fields == want, f"round {rnd}: the interrupted tree's record detail "
                     f"0x{detail:08x} has {fields}, expected {want} (ERESET with its core)")
        out = env.mem.read(tree.dst_addr, TREE_N)
        self.require(out in (bytes([DST_FILL]) * TREE_N, bytes(TREE_N)),
                     f"round {rnd}: the interrupted tree's output buffer holds {out.hex()}: "
                     f"neither untouched nor completed with zeros")
        late = [(a, c) for a, e, c in aw_log if a < area[1] and e > area[0] and
                c >= rec["cycle"]]
        self.require(not late, f"round {rnd}: writes into the interrupted tree's spill area "
                     f"with their AW after its record (aclk cycle {rec['cycle']}): {late[:4]}")
        return want_core

    async def _after_reset(self, rnd, aw_log, core):
        """Trees that spill (one per core) and other jobs on queue 0, hash jobs elsewhere."""
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        # The spilling trees first, so that each finds every core idle (round-robin among
        # idle cores, and a spilling tree holds its core).
        rest = [gen.random_tree_job(sm.MODE_SHA256, rng.randint(2, 64), False, cfg=cfg)]
        rest += [gen.random_hash_job(qm.HASH_MODES, 2000) for _ in range(2)]
        rng.shuffle(rest)
        jobs = {0: [self.spill_tree() for _ in range(cfg.num_cores)] + rest}
        for q in range(1, cfg.num_queues):
            jobs[q] = [gen.random_hash_job(qm.HASH_MODES, 2000)]
        since = self.mon.mark()
        start = len(aw_log)
        _, exps = await self.submit_all(jobs, max_idle=TREE_IDLE)
        for exp in exps:
            desc = exp.desc
            hdr = self.mon.header_of(exp.queue, exp.sq_index, since)
            where = f"round {rnd}: after the reset, q{exp.queue}[{exp.sq_index}] " \
                    f"{qm.MODE_NAMES.get(desc.mode)} op 0x{desc.opcode:02x}"
            areas = []
            if exp.write_range:
                areas.append(exp.write_range)
            if desc.opcode == qm.OP_TREE:
                view = gen.seq_view(desc)
                if view.spec.spill_len:
                    areas.append((view.spec.spill_addr, view.spec.spill_len))
                if view.spec.leaf_count == TREE_LEAVES:
                    spills, refills = self.check_spill(exp)
                    self.require(spills > 0 and refills > 0, f"{where}: the model gives "
                                 f"{spills} spills and {refills} refills")
            if hdr is None:
                self.fail(f"{where}: its header was not seen at an engine")
                continue
            hdr_aclk = hdr.cycle * ECLK_PERIOD_PS // ACLK_PERIOD_PS
            for lo, length in areas:
                early = [(hex(a), c) for a, e, c in aw_log[start:] if a < lo + length and
                         e > lo and c < hdr_aclk]
                self.require(not early, f"{where}: writes into its buffers with their AW "
                             f"before its header reached core {hdr.core} (aclk cycle about "
                             f"{hdr_aclk}): {early[:4]}")
        cores = set()
        for exp in exps:
            hdr = self.mon.header_of(exp.queue, exp.sq_index, since)
            if exp.desc.opcode == qm.OP_TREE and hdr is not None and \
                    gen.seq_view(exp.desc).spec.leaf_count == TREE_LEAVES:
                cores.add(hdr.core)
        self.require(core in cores, f"round {rnd}: the spilling trees after the reset ran on "
                     f"cores {sorted(cores)}, not on core {core} of the interrupted tree")
        return sorted(cores)
