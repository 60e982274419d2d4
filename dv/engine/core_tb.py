"""Driver and capture of the unified hash core's ports for the core-level tests.

CoreTb drives hce_core (rtl/core) directly: pass commands and padded block words as the
framing unit does (core specification, "Interfaces"), one-cycle midstate and block loads as
the chain and tree sequencer does, context restore words and save reads as the context store
does, and it captures every offered final state as the squeeze unit does (random stalls,
never asking for another permutation). Struct layouts are those of hce_pkg (packed, first
field in the high bits). The stimulus seed is the test's SEED offset by 1000 per HCE_SEED
after the first; it is printed. Every wait has a cycle limit (the watchdog).
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge, Timer

import core_ref as ref

# hce_pkg::core_alg_e and core_init_e
CALG_SHA224, CALG_SHA256, CALG_SHA384, CALG_SHA512 = 0, 1, 2, 3
CALG_KECCAK = 6
CINIT_IV, CINIT_MIDSTATE, CINIT_RESTORE, CINIT_KEEP = 0, 1, 2, 3
WATCHDOG = 200000  # cycles of one test at most


def cmd_bits(alg, lanes, init, alg_hi=None, rate=0):
    """core_cmd_t: alg[14:12], alg_hi[11:9], lanes[8:7], rate_lanes[6:2], init[1:0]."""
    alg_hi = alg if alg_hi is None else alg_hi
    return (alg << 12) | (alg_hi << 9) | (lanes << 7) | (rate << 2) | init


def word_bits(data, lane, blk_last, msg_last):
    """blk_word_t: data[66:3], lane[2], blk_last[1], msg_last[0]."""
    return (data << 3) | (lane << 2) | (blk_last << 1) | msg_last


def state_word_bits(idx, data, last):
    """core_state_word_t: idx[69:65], data[64:1], last[0]."""
    return (idx << 65) | (data << 1) | last


def mid_bits(words, lanes):
    """core_mid_t: h[7:0][63:0] (h[k] at bits 64k+65..64k+2), lanes[1:0]."""
    v = lanes
    for k, w in enumerate(words):
        v |= w << (2 + 64 * k)
    return v


def blk_bits(entries, lanes, msg_last):
    """core_blk_t: data[20:0][63:0] (entry i at bits 64i+67..64i+4), lanes[3:2], msg_last."""
    v = (lanes << 2) | msg_last
    for i, w in enumerate(entries):
        v |= w << (4 + 64 * i)
    return v


def sha256_words(block):
    """Block words of one SHA-224/256 block: {W[2i], W[2i+1]}, eight of them."""
    return [int.from_bytes(block[8 * i:8 * i + 8], "big") for i in range(8)]


def sha512_words(block):
    return [int.from_bytes(block[8 * i:8 * i + 8], "big") for i in range(16)]


def keccak_words(block):
    return [int.from_bytes(block[8 * i:8 * i + 8], "little") for i in range(len(block) // 8)]


class CoreTb:
    """Drives and observes one hce_core."""

    def __init__(self, dut, seed_base):
        self.dut = dut
        index = int(os.environ.get("HCE_SEED", "1"))
        self.seed = seed_base + 1000 * (index - 1)
        self.rng = random.Random(self.seed)
        self.captures = []  # (lanes, w32, keccak, err, state words, cycle) per capture
        self.cycle = 0
        self.sqz_stall = 0.0
        print(f"core test: stimulus seed {self.seed} (rerun with HCE_SEED={index})", flush=True)

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk_i, 2500, unit="ps").start())
        for name in ("pad_core_cmd_valid_i", "pad_core_word_valid_i", "core_sqz_ready_i",
                     "core_sqz_more_i", "mid_core_valid_i", "blk_core_valid_i",
                     "ctx_core_valid_i", "zeroize_i", "ras_inj_valid_i"):
            getattr(d, name).value = 0
        d.pad_core_cmd_i.value = 0
        d.pad_core_word_i.value = 0
        d.mid_core_i.value = 0
        d.blk_core_i.value = 0
        d.ctx_core_word_i.value = 0
        d.ctx_core_rd_idx_i.value = 0
        d.abort_i.value = 0
        d.ras_inj_lane_i.value = 0
        d.ras_core_par_inj_i.value = 0
        d.rst_ni.value = 0
        await Timer(10, unit="ns")
        d.rst_ni.value = 1
        cocotb.start_soon(self._capture())
        cocotb.start_soon(self._count())
        await RisingEdge(d.clk_i)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            assert self.cycle < WATCHDOG, f"watchdog: {WATCHDOG} cycles, seed {self.seed}"

    async def _capture(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            # Each job lane's offer is its own valid/ready (SHA-224/256: half l is lane l's;
            # any other state is lane 0's, both halves). The offers come from registers: read
            # them after the edge has settled, then take a random part of them, as a squeeze
            # unit with room for some halves does.
            await ReadWrite()
            half = int(d.core_sqz_w32_o.value) and not int(d.core_sqz_keccak_o.value)
            ready = 0
            for lane in (0, 1):
                if self.rng.random() >= self.sqz_stall:
                    ready |= 1 << lane
            d.core_sqz_ready_i.value = ready
            await ReadOnly()
            valid = int(d.core_sqz_valid_o.value)
            take = (valid & ready) if half else (3 if valid & ready & 1 else 0)
            if take:
                st = int(d.core_sqz_state_o.value)
                words = [(st >> (64 * i)) & ref.M64 for i in range(21)]
                self.captures.append((take, int(d.core_sqz_w32_o.value),
                                      int(d.core_sqz_keccak_o.value),
                                      int(d.core_sqz_err_o.value), words, self.cycle))

    async def handshake(self, valid, ready, payload=None, value=None, limit=20000):
        """Offer value on payload with valid until ready; returns the cycle it was taken."""
        d = self.dut
        if payload is not None:
            getattr(d, payload).value = value
        getattr(d, valid).value = 1
        for _ in range(limit):
            await ReadOnly()
            taken = int(getattr(d, ready).value)
            await RisingEdge(d.clk_i)
            if taken:
                break
        else:
            raise AssertionError(f"{valid}: not taken in {limit} cycles, seed {self.seed}")
        getattr(d, valid).value = 0
        return self.cycle

    async def cmd(self, alg, lanes, init, alg_hi=None, rate=0):
        return await self.handshake("pad_core_cmd_valid_i", "pad_core_cmd_ready_o",
                                    "pad_core_cmd_i", cmd_bits(alg, lanes, init, alg_hi, rate))

    async def blocks(self, blocks, fmt, lane=0, final=True, gap=0.0):
        """Send padded blocks as words of lane `lane`; msg_last on the last when final."""
        for b, blk in enumerate(blocks):
            words = {"w32": sha256_words, "w64": sha512_words, "kec": keccak_words}[fmt](blk)
            for i, w in enumerate(words):
                while gap and self.rng.random() < gap:
                    await RisingEdge(self.dut.clk_i)
                last_blk = int(i == len(words) - 1)
                msg_last = int(last_blk and final and b == len(blocks) - 1)
                await self.handshake("pad_core_word_valid_i", "pad_core_word_ready_o",
                                     "pad_core_word_i", word_bits(w, lane, last_blk, msg_last))

    async def mid(self, words, lanes):
        return await self.handshake("mid_core_valid_i", "mid_core_ready_o", "mid_core_i",
                                    mid_bits(words, lanes))

    async def blk(self, entries, lanes, msg_last):
        return await self.handshake("blk_core_valid_i", "blk_core_ready_o", "blk_core_i",
                                    blk_bits(entries, lanes, msg_last))

    async def restore(self, words):
        for k, w in enumerate(words):
            await self.handshake("ctx_core_valid_i", "ctx_core_ready_o", "ctx_core_word_i",
                                 state_word_bits(k, w, int(k == len(words) - 1)))

    async def wait_captures(self, count, limit=20000):
        for _ in range(limit):
            if len(self.captures) >= count:
                return self.captures[count - 1]
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{count} final states not offered in {limit} cycles, "
                             f"seed {self.seed}")

    async def lane_states(self, first, lanes=(0, 1)):
        """States of `lanes` offered from capture `first` on, one lane per capture or both in
        one (the squeeze side may take the halves of an offer one at a time). Returns the
        state words per lane and the index of the next capture."""
        got = {}
        n = first
        while len(got) < len(lanes):
            n += 1
            cap = await self.wait_captures(n)
            for lane in lanes:
                if cap[0] >> lane & 1:
                    got[lane] = cap[4]
        return got, n

    async def wait_idle(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.core_ctx_rd_ok_o.value):
                return
        raise AssertionError(f"core not idle in {limit} cycles, seed {self.seed}")

    async def save(self, count):
        """Context save: read `count` state words while the core is idle."""
        await self.wait_idle()
        out = []
        for k in range(count):
            self.dut.ctx_core_rd_idx_i.value = k
            await Timer(1, unit="ps")
            assert int(self.dut.core_ctx_rd_ok_o.value), "save read while the core is not idle"
            out.append(int(self.dut.core_ctx_rd_data_o.value))
        return out


def split(data, size):
    """data in blocks of `size` bytes."""
    return [data[i:i + size] for i in range(0, len(data), size)]


def half(words, lane):
    """Lane `lane`'s 32-bit chaining words from 64-bit state words."""
    return [(w >> (32 * lane)) & ref.M32 for w in words[:8]]


def join_halves(lo, hi):
    """64-bit state words holding lane 0's words lo and lane 1's words hi."""
    return [(h << 32) | l for l, h in zip(lo, hi)]


def digest32(words, n=32):
    return b"".join(w.to_bytes(4, "big") for w in words)[:n]


def digest64(words, n=64):
    return b"".join(w.to_bytes(8, "big") for w in words[:8])[:n]


def keccak_bytes(words, n):
    return b"".join(w.to_bytes(8, "little") for w in words)[:n]
