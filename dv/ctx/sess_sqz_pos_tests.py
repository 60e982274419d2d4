"""Squeeze continuation from every saved position of a rate block (hce_sess_tb).

Written from the programming model ("Multi-part sessions") and doc/squeeze.rst ("Squeeze
position", "Output"): for SHAKE128 and SHAKE256 and every byte position p of a rate block
(0 to 167 and 0 to 135), a session absorbs a random message, an OP_FINAL with FLAG_KEEP_CTX
writes p bytes (plus a random whole number of rate blocks; p = 0 writes whole blocks), an
OP_SQUEEZE with FLAG_KEEP_CTX continues from the saved position p over one to three more rate
blocks, and a last OP_SQUEEZE without the flag continues from where that one stopped. The
pieces joined equal one hashlib squeeze of the message; every output beat but a part's last
carries 8 bytes (the engine's packed-output rule, also asserted by hce_sqz_pack_chk). Random
message lengths, output lengths and output backpressure; prints its seed (HCE_SEED); cycle
watchdog.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from sess_tests import NUM_CTX, OP_FINAL, OP_INIT, OP_SQUEEZE, ST_OK, Engine, check_results, \
    expected, started

from eng_types import EBEAT  # noqa: E402  (dv/engine is on sys.path through sess_tests)
from model import hce_hash_model as hm  # noqa: E402


class PackedOutputs:
    """Beats taken on the output port that are short but not the last of their part."""

    def __init__(self, dut):
        self.dut = dut
        self.short = []  # (beat number, keep)
        self.beats = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                beat = EBEAT.unpack(int(dut.out_o.value))
                if not beat["last"] and beat["keep"] != 8:
                    self.short.append((self.beats, beat["keep"]))
                self.beats += 1


async def sweep(dut, mode, salt):
    rng, eng = await started(dut, f"sess_sqz_pos mode {mode:#x}", salt)
    assert isinstance(eng, Engine)
    mon = PackedOutputs(dut)
    cocotb.start_soon(mon.run())
    rate = hm.block_bytes(mode)
    ex = {}
    for pos in range(rate):
        slot = pos % NUM_CTX
        msg = bytes(rng.getrandbits(8) for _ in range(rng.choice([0, 1, rate - 1, rate,
                                                                   rng.randint(0, 2 * rate)])))
        first = pos + rate * rng.randint(0, 1) if pos else rate * rng.randint(1, 2)
        second = rng.choice([rate - pos, rate - pos + 1, rate + rng.randint(1, rate),
                             2 * rate + rng.randint(0, rate), 3 * rate])
        third = rng.choice([1, 7, 8, 9, rate, rng.randint(1, 2 * rate)])
        out = expected(mode, msg, first + second + third)
        cut = rng.randint(0, len(msg))
        ex[eng.submit(OP_INIT, mode, slot, msg[:cut])] = (ST_OK, None)
        idx = eng.submit(OP_FINAL, mode, slot, msg[cut:], first, 1)
        ex[idx] = (ST_OK, out[:first])
        eng.notes[idx] = f"OP_FINAL at start position {pos}: bytes 0 to {first}"
        idx = eng.submit(OP_SQUEEZE, mode, slot, b"", second, 1)
        ex[idx] = (ST_OK, out[first:first + second])
        eng.notes[idx] = f"OP_SQUEEZE from saved position {pos}: bytes {first} to " \
                         f"{first + second}"
        idx = eng.submit(OP_SQUEEZE, mode, slot, b"", third, 0)
        ex[idx] = (ST_OK, out[first + second:])
        eng.notes[idx] = f"last OP_SQUEEZE after start position {pos}: bytes " \
                         f"{first + second} to {first + second + third}"
    # About 1,000 cycles per position at most (a part's restore, save and squeeze blocks).
    await eng.drain(1500 * rate)
    errors = check_results(eng, ex)
    if mon.short:
        errors.append(f"{len(mon.short)} short output beats that are not a part's last, "
                      f"first at beat {mon.short[0][0]} with {mon.short[0][1]} bytes")
    assert not errors, "\n".join(errors[:10])
    print(f"sess_sqz_pos mode {mode:#x}: {rate} start positions, {len(eng.jobs)} parts, "
          f"{mon.beats} output beats in {eng.cycle} cycles")


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def sess_sqz_pos_shake128(dut):
    """Every saved position 0 to 167 of a SHAKE128 rate block."""
    await sweep(dut, hm.MODE_SHAKE128, 31)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def sess_sqz_pos_shake256(dut):
    """Every saved position 0 to 135 of a SHAKE256 rate block."""
    await sweep(dut, hm.MODE_SHAKE256, 32)
