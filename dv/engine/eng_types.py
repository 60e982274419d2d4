"""Bit layouts of the engine-boundary structs of the shared package, for packing in Python.

Verilator presents a packed struct port as one bit vector, first field in the most significant
bits. Each layout below lists the fields of one struct of the shared package in declaration
order with their widths; `pack` and `unpack` convert between a dict and the integer.
"""


class PackedStruct:
    """A packed struct layout: fields listed first (most significant) to last."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = list(fields)
        self.width = sum(w for _, w in self.fields)
        self.offsets = {}
        pos = self.width
        for fname, w in self.fields:
            pos -= w
            self.offsets[fname] = (pos, w)

    def pack(self, **values):
        word = 0
        for fname, val in values.items():
            pos, w = self.offsets[fname]
            if val < 0 or val >> w:
                raise ValueError(f"{self.name}.{fname} = {val} does not fit {w} bits")
            word |= val << pos
        return word

    def unpack(self, word):
        return {f: (word >> pos) & ((1 << w) - 1) for f, (pos, w) in self.offsets.items()}

    def get(self, word, fname):
        pos, w = self.offsets[fname]
        return (word >> pos) & ((1 << w) - 1)


# eng_job_t; id is job_id_t {queue[2:0], sq_index[15:0]}, split here into its two fields.
ENG_JOB = PackedStruct("eng_job_t", [
    ("core", 2), ("queue", 3), ("sq_index", 16), ("opcode", 8), ("mode", 8), ("lane", 1),
    ("paired", 1), ("keep_ctx", 1), ("key_slot", 4), ("ctx_slot", 6), ("msg_len", 32),
    ("out_len", 32), ("n_len", 16), ("s_len", 16)])

# ebeat_t
EBEAT = PackedStruct("ebeat_t", [
    ("data", 64), ("keep", 4), ("last", 1), ("poison", 1), ("lane", 1)])

# eng_sts_t
ENG_STS = PackedStruct("eng_sts_t", [
    ("err_src", 5), ("err_addr", 9), ("core", 2), ("queue", 3), ("sq_index", 16), ("lane", 1),
    ("status", 8), ("out_bytes", 32)])

# key_req_t
KEY_REQ = PackedStruct("key_req_t", [("slot", 4), ("mode", 8), ("lane", 1), ("queue", 3),
                                     ("sq_index", 16), ("kind", 1), ("gen", 16)])

# key_rsp_t
KEY_RSP = PackedStruct("key_rsp_t", [("key", 512), ("len", 7), ("status", 8), ("lane", 1)])

EBEAT_BYTES = 8
EBEAT_W = EBEAT.width
