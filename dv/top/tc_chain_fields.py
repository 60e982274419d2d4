"""Chain counter fields of every width (1 to 4 bytes) at every offset of the template.

Programming model ("Chain and tree jobs"): step k of a chain job patches the big-endian
counter start_ctr + k into ctr_bytes bytes at ctr_off of the template (and the chain index and
the chain value), then hashes it. For each plain-form mode (SHA-256, SHA-512, SHAKE256), each
counter width w of 1 to 4 bytes and every offset from 0 to tmpl_len - w of a template of the
mode's largest length (one block with its padding), one chain job of two steps (three for
every fifth job) with n = 16; the chain value sits in the largest gap left by the counter,
and a chain index of width (w + offset) mod 5 (0 to 4 bytes) in a gap after that, where one
fits. The counter start fills every byte a 16-bit start can (for w of 3 and 4 it starts at
0xFFFF - 1 on every other job, so that the steps carry into the third byte).

That is 1,954 jobs, too many for one simulation: they are cut into slices of about SLICE_JOBS
(eight), slice i taking every eighth placement from the i-th, so that each slice has every
mode and width; a run takes slice HCE_CHAIN_FIELDS_SLICE when that is set, else slice
(HCE_SEED - 1) mod 8, and seeds 1 to 8 together run every placement.

Each job is told apart before it is submitted: its output by the sequencer model's chain
function (dv/model/hce_seq_model.py) differs from the output with the counter one byte earlier,
one byte later, one byte narrower (at either end) or wider, little-endian (wider than one byte),
or not stepped, and from the output with the chain index left out; a job whose random template
does not tell them apart is drawn again. The model's chain values are also checked against a
hashlib computation written here from the programming model's text. Records and outputs are then
checked against the model by the queue model behind the sequencer model (tc_chain_base).
"""

import hashlib
import os

import hce_queue_model as qm
import hce_seq_model as sm
from hce_test_base import SEED
from tc_chain_base import HceSeqTestBase

N_BYTES = 16
# Chain jobs per simulation: the placements are cut into slices of about this many.
SLICE_JOBS = 250
_HASHLIB = {sm.MODE_SHA256: "sha256", sm.MODE_SHA512: "sha512", sm.MODE_SHAKE256: "shake_256"}


def hashlib_chain(mode, spec, x0, template):
    """The plain-form chain output from the programming model's step rule, with hashlib."""
    tmpl = bytearray(template)
    if spec.cidx_bytes:
        tmpl[spec.cidx_off:spec.cidx_off + spec.cidx_bytes] = \
            spec.cidx_val.to_bytes(spec.cidx_bytes, "big")
    x = bytes(x0)
    for k in range(spec.step_count):
        tmpl[spec.ctr_off:spec.ctr_off + spec.ctr_bytes] = \
            (spec.start_ctr + k).to_bytes(spec.ctr_bytes, "big")
        tmpl[spec.cv_off:spec.cv_off + spec.n] = x
        h = hashlib.new(_HASHLIB[mode], bytes(tmpl))
        x = h.digest(spec.n) if mode == sm.MODE_SHAKE256 else h.digest()[:spec.n]
    return x


