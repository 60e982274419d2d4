"""Engine test: abort_i while the framing unit's core command or a lane's block words are stalled.

out_ready_i is held low from the start of each case, so the first job's output cannot leave,
the squeeze unit cannot take the next final state, and the core stops taking commands and
words: the pipeline backs up to the framing unit. Once the framing unit has offered a core
command on its core port without its being taken, or has held a block word of a lane whose
word ready from the core is low (the framing unit offers a lane's word only while the core
takes words of that lane, framing unit specification, "Interfaces and handshakes"), for
STALL_CYCLES cycles in a row, with the engine's output beat also stalled, abort_i is pulsed.
Every job lane in the engine must end with ST_ABORTED and write no output, except the lane whose output beat was
already offered at the abort: the handshake holds that one beat, after which that lane's
output must close with `last` and carry only zeros (the architecture specification's abort
rule; EngScoreboard.expect_cut). Then out_ready_i is released and normal jobs (plain hashes,
HMAC and KMAC with keys from the key port, an XOF, a dual-lane pair) must give correct
results. Cases: a stalled command behind SHA-512, SHAKE256 with a long output, KMACXOF,
a dual-lane SHA-256 pair; stalled block words behind three dual-lane pairs. The framing
unit's core port and its per-lane word buffers (ob_head_valid: a lane holds a word for the
core) are observed on hce_engine's framing unit instance (u_pad).
"""

import pyuvm

from model import hce_hash_model as hm
from eng_base_test import EngBaseTest
from eng_env import ABORT_ALL_LANES
from eng_sig import reader
from eng_types import EBEAT

STALL_CYCLES = 100  # longer than any one block's compression: the pipeline has backed up


