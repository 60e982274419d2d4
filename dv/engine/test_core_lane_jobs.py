"""Core test: per-lane jobs in a dual-lane SHA-224/256 pass.

A long SHA-256 job runs in lane 0; one-block and two-block SHA-256 and SHA-224 jobs of lane 1
are commanded one after another (lanes 2'b10), each joining the running pass at a block
boundary, and a later lane-0 job joins when the long job has ended while a lane-1 job runs.
Words are sent on the one word port block by block, alternating between the lanes that have
blocks (the core's per-lane word readies are not used here). Every job's final state (each
lane's own offer, core_sqz_valid_o) must give
its digest (hashlib); the lane-1 jobs must all end before the long lane-0 job (the lanes are
independent jobs, not one pass); the whole sequence must take fewer cycles than running the
jobs one after another. Then seven one-block lane-1 jobs beside a ten-block lane-0 job: all
seven must end before it, so each lane-1 job starts in the block start where the one before
it ends (the finished state moves into the second chaining set). Random squeeze stalls.
"""

import hashlib

import cocotb
from cocotb.triggers import RisingEdge

import core_ref as ref
from core_tb import split, CoreTb, CALG_SHA224, CALG_SHA256, CINIT_IV, half, digest32


@cocotb.test()
async def core_lane_jobs(dut):
    tb = CoreTb(dut, 304)
    await tb.start()
    rng = tb.rng
    for rnd in range(5):
        tb.sqz_stall = 0.25 * (rnd % 3)
        # (lane, alg, message)
        jobs = [(0, CALG_SHA256, 64 * 7 + rng.randint(0, 40)),
                (1, CALG_SHA256, rng.randint(0, 55)),
                (1, CALG_SHA224, 64 + rng.randint(0, 55)),
                (1, CALG_SHA256, rng.randint(0, 55)),
                (0, CALG_SHA224, rng.randint(0, 55)),
                (1, CALG_SHA256, 64 + rng.randint(0, 55))]
        if rnd >= 3:
            # One-block lane-1 jobs back to back beside a ten-block lane-0 job: each must
            # start in the block start where the one before it ends.
            jobs = [(0, CALG_SHA256, 64 * 9 + rng.randint(0, 40))]
            jobs += [(1, rng.choice((CALG_SHA224, CALG_SHA256)), rng.randint(0, 55))
                     for _ in range(7)]
        jobs = [(l, a, bytes(rng.getrandbits(8) for _ in range(n))) for l, a, n in jobs]
        pending = {0: [], 1: []}  # blocks to send per lane: (block, final)
        first_cap = len(tb.captures)
        start = tb.cycle

        async def sender():
            last = 1
            sent = 0
            total = sum(len(ref.sha2_pad(m, 64)) // 64 for _, _, m in jobs)
            while sent < total:
                order = (1 - last, last)
                for lane in order:
                    if pending[lane]:
                        blk, final = pending[lane].pop(0)
                        await tb.blocks([blk], "w32", lane, final=final)
                        last = lane
                        sent += 1
                        break
                else:
                    await RisingEdge(dut.clk_i)

        task = cocotb.start_soon(sender())
        for lane, alg, msg in jobs:
            await tb.cmd(alg, 1 << lane, CINIT_IV)
            blks = split(ref.sha2_pad(msg, 64), 64)
            pending[lane] += [(b, k == len(blks) - 1) for k, b in enumerate(blks)]
        await task
        # Digests per lane in job order.
        want = {0: [], 1: []}
        for lane, alg, msg in jobs:
            hf = hashlib.sha224 if alg == CALG_SHA224 else hashlib.sha256
            want[lane].append((hf(msg).digest(), alg))
        got = {0: [], 1: []}
        k = first_cap
        while len(got[0]) < len(want[0]) or len(got[1]) < len(want[1]):
            cap = await tb.wait_captures(k + 1)
            k += 1
            for lane in (0, 1):
                if cap[0] >> lane & 1:
                    got[lane].append((cap[4], cap[5]))
        for lane in (0, 1):
            for j, ((dig, alg), (words, _)) in enumerate(zip(want[lane], got[lane])):
                n = 28 if alg == CALG_SHA224 else 32
                assert digest32(half(words, lane), n) == dig, \
                    f"round {rnd}: lane {lane} job {j} digest wrong, seed {tb.seed}"
        end_long = got[0][0][1]
        assert all(c < end_long for _, c in got[1][:(7 if rnd >= 3 else 3)]), \
            f"round {rnd}: lane-1 jobs did not run beside the long lane-0 job, seed {tb.seed}"
        blocks = sum(len(ref.sha2_pad(m, 64)) // 64 for _, _, m in jobs)
        took = tb.cycle - start
        print(f"round {rnd}: {blocks} blocks of {len(jobs)} jobs in {took} cycles", flush=True)
        assert took < 65 * blocks, f"round {rnd}: per-lane jobs not overlapped, seed {tb.seed}"
