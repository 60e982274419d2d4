"""Chain jobs for the top-level tests: random descriptors with their buffers, and their
expected completions from the sequencer's reference model.

A chain job's expectation comes from dv/model/hce_seq_model.py (HceSeqModel.predict), written
from the programming model ("Chain and tree jobs"); the queue model's prediction is used for
every other opcode. install() puts the sequencer model in front of the queue model's predict().
"""

from cocotb.triggers import ClockCycles

import hce_queue_model as qm
import hce_seq_model as sm
from hce_tb_clock import HceTbClock

ACLK_PS = 2000  # the specification's clocks: aclk 500 MHz, eclk 400 MHz
ECLK_PS = 2500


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
    """Predict chain and tree jobs with the sequencer model (once per environment). A chain or
    tree descriptor built as a plain descriptor (the malformed-descriptor tests) is read back
    from its 64 bytes."""
    if getattr(env, "seq_model", None) is not None:
        return env.seq_model
    seq_model = sm.HceSeqModel(env.cfg, env.mem, env.mem.fault)
    base_predict = env.model.predict

    def predict(q, index, desc):
        if desc.opcode not in (sm.OP_CHAIN, sm.OP_TREE):
            return base_predict(q, index, desc)
        view = desc if isinstance(desc, sm.SeqDescriptor) else \
            sm.SeqDescriptor.unpack(desc.pack())
        irq_flag = bool(desc.flags & (1 << qm.FLAG_IRQ))
        resp = env.model._worst_fault(env.model.sq_slot_addr(q, index), qm.DESC_BYTES, False)
        if resp != qm.AXI_OKAY:
            status = qm.ST_DESC_DECERR if resp == qm.AXI_DECERR else qm.ST_DESC_SLVERR
            return qm.HceExpected(q, index, desc, status, None, None, 0, b"", None, True)
        res = seq_model.predict(view)
        out_bytes = None if res.status in (qm.ST_WR_SLVERR, qm.ST_WR_DECERR) else res.out_bytes
        return qm.HceExpected(q, index, desc, res.status, desc.tag, desc.opcode, out_bytes,
                              res.output, res.write_range, irq_flag or res.status != qm.ST_OK)

    env.model.predict = predict
    env.seq_model = seq_model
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


def _template(env, mode, spec):
    """Random prefix block (SEQ_PRE_MEM) and template bytes at a fresh spec.tmpl_addr."""
    pre_len = sm.BLOCK_BYTES[mode] if spec.pre_src == sm.SEQ_PRE_MEM else 0
    image = bytes(env.rng.getrandbits(8) for _ in range(pre_len + spec.tmpl_len))
    spec.tmpl_addr = env.mem.alloc(max(len(image), 1))
    env.mem.write(spec.tmpl_addr, image)


async def eclk_to_records(env, q, count, max_idle):
    """Rings queue q's doorbell (its descriptors already written) and returns the eclk cycles
    (aclk 2 ns, eclk 2.5 ns) from the doorbell to the last beat of the count-th completion
    record, with the aclk cycles and the doorbell cycle for the report."""
    ring = env.driver.rings[q]
    records = []

    def on_write(addr, length, cycle):
        if ring.cq_base <= addr < ring.cq_end:
            records.append(cycle)

    env.wr.listeners.insert(0, on_write)
    await ClockCycles(env.clk, 10)
    start = HceTbClock.cycle()
    await env.driver.doorbell(q)
    await env.driver.wait_all(max_idle=max_idle)
    env.wr.listeners.remove(on_write)
    if len(records) < count:
        raise AssertionError(f"{len(records)} completion record writes seen, expected {count}")
    aclk = max(records) - start
    return aclk * ACLK_PS // ECLK_PS, aclk, start


def chain_job(env, mode, spec, flags=0, out_len=None):
    """A chain descriptor over `spec` with fresh random prefix, template and first value."""
    rng, mem = env.rng, env.mem
    _template(env, mode, spec)
    x0 = bytes(rng.getrandbits(8) for _ in range(spec.n))
    src = mem.alloc(spec.n)
    mem.write(src, x0)
    dst = mem.alloc(max(spec.n, 1), fill=0x5A)
    out_len = out_len if out_len is not None else rng.choice([0, spec.n])
    return SeqJob(opcode=sm.OP_CHAIN, mode=mode, spec=spec, flags=flags, tag=env.gen.tag(),
                  src_addr=src, src_len=spec.n, out_len=out_len, dst_addr=dst)


def tree_spec(rng, mode, leaves=None, n=None, pre_src=None, flags=0):
    """A random plain-form tree view that passes every check: height, node index and the two
    children in a random order with random gaps; the node index base and width chosen so that
    the largest index fits."""
    lo, hi = sm.N_RANGE[False][mode]
    n = n if n is not None else rng.randint(lo, hi)
    if pre_src is None:
        pre_src = rng.choice([sm.SEQ_PRE_NONE, sm.SEQ_PRE_MEM]) if mode != sm.MODE_SHAKE256 \
            else sm.SEQ_PRE_NONE
    leaves = leaves if leaves is not None else rng.choice([2, 3, rng.randint(2, 40)])
    base = rng.choice([0, leaves, rng.randint(0, 1 << 20)])
    idx_last = (base >> 1) + (leaves >> 1) - 1
    idx_bytes = rng.choice([b for b in range(5) if b == 4 or idx_last < 1 << (8 * b)])
    hgt_bytes = rng.randint(0, 4)
    need = 2 * n + hgt_bytes + idx_bytes
    top = sm.TMPL_MAX[mode]
    one_block = sm.BLOCK_BYTES[mode] - 1 - sm.LENGTH_FIELD_BYTES[mode]
    tmpl_len = rng.randint(need, max(need, rng.choice([min(one_block, top), top])))
    order = [("hgt", hgt_bytes), ("idx", idx_bytes), ("left", n), ("right", n)]
    rng.shuffle(order)
    gaps = _split(rng, tmpl_len - need, 5)
    pos = gaps[0]
    offs = {}
    for (name, width), gap in zip(order, gaps[1:]):
        offs[name] = pos if width else 0
        pos += width + gap
    spec = sm.TreeSpec(idx_base=base, leaf_count=leaves, tmpl_len=tmpl_len, n=n,
                       left_off=offs["left"], right_off=offs["right"], hgt_off=offs["hgt"],
                       idx_off=offs["idx"], hgt_bytes=hgt_bytes, idx_bytes=idx_bytes,
                       pre_src=pre_src, hgt_child=rng.random() < 0.3)
    return spec


def tree_job(env, mode, spec, flags=0, out_len=None):
    """A tree descriptor over `spec` with fresh random prefix, template and leaves; the spill
    area is the size the job needs."""
    rng, mem = env.rng, env.mem
    _template(env, mode, spec)
    per_part, parts = sm.spill_need(env.cfg, mode, flags, spec.xmss, spec.n, spec.leaf_count)
    spec.spill_len = per_part * parts
    spec.spill_addr = mem.alloc(max(spec.spill_len, 1))
    src_len = spec.n * spec.leaf_count
    src = mem.alloc(src_len)
    mem.write(src, bytes(rng.getrandbits(8) for _ in range(src_len)))
    dst = mem.alloc(max(spec.n, 1), fill=0x5A)
    out_len = out_len if out_len is not None else rng.choice([0, spec.n])
    return SeqJob(opcode=sm.OP_TREE, mode=mode, spec=spec, flags=flags, tag=env.gen.tag(),
                  src_addr=src, src_len=src_len, out_len=out_len, dst_addr=dst)
