"""hce_ctx unit tests: transfers, checks, affinity, errors, reset and scrubbing.

Written from the context store microarchitecture (sections "Slot format", "Transfers",
"Serialization against jobs in flight", "Context affinity", "Reliability and scrubbing",
"Reset"); expected responses and words come from the slot model of ctx_bench.py. The bench
plays the dispatcher's part: no two engines have a part of one slot at a time. Every test
prints its seed (HCE_SEED) and has a cycle watchdog.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ctx_bench import (CtxBench, OP_CLEAR, OP_COMMIT, OP_PREFIX, OP_RELEASE, OP_RESTORE,
                       OPC_FINAL, OPC_INIT, OPC_SQUEEZE, OPC_UPDATE, ST_CTX_INVALID,
                       ST_ECC_CTX, ST_KEY_CHANGED, ST_OK, ERR_FIELDS, pack, part_words,
                       seed_of, state_words, unpack)
from model import hce_ctx_model as cm
from model import hce_hash_model as hm
import random
import os

NUM_ENG = int(os.environ.get("HCE_P_NumEng", "4"))
NUM_CTX = int(os.environ.get("HCE_P_NumCtx", "64"))
MODES = list(hm.VALID_MODES)
XOF = list(hm.XOF_MODES)


def rng_of(salt):
    seed = seed_of()
    print(f"ctx_store_tests: HCE_SEED={seed}")
    return random.Random(seed * 7919 + salt)


def rand_hdr(rng, mode, state=cm.CTX_ST_ABSORB, keyed=0, key_slot=0, at_iv=None,
             part_bytes=None):
    blk = hm.block_bytes(mode)
    if part_bytes is None:
        part_bytes = rng.choice([0, 1, 7, 8, 9, blk - 1, rng.randrange(blk)])
    if at_iv is None:
        at_iv = int(rng.random() < 0.2)
    return cm.pack_header(state=state, keyed=keyed, at_iv=at_iv, mode=mode,
                          part_bytes=part_bytes, sqz_off=rng.randrange(1, blk + 1) if
                          state == cm.CTX_ST_SQUEEZE else 0, key_slot=key_slot,
                          key_gen=rng.getrandbits(16) if keyed else 0)


def commit_op(rng, slot, mode, opcode, hdr, state_wr=None):
    f = cm.unpack_header(hdr)
    if state_wr is None:
        state_wr = 0 if f["at_iv"] else int(rng.random() < 0.8)
    return {"op": OP_COMMIT, "slot": slot, "opcode": opcode, "mode": mode, "hdr": hdr,
            "state_wr": state_wr, "byte_cnt": rng.getrandbits(rng.choice([16, 64, 128])),
            "state": [rng.getrandbits(64) for _ in range(25)],
            "tail": [rng.getrandbits(64) for _ in range(part_words(f["part_bytes"]))]}


def restore_op(slot, opcode, mode, msg_len=0, state_kept=0, then=None):
    op = {"op": OP_RESTORE, "slot": slot, "opcode": opcode, "mode": mode, "msg_len": msg_len,
          "state_kept": state_kept}
    if then is not None:
        op["then"] = then
    return op


async def bench_of(dut, salt, num_eng=NUM_ENG):
    bench = CtxBench(dut, num_eng, NUM_CTX, rng_of(salt))
    await bench.start()
    return bench


def check(bench):
    assert not bench.errors, "\n".join(bench.errors[:20])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ctx_directed(dut):
    """INIT commit, restore, affinity skip, wrong mode and state, clear, empty slot."""
    bench = await bench_of(dut, 1)
    rng = bench.rng
    a = bench.agents[0]
    slot = NUM_CTX - 1
    mode = hm.MODE_SHA256
    hdr = rand_hdr(rng, mode, at_iv=0, part_bytes=13)
    a.push(commit_op(rng, slot, mode, OPC_INIT, hdr, state_wr=1))
    # Restore right after the commit with state_kept: the state words are skipped.
    a.push(restore_op(slot, OPC_UPDATE, mode, msg_len=1000, state_kept=1))
    a.push({"op": OP_RELEASE, "slot": slot})
    # Without state_kept they are sent.
    a.push(restore_op(slot, OPC_FINAL, mode, msg_len=1000, state_kept=0))
    a.push({"op": OP_RELEASE, "slot": slot})
    # An update that absorbs no block skips them too.
    a.push(restore_op(slot, OPC_UPDATE, mode, msg_len=64 - 13 - 1))
    a.push({"op": OP_RELEASE, "slot": slot})
    # Wrong mode, wrong state (squeeze of an absorbing session), then clear and empty.
    a.push(restore_op(slot, OPC_UPDATE, hm.MODE_SHA384))
    a.push(restore_op(slot, OPC_SQUEEZE, mode))
    a.push({"op": OP_CLEAR, "slot": slot})
    a.push(restore_op(slot, OPC_UPDATE, mode))
    # A Keccak session with a full partial block, restored on another engine.
    b = bench.agents[-1]
    kslot = 1
    khdr = rand_hdr(rng, hm.MODE_SHAKE128, at_iv=0, part_bytes=167)
    b.push(commit_op(rng, kslot, hm.MODE_SHAKE128, OPC_INIT, khdr, state_wr=1))
    await bench.run(5000)
    # Cycles on an idle port from the request handshake to the response and to the last word
    # out (the bench's ready is always high here): the commit, the restores with the state
    # skipped and sent, the clear.
    for op in a.log:
        print(f"ctx_directed: op {op['op']} opcode {op.get('opcode', 0):#x}: response "
              f"{op['t_rsp'] - op['t_req']} cycles, last word "
              f"{op.get('t_last', op['t_rsp']) - op['t_req']} cycles, "
              f"{len(op['got_words'])} state and {len(op['got_parts'])} partial words")
    a.push(restore_op(kslot, OPC_FINAL, hm.MODE_SHAKE128, msg_len=5, state_kept=1))
    a.push({"op": OP_RELEASE, "slot": kslot})
    await bench.run(5000)
    check(bench)
    # The Keccak restore is on another engine, except with one engine, where it is resident.
    assert bench.stats["skip"] == (2 if NUM_ENG > 1 else 3), bench.stats
    assert bench.stats["invalid"] == 3, bench.stats


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def ctx_random(dut):
    """Random parts on every engine at once with random backpressure: INIT commits, restores
    (UPDATE, FINAL, SQUEEZE, prefix reads) ending in a commit, clear or release, clears, key
    slot reloads; every response and word against the slot model."""
    bench = await bench_of(dut, 2)
    rng = bench.rng
    bench.ready_prob = 0.7
    bench.rd_ok_prob = 0.8
    rounds = 60
    slots = list(range(NUM_CTX))
    keyed_slots = set()

    def follow(a):
        def then(op, rsp):
            if rsp["status"] != ST_OK or op["op"] == OP_PREFIX:
                return
            f = cm.unpack_header(rsp["hdr"])
            choice = rng.random()
            if op["exp"]["ecc_word"] is not None or choice < 0.15:
                a.ops.insert(0, {"op": OP_RELEASE, "slot": op["slot"]})
            elif choice < 0.3:
                a.ops.insert(0, {"op": OP_CLEAR, "slot": op["slot"]})
            else:
                state = cm.CTX_ST_ABSORB
                if op["opcode"] != OPC_UPDATE:
                    state = cm.CTX_ST_SQUEEZE
                hdr = rand_hdr(rng, f["mode"], state=state, keyed=f["keyed"],
                               key_slot=f["key_slot"], at_iv=0)
                g = cm.unpack_header(hdr)
                g["key_gen"] = f["key_gen"]
                a.ops.insert(0, commit_op(rng, op["slot"], f["mode"], op["opcode"],
                                          cm.pack_header(**g)))
        return then

    for r in range(rounds):
        rng.shuffle(slots)
        for a, slot in zip(bench.agents, slots):
            m = bench.model
            kind = rng.random()
            if not m.valid[slot] or kind < 0.25:
                mode = rng.choice(MODES)
                keyed = int(rng.random() < 0.3)
                hdr = rand_hdr(rng, mode, keyed=keyed, key_slot=rng.randrange(16))
                a.push(commit_op(rng, slot, mode, OPC_INIT, hdr))
                if keyed:
                    keyed_slots.add(slot)
                continue
            f = cm.unpack_header(m.words[slot][0])
            mode = f["mode"] if rng.random() < 0.9 else rng.choice(MODES)
            if kind < 0.3:
                a.push({"op": OP_CLEAR, "slot": slot})
            elif kind < 0.37 and hm.is_sha2(mode):
                a.push({"op": OP_PREFIX, "slot": slot, "opcode": OPC_UPDATE, "mode": mode})
            else:
                opcode = OPC_SQUEEZE if f["state"] == cm.CTX_ST_SQUEEZE else \
                    rng.choice([OPC_UPDATE, OPC_UPDATE, OPC_FINAL])
                if rng.random() < 0.05:
                    opcode = rng.choice([OPC_UPDATE, OPC_FINAL, OPC_SQUEEZE])
                msg_len = rng.choice([0, 1, 5, 100, 200, 5000, rng.getrandbits(32)])
                a.push(restore_op(slot, opcode, mode, msg_len, int(rng.random() < 0.6),
                                  then=follow(a)))
        await bench.run(bench.cycle + 20000)
        if r % 10 == 9:
            # Reload a key slot between rounds: its keyed sessions end at their next part.
            ks = rng.randrange(16)
            bench.gen_write.append((ks, (bench.key_gen[ks] + 1) & 0xFFFF))
            await bench.run(bench.cycle + 100)
    check(bench)
    print(f"ctx_random: {bench.stats}, {bench.cycle} cycles")
    assert bench.stats["restore"] > 8 * NUM_ENG and bench.stats["commit"] > 8 * NUM_ENG, \
        bench.stats


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def ctx_slow_consumer(dut):
    """Restores whose words are taken slowly (ready 1 cycle in 10 on the restore-word, partial
    and response ports) on every engine at once: a restore whose buffer stays full gives the
    RAM port up and resumes later (context store microarchitecture, "Bounded port hold",
    asserted by hce_ctx_eng_chk), and every response and word still matches the slot model."""
    bench = await bench_of(dut, 9)
    rng = bench.rng
    bench.ready_prob = 0.1
    slots = list(range(NUM_CTX))
    for r in range(6):
        rng.shuffle(slots)
        for a, slot in zip(bench.agents, slots):
            mode = rng.choice([hm.MODE_SHAKE128, hm.MODE_SHA3_256, hm.MODE_SHA512])
            hdr = rand_hdr(rng, mode, at_iv=0, part_bytes=rng.randint(9, 100))
            a.push(commit_op(rng, slot, mode, OPC_INIT, hdr, state_wr=1))
            a.push(restore_op(slot, OPC_UPDATE, mode, 5000, 0))
            a.push({"op": OP_RELEASE, "slot": slot})
        await bench.run(bench.cycle + 20000)
    check(bench)
    print(f"ctx_slow_consumer: {bench.stats}, {bench.cycle} cycles")
    assert bench.stats["restore"] >= 6 * NUM_ENG, bench.stats


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def ctx_key_changed(dut):
    """A keyed session whose key slot was reloaded since its INIT gets ST_KEY_CHANGED at its
    next part and its slot empties; an unchanged key slot lets it go on."""
    bench = await bench_of(dut, 3)
    rng = bench.rng
    a = bench.agents[0]
    mode = hm.MODE_KMAC256
    for slot, ks in ((2, 5), (3, 6)):
        hdr = rand_hdr(rng, mode, keyed=1, key_slot=ks, at_iv=0)
        a.push(commit_op(rng, slot, mode, OPC_INIT, hdr, state_wr=1))
    await bench.run(5000)
    bench.gen_write.append((5, bench.key_gen[5] + 1))
    await bench.run(bench.cycle + 20)
    a.push(restore_op(2, OPC_UPDATE, mode, 500))
    a.push(restore_op(3, OPC_UPDATE, mode, 500))
    a.push({"op": OP_RELEASE, "slot": 3})
    a.push(restore_op(2, OPC_UPDATE, mode, 500))
    await bench.run(bench.cycle + 5000)
    check(bench)
    assert bench.stats["key_changed"] == 1 and bench.stats["invalid"] == 1, bench.stats


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def ctx_double_error(dut):
    """A double-bit error in the header (C1), a count word, a state word and a partial word
    of a slot that a part is about to restore: that part's status (or its ecc_err pulse and
    poisoned word), the slot empty afterwards, the other engines' slots unaffected, and an
    uncorrectable report to the RAS unit with the word address."""
    bench = await bench_of(dut, 4)
    rng = bench.rng
    a = bench.agents[0]
    mode = hm.MODE_SHA3_256
    words = [0, 1, 3 + 7, 28 + 2]
    healthy = NUM_CTX - 1
    targets = {s: words[s] for s in range(min(len(words), NUM_CTX - 1))}
    for slot in targets:
        hdr = rand_hdr(rng, mode, at_iv=0, part_bytes=40)
        a.push(commit_op(rng, slot, mode, OPC_INIT, hdr, state_wr=1))
    # A healthy slot on another engine, restored meanwhile.
    b = bench.agents[-1]
    hdr = rand_hdr(rng, mode, at_iv=0, part_bytes=3)
    b.push(commit_op(rng, healthy, mode, OPC_INIT, hdr, state_wr=1))
    await bench.run(10000)
    # Rewrite each target word with a double error: an UPDATE commit of the same contents.
    for slot, word in targets.items():
        bench.inj_double_words = {slot * 64 + word}
        m = bench.model
        op = {"op": OP_COMMIT, "slot": slot, "opcode": OPC_UPDATE, "mode": mode,
              "hdr": m.words[slot][0], "state_wr": 1,
              "byte_cnt": m.words[slot][1] | (m.words[slot][2] << 64),
              "state": [m.words[slot][3 + i] for i in range(25)],
              "tail": [m.words[slot][28 + j] for j in range(5)], "double": {word}}
        a.push(op)
        await bench.run(bench.cycle + 2000)
    bench.inj_double_words = set()
    bench.ras_reports.clear()
    for slot in targets:
        a.push(restore_op(slot, OPC_UPDATE, mode, 1000))
        a.push({"op": OP_RELEASE, "slot": slot})
        b.push(restore_op(healthy, OPC_UPDATE, mode, 1000))
        b.push({"op": OP_RELEASE, "slot": healthy})
    await bench.run(bench.cycle + 10000)
    for slot in targets:
        a.push(restore_op(slot, OPC_UPDATE, mode, 1000))
    await bench.run(bench.cycle + 5000)
    check(bench)
    unc = sorted(r["addr"] for r in bench.ras_reports if r["uncorr"])
    assert unc == sorted(s * 64 + w for s, w in targets.items()), (unc, bench.ras_reports)
    assert bench.stats["invalid"] == len(targets), bench.stats


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def ctx_single_error_and_scrub(dut):
    """A single-bit error is corrected on a restore and reported; the scrubber finds another,
    reports it as its own and writes it back (a second scrub of the word reports nothing)."""
    bench = await bench_of(dut, 5)
    rng = bench.rng
    dut = bench.dut
    a = bench.agents[0]
    mode = hm.MODE_SHA512
    slot = NUM_CTX - 1
    hdr = rand_hdr(rng, mode, at_iv=0, part_bytes=20)
    a.push(commit_op(rng, slot, mode, OPC_INIT, hdr, state_wr=1))
    await bench.run(5000)
    await bench.wait_zero_fill(NUM_CTX * 64 + 100)
    # Rewrite word 3 (H0) with a single-bit error through an UPDATE commit under injection.
    m = bench.model
    dut.ras_ctx_inj_single_i.value = 1
    a.push({"op": OP_COMMIT, "slot": slot, "opcode": OPC_UPDATE, "mode": mode,
            "hdr": m.words[slot][0], "state_wr": 1,
            "byte_cnt": m.words[slot][1] | (m.words[slot][2] << 64),
            "state": [m.words[slot][3 + i] for i in range(25)],
            "tail": [m.words[slot][28 + j] for j in range(3)]})
    await bench.run(bench.cycle + 2000)
    dut.ras_ctx_inj_single_i.value = 0
    bench.ras_reports.clear()
    a.push(restore_op(slot, OPC_UPDATE, mode, 1000))
    a.push({"op": OP_RELEASE, "slot": slot})
    await bench.run(bench.cycle + 2000)
    check(bench)
    corr = [r for r in bench.ras_reports if r["corr"]]
    assert len(corr) == 3 + 8 + 3 and all(not r["scrub"] for r in corr), bench.ras_reports
    # Scrub every word of the slot twice: the first pass reports and writes back.
    bench.ras_reports.clear()
    for rep in range(2):
        for w in range(64):
            await FallingEdge(dut.clk_i)
            dut.ras_ctx_scrub_valid_i.value = 1
            dut.ras_ctx_scrub_i.value = slot * 64 + w
            for _ in range(20):
                await ReadOnly()
                if int(dut.ras_ctx_scrub_ready_o.value):
                    break
                await FallingEdge(dut.clk_i)
            else:
                raise AssertionError("scrub request not taken")
            await FallingEdge(dut.clk_i)
            dut.ras_ctx_scrub_valid_i.value = 0
            for _ in range(6):
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if int(dut.ctx_ras_err_valid_o.value):
                    bench.ras_reports.append(unpack(ERR_FIELDS, int(dut.ctx_ras_err_o.value)))
        if rep == 0:
            first = list(bench.ras_reports)
            bench.ras_reports.clear()
    assert len(first) == 3 + 8 + 3 and all(r["scrub"] and r["corr"] for r in first), first
    assert not bench.ras_reports, bench.ras_reports


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def ctx_reset_empties(dut):
    """Reset with sessions open: every slot is empty afterwards (a restore gets
    ST_CTX_INVALID), and the zero fill then runs to its end."""
    bench = await bench_of(dut, 6)
    rng = bench.rng
    for i, a in enumerate(bench.agents):
        mode = rng.choice(MODES)
        assert i < NUM_CTX
        a.push(commit_op(rng, i, mode, OPC_INIT, rand_hdr(rng, mode)))
    await bench.run(5000)
    await bench.start()
    for i, a in enumerate(bench.agents):
        a.push(restore_op(i, OPC_UPDATE, rng.choice(MODES), 10))
    await bench.run(bench.cycle + 2000)
    check(bench)
    assert bench.stats["invalid"] == len(bench.agents), bench.stats
    await bench.wait_zero_fill(NUM_CTX * 64 + 200)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def ctx_slot_out_of_range(dut):
    """A request for a slot past the configuration's count (which the dispatcher's check M1
    keeps from the engines) is refused with ST_CTX_INVALID and changes no slot: a slot that
    it would alias keeps its session."""
    if NUM_CTX >= 64:
        return  # every 6-bit slot index is in range at 64 slots
    bench = await bench_of(dut, 7)
    rng = bench.rng
    a = bench.agents[0]
    mode = hm.MODE_SHA256
    a.push(commit_op(rng, 0, mode, OPC_INIT, rand_hdr(rng, mode, at_iv=0), state_wr=1))
    for op in (OP_COMMIT, OP_CLEAR, OP_RESTORE):
        bad = commit_op(rng, NUM_CTX, mode, OPC_INIT, rand_hdr(rng, mode))
        bad.update({"op": op, "exp_status": ST_CTX_INVALID, "opcode": OPC_UPDATE})
        a.push(bad)
    a.push(restore_op(0, OPC_UPDATE, mode, 1000))
    a.push({"op": OP_RELEASE, "slot": 0})
    await bench.run(5000)
    check(bench)
    assert bench.stats["restore"] == 1 and bench.stats["invalid"] == 0, bench.stats
