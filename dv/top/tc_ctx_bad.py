"""Every bad-input status of multi-part parts: the status, and the slot unchanged.

Slots in known states on queue 0: an unkeyed SHA-256 session in the ABSORB state (slot A), a
SHAKE128 session in the SQUEEZE state after OP_FINAL with FLAG_KEEP_CTX (slot B), an empty
slot (C) and a SHAKE256 session in the ABSORB state (D). Then one part per case (programming
model, "Descriptor checks" 3 to 8 as they apply to sessions, "Multi-part checks" M1, M2 and
C2; the status the specification gives is typed in each case and must also be the context
model's): M1 fields, M2 lengths, modes not allowed, output lengths above the digest, every C2
state and mode mismatch, and read errors on a part's source and on N and S. Each failing part
writes nothing (its output buffer is not writable). Afterwards the sessions go on as if the
failed parts had not been submitted: A's digest and B's further output must equal the
one-shot results over their good parts; OP_CLEAR of C (empty) and of D succeed, and D's next
OP_UPDATE ends ST_CTX_INVALID. Hash jobs run on the other queues.
"""

import hce_ctx_model as cm
import hce_queue_model as qm
from hce_tb_memory import AXI_DECERR, AXI_SLVERR
from tc_ctx_base import HceCtxTestBase

BAD_FIELD = qm.ST_BAD_FIELD
BAD_LENGTH = qm.ST_BAD_LENGTH
INVALID = qm.ST_CTX_INVALID
KEEP = 1 << qm.FLAG_KEEP_CTX
HMAC = 1 << cm.FLAG_HMAC
A, B, C, D = 0, 1, 2, 3