@pyuvm.test()
class EngAbortStalledTest(EngBaseTest):
    SEED = 133

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()
        pad = self.env.dut.u_pad
        self.rd = {
            "cmd_valid": reader(pad.pad_core_cmd_valid_o),
            "cmd_ready": reader(pad.pad_core_cmd_ready_i),
        }
        word_held = reader(pad.ob_head_valid)
        word_rdy = reader(pad.core_pad_word_rdy_i)
        # A lane holds a word that the core takes none of: its words wait in the framing unit.
        self.rd["word_valid"] = lambda: (int(word_held()) & ~int(word_rdy()) & 3) != 0
        self.rd["word_ready"] = lambda: False
        self.out_valid = reader(self.env.dut.out_valid_o)
        self.out = reader(self.env.dut.out_o)
        self.hits = {"cmd": 0, "word": 0}

    async def follow(self):
        items = [self.job(hm.MODE_SHA256, 100), self.job(hm.MODE_SHA3_512, 200),
                 self.job(hm.MODE_SHA512, 90, opcode=hm.OP_MAC, key=self.rand_bytes(40),
                          key_slot=6),
                 self.job(hm.MODE_KMAC128, 150, key=self.rand_bytes(32), key_slot=9,
                          s=self.rand_bytes(5)),
                 self.job(hm.MODE_SHAKE128, 60, out_len=400)]
        items += self.pair(hm.MODE_SHA224, 80, hm.MODE_SHA256, 130)
        await self.run_jobs(items)

    async def abort_stalled(self):
        """Pulse abort_i; the expectations take the held output beat into account."""
        env = self.env
        pkt = env.out_mon.packet
        if pkt is None and self.out_valid():
            # A beat offered and not yet taken: the handshake holds it through the abort.
            lane = EBEAT.unpack(self.out())["lane"]
            held = env.sb.output_entry(lane)
            if held is not None:
                env.sb.expect_status([e for e in env.sb.pending() if e is not held],
                                     hm.ST_ABORTED)
                env.sb.expect_cut(held, 0)
                env.key_rsp.abort()
                env.dut.abort_i.value = ABORT_ALL_LANES
                await env.wait_cycles(1)
                env.dut.abort_i.value = 0
                return
        await env.abort()

    async def stall_case(self, items, port):
        env = self.env
        cfg = env.cfg
        cfg.out_stall_prob = 1.0  # out_ready_i low every cycle
        await env.wait_cycles(2)
        await self.send(items)
        valid, ready = self.rd[f"{port}_valid"], self.rd[f"{port}_ready"]
        run = [0]

        def stalled():
            if valid() and not ready() and self.out_valid():
                run[0] += 1
            else:
                run[0] = 0
            return run[0] >= STALL_CYCLES

        desc = ", ".join(it.convert2string() for it in items)
        ok = await env.wait_until(stalled, 40000,
                                  f"the framing unit's core {port} stalled for {STALL_CYCLES} "
                                  f"cycles behind a stalled output ({desc})")
        if ok:
            self.hits[port] += 1
            await self.abort_stalled()
        cfg.out_stall_prob = 0.2
        await env.drain()
        await self.follow()

    async def body(self):
        j = self.job
        rb = self.rand_bytes
        # A later pass command waits while the core holds a final state that the squeeze unit
        # cannot take, a running pass and a waiting pass command (the core takes a pass
        # command while a pass runs, and offers a SHA-2 final state while the next pass runs):
        # the command port stalls. For SHA-2 one-block jobs after the first let the framing
        # unit reach the command port (a longer job there stalls the block word port instead);
        # the pairs follow an XOF whose further permutations wait for the stalled output (the
        # squeeze unit takes both halves of a pair's state behind one stalled output) and a
        # one-block pair.
        def short(mode, n=3):
            return [j(mode, 20 + 7 * k) for k in range(n)]

        for items in ([j(hm.MODE_SHA512, 200)] + short(hm.MODE_SHA512)
                      + [j(hm.MODE_SHA512, 3000), j(hm.MODE_SHA384, 2000)],
                      [j(hm.MODE_SHAKE256, 50, out_len=2000)] + short(hm.MODE_SHA3_256)
                      + [j(hm.MODE_SHA3_256, 2500), j(hm.MODE_SHAKE128, 1500, out_len=300)],
                      [j(hm.MODE_KMACXOF256, 100, key=rb(32), key_slot=2, out_len=500,
                         s=rb(3))] + short(hm.MODE_SHAKE256)
                      + [j(hm.MODE_KMAC128, 2000, key=rb(17), key_slot=3),
                         j(hm.MODE_SHA256, 1500, opcode=hm.OP_MAC, key=rb(64), key_slot=4)],
                      [j(hm.MODE_SHAKE256, 60, out_len=1500)]
                      + self.pair(hm.MODE_SHA256, 40, hm.MODE_SHA256, 20)
                      + self.pair(hm.MODE_SHA256, 100, hm.MODE_SHA256, 300)
                      + self.pair(hm.MODE_SHA256, 2000, hm.MODE_SHA224, 1800)
                      + [j(hm.MODE_SHA512, 1500)],
                      [j(hm.MODE_SHAKE128, 10, out_len=900)]
                      + self.pair(hm.MODE_SHA224, 10, hm.MODE_SHA256, 30)
                      + self.pair(hm.MODE_SHA256, 500, hm.MODE_SHA256, 20)
                      + self.pair(hm.MODE_SHA256, 3000, hm.MODE_SHA256, 3000)
                      + [j(hm.MODE_SHA3_384, 700)]):
            await self.stall_case(items, "cmd")
        # A dual-lane pair of unequal lanes behind a stalled pair, then a job: the shorter
        # lane's state waits while the longer lane goes on (per-lane jobs); the block word port
        # stalls once the core holds the pair's final states and the next job's first block.
        for items in (self.pair(hm.MODE_SHA256, 100, hm.MODE_SHA256, 300)
                      + self.pair(hm.MODE_SHA256, 2000, hm.MODE_SHA224, 1800)
                      + [j(hm.MODE_SHA512, 1500)],
                      self.pair(hm.MODE_SHA224, 0, hm.MODE_SHA256, 64)
                      + self.pair(hm.MODE_SHA224, 1500, hm.MODE_SHA224, 2500)
                      + [j(hm.MODE_SHA512, 1000)],
                      self.pair(hm.MODE_SHA224, 30, hm.MODE_SHA256, 200)
                      + self.pair(hm.MODE_SHA256, 2500, hm.MODE_SHA256, 1200)
                      + [j(hm.MODE_SHA3_384, 700)]):
            await self.stall_case(items, "word")
        print(f"EngAbortStalledTest: aborts with a stalled word {self.hits['word']}, "
              f"with a stalled command {self.hits['cmd']}", flush=True)
