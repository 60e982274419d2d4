"""Base of the read DMA output-status tests: source reads that fail on every R beat behind a
read that ends with whole beats held.

Read DMA microarchitecture ("Output streams"): ``out_poison_o`` marks a beat with at least one
byte from a failed read and ``out_status_o`` then says why, else it is ``ST_OK``; the bound
checker hce_rdma_chk checks that rule on every beat of every client (a firing stops the
simulation, which fails the case). A read that ends with a whole beat held (a cSHAKE or KMAC
customization string, or a chain template, of whole beats at a 64-byte boundary) is followed by
a source read of the same job whose every R beat answers DECERR (or, in random cases, SLVERR).
Each such job must end with ST_RD_DECERR (ST_RD_SLVERR; programming model, "Error statuses"),
out_bytes 0 and its output buffer untouched; the queue model predicts the record from the
memory's fault ranges and the completion scoreboard checks it, the digest scoreboard checks
every other job with hashlib. The seed is printed at the start (rerun with that HCE_SEED).
"""

import os

import hce_key_model as km
import hce_queue_model as qm
import hce_seq_model as sm
from hce_key_test_base import HceKeyTestBase
from hce_tb_memory import AXI_DECERR, AXI_SLVERR

DST_FILL = 0x5A          # hce_job_gen fills every output buffer with it
CUST_ALIGN = 64          # the customization string and template start at a 64-byte boundary
SRC_ALIGN = 256          # the failing source starts at a 256-byte boundary
MEM_LATENCY = (20, 20)   # 20-cycle memory, no backpressure
MAC_POLICY = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)


