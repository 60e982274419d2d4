"""Queue model of the chain, tree and multi-part tests: the queue model with the sequencer and
context models behind it.

HceQueueModel predicts the record of every OP_NOP, OP_HASH and OP_MAC job; this subclass
predicts OP_CHAIN and OP_TREE jobs with the sequencer model (dv/model/hce_seq_model.py) and
the session parts (OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE, OP_CLEAR) with the context model
(dv/model/hce_ctx_model.py), both written from the programming model. A part is predicted
when software writes it, on the slot as the parts before it left it: the tests keep every
session on one queue (parts of one queue take effect in submission order), except where a
test says otherwise and predicts ST_CTX_BUSY itself. A chain or tree job with SEQ_PRE_CTX takes
its prefix from the session that the context model holds in its slot at that point.

Descriptor read errors (check 1) come first, as for every job. Read errors of a part's own
source (N and S included) and of a chain or tree job's template, source, spill and refill
traffic come from the memory model's fault ranges; a write error on the output leaves the
output unchecked (it may be partly written).
"""

import hce_ctx_model as cm
import hce_queue_model as qm
import hce_seq_model as sm

SEQ_OPCODES = (qm.OP_CHAIN, qm.OP_TREE)


class HceSeqCtxModel(qm.HceQueueModel):
    """Queue model that also runs chain, tree and multi-part jobs."""

    def __init__(self, cfg, mem, fault=None, keys=None):
        super().__init__(cfg, mem, fault, supported_opcodes=(qm.OP_NOP, qm.OP_HASH, qm.OP_MAC),
                         keys=keys)
        self.ctx = cm.HceCtxModel(cfg)
        self.seq = sm.HceSeqModel(cfg, mem, self.fault)
        # slot -> bytes absorbed by an unkeyed SHA-2 session, for SEQ_PRE_CTX prefixes.
        self.absorbed = {}
        self.seq_results = {}          # (queue, sq_index) -> SeqResult of a chain or tree job
        self.part_results = {}         # (queue, sq_index) -> PartResult of a part

    def _desc_fault(self, q, index):
        resp = self._worst_fault(self.sq_slot_addr(q, index), qm.DESC_BYTES, False)
        if resp == qm.AXI_OKAY:
            return None
        return qm.ST_DESC_DECERR if resp == qm.AXI_DECERR else qm.ST_DESC_SLVERR

    def _expect(self, q, index, desc, status, output=b"", write_range=None):
        irq = bool(desc.flags & (1 << qm.FLAG_IRQ)) or status != qm.ST_OK
        wr_err = status in (qm.ST_WR_SLVERR, qm.ST_WR_DECERR)
        return qm.HceExpected(q, index, desc, status, desc.tag, desc.opcode,
                              None if wr_err else len(output), output,
                              write_range if status == qm.ST_OK or wr_err else None, irq)

    def predict(self, q, index, desc):
        if desc.opcode not in SEQ_OPCODES + cm.SESSION_OPCODES:
            return super().predict(q, index, desc)
        bad_read = self._desc_fault(q, index)
        if bad_read is not None:
            return qm.HceExpected(q, index, desc, bad_read, None, None, 0, b"", None, True)
        if desc.opcode in SEQ_OPCODES:
            return self._predict_seq(q, index, desc)
        return self._predict_part(q, index, desc)

    # ---- chain and tree ---------------------------------------------------------------------
    def _contexts(self):
        """The sessions a SEQ_PRE_CTX job may take its prefix from, as the sequencer model
        sees them: unkeyed SHA-2 sessions in the ABSORB state, by their absorbed bytes."""
        out = {}
        for slot, data in self.absorbed.items():
            if self.ctx.state_of(slot) != cm.CTX_ST_ABSORB:
                continue
            mode, msg = data
            whole = len(msg) - len(msg) % qm.BLOCK_BYTES[mode]
            out[slot] = sm.SeqContext(mode, msg[:whole], msg[whole:])
        return out

    def _predict_seq(self, q, index, desc):
        view = sm.SeqDescriptor.unpack(desc.pack())
        self.seq.contexts = self._contexts()
        res = self.seq.predict(view)
        self.seq_results[(q, index)] = res
        return self._expect(q, index, desc, res.status, res.output if res.status == qm.ST_OK
                            else b"", res.write_range)

    # ---- multi-part -------------------------------------------------------------------------
    def _read_status(self, desc):
        reads = [(desc.src_addr, desc.src_len)]
        if desc.opcode == qm.OP_INIT and desc.mode in qm.CUST_MODES:
            reads.insert(0, (desc.cust_addr, desc.n_len + desc.s_len))
        worst = max(self._worst_fault(a, n, False) for a, n in reads)
        if worst == qm.AXI_OKAY:
            return qm.ST_OK
        return qm.ST_RD_DECERR if worst == qm.AXI_DECERR else qm.ST_RD_SLVERR

    def _predict_part(self, q, index, desc):
        status = cm.check_part(desc, self.cfg)
        if status != qm.ST_OK:
            res = cm.PartResult(status)
        else:
            msg = self.mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
            cust = b""
            if desc.opcode == qm.OP_INIT and desc.mode in qm.CUST_MODES:
                cust = self.mem.read(desc.cust_addr, desc.n_len + desc.s_len)
            res = self.ctx.run(desc, msg, cust, read_status=self._read_status(desc))
            self._track(desc, res, msg)
        self.part_results[(q, index)] = res
        out_len = len(res.output)
        wrange = (desc.dst_addr, out_len) if out_len else None
        status = res.status
        if status == qm.ST_OK and out_len:
            wresp = self._worst_fault(desc.dst_addr, out_len, True)
            if wresp != qm.AXI_OKAY:
                status = qm.ST_WR_DECERR if wresp == qm.AXI_DECERR else qm.ST_WR_SLVERR
        return self._expect(q, index, desc, status, res.output if status == qm.ST_OK else b"",
                            wrange)

    def _track(self, desc, res, msg):
        """Bytes absorbed by each unkeyed SHA-2 session, for the prefixes of chain jobs."""
        slot = desc.ctx_slot
        if self.ctx.state_of(slot) == cm.CTX_ST_EMPTY:
            self.absorbed.pop(slot, None)
            return
        if res.status != qm.ST_OK:
            return
        hmac_init = desc.flags & (1 << cm.FLAG_HMAC)
        if desc.opcode == qm.OP_INIT:
            if desc.mode in qm.SHA2_MODES and not hmac_init:
                self.absorbed[slot] = (desc.mode, bytes(msg))
            else:
                self.absorbed.pop(slot, None)
        elif desc.opcode == qm.OP_UPDATE and slot in self.absorbed:
            mode, old = self.absorbed[slot]
            self.absorbed[slot] = (mode, old + bytes(msg))

    def reset_engine(self):
        """A reset of the engine domain: every slot EMPTY (programming model, "Reset")."""
        self.ctx.reset()
        self.absorbed.clear()