# (name, opcode, mode, slot ("past": the slot count), edits of the descriptor, status)
CASES = [
    ("slot past the count", qm.OP_UPDATE, qm.MODE_SHA256, "past", {}, BAD_FIELD),
    ("FLAG_KEEP_CTX on OP_INIT", qm.OP_INIT, qm.MODE_SHAKE128, C, {"flags": KEEP}, BAD_FIELD),
    ("FLAG_KEEP_CTX on OP_UPDATE", qm.OP_UPDATE, qm.MODE_SHA256, A, {"flags": KEEP}, BAD_FIELD),
    ("FLAG_KEEP_CTX on OP_CLEAR", cm.OP_CLEAR, qm.MODE_SHA256, A, {"flags": KEEP}, BAD_FIELD),
    ("FLAG_KEEP_CTX on OP_FINAL of SHA-256", qm.OP_FINAL, qm.MODE_SHA256, A, {"flags": KEEP},
     BAD_FIELD),
    ("FLAG_HMAC with SHA3-256", qm.OP_INIT, qm.MODE_SHA3_256, C, {"flags": HMAC}, BAD_FIELD),
    ("FLAG_HMAC on OP_UPDATE", qm.OP_UPDATE, qm.MODE_SHA256, A, {"flags": HMAC}, BAD_FIELD),
    ("reserved flag bit 5", qm.OP_UPDATE, qm.MODE_SHA256, A, {"flags": 0x20}, BAD_FIELD),
    ("reserved byte 4", qm.OP_UPDATE, qm.MODE_SHA256, A, {"rsvd4": 1}, BAD_FIELD),
    ("keyed OP_INIT with a key slot past the count", qm.OP_INIT, qm.MODE_KMAC128, C,
     {"key_slot": "keys"}, BAD_FIELD),
    ("key not 0 on OP_UPDATE", qm.OP_UPDATE, qm.MODE_SHA256, A, {"key_slot": 1}, BAD_FIELD),
    ("key not 0 on an unkeyed OP_INIT", qm.OP_INIT, qm.MODE_SHA256, C, {"key_slot": 1},
     BAD_FIELD),
    ("bytes 32..63 not zero on OP_UPDATE", qm.OP_UPDATE, qm.MODE_SHA256, A,
     {"cust_addr": 0x40}, BAD_FIELD),
    ("bytes 32..63 not zero on an OP_INIT of SHA-256", qm.OP_INIT, qm.MODE_SHA256, C,
     {"s_len": 1}, BAD_FIELD),
    ("cSHAKE reserved bytes 44..63", qm.OP_INIT, qm.MODE_CSHAKE128, C,
     {"spec_tail": b"\x01" + bytes(19)}, BAD_FIELD),
    ("KMAC n_len not 0", qm.OP_INIT, qm.MODE_KMAC256, C, {"n_len": 4}, BAD_FIELD),
    ("olen on OP_INIT", qm.OP_INIT, qm.MODE_SHA256, C, {"out_len": 1}, BAD_LENGTH),
    ("olen on OP_UPDATE", qm.OP_UPDATE, qm.MODE_SHA256, A, {"out_len": 1}, BAD_LENGTH),
    ("olen on OP_CLEAR", cm.OP_CLEAR, qm.MODE_SHA256, A, {"out_len": 1}, BAD_LENGTH),
    ("slen on OP_SQUEEZE", qm.OP_SQUEEZE, qm.MODE_SHAKE128, B, {"src_len": 1}, BAD_LENGTH),
    ("slen on OP_CLEAR", cm.OP_CLEAR, qm.MODE_SHA256, A, {"src_len": 1}, BAD_LENGTH),
    ("OP_FINAL olen above the SHA-256 digest", qm.OP_FINAL, qm.MODE_SHA256, A,
     {"out_len": 33}, BAD_LENGTH),
    ("OP_SQUEEZE of SHA-256", qm.OP_SQUEEZE, qm.MODE_SHA256, A, {}, qm.ST_BAD_MODE),
    ("OP_UPDATE with mode 0x06", qm.OP_UPDATE, 0x06, A, {}, qm.ST_BAD_MODE),
    ("OP_INIT with mode 0x14", qm.OP_INIT, 0x14, C, {}, qm.ST_BAD_MODE),
    ("OP_UPDATE on an empty slot", qm.OP_UPDATE, qm.MODE_SHA256, C, {}, INVALID),
    ("OP_FINAL on an empty slot", qm.OP_FINAL, qm.MODE_SHA256, C, {}, INVALID),
    ("OP_SQUEEZE on an empty slot", qm.OP_SQUEEZE, qm.MODE_SHAKE128, C, {}, INVALID),
    ("OP_UPDATE of another mode", qm.OP_UPDATE, qm.MODE_SHA512, A, {}, INVALID),
    ("OP_FINAL of another mode", qm.OP_FINAL, qm.MODE_SHA224, A, {}, INVALID),
    ("OP_SQUEEZE on a session in the ABSORB state", qm.OP_SQUEEZE, qm.MODE_SHAKE256, D, {},
     INVALID),
    ("OP_UPDATE on a session in the SQUEEZE state", qm.OP_UPDATE, qm.MODE_SHAKE128, B, {},
     INVALID),
    ("OP_FINAL on a session in the SQUEEZE state", qm.OP_FINAL, qm.MODE_SHAKE128, B, {},
     INVALID),
    ("OP_SQUEEZE of another mode", qm.OP_SQUEEZE, qm.MODE_SHAKE256, B, {}, INVALID),
    ("OP_UPDATE of another mode on an XOF session", qm.OP_UPDATE, qm.MODE_SHAKE128, D, {},
     INVALID),
]

# (name, opcode, mode, slot, AXI response, status): one faulted byte in the part's source, or
# in N and S for the OP_INIT.
READ_ERRORS = [
    ("OP_UPDATE source SLVERR", qm.OP_UPDATE, qm.MODE_SHA256, A, AXI_SLVERR, qm.ST_RD_SLVERR),
    ("OP_UPDATE source DECERR", qm.OP_UPDATE, qm.MODE_SHAKE256, D, AXI_DECERR, qm.ST_RD_DECERR),
    ("OP_INIT of cSHAKE256 with N and S DECERR", qm.OP_INIT, qm.MODE_CSHAKE256, C, AXI_DECERR,
     qm.ST_RD_DECERR),
]


