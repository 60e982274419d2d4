"""Random job generator: descriptors with their buffers in the testbench memory.

Messages are random bytes at random byte offsets (unaligned sources), output buffers sit at
random offsets between guard bands (unaligned destinations), and cSHAKE jobs get random N and S
strings. Lengths near block and rate boundaries come from boundary_lengths().
"""

import hce_queue_model as qm
import hce_seq_model as sm


class HceJobGen:
    """Builds descriptors and allocates their buffers."""

    def __init__(self, mem, rng):
        self.mem = mem
        self.rng = rng
        self.next_tag = 1

    def tag(self):
        t = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFFFF or 1
        return t

    def hash_job(self, mode, msg_len, out_len=0, flags=0, opcode=qm.OP_HASH, n_len=None,
                 s_len=None, src_offset=None, dst_offset=None, key_slot=0, src_align=1,
                 dst_align=1):
        """A descriptor of `opcode` in `mode` over a fresh random message of msg_len bytes.

        A buffer starts at a random offset of 0 to 63 bytes past a 64-byte boundary, or, with
        its offset given, that many bytes past a multiple of its alignment (src_align=4096,
        src_offset=4096 - k puts a 4 KiB page boundary k bytes into the message)."""
        desc = qm.HceDescriptor(opcode=opcode, mode=mode, flags=flags, tag=self.tag(),
                                out_len=out_len, key_slot=key_slot)
        desc.src_len = msg_len
        desc.src_addr = self.mem.alloc(msg_len, align=src_align, offset=src_offset)
        if mode in qm.CUST_MODES:
            if n_len is None:
                # KMAC's function name is "KMAC" and its n_len must be 0.
                n_len = 0 if mode in qm.KMAC_MODES else \
                    self.rng.choice([0, 0, 1, 4, self.rng.randint(0, 40)])
            if s_len is None:
                s_len = self.rng.choice([0, 1, 8, self.rng.randint(0, 200)])
            desc.n_len = n_len
            desc.s_len = s_len
            desc.cust_addr = self.mem.alloc(n_len + s_len)
        produced = 0
        if mode in qm.DIGEST_BYTES and opcode in (qm.OP_HASH, qm.OP_MAC):
            produced = out_len if out_len else qm.DIGEST_BYTES[mode]
            if mode in qm.SHA2_MODES + qm.SHA3_MODES:
                produced = min(produced, qm.DIGEST_BYTES[mode])
        desc.dst_addr = self.mem.alloc(max(produced, 1), align=dst_align, offset=dst_offset,
                                       fill=0x5A)
        return desc

    def random_hash_job(self, modes, max_len=8192, flags=0):
        """A random OP_HASH job: random mode, length, output length and alignment."""
        mode = self.rng.choice(modes)
        r = self.rng.random()
        if r < 0.15:
            msg_len = self.rng.randint(0, 16)
        elif r < 0.75:
            msg_len = self.rng.randint(0, min(max_len, 1024))
        else:
            msg_len = self.rng.randint(0, max_len)
        out_len = 0
        if mode in qm.XOF_MODES:
            rate = qm.BLOCK_BYTES[mode]
            out_len = self.rng.choice([0, 1, self.rng.randint(1, 64), rate - 1, rate, rate + 1,
                                       2 * rate + self.rng.randint(-3, 3),
                                       self.rng.randint(1, 600)])
        elif self.rng.random() < 0.2:
            out_len = self.rng.randint(1, qm.DIGEST_BYTES[mode])
        return self.hash_job(mode, msg_len, out_len, flags)

    @staticmethod
    def boundary_lengths(mode, blocks=(0, 1, 2), span=9):
        """Every message length within `span` bytes of a block (or rate) boundary, plus the
        lengths around the point where the SHA-2 length field spills into an extra block."""
        bb = qm.BLOCK_BYTES[mode]
        lengths = set()
        for k in blocks:
            for d in range(-span, span + 1):
                if k * bb + d >= 0:
                    lengths.add(k * bb + d)
        if mode in qm.SHA2_MODES:
            field = 8 if bb == 64 else 16
            for k in blocks:
                for d in (-2, -1, 0, 1):
                    if k * bb + bb - field - 1 + d >= 0:
                        lengths.add(k * bb + bb - field - 1 + d)
        return sorted(lengths)

    # ---- chain, tree and multi-part descriptors ---------------------------------------------
    # Chain and tree views and limits: programming model, "Chain and tree jobs"; multi-part
    # fields: "Multi-part sessions". The descriptors are desc_t with bytes 32..63 packed by
    # the sequencer model's views, carried as HceDescriptor so that the driver and the
    # scoreboards treat them as any other job.
    def seq_job(self, opcode, mode, spec, src, template, prefix=b"", flags=0, ctx_slot=0,
                out_len=0):
        """An OP_CHAIN or OP_TREE descriptor: prefix || template at a fresh tmpl_addr, src (the
        first chain value or the leaves) at a fresh src, a tree's spill area (zero-filled),
        and an n-byte output buffer between guard bands."""
        spec.tmpl_addr = self.mem.alloc(len(prefix) + len(template))
        self.mem.write(spec.tmpl_addr, bytes(prefix) + bytes(template))
        src_addr = self.mem.alloc(len(src))
        self.mem.write(src_addr, bytes(src))
        if opcode == qm.OP_TREE:
            spec.spill_addr = self.mem.alloc(max(spec.spill_len, 1), fill=0)
        dst = self.mem.alloc(max(spec.n, 1), fill=0x5A)
        raw = sm.SeqDescriptor(opcode, mode, spec, flags=flags, ctx_slot=ctx_slot,
                               tag=self.tag(), src_addr=src_addr, src_len=len(src),
                               out_len=out_len, dst_addr=dst).pack()
        return qm.HceDescriptor.unpack(raw)

    @staticmethod
    def seq_view(desc):
        """The sequencer model's descriptor (SeqDescriptor) of an OP_CHAIN or OP_TREE job."""
        return sm.SeqDescriptor.unpack(desc.pack())

    def place_fields(self, tmpl_len, widths):
        """Random non-overlapping offsets for fields of the given widths in tmpl_len bytes:
        the fields of nonzero width in a random order, each spare byte dealt to a random gap
        (before the first field, between two, or after the last). A field of width 0 gets
        offset 0, as the specification requires of an unused field."""
        fields = [i for i, w in enumerate(widths) if w]
        self.rng.shuffle(fields)
        gaps = [0] * (len(fields) + 1)
        for _ in range(tmpl_len - sum(widths)):
            gaps[self.rng.randrange(len(gaps))] += 1
        offs = [0] * len(widths)
        pos = 0
        for gap, i in zip(gaps, fields):
            pos += gap
            offs[i] = pos
            pos += widths[i]
        return offs

    def random_prefix(self, mode, xmss, pre_choices=None):
        """(pre_src, prefix bytes in memory): SHAKE256 has none; the XMSS form of SHA-2 needs
        one block."""
        if mode == sm.MODE_SHAKE256:
            return sm.SEQ_PRE_NONE, b""
        choices = pre_choices or [sm.SEQ_PRE_NONE, sm.SEQ_PRE_MEM]
        pre = self.rng.choice(choices)
        if xmss and pre == sm.SEQ_PRE_NONE:
            pre = sm.SEQ_PRE_MEM
        return pre, (self.rng.randbytes(sm.BLOCK_BYTES[mode]) if pre == sm.SEQ_PRE_MEM else b"")

    def random_chain_job(self, mode, xmss=False, steps=None, flags=0, pre_choices=None,
                         tmpl_lens=None):
        """A chain job with a random template, field widths and offsets, counter start, chain
        index, n, step count and prefix, inside every limit of the specification (tmpl_lens:
        the (lowest, highest) template length to draw from, within those limits)."""
        rng = self.rng
        lo, hi = sm.N_RANGE[xmss][mode]
        n = rng.randrange(lo, hi + 1)
        ctr_bytes, cidx_bytes = rng.randrange(1, 5), rng.randrange(0, 5)
        need = ctr_bytes + cidx_bytes + (sm.KM_BYTES if xmss else n)
        tmpl_lo, tmpl_hi = tmpl_lens or (need, sm.TMPL_MAX[mode])
        tmpl_len = rng.randrange(max(need, tmpl_lo), tmpl_hi + 1)
        if steps is None:
            steps = rng.choice([1, 2, 3, 15, rng.randrange(1, 40), rng.randrange(1, 256)])
        if ctr_bytes == 1 and steps > 200:
            ctr_bytes = 2
            need += 1
            tmpl_len = max(tmpl_len, need)
        if xmss:
            ctr_off, cidx_off = self.place_fields(tmpl_len - sm.KM_BYTES, [ctr_bytes, cidx_bytes])
            cv_off = 0
        else:
            ctr_off, cidx_off, cv_off = self.place_fields(tmpl_len, [ctr_bytes, cidx_bytes, n])
        top = (1 << (8 * ctr_bytes)) - steps
        start = rng.choice([0, top, rng.randrange(0, min(top, 0xFFFF) + 1)]) & 0xFFFF
        start = min(start, top)
        cidx = rng.randrange(0, 1 << (8 * cidx_bytes)) if cidx_bytes else 0
        pre, prefix = self.random_prefix(mode, xmss, pre_choices)
        spec = sm.ChainSpec(tmpl_len=tmpl_len, n=n, cv_off=cv_off, step_count=steps,
                            ctr_off=ctr_off, cidx_off=cidx_off, ctr_bytes=ctr_bytes,
                            cidx_bytes=cidx_bytes, start_ctr=start, cidx_val=cidx, xmss=xmss,
                            pre_src=pre)
        return self.seq_job(qm.OP_CHAIN, mode, spec, rng.randbytes(n), rng.randbytes(tmpl_len),
                            prefix, flags=flags, out_len=rng.choice([0, n]))

    def random_tree_job(self, mode, leaf_count, xmss=False, flags=0, pre_choices=None,
                        cfg=None, n=None):
        """A tree job with a random template, height and index fields, index base, children
        offsets, n and prefix, and exactly the spill area it needs (cfg: the configuration
        whose node stack sets that size)."""
        rng = self.rng
        lo, hi = sm.N_RANGE[xmss][mode]
        n = n or rng.randrange(lo, hi + 1)
        # A node index field, where there is one, holds the largest node index,
        # (B >> 1) + floor(N / 2) - 1 (programming model, "Limits").
        narrowest = next(w for w in range(1, 5) if leaf_count >> 1 <= 1 << (8 * w))
        idx_bytes = rng.choice([0] + list(range(narrowest, 5)))
        children = sm.KM_BYTES if xmss else 2 * n
        hgt_bytes = min(rng.randrange(0, 5), sm.TMPL_MAX[mode] - children - idx_bytes)
        tmpl_len = rng.randint(hgt_bytes + idx_bytes + children, sm.TMPL_MAX[mode])
        if xmss:
            hgt_off, idx_off = self.place_fields(tmpl_len - sm.KM_BYTES, [hgt_bytes, idx_bytes])
            left_off = right_off = 0
        else:
            hgt_off, idx_off, left_off, right_off = self.place_fields(
                tmpl_len, [hgt_bytes, idx_bytes, n, n])
        idx_base = 0
        if idx_bytes:
            half_max = (1 << (8 * idx_bytes)) - (leaf_count >> 1)    # largest B >> 1
            base_max = min(2 * half_max + 1, 0xFFFFFFFF)
            idx_base = rng.choice([0, min(leaf_count, base_max), rng.randint(0, base_max)])
        per_part, parts = sm.spill_need(cfg, mode, flags, xmss, n, leaf_count)
        pre, prefix = self.random_prefix(mode, xmss, pre_choices)
        spec = sm.TreeSpec(leaf_count=leaf_count, tmpl_len=tmpl_len, n=n, left_off=left_off,
                           right_off=right_off, hgt_off=hgt_off, idx_off=idx_off,
                           hgt_bytes=hgt_bytes, idx_bytes=idx_bytes, idx_base=idx_base,
                           hgt_child=rng.random() < 0.5, xmss=xmss,
                           spill_len=per_part * parts, pre_src=pre)
        return self.seq_job(qm.OP_TREE, mode, spec, rng.randbytes(n * leaf_count),
                            rng.randbytes(tmpl_len), prefix, flags=flags,
                            out_len=rng.choice([0, n]))

    def session_part(self, opcode, mode, slot, msg=b"", out_len=0, flags=0, key_slot=0,
                     n_str=b"", s_str=b""):
        """A multi-part descriptor of `opcode` on context slot `slot`: msg at a fresh src (any
        alignment), N and S at cust_addr for an OP_INIT of cSHAKE, KMAC or KMACXOF, and an
        output buffer between guard bands for OP_FINAL and OP_SQUEEZE."""
        desc = qm.HceDescriptor(opcode=opcode, mode=mode, flags=flags, tag=self.tag(),
                                out_len=out_len, key_slot=key_slot, ctx_slot=slot)
        desc.src_len = len(msg)
        desc.src_addr = self.mem.alloc(len(msg))
        self.mem.write(desc.src_addr, bytes(msg))
        if opcode == qm.OP_INIT and mode in qm.CUST_MODES:
            desc.n_len = len(n_str)
            desc.s_len = len(s_str)
            desc.cust_addr = self.mem.alloc(len(n_str) + len(s_str))
            self.mem.write(desc.cust_addr, bytes(n_str) + bytes(s_str))
        if opcode in (qm.OP_FINAL, qm.OP_SQUEEZE):
            produced = out_len or qm.DIGEST_BYTES[mode]
            desc.dst_addr = self.mem.alloc(max(produced, 1), fill=0x5A)
        return desc
