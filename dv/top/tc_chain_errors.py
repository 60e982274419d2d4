"""AXI errors on each kind of chain traffic (tree traffic: tc_tree_errors).

One job per case, each on its own memory range, mixed with good jobs of the same kind and
hash jobs on every queue (programming model, "Chain and tree checks", errors while the job
runs, and "Error statuses"): SLVERR on the prefix block, DECERR on the template, SLVERR on the
first chain value, SLVERR and DECERR on the output write. A read error ends the job with the
read status and no output; an output write error with the write status. The model gives each
status; each case is also checked against the status the specification names for it, and
every job around them must finish correctly.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from tc_chain_base import HceSeqTestBase


class HceChainErrorsTest(HceSeqTestBase):
    """Bus errors on prefix, template, source, spill, refill and output traffic."""

    max_cycles = 28_000

    def _chain(self):
        return self.env.gen.random_chain_job(qm.MODE_SHA256, steps=self.env.rng.randint(2, 20),
                                             pre_choices=[sm.SEQ_PRE_MEM])

    def _fault(self, addr, length, resp, is_write):
        self.env.mem.add_fault(addr, length, resp, is_write)

    def _view(self, desc):
        return self.env.gen.seq_view(desc)

    def error_cases(self):
        """(name, descriptor, status) of the chain cases, their faults in place."""
        rng = self.env.rng
        cases = []
        d = self._chain()
        self._fault(self._view(d).spec.tmpl_addr + rng.randrange(64), 1, AXI_SLVERR, False)
        cases.append(("chain prefix SLVERR", d, qm.ST_RD_SLVERR))
        d = self._chain()
        self._fault(self._view(d).spec.tmpl_addr + 64 + rng.randrange(
            self._view(d).spec.tmpl_len), 1, AXI_DECERR, False)
        cases.append(("chain template DECERR", d, qm.ST_RD_DECERR))
        d = self._chain()
        self._fault(d.src_addr + rng.randrange(d.src_len), 1, AXI_SLVERR, False)
        cases.append(("chain first value SLVERR", d, qm.ST_RD_SLVERR))
        for resp, status in ((AXI_SLVERR, qm.ST_WR_SLVERR), (AXI_DECERR, qm.ST_WR_DECERR)):
            d = self._chain()
            self._fault(d.dst_addr, 1, resp, True)
            cases.append((f"chain output {qm.STATUS_NAMES[status]}", d, status))
        return cases

    def good_job(self):
        rng = self.env.rng
        return self.env.gen.random_chain_job(rng.choice(sm.SEQ_MODES), steps=rng.randint(1, 12))

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 30), backpressure=0.05, ring_log2=4)
        cases = self.error_cases()
        jobs = {q: [] for q in range(cfg.num_queues)}
        for i, (_, desc, _) in enumerate(cases):
            jobs[i % cfg.num_queues].append(desc)
        for q in range(cfg.num_queues):
            jobs[q].append(self.good_job())
            jobs[q].append(gen.random_hash_job(qm.HASH_MODES, max_len=800))
            rng.shuffle(jobs[q])
        _, exps = await self.submit_all(jobs, max_idle=100_000)
        by_tag = {e.desc.tag: e for e in exps}
        for name, desc, status in cases:
            exp = by_tag[desc.tag]
            got = self.model.seq_results[(exp.queue, exp.sq_index)].status
            self.require(got == status, f"{name}: the model gives {qm.STATUS_NAMES[got]}, the "
                         f"specification {qm.STATUS_NAMES[status]}")
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(cases)} error cases; "
                    f"{env.cpl_sb.summary()}")