class HceCtxBadTest(HceCtxTestBase):
    """Bad session parts change nothing."""

    max_cycles = 20_000

    def _case(self, name, opcode, mode, slot, edits, status):
        env = self.env
        gen = env.gen
        rng = env.rng
        slot = env.cfg.num_ctx if slot == "past" else slot
        src_len = edits.get("src_len", 0 if opcode in (qm.OP_SQUEEZE, cm.OP_CLEAR) else
                            rng.randint(0, 80))
        desc = gen.session_part(opcode, mode, slot, rng.randbytes(src_len),
                                out_len=16 if opcode == qm.OP_SQUEEZE else 0)
        if desc.dst_addr == 0:
            desc.dst_addr = env.mem.alloc(64, fill=0x5A)
        for key, value in edits.items():
            setattr(desc, key, env.cfg.num_keys if value == "keys" else value)
        return desc, status

    async def seq_body(self):
        env = self.env
        cfg = env.cfg
        gen = env.gen
        rng = env.rng
        await self.prepare(latency=(0, 20), backpressure=0.05, ring_log2=5)
        sa = self.new_session(A, 0, qm.MODE_SHA256)
        sb = self.new_session(B, 0, qm.MODE_SHAKE128)
        sd = self.new_session(D, 0, qm.MODE_SHAKE256)
        sa.part(gen, qm.OP_INIT, rng.randbytes(70))
        sb.part(gen, qm.OP_INIT, rng.randbytes(200))
        sb.part(gen, qm.OP_FINAL, rng.randbytes(3), 40, KEEP)
        sd.part(gen, qm.OP_INIT, rng.randbytes(10))
        await self.submit_all({0: sa.parts + sb.parts + sd.parts})
        bad = [self._case(*case) for case in CASES]
        # Read errors of a part's own source (and N and S): the read status, nothing changes
        # (programming model, "What a failed part does to the slot").
        for name, opcode, mode, slot, resp, status in READ_ERRORS:
            desc = gen.session_part(opcode, mode, slot, rng.randbytes(rng.randint(1, 300)),
                                    n_str=b"N" if opcode == qm.OP_INIT else b"",
                                    s_str=b"S" if opcode == qm.OP_INIT else b"")
            addr = desc.cust_addr if opcode == qm.OP_INIT else desc.src_addr
            env.mem.add_fault(addr, 1, resp, False)
            bad.append((desc, status))
        jobs = {q: [gen.random_hash_job(qm.HASH_MODES, max_len=1000) for _ in range(2)]
                for q in range(1, cfg.num_queues)}
        jobs[0] = [d for d, _ in bad]
        _, exps = await self.submit_all(jobs)
        by_tag = {e.desc.tag: e for e in exps}
        for (name, *_), (desc, status) in zip(CASES + READ_ERRORS, bad):
            got = by_tag[desc.tag].status
            self.require(got == status, f"{name}: the context model gives "
                         f"{qm.STATUS_NAMES.get(got, hex(got))}, the specification "
                         f"{qm.STATUS_NAMES[status]}")
        # The sessions go on as if nothing had been submitted.
        sa.part(gen, qm.OP_UPDATE, rng.randbytes(100))
        sa.part(gen, qm.OP_FINAL, rng.randbytes(7))
        sb.part(gen, qm.OP_SQUEEZE, b"", 300)
        clear_c = gen.session_part(cm.OP_CLEAR, qm.MODE_SHA256, C)
        clear_d = gen.session_part(cm.OP_CLEAR, qm.MODE_SHAKE256, D)
        after_d = gen.session_part(qm.OP_UPDATE, qm.MODE_SHAKE256, D, rng.randbytes(5))
        _, exps = await self.submit_all({0: sa.parts[1:] + sb.parts[2:] +
                                         [clear_c, clear_d, after_d]})
        by_tag = {e.desc.tag: e for e in exps}
        self.require(by_tag[clear_c.tag].status == qm.ST_OK and
                     by_tag[clear_d.tag].status == qm.ST_OK and
                     by_tag[after_d.tag].status == INVALID,
                     "the model does not give ST_OK for OP_CLEAR and ST_CTX_INVALID after it")
        checked, _ = self.check_sessions([sa, sb])
        await env.driver.check_and_clear_irqs()
        self.report(f"{self.get_type_name()} ({cfg.name}): {len(CASES)} bad-input cases and "
                    f"{len(READ_ERRORS)} read errors, "
                    f"{checked} session outputs checked after them; {env.cpl_sb.summary()}")
