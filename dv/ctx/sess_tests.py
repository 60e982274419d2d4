"""Multi-part sessions on one engine with its context store (hce_sess_tb).

Written from the programming model ("Multi-part sessions") and the context store
microarchitecture: INIT, UPDATE and FINAL parts of several sessions, interleaved over the
slots and mixed with one-shot jobs, produce the digests that hashlib gives for the whole
message (SHA-2, SHA-3, SHAKE); a part on an empty slot, of another mode or after a clear ends
with ST_CTX_INVALID and changes nothing; a clear always succeeds. Random chunk sizes: 0 and 1
byte, every position around a block edge, several KiB. Prints its seed (HCE_SEED); cycle
watchdog.
"""

import hashlib
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "engine"))
from eng_types import EBEAT, ENG_JOB, ENG_STS  # noqa: E402

from model import hce_hash_model as hm  # noqa: E402

NUM_CTX = int(os.environ.get("HCE_P_NumCtx", "4"))
OP_HASH, OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE, OP_CLEAR = 0x01, 0x05, 0x06, 0x07, 0x08, 0x09
ST_OK, ST_CTX_INVALID = 0x00, 0x38
MODES = [hm.MODE_SHA256, hm.MODE_SHA224, hm.MODE_SHA512, hm.MODE_SHA384, hm.MODE_SHA3_256,
         hm.MODE_SHA3_512, hm.MODE_SHAKE128, hm.MODE_SHAKE256]


def expected(mode, msg, out_len):
    if mode in hm.SHAKE_MODES:
        name = "shake_128" if mode == hm.MODE_SHAKE128 else "shake_256"
        return hashlib.new(name, msg).digest(out_len or hm.digest_bytes(mode))
    digest = hashlib.new(hm.HASHLIB_NAMES[mode], msg).digest()
    return digest[:out_len] if out_len else digest


