"""AXI errors on chain and tree traffic: SLVERR and DECERR on the prefix block, the template,
the first chain value, a leaf, and the output write, each on its own job among good ones, with
random memory latency and backpressure.

A read error must end its job with the read status and no output (the sequencer takes the whole
stream, so the error is always seen); an output write error with the write status. The
expected statuses come from the sequencer's reference model, which is given the same fault
ranges as the memory model; the jobs around the failing ones must complete correctly.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from hce_seq_jobs import chain_job, chain_spec, install, tree_job, tree_spec
from hce_test_base import HceBaseTest

KINDS = ("prefix", "template", "source", "output")


class HceSeqErrorsTest(HceBaseTest):
    """Read and write errors on chain and tree jobs."""

    max_cycles = 34_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        mem = env.mem
        install(env)
        env.set_latency(read=(0, 30), write=(0, 30))
        env.set_backpressure(0.2, max_run=3)
        await self.setup_queues()
        jobs = {q: [] for q in range(cfg.num_queues)}
        count = 0
        for tree in (False, True):
            for kind in KINDS:
                for resp in (qm.AXI_SLVERR, qm.AXI_DECERR):
                    mode = rng.choice((sm.MODE_SHA256, sm.MODE_SHA512))
                    pre = sm.SEQ_PRE_MEM if kind == "prefix" else sm.SEQ_PRE_NONE
                    if tree:
                        d = tree_job(env, mode, tree_spec(rng, mode, leaves=rng.randint(2, 12),
                                                          pre_src=pre))
                    else:
                        d = chain_job(env, mode, chain_spec(rng, mode, steps=rng.randint(1, 6),
                                                            pre_src=pre))
                    s = d.spec
                    pre_len = sm.BLOCK_BYTES[mode] if pre == sm.SEQ_PRE_MEM else 0
                    if kind == "prefix":
                        mem.add_fault(s.tmpl_addr + rng.randrange(pre_len), 1, resp, False)
                    elif kind == "template":
                        mem.add_fault(s.tmpl_addr + pre_len + rng.randrange(s.tmpl_len), 1, resp,
                                      False)
                    elif kind == "source":
                        mem.add_fault(d.src_addr + rng.randrange(d.src_len), 1, resp, False)
                    else:
                        mem.add_fault(d.dst_addr + rng.randrange(s.n), 1, resp, True)
                    q = count % cfg.num_queues
                    count += 1
                    jobs[q].append(d)
                    jobs[q].append(chain_job(env, mode, chain_spec(rng, mode,
                                                                   steps=rng.randint(1, 4))))
        await self.run_traffic(jobs, max_batch=3, max_gap=30, max_idle=100_000)
        self.report(f"{self.get_type_name()} ({cfg.name}): {count} failing jobs: "
                    f"{env.cpl_sb.summary()}")
