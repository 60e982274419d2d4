"""Sequence item of the engine job port: one job lane with its stream, key and fault plan."""

from pyuvm import uvm_sequence_item

from model import hce_hash_model as hm
from eng_types import EBEAT, ENG_JOB, EBEAT_BYTES


class EngJobItem(uvm_sequence_item):
    """One eng_job_t, the bytes of its data stream and what the test injects into it.

    The stream is N || S || message for modes with customization strings, the message
    otherwise. `poison_beat` (a beat index) sets poison on that beat; `key`, `key_status`
    are what the key store answers for an OP_MAC job. `expected` is filled from the reference
    model when the item is created; tests that inject a fault replace it.
    """

    def __init__(self, name="eng_job", opcode=hm.OP_HASH, mode=hm.MODE_SHA256, msg=b"",
                 out_len=0, key=b"", key_status=hm.ST_OK, key_slot=0, n=b"", s=b"",
                 lane=0, paired=0, queue=0, sq_index=0, core=0, poison_beat=None):
        super().__init__(name)
        self.opcode = opcode
        self.mode = mode
        self.msg = bytes(msg)
        self.out_len = out_len
        self.key = bytes(key)
        self.key_status = key_status
        self.key_slot = key_slot
        self.n = bytes(n)
        self.s = bytes(s)
        self.lane = lane
        self.paired = paired
        self.queue = queue
        self.sq_index = sq_index
        self.core = core
        self.poison_beat = poison_beat
        self.beats = []
        self.expected = hm.engine_job(opcode, mode, self.msg, out_len, self.key, key_status,
                                      self.n, self.s)
        if poison_beat is not None:
            self.expected = hm.JobResult(b"", hm.ST_RD_SLVERR)
        # Filled in by the drivers: cycle of job acceptance, first and last data beat.
        self.accept_cycle = None
        self.first_beat_cycle = None
        self.last_beat_cycle = None

    def stream(self):
        if hm.has_cust(self.mode):
            return self.n + self.s + self.msg
        return self.msg

    def header(self):
        return ENG_JOB.pack(core=self.core, queue=self.queue, sq_index=self.sq_index,
                            opcode=self.opcode, mode=self.mode, lane=self.lane,
                            paired=self.paired, keep_ctx=0, key_slot=self.key_slot,
                            ctx_slot=0, msg_len=len(self.msg), out_len=self.out_len,
                            n_len=len(self.n) if hm.has_cust(self.mode) else 0,
                            s_len=len(self.s) if hm.has_cust(self.mode) else 0)

    def make_beats(self, rng, full_beats=False):
        """Split the stream into ebeat_t words; keep counts 1..8, unused bytes random."""
        data = self.stream()
        beats = []
        pos = 0
        while pos < len(data) or not beats:
            if full_beats or rng.random() < 0.6:
                keep = EBEAT_BYTES
            else:
                keep = rng.randint(1, EBEAT_BYTES)
            chunk = data[pos:pos + keep]
            keep = len(chunk)
            pos += keep
            fill = bytes(rng.getrandbits(8) for _ in range(EBEAT_BYTES - keep))
            word = int.from_bytes(chunk + fill, "little")
            beats.append([word, keep, 1 if pos >= len(data) else 0])
        self.beats = [EBEAT.pack(data=w, keep=k, last=last, lane=self.lane,
                                 poison=1 if i == self.poison_beat else 0)
                      for i, (w, k, last) in enumerate(beats)]
        return self.beats

    def convert2string(self):
        return (f"{hm.MODE_NAMES.get(self.mode, hex(self.mode))} op={self.opcode} "
                f"msg_len={len(self.msg)} out_len={self.out_len} n={len(self.n)} "
                f"s={len(self.s)} key_len={len(self.key)} lane={self.lane} "
                f"paired={self.paired} id={self.queue}/{self.sq_index}")
