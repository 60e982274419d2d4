"""Chain jobs for the top-level tests: random descriptors with their buffers, and their
expected completions from the sequencer's reference model.

A chain job's expectation comes from dv/model/hce_seq_model.py (HceSeqModel.predict), written
from the programming model ("Chain and tree jobs"); the queue model's prediction is used for
every other opcode. install() puts the sequencer model in front of the queue model's predict().
"""

import hce_queue_model as qm
import hce_seq_model as sm


class SeqJob(sm.SeqDescriptor):
    """A chain or tree descriptor with the fields the testbench's scoreboards read."""

    n_len = 0
    s_len = 0
    cust_addr = 0

    def describe(self):
        s = self.spec
        return (f"op={self.opcode:#x} mode={self.mode:#x} n={s.n} tmpl_len={s.tmpl_len} "
                f"steps={getattr(s, 'step_count', '-')} pre={s.pre_src}")


def install(env):
    """Predict chain and tree jobs with the sequencer model."""
    seq_model = sm.HceSeqModel(env.cfg, env.mem, env.mem.fault)
    base_predict = env.model.predict

    def predict(q, index, desc):
        if desc.opcode not in (sm.OP_CHAIN, sm.OP_TREE):
            return base_predict(q, index, desc)
        irq_flag = bool(desc.flags & (1 << qm.FLAG_IRQ))
        resp = env.model._worst_fault(env.model.sq_slot_addr(q, index), qm.DESC_BYTES, False)
        if resp != qm.AXI_OKAY:
            status = qm.ST_DESC_DECERR if resp == qm.AXI_DECERR else qm.ST_DESC_SLVERR
            return qm.HceExpected(q, index, desc, status, None, None, 0, b"", None, True)
        res = seq_model.predict(desc)
        out_bytes = None if res.status in (qm.ST_WR_SLVERR, qm.ST_WR_DECERR) else res.out_bytes
        return qm.HceExpected(q, index, desc, res.status, desc.tag, desc.opcode, out_bytes,
                              res.output, res.write_range, irq_flag or res.status != qm.ST_OK)

    env.model.predict = predict
    return seq_model


def _split(rng, total, parts):
    """total split into `parts` random non-negative parts."""
    cuts = sorted(rng.randint(0, total) for _ in range(parts - 1))
    return [b - a for a, b in zip([0] + cuts, cuts + [total])]


def chain_spec(rng, mode, n=None, steps=None, pre_src=None, tmpl_len=None):
    """A random plain-form chain view that passes every check: the three fields (counter,
    chain index, chain value) in a random order with random gaps inside the template."""
    lo, hi = sm.N_RANGE[False][mode]
    n = n if n is not None else rng.randint(lo, hi)
    if pre_src is None:
        pre_src = rng.choice([sm.SEQ_PRE_NONE, sm.SEQ_PRE_MEM]) if mode != sm.MODE_SHAKE256 \
            else sm.SEQ_PRE_NONE
    ctr_bytes = rng.randint(1, 4)
    cidx_bytes = rng.randint(0, 4)
    need = n + ctr_bytes + cidx_bytes
    if tmpl_len is None:
        one_block = sm.BLOCK_BYTES[mode] - 1 - sm.LENGTH_FIELD_BYTES[mode]
        top = rng.choice([min(one_block, sm.TMPL_MAX[mode]), sm.TMPL_MAX[mode]])
        tmpl_len = rng.randint(need, max(need, top))
    steps = steps if steps is not None else rng.randint(1, 12)
    start_ctr = rng.randint(0, min(0xFFFF, (1 << (8 * ctr_bytes)) - steps))
    cidx_val = rng.randint(0, (1 << (8 * cidx_bytes)) - 1) if cidx_bytes else 0
    order = [("ctr", ctr_bytes), ("cidx", cidx_bytes), ("cv", n)]
    rng.shuffle(order)
    gaps = _split(rng, tmpl_len - need, 4)
    pos = gaps[0]
    offs = {}
    for (name, width), gap in zip(order, gaps[1:]):
        offs[name] = pos if width else 0
        pos += width + gap
    return sm.ChainSpec(cidx_val=cidx_val, start_ctr=start_ctr, tmpl_len=tmpl_len, n=n,
                        cv_off=offs["cv"], step_count=steps, ctr_off=offs["ctr"],
                        cidx_off=offs["cidx"], ctr_bytes=ctr_bytes, cidx_bytes=cidx_bytes,
                        pre_src=pre_src)


def chain_job(env, mode, spec, flags=0, out_len=None):
    """A chain descriptor over `spec` with fresh random prefix, template and first value."""
    rng, mem = env.rng, env.mem
    pre_len = sm.BLOCK_BYTES[mode] if spec.pre_src == sm.SEQ_PRE_MEM else 0
    image = bytes(rng.getrandbits(8) for _ in range(pre_len + spec.tmpl_len))
    spec.tmpl_addr = mem.alloc(max(len(image), 1))
    mem.write(spec.tmpl_addr, image)
    x0 = bytes(rng.getrandbits(8) for _ in range(spec.n))
    src = mem.alloc(spec.n)
    mem.write(src, x0)
    dst = mem.alloc(max(spec.n, 1), fill=0x5A)
    out_len = out_len if out_len is not None else rng.choice([0, spec.n])
    return SeqJob(opcode=sm.OP_CHAIN, mode=mode, spec=spec, flags=flags, tag=env.gen.tag(),
                  src_addr=src, src_len=spec.n, out_len=out_len, dst_addr=dst)