class HceRdmaStatusBase(HceKeyTestBase):
    """Jobs whose source answers DECERR on every beat, with the checks of their records."""

    async def body(self):
        env = self.env
        self.report(f"{self.get_type_name()} ({env.cfg.name}): seed HCE_SEED="
                    f"{os.environ.get('HCE_SEED', '1')} (rerun with that HCE_SEED)")
        self.start_keys()
        self.failing = {}              # (queue, sq_index) -> descriptor with a failing source
        self.fault_resp = {}           # source address -> the response of its every beat
        self.failing_seen = 0
        env.driver.record_listeners.append(self._on_record)
        env.set_latency(read=MEM_LATENCY, write=MEM_LATENCY)
        env.set_backpressure(0)
        await self.setup_queues(sq_log2=4, cq_log2=4)
        await self.status_body()
        if self.failing:
            env.driver.errors.append(f"{self.get_type_name()}: no record for the failing jobs "
                                     f"{sorted(self.failing)}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({env.cfg.name}): {self.failing_seen} jobs with "
                    f"a failing source checked, {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digests checked")

    async def status_body(self):
        raise NotImplementedError

    # ---- jobs -------------------------------------------------------------------------------
    def beat(self):
        return self.env.cfg.axi_bytes

    def aligned_cust(self, desc):
        """Move desc's N and S to a fresh buffer at a 64-byte boundary (random bytes)."""
        desc.cust_addr = self.env.mem.alloc(desc.n_len + desc.s_len, align=CUST_ALIGN)
        return desc

    def poison_source(self, desc, resp=AXI_DECERR):
        """Every R beat of desc's source answers resp (DECERR unless given)."""
        self.env.mem.add_fault(desc.src_addr, max(desc.src_len, 1), resp, False)
        self.fault_resp[desc.src_addr] = resp
        return desc

    def cust_job(self, mode, src_len, n_len, s_len, out_len=32, key_slot=0, src_aligned=True,
                 resp=AXI_DECERR):
        """A cSHAKE (OP_HASH) or KMAC (OP_MAC) job with N and S at a 64-byte boundary and a
        source that fails on every beat (resp)."""
        opcode = qm.OP_MAC if mode in qm.KMAC_MODES else qm.OP_HASH
        desc = self.env.gen.hash_job(mode, src_len, out_len, opcode=opcode, n_len=n_len,
                                     s_len=s_len, key_slot=key_slot,
                                     src_align=SRC_ALIGN if src_aligned else 1,
                                     src_offset=0 if src_aligned else None)
        return self.poison_source(self.aligned_cust(desc), resp)

    def chain_job(self, mode, tmpl_len, n, steps=2):
        """An OP_CHAIN job whose template (tmpl_len bytes at a 64-byte boundary) is read
        first, then its first chain value (n bytes), which fails on every beat (programming
        model, "Chain and tree jobs": counter in byte 0, the chain value after it)."""
        env = self.env
        mem = env.mem
        spec = sm.ChainSpec(tmpl_len=tmpl_len, n=n, cv_off=1, step_count=steps, ctr_off=0,
                            cidx_off=0, ctr_bytes=1, cidx_bytes=0, start_ctr=0, cidx_val=0,
                            xmss=False, pre_src=sm.SEQ_PRE_NONE)
        spec.tmpl_addr = mem.alloc(tmpl_len, align=CUST_ALIGN)
        src_addr = mem.alloc(n)
        dst = mem.alloc(n, fill=DST_FILL)
        raw = sm.SeqDescriptor(qm.OP_CHAIN, mode, spec, flags=0, ctx_slot=0,
                               tag=env.gen.tag(), src_addr=src_addr, src_len=n,
                               out_len=0, dst_addr=dst).pack()
        desc = qm.HceDescriptor.unpack(raw)
        return self.poison_source(desc)

    async def load_mac_key(self, slot):
        key = self.random_key(32)
        self.expect(f"load of slot {slot}", await self.load(slot, key, MAC_POLICY), 0)

    def traffic(self, count):
        """Random hash jobs of every mode with sound buffers."""
        return [self.env.gen.random_hash_job(qm.HASH_MODES, max_len=700) for _ in range(count)]

    async def submit_jobs(self, q, descs):
        """Submit descs on queue q; those with a failing source are checked at their record.
        The fault ranges stay: later buffers are fresh addresses."""
        exps = await self.env.driver.submit(q, descs)
        for desc, exp in zip(descs, exps):
            if desc.src_addr in self.fault_resp:
                self.failing[(q, exp.sq_index)] = desc

    async def run_failing(self, q, descs):
        """Submit descs (each with a failing source) on queue q and wait for them."""
        await self.submit_jobs(q, descs)
        await self.env.driver.wait_all(max_idle=20_000)

    async def run_traffic_round(self, per_queue):
        env = self.env
        for q in range(env.cfg.num_queues):
            await env.driver.submit(q, self.traffic(per_queue))
        await env.driver.wait_all(max_idle=20_000)

    # ---- checks -----------------------------------------------------------------------------
    def _on_record(self, q, rec, cycle):
        desc = self.failing.pop((q, rec.sq_index), None)
        if desc is None:
            return
        self.failing_seen += 1
        out_len = desc.out_len or qm.DIGEST_BYTES.get(desc.mode, 0) or 1
        if desc.opcode == qm.OP_CHAIN:
            out_len = desc.src_len
        untouched = self.env.mem.read(desc.dst_addr, out_len) == bytes([DST_FILL]) * out_len
        want = qm.ST_RD_SLVERR if self.fault_resp[desc.src_addr] == AXI_SLVERR else \
            qm.ST_RD_DECERR
        if rec.status != want or rec.out_bytes != 0 or not untouched:
            self.env.driver.errors.append(
                f"{self.get_type_name()}: q={q} sq_index={rec.sq_index} "
                f"{qm.MODE_NAMES.get(desc.mode, desc.mode)} opcode 0x{desc.opcode:x} with a "
                f"source failing on every beat: status "
                f"{qm.STATUS_NAMES.get(rec.status, hex(rec.status))}, out_bytes "
                f"{rec.out_bytes}, output buffer {'untouched' if untouched else 'written'}; "
                f"expected {qm.STATUS_NAMES[want]}, 0 bytes, untouched")
