"""Random chain jobs in the XMSS form on every queue against the sequencer model.

The XMSS form (programming model, "Chain and tree jobs", "Forms"; RFC 8391, sections 3.1.2 and
5.1): each step derives its key and bitmask with PRF calls on the patched template, whose last
four bytes are the key-and-mask word, and computes F(KEY, X xor BM). SHA-256 with n = 32 and
SHA-512 with n = 64 (prefix toByte(3, n) || SEED as one block from memory), SHAKE256 with n of
16 to 32 and no prefix; otherwise as tc_chain_random.

Watchdogs: an XMSS-form job costs several compressions per step or node, so a long chain or a
large tree runs far longer than the plain form's idle allowance of 60,000 aclk cycles between
records. The idle allowance of these cases is derived from the generated jobs' specified work
(xmss_job_aclk below) and printed; the case's own budget (max_cycles) must hold the whole
case's specified work, or the case fails before it submits anything.
"""

import hce_queue_model as qm
import hce_seq_model as sm
from tc_chain_random import HceChainRandomTest

# Per-block cycle limits of the specification, in eclk cycles: SHA-512 and SHAKE256 as the
# architecture gives them ("Cycle budgets"), a SHA-256 step its 64 rounds and at most 8 cycles of
# overhead (chain and tree sequencer, "Chain step pipeline"). Every PRF, F and H call is its
# own pass of the core, so each block is counted with a whole step's overhead.
BLOCK_ECLK = {sm.MODE_SHA256: 64 + 8, sm.MODE_SHA512: 88, sm.MODE_SHAKE256: 28}
ECLK_NS = 2.5                  # eclk 400 MHz
ACLK_NS = 2.0                  # aclk 500 MHz
# Idle allowance of the plain-form cases (descriptor fetch, template, leaf and prefix reads,
# output and record writes, the mixed-in hash jobs): kept for everything but the XMSS calls.
IDLE_BASE_ACLK = 60_000
# Margin on the specified work: a quarter, for the memory's random latency and backpressure on
# the job's reads and writes and for a job that waits behind another on its core.
MARGIN = 1.25


def padded_blocks(mode, length):
    """Blocks of one hash input of `length` bytes with the mode's padding (Merkle-Damgard: one
    0x80 byte and the length field; SHAKE256: at least one pad byte)."""
    block = sm.BLOCK_BYTES[mode]
    return (length + 1 + sm.LENGTH_FIELD_BYTES[mode] + block - 1) // block


def xmss_job_eclk(view):
    """Specified eclk cycles of the hash calls of one XMSS-form chain or tree job
    (chain and tree sequencer, "XMSS form"): per chain step two PRF calls on the template
    image and F on toByte(0, n) || KEY || (X xor BM), 3n bytes from the IV; per tree node
    (N - 1 of them, a carried node costs none) three PRF calls and H on
    toByte(1, n) || KEY || (L xor BM0) || (R xor BM1), 4n bytes; the prefix block from memory
    once per job.

    SHA-256 is sized at its sequential cost, the calls one after another in lane 0 as in
    SHA-512 (2 x template blocks + 2 per step, 3 x template blocks + 3 per node), not at the
    specified two dual-lane passes per step: the design runs it that way (a known issue of
    its own), no throughput limit is specified for the XMSS form, and these watchdogs detect
    a hang, not slowness, so the larger cost is the one that a correct design must get."""
    mode, spec = view.mode, view.spec
    tmpl = padded_blocks(mode, spec.tmpl_len)
    prefix = 1 if spec.pre_src == sm.SEQ_PRE_MEM else 0
    if view.opcode == qm.OP_CHAIN:
        blocks = spec.step_count * (2 * tmpl + padded_blocks(mode, 3 * spec.n))
    else:
        blocks = (spec.leaf_count - 1) * (3 * tmpl + padded_blocks(mode, 4 * spec.n))
    return (blocks + prefix) * BLOCK_ECLK[mode]


def xmss_job_aclk(view):
    """xmss_job_eclk in aclk cycles (rounded up)."""
    return -(-int(xmss_job_eclk(view) * ECLK_NS) // int(ACLK_NS))


def xmss_allowance(test, jobs):
    """(idle allowance, case's specified work) of the generated jobs, in aclk cycles; fails
    the case at once where its budget cannot hold that work.

    Idle allowance: between two records at most the longest job runs (each busy core finishes
    its job within that job's work): the plain form's allowance and the longest XMSS-form
    job's specified work with the margin. Case: greedy list scheduling on C cores ends within
    (total work - longest job) / C + (longest job), with the margin, and the plain form's
    allowance for the rest."""
    gen = test.env.gen
    work = [xmss_job_aclk(gen.seq_view(d)) for descs in jobs.values() for d in descs
            if d.opcode in (qm.OP_CHAIN, qm.OP_TREE)]
    longest = max(work, default=0)
    idle = IDLE_BASE_ACLK + int(MARGIN * longest)
    cores = test.env.cfg.num_cores
    case = IDLE_BASE_ACLK + int(MARGIN * ((sum(work) - longest) / cores + longest))
    test.report(f"{test.get_type_name()} ({test.env.cfg.name}): specified work of "
                f"{len(work)} XMSS-form jobs {sum(work)} aclk cycles, longest {longest}; idle "
                f"allowance {idle}, case bound {case} of its budget {test.max_cycles}")
    if case > test.max_cycles:
        raise AssertionError(f"the case's budget of {test.max_cycles} aclk cycles is below its "
                             f"jobs' specified work with the margin, {case}")
    return idle, case


class HceChainXmssTest(HceChainRandomTest):
    """Random XMSS-form chain jobs, every mode, every queue."""

    max_cycles = 800_000
    forms = [(mode, True) for mode in sm.SEQ_MODES]

    async def submit_all(self, jobs, max_idle=None):
        idle, _ = xmss_allowance(self, jobs)
        return await super().submit_all(jobs, max_idle=idle)