class Engine:
    """Drives headers and lane-0 streams in order; collects outputs and statuses."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.jobs = []       # (header dict, message bytes)
        self.outputs = []    # bytes per job with output
        self.statuses = []   # eng_sts_t dicts
        self.cycle = 0
        self.notes = {}      # job index -> what the part was, for a failure message

    async def start(self):
        dut = self.dut
        # cocotb ends every task of a test with the test: each test starts its own.
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        for sig in (dut.job_valid_i, dut.job_i, dut.dat_valid_i, dut.dat_i, dut.key_req_ready_i,
                    dut.key_rsp_valid_i, dut.key_rsp_i, dut.key_zeroize_i, dut.out_ready_i,
                    dut.sts_ready_i, dut.abort_i, dut.qabort_i, dut.ras_inj_valid_i,
                    dut.ras_inj_lane_i):
            sig.value = 0
        dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for coro in (self._clock_count(), self._headers(), self._stream(), self._outputs(),
                     self._status()):
            cocotb.start_soon(coro)

    async def _clock_count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    def submit(self, opcode, mode, slot, msg=b"", out_len=0, keep=0):
        idx = len(self.jobs)
        hdr = dict(core=0, queue=idx % 8, sq_index=idx & 0xFFFF, opcode=opcode, mode=mode,
                   ctx_slot=slot, msg_len=len(msg), out_len=out_len, keep_ctx=keep)
        self.jobs.append((hdr, msg))
        return idx

    async def _headers(self):
        dut = self.dut
        sent = 0
        while True:
            await FallingEdge(dut.clk_i)
            if sent < len(self.jobs):
                dut.job_valid_i.value = 1
                dut.job_i.value = ENG_JOB.pack(**self.jobs[sent][0])
                await ReadOnly()
                if int(dut.job_ready_o.value):
                    sent += 1
                    await FallingEdge(dut.clk_i)
                    dut.job_valid_i.value = 0
            else:
                dut.job_valid_i.value = 0

    async def _stream(self):
        """Each job's message on lane 0, in job order, random beat sizes and gaps."""
        dut = self.dut
        rng = self.rng
        done = 0
        while True:
            if done >= len(self.jobs):
                await FallingEdge(dut.clk_i)
                dut.dat_valid_i.value = 0
                continue
            msg = self.jobs[done][1]
            beats = []
            pos = 0
            while pos < len(msg):
                n = min(rng.choice([8, 8, 8, rng.randint(1, 8)]), len(msg) - pos)
                beats.append((msg[pos:pos + n], pos + n == len(msg)))
                pos += n
            if not beats:
                beats = [(b"", True)]
            for data, last in beats:
                # A gap before a beat, never while one is offered (valid held until ready).
                while rng.random() < 0.1:
                    await FallingEdge(dut.clk_i)
                    dut.dat_valid_i.value = 0
                while True:
                    await FallingEdge(dut.clk_i)
                    dut.dat_valid_i.value = 1
                    dut.dat_i.value = EBEAT.pack(data=int.from_bytes(data, "little"),
                                                 keep=len(data), last=int(last))
                    await ReadOnly()
                    if int(dut.dat_ready_o.value) & 1:
                        break
            done += 1
            await FallingEdge(dut.clk_i)
            dut.dat_valid_i.value = 0

    async def _outputs(self):
        dut = self.dut
        cur = b""
        while True:
            await FallingEdge(dut.clk_i)
            dut.out_ready_i.value = int(self.rng.random() < 0.8)
            await ReadOnly()
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                beat = EBEAT.unpack(int(dut.out_o.value))
                cur += beat["data"].to_bytes(8, "little")[:beat["keep"]]
                if beat["last"]:
                    self.outputs.append(cur)
                    cur = b""

    async def _status(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.sts_ready_i.value = int(self.rng.random() < 0.8)
            await ReadOnly()
            if int(dut.sts_valid_o.value) and int(dut.sts_ready_i.value):
                self.statuses.append(ENG_STS.unpack(int(dut.sts_o.value)))

    async def drain(self, limit):
        start = self.cycle
        while len(self.statuses) < len(self.jobs):
            await RisingEdge(self.dut.clk_i)
            if self.cycle - start > limit:
                raise AssertionError(f"cycle watchdog: {len(self.statuses)} of {len(self.jobs)} "
                                     f"statuses after {limit} cycles")
        for _ in range(50):
            await RisingEdge(self.dut.clk_i)


async def started(dut, name, salt):
    """The test's random generator (its seed printed) and a started engine driver."""
    seed = int(os.environ.get("HCE_SEED", "1"), 0)
    print(f"{name}: HCE_SEED={seed}")
    rng = random.Random(seed * 7919 + salt)
    eng = Engine(dut, rng)
    await eng.start()
    return rng, eng


def chunk_sizes(rng, mode):
    b = hm.block_bytes(mode)
    sizes = []
    for _ in range(rng.randint(1, 5)):
        sizes.append(rng.choice([0, 1, b - 1, b, b + 1, 2 * b - 1, rng.randint(0, 3 * b),
                                 rng.randint(2000, 5000)]))
    return sizes


def check_results(eng, expects):
    """expects: per job index, (status, output bytes or None)."""
    errors = []
    sts = eng.statuses
    if len(sts) != len(eng.jobs):
        errors.append(f"{len(sts)} statuses for {len(eng.jobs)} jobs")
    outs = iter(eng.outputs)
    for idx, (hdr, _msg) in enumerate(eng.jobs):
        want_st, want_out = expects[idx]
        if idx < len(sts):
            got = sts[idx]
            if got["sq_index"] != hdr["sq_index"] or got["status"] != want_st:
                errors.append(f"job {idx} opcode {hdr['opcode']:#x} mode {hdr['mode']:#x} slot "
                              f"{hdr['ctx_slot']}: status {got['status']:#x} (index "
                              f"{got['sq_index']}), expected {want_st:#x}")
        if want_out is not None:
            got_out = next(outs, None)
            if got_out != want_out:
                errors.append(f"job {idx} mode {hdr['mode']:#x} {eng.notes.get(idx, '')}: "
                              f"output {got_out.hex() if got_out else None} != "
                              f"{want_out.hex()}")
    return errors


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def sess_interleaved(dut):
    """Sessions of every unkeyed mode without customization on all slots, parts interleaved
    and mixed with one-shot hash jobs; every FINAL digest against hashlib."""
    seed = int(os.environ.get("HCE_SEED", "1"), 0)
    print(f"sess_tests: HCE_SEED={seed}")
    rng = random.Random(seed * 7919 + 21)
    eng = Engine(dut, rng)
    await eng.start()
    expects = {}
    open_sess = {}
    pending = []
    for _ in range(12):
        slot = rng.randrange(NUM_CTX)
        mode = rng.choice(MODES)
        pending.append((slot, mode, chunk_sizes(rng, mode)))
    while pending or open_sess:
        # One part of a random open session, a new session in a free slot, or a one-shot job.
        roll = rng.random()
        free = [s for s in range(NUM_CTX) if s not in open_sess]
        if pending and free and (roll < 0.3 or not open_sess):
            slot, mode, sizes = pending.pop()
            slot = rng.choice(free)
            msg = bytes(rng.getrandbits(8) for _ in range(sizes[0]))
            idx = eng.submit(OP_INIT, mode, slot, msg)
            expects[idx] = (ST_OK, None)
            open_sess[slot] = [mode, msg, sizes[1:], [len(msg)]]
        elif open_sess and roll < 0.9:
            slot = rng.choice(list(open_sess))
            mode, whole, left, parts = open_sess[slot]
            if left:
                msg = bytes(rng.getrandbits(8) for _ in range(left.pop(0)))
                idx = eng.submit(OP_UPDATE, mode, slot, msg)
                expects[idx] = (ST_OK, None)
                open_sess[slot][1] = whole + msg
                parts.append(len(msg))
            else:
                msg = bytes(rng.getrandbits(8) for _ in range(rng.choice([0, 1, 70, 200])))
                out_len = rng.choice([0, 16, 100]) if mode in hm.SHAKE_MODES else 0
                idx = eng.submit(OP_FINAL, mode, slot, msg, out_len)
                expects[idx] = (ST_OK, expected(mode, whole + msg, out_len))
                eng.notes[idx] = f"parts {parts + [len(msg)]}, out_len {out_len}"
                del open_sess[slot]
        else:
            mode = rng.choice(MODES)
            msg = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 300)))
            idx = eng.submit(OP_HASH, mode, 0, msg)
            expects[idx] = (ST_OK, expected(mode, msg, 0))
    await eng.drain(400000)
    errors = check_results(eng, expects)
    assert not errors, "\n".join(errors[:10])
    print(f"sess_interleaved: {len(eng.jobs)} jobs in {eng.cycle} cycles")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def sess_bad_parts(dut):
    """UPDATE and FINAL on an empty slot, FINAL of another mode, UPDATE after a clear: each
    ST_CTX_INVALID with its stream consumed; the session they hit goes on unchanged; a clear
    of an empty slot succeeds."""
    seed = int(os.environ.get("HCE_SEED", "1"), 0)
    rng = random.Random(seed * 7919 + 22)
    eng = Engine(dut, rng)
    await eng.start()
    ex = {}
    a = NUM_CTX - 1
    ex[eng.submit(OP_UPDATE, hm.MODE_SHA256, a, b"x" * 100)] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_FINAL, hm.MODE_SHA256, a, b"y" * 10)] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_CLEAR, 0, a)] = (ST_OK, None)
    m1 = bytes(rng.getrandbits(8) for _ in range(150))
    ex[eng.submit(OP_INIT, hm.MODE_SHA256, a, m1)] = (ST_OK, None)
    ex[eng.submit(OP_FINAL, hm.MODE_SHA3_256, a, b"z" * 33)] = (ST_CTX_INVALID, None)
    m2 = bytes(rng.getrandbits(8) for _ in range(77))
    ex[eng.submit(OP_UPDATE, hm.MODE_SHA256, a, m2)] = (ST_OK, None)
    m3 = bytes(rng.getrandbits(8) for _ in range(5))
    ex[eng.submit(OP_FINAL, hm.MODE_SHA256, a, m3)] = (ST_OK, expected(hm.MODE_SHA256,
                                                                       m1 + m2 + m3, 0))
    ex[eng.submit(OP_UPDATE, hm.MODE_SHA256, a, b"q")] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_INIT, hm.MODE_SHA512, a, m1)] = (ST_OK, None)
    ex[eng.submit(OP_CLEAR, 0, a)] = (ST_OK, None)
    ex[eng.submit(OP_UPDATE, hm.MODE_SHA512, a, m2)] = (ST_CTX_INVALID, None)
    m4 = bytes(rng.getrandbits(8) for _ in range(64))
    ex[eng.submit(OP_HASH, hm.MODE_SHA256, 0, m4)] = (ST_OK, expected(hm.MODE_SHA256, m4, 0))
    await eng.drain(60000)
    errors = check_results(eng, ex)
    assert not errors, "\n".join(errors[:10])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def sess_squeeze(dut):
    """SHAKE sessions kept after a partial squeeze (OP_FINAL with FLAG_KEEP_CTX) and squeezed
    further by OP_SQUEEZE parts that end inside a rate block, at its end, one byte past it and
    blocks later, interleaved with another session's parts so that the state is restored from
    the slot and also kept in the core; the pieces joined equal one long hashlib squeeze. After
    a SQUEEZE without the flag the slot is empty (ST_CTX_INVALID); OP_SQUEEZE of a session in
    the absorb state and OP_UPDATE of one in the squeeze state are ST_CTX_INVALID."""
    rng, eng = await started(dut, "sess_squeeze", 23)
    ex = {}
    plans = []
    for slot, mode in enumerate([hm.MODE_SHAKE128, hm.MODE_SHAKE256][:NUM_CTX]):
        rate = hm.block_bytes(mode)
        msg = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 2 * rate)))
        pieces = [rng.choice([1, rate - 1, rate, rng.randint(1, rate)])]
        pos = pieces[0]
        for kind in rng.sample(["inside", "end", "past", "across", "start"], 5):
            left = rate - pos % rate
            size = {"inside": max(1, left - 1 - rng.randrange(max(1, left - 1))),
                    "end": left, "past": left + 1, "start": rate,
                    "across": 2 * rate + rng.randrange(rate)}[kind]
            pieces.append(size)
            pos += size
        plans.append((slot, mode, msg, pieces))
    longs = {slot: expected(mode, msg, sum(pieces)) for slot, mode, msg, pieces in plans}
    steps = {slot: [] for slot, _, _, _ in plans}
    for slot, mode, msg, pieces in plans:
        cut = rng.randint(0, len(msg))
        steps[slot].append((OP_INIT, mode, msg[:cut], 0, 0))
        steps[slot].append((OP_FINAL, mode, msg[cut:], pieces[0], 1))
        for k, size in enumerate(pieces[1:]):
            steps[slot].append((OP_SQUEEZE, mode, b"", size, int(k < len(pieces) - 2)))
    done = {slot: 0 for slot in steps}
    while any(steps.values()):
        slot = rng.choice([s for s in steps if steps[s]])
        # Two parts of one session back to back at times, so that the core keeps its state.
        for _ in range(rng.choice([1, 1, 2])):
            if not steps[slot]:
                break
            opcode, mode, msg, size, keep = steps[slot].pop(0)
            idx = eng.submit(opcode, mode, slot, msg, size if opcode != OP_INIT else 0, keep)
            if opcode == OP_INIT:
                ex[idx] = (ST_OK, None)
            else:
                ex[idx] = (ST_OK, longs[slot][done[slot]:done[slot] + size])
                eng.notes[idx] = f"slot {slot} bytes {done[slot]} to {done[slot] + size}"
                done[slot] += size
    slot, mode = plans[0][0], plans[0][1]
    ex[eng.submit(OP_SQUEEZE, mode, slot, b"", 16)] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_INIT, mode, slot, b"abc")] = (ST_OK, None)
    ex[eng.submit(OP_SQUEEZE, mode, slot, b"", 16, 1)] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_FINAL, mode, slot, b"", 40, 1)] = (ST_OK, expected(mode, b"abc", 40))
    ex[eng.submit(OP_UPDATE, mode, slot, b"d")] = (ST_CTX_INVALID, None)
    ex[eng.submit(OP_SQUEEZE, mode, slot, b"", 300)] = (ST_OK,
                                                          expected(mode, b"abc", 340)[40:])
    await eng.drain(200000)
    errors = check_results(eng, ex)
    assert not errors, "\n".join(errors[:10])
    print(f"sess_squeeze: {len(eng.jobs)} jobs in {eng.cycle} cycles")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def sess_cshake(dut):
    """cSHAKE128 and cSHAKE256 sessions with N and S (each empty or not, prefixes of one and
    of two rate blocks) absorbed at OP_INIT as one-shot cSHAKE frames them, messages in parts
    of 0 bytes to several blocks, OP_FINAL with and without FLAG_KEEP_CTX and OP_SQUEEZE after
    it; every output against the model's cSHAKE (pycryptodome, hashlib for N and S empty)."""
    rng, eng = await started(dut, "sess_cshake", 24)
    ex = {}
    cases = []
    for k in range(6):
        mode = hm.MODE_CSHAKE128 if k % 2 == 0 else hm.MODE_CSHAKE256
        rate = hm.block_bytes(mode)
        n_len, s_len = [(0, 0), (5, 0), (0, 9), (rng.randint(1, 40), rng.randint(1, 40)),
                        (rng.randint(1, rate), rng.randint(rate, 2 * rate)),
                        (rate - 10 - rng.randrange(4), rng.randrange(3))][k]
        name = bytes(rng.getrandbits(8) for _ in range(n_len))
        custom = bytes(rng.getrandbits(8) for _ in range(s_len))
        cases.append((k % NUM_CTX, mode, name, custom))
    for slot, mode, name, custom in cases:
        rate = hm.block_bytes(mode)
        parts = [bytes(rng.getrandbits(8) for _ in range(rng.choice([0, 1, rate - 1, rate,
                                                                   2 * rate + 3])))
                 for _ in range(rng.randint(1, 3))]
        whole = b"".join(parts)
        keep = rng.random() < 0.5
        first = rng.choice([1, 32, rate, rate + 7])
        more = rng.choice([1, rate - 1, 2 * rate]) if keep else 0
        out = hm.hash_bytes(mode, whole, first + more, name, custom)
        hdr = eng.submit(OP_INIT, mode, slot, name + custom + parts[0])
        eng.jobs[hdr][0].update(n_len=len(name), s_len=len(custom), msg_len=len(parts[0]))
        ex[hdr] = (ST_OK, None)
        for chunk in parts[1:-1] if len(parts) > 1 else []:
            ex[eng.submit(OP_UPDATE, mode, slot, chunk)] = (ST_OK, None)
        last = parts[-1] if len(parts) > 1 else b""
        idx = eng.submit(OP_FINAL, mode, slot, last, first, int(keep))
        ex[idx] = (ST_OK, out[:first])
        eng.notes[idx] = f"N {len(name)} S {len(custom)} parts {[len(p) for p in parts]}"
        if keep:
            ex[eng.submit(OP_SQUEEZE, mode, slot, b"", more)] = (ST_OK, out[first:])
    await eng.drain(200000)
    errors = check_results(eng, ex)
    assert not errors, "\n".join(errors[:10])
    print(f"sess_cshake: {len(eng.jobs)} jobs in {eng.cycle} cycles")
