"""Base of the chain, tree and multi-part tests at the top level.

A subclass writes seq_body(). The base prints the seed, puts the queue model of these tests
(tc_ctx_model.HceSeqCtxModel: the queue model with the sequencer and context models behind it)
in place of the environment's, starts the pairing monitor (which records the engines' job
headers and each SHA-256 block start with its lane mask) and watches the spill areas of tree
jobs: every write the design makes into a spill area and every read burst from one is
recorded, and check_spill() compares them with the sequencer model's spill and refill
transfers (doc/seq.rst, "Node stack"). Expected records and outputs come from the models;
the digest scoreboard checks the OP_HASH jobs mixed in with hashlib.
"""

import os

import hce_queue_model as qm
from hce_pair_monitor import HcePairMonitor, eclk_cycle
from hce_pair_test_base import HcePairTestBase
from hce_tb_regs import HceRegs
from tc_ctx_model import HceSeqCtxModel

# RAS registers (doc/ras.rst, "Registers"): the SECDED injection registers (ras_inj_t), the
# counters (CORR in bits 15:0, UNCORR in 31:16) and the scrubber control.
INJ_CTX = HceRegs.RAS_BASE + 0x8C
INJ_STACK = HceRegs.RAS_BASE + 0x94
CNT_CTX = HceRegs.RAS_BASE + 0x4C
CNT_STACK = HceRegs.RAS_BASE + 0x54
SCRUB_CTRL = HceRegs.RAS_BASE + 0x28
SCRUB_INTERVAL_LSB = 16
SCRUB_INTERVAL_RESET = 0x1000
INJ_ARM = 1 << 0
INJ_ON_READ = 1 << 1
INJ_DOUBLE = 1 << 2
INJ_DONE = 1 << 3
INJ_BIT0_LSB = 8
INJ_BIT1_LSB = 16
SECDED_DATA_BITS = 64          # node stack and context store words
CNT_UNCORR_LSB = 16
# Error word (ras_err_word_t): source in bits 31:27, syndrome class in bits 26:24.
ERR_SRC_LSB = 27
ERR_CLASS_LSB = 24
ERR_CLASS_UNCORR = 2