class HceChainFieldsTest(HceSeqTestBase):
    """Every counter width at every offset, each job told apart by the model."""

    max_cycles = 3_000_000

    @staticmethod
    def placements():
        """Every (mode, counter width, offset) of the test, in a fixed order."""
        out = []
        for mode in sm.SEQ_MODES:
            tmpl_len = sm.TMPL_MAX[mode]
            for width in range(1, sm.FIELD_MAX_BYTES + 1):
                for off in range(0, tmpl_len - width + 1):
                    if max(off, tmpl_len - off - width) >= N_BYTES:
                        out.append((mode, width, off))
        return out

    def _slice(self):
        """(slice index, slice count, the slice's placements)."""
        every = self.placements()
        count = -(-len(every) // SLICE_JOBS)
        chosen = os.environ.get("HCE_CHAIN_FIELDS_SLICE", "").strip()
        index = int(chosen, 0) if chosen else (int(SEED, 0) - 1) % count
        if not 0 <= index < count:
            raise ValueError(f"HCE_CHAIN_FIELDS_SLICE={chosen}: slices 0 to {count - 1}")
        return index, count, every[index::count]

    def _spec(self, mode, width, off, count):
        """The chain spec of one placement (count: its position, for the step count and the
        counter start)."""
        rng = self.env.rng
        tmpl_len = sm.TMPL_MAX[mode]
        before, after = off, tmpl_len - off - width
        cv_off = 0 if before >= after else off + width
        # The chain index goes into the largest free run left by the counter and the value.
        used = sorted([(off, width), (cv_off, N_BYTES)])
        gaps = [(0, used[0][0]), (used[0][0] + used[0][1], used[1][0]),
                (used[1][0] + used[1][1], tmpl_len)]
        start, end = max(gaps, key=lambda g: g[1] - g[0])
        cidx_bytes = min((width + off) % 5, end - start)
        cidx_off = start if cidx_bytes else 0
        cidx_val = rng.randrange(1 << (8 * cidx_bytes)) | 1 if cidx_bytes else 0
        steps = 3 if count % 5 == 4 else 2
        top = min((1 << (8 * width)) - steps, 0xFFFF)
        if width >= 3 and count % 2:
            start_ctr = 0xFFFF - 1
        else:
            low = 0x0101 if width >= 2 else 1
            start_ctr = rng.randint(min(low, top), top)
        return sm.ChainSpec(tmpl_len=tmpl_len, n=N_BYTES, cv_off=cv_off, step_count=steps,
                            ctr_off=off, cidx_off=cidx_off, ctr_bytes=width,
                            cidx_bytes=cidx_bytes, start_ctr=start_ctr, cidx_val=cidx_val,
                            xmss=False, pre_src=sm.SEQ_PRE_NONE)

    @staticmethod
    def _wrong_counters(spec):
        """Counter patches a design fault could make instead of the right one: functions of
        the step k giving (offset, bytes)."""
        off, width, start = spec.ctr_off, spec.ctr_bytes, spec.start_ctr

        def be(value, nbytes):
            return (value & ((1 << (8 * nbytes)) - 1)).to_bytes(nbytes, "big")

        out = [lambda k: (off, be(start, width))]
        if width > 1:
            out.append(lambda k: (off, (start + k).to_bytes(width, "little")))
        if off > 0:
            out.append(lambda k: (off - 1, be(start + k, width)))
        if off + width < spec.tmpl_len:
            out.append(lambda k: (off + 1, be(start + k, width)))
            if width < sm.FIELD_MAX_BYTES:
                out.append(lambda k: (off, be(start + k, width + 1)))
        if width > 1:
            out.append(lambda k: (off, be(start + k, width - 1)))
            out.append(lambda k: (off + 1, be(start + k, width - 1)))
        return out

    @staticmethod
    def _run(mode, spec, x0, template, counter, cidx=True):
        tmpl = bytearray(template)
        if spec.cidx_bytes and cidx:
            tmpl[spec.cidx_off:spec.cidx_off + spec.cidx_bytes] = \
                spec.cidx_val.to_bytes(spec.cidx_bytes, "big")
        x = bytes(x0)
        for k in range(spec.step_count):
            off, data = counter(k)
            tmpl[off:off + len(data)] = data
            tmpl[spec.cv_off:spec.cv_off + spec.n] = x
            h = hashlib.new(_HASHLIB[mode], bytes(tmpl))
            x = h.digest(spec.n) if mode == sm.MODE_SHAKE256 else h.digest()[:spec.n]
        return x

    def _told_apart(self, mode, spec, x0, template):
        """True when every wrong counter, and a chain index left out, gives another output
        than the sequencer model's."""
        right = sm.chain_values(mode, spec, x0, template)[0][-1]
        for counter in self._wrong_counters(spec):
            if self._run(mode, spec, x0, template, counter) == right:
                return False
        if spec.cidx_bytes:
            def counter(k):
                return (spec.ctr_off, (spec.start_ctr + k).to_bytes(spec.ctr_bytes, "big"))
            if self._run(mode, spec, x0, template, counter, cidx=False) == right:
                return False
        return True

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.1, ring_log2=4)
        jobs = {q: [] for q in range(cfg.num_queues)}
        total = 0
        redrawn = 0
        index, count, picked = self._slice()
        self.report(f"{self.get_type_name()} ({cfg.name}): slice {index} of {count} "
                    f"(HCE_CHAIN_FIELDS_SLICE={index}): {len(picked)} chain jobs")
        for position, (mode, width, off) in enumerate(picked):
            spec = self._spec(mode, width, off, position)
            for _ in range(8):
                x0 = rng.randbytes(spec.n)
                template = rng.randbytes(spec.tmpl_len)
                if self._told_apart(mode, spec, x0, template):
                    break
                redrawn += 1
            else:
                self.fail(f"mode {mode:#x} {spec}: no template tells the counter apart")
            model_out = sm.chain_values(mode, spec, x0, template)[0][-1]
            self.require(model_out == hashlib_chain(mode, spec, x0, template),
                         f"mode {mode:#x} {spec}: the sequencer model's chain output "
                         f"differs from the hashlib computation")
            desc = gen.seq_job(qm.OP_CHAIN, mode, spec, x0, template,
                               out_len=rng.choice([0, spec.n]))
            jobs[total % cfg.num_queues].append(desc)
            total += 1
        for q in jobs:
            rng.shuffle(jobs[q])
        await self.submit_all(jobs)
        chains = list(self.model.seq_results.values())
        ok = sum(1 for r in chains if r.status == qm.ST_OK)
        self.require(ok == len(chains), f"{len(chains) - ok} of the generated chain jobs are "
                     f"not valid by the model: the generator is wrong")
        self.report(f"{self.get_type_name()} ({cfg.name}): slice {index} of {count}: {total} "
                    f"chain jobs, {redrawn} templates drawn again; {env.cpl_sb.summary()}")