class HceSeqTestBase(HcePairTestBase):
    """Model, monitor and spill observation around the body."""

    async def body(self):
        env = self.env
        self.report(f"{self.get_type_name()} ({env.cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        model = HceSeqCtxModel(env.cfg, env.mem, env.mem.fault)
        env.model = model
        env.cpl_sb.model = model
        env.driver.model = model
        self.model = model
        self.spill_areas = {}          # spill_addr -> (length, queue, sq_index)
        self.spill_writes = {}         # spill_addr -> set of byte addresses written
        self.spill_reads = {}          # spill_addr -> list of (addr, bytes) read bursts
        env.wr.listeners.append(self._on_write)
        env.rd.ar_listeners.append(self._on_read)
        self.mon = HcePairMonitor(env.dut, env.cfg.num_cores)
        self.mon.start()
        try:
            await self.seq_body()
        finally:
            self.mon.stop()

    async def seq_body(self):
        raise NotImplementedError

    # ---- submission -------------------------------------------------------------------------
    def write_job(self, q, desc):
        """Write one descriptor (no doorbell); a tree job's spill area becomes writable."""
        exp = self.env.driver.write_descriptor(q, desc)
        if desc.opcode == qm.OP_TREE:
            view = self.env.gen.seq_view(desc)
            if view.spec.spill_len:
                self.spill_areas[view.spec.spill_addr] = (view.spec.spill_len, q, exp.sq_index)
                self.env.mem.allow_write(("spill", view.spec.spill_addr), view.spec.spill_addr,
                                         view.spec.spill_len, f"q{q}[{exp.sq_index}] spill")
        return exp

    async def submit_all(self, jobs, max_idle=60_000):
        """jobs: queue -> descriptors. Writes them all (ringing a doorbell whenever a ring is
        full), rings every doorbell and waits for every record. Returns the eclk cycle of the
        first doorbell and the expectations in the order written."""
        drv = self.env.driver
        exps = []
        start = None
        pending = {q: list(d) for q, d in jobs.items()}
        while any(pending.values()):
            for q, descs in pending.items():
                st = self.model.queues[q]
                while descs and len(st.outstanding) < st.sq_size - 1 and \
                        st.sq_tail not in st.outstanding:
                    exps.append(self.write_job(q, descs.pop(0)))
            for q in pending:
                if drv.rings[q].rung != self.model.queues[q].sq_tail:
                    if start is None:
                        start = eclk_cycle()
                    await drv.doorbell(q)
            if any(pending.values()):
                await drv._wait_progress(max_idle, "rings full")
        await drv.wait_all(max_idle=max_idle)
        return start, exps

    # ---- spill observation ------------------------------------------------------------------
    def _area_of(self, addr):
        for base, (length, _, _) in self.spill_areas.items():
            if base <= addr < base + length:
                return base
        return None

    def _on_write(self, addr, length, cycle):
        base = self._area_of(addr)
        if base is not None:
            self.spill_writes.setdefault(base, set()).update(range(addr, addr + length))

    def _on_read(self, addr, length, cycle):
        # A read burst starts at the beat that holds its first byte (read DMA, "Command split"),
        # which may lie below an area that starts inside a beat: the bytes of the burst inside
        # an area are that area's reads.
        for base, (area_len, _, _) in self.spill_areas.items():
            lo, hi = max(addr, base), min(addr + length, base + area_len)
            if lo < hi:
                self.spill_reads.setdefault(base, []).append((lo, hi - lo))

    def check_spill(self, exp):
        """The spill writes and refill reads of a tree job that ended ST_OK match the model's
        transfers: the same bytes written, every refilled byte read. Returns the counts of
        spill and refill transfers the model gives."""
        view = self.env.gen.seq_view(exp.desc)
        res = self.model.seq_results[(exp.queue, exp.sq_index)]
        base = view.spec.spill_addr
        want_w = set()
        want_r = set()
        spills = refills = 0
        for kind, addr, length in res.spill_events:
            if kind == "spill":
                want_w.update(range(addr, addr + length))
                spills += 1
            else:
                want_r.update(range(addr, addr + length))
                refills += 1
        got_w = self.spill_writes.get(base, set())
        got_r = set()
        for addr, length in self.spill_reads.get(base, []):
            got_r.update(range(addr, addr + length))
        what = f"q{exp.queue}[{exp.sq_index}] tree of {view.spec.leaf_count} leaves"
        self.require(got_w == want_w, f"{what}: spill writes cover {len(got_w)} bytes, the "
                     f"model's {spills} spill transfers {len(want_w)} bytes"
                     + ("" if got_w <= want_w else " (bytes outside the model's transfers)"))
        self.require(want_r <= got_r, f"{what}: refill reads cover {len(got_r & want_r)} of "
                     f"the {len(want_r)} bytes of the model's {refills} refill transfers")
        return spills, refills

    # ---- RAS injection ----------------------------------------------------------------------
    async def scrub_off(self):
        """Every scrubber off, so that an armed read injection lands on a job's read."""
        await self.env.csr.write(SCRUB_CTRL, SCRUB_INTERVAL_RESET << SCRUB_INTERVAL_LSB)

    async def arm_read_injection(self, reg, double):
        """Arm `reg` for the next read of its RAM with one or two flipped data bits; returns
        the counter value to compare against later."""
        rng = self.env.rng
        bit0 = rng.randrange(SECDED_DATA_BITS)
        bit1 = (bit0 + rng.randrange(1, SECDED_DATA_BITS)) % SECDED_DATA_BITS
        await self.env.csr.write(reg, INJ_ARM | INJ_ON_READ | (INJ_DOUBLE if double else 0)
                                 | (bit0 << INJ_BIT0_LSB) | (bit1 << INJ_BIT1_LSB))

    async def check_injection(self, reg, cnt_reg, cnt_before, double, what):
        """DONE set and ARM clear (the injection was applied), DONE cleared again, and the
        counter one more in CORR or UNCORR."""
        csr = self.env.csr
        inj = await csr.read(reg)
        after = await csr.read(cnt_reg)
        kind = "double-bit" if double else "single-bit"
        self.require(inj & INJ_DONE and not inj & INJ_ARM,
                     f"{what} {kind} injection: the register reads 0x{inj:08x}, the injection "
                     f"was not applied (DONE 0 or ARM 1)")
        await csr.write(reg, INJ_DONE)
        field = CNT_UNCORR_LSB if double else 0
        counted = ((after >> field) & 0xFFFF) - ((cnt_before >> field) & 0xFFFF)
        self.require(counted == 1, f"{what} {kind} injection: the counter went from "
                     f"0x{cnt_before:08x} to 0x{after:08x}, expected one more "
                     f"{'UNCORR' if double else 'CORR'}")

    def check_detail(self, rec, source, what):
        """The record's detail word names `source` and an uncorrectable error."""
        detail = rec.detail
        self.require(detail >> ERR_SRC_LSB == source and
                     (detail >> ERR_CLASS_LSB) & 7 == ERR_CLASS_UNCORR,
                     f"{what}: record detail 0x{detail:08x}: source {detail >> ERR_SRC_LSB} "
                     f"class {(detail >> ERR_CLASS_LSB) & 7}, expected source {source} class "
                     f"{ERR_CLASS_UNCORR} (uncorrectable)")

    # ---- figures ----------------------------------------------------------------------------
    def require_all_ok(self):
        """A figure is measured only on a run whose every record is ST_OK."""
        sb = self.env.cpl_sb
        if sb.by_status != {qm.ST_OK: sb.records}:
            raise AssertionError(f"not measured: the records are {sb.summary()}, every job "
                                 f"must end ST_OK")

    def lane_rate(self, since):
        """Percent of SHA-256 lane-blocks started since the mark that ran with both lanes
        busy (the pairing monitor's block starts of every core)."""
        total, paired = self.mon.block_counts(since)
        return (100.0 * paired / total if total else 0.0), total, paired
