"""hce_disp_slots unit test: every decision and the affinity counters against the reference
model's slot table (dv/model/hce_ctx_model.py, HceSlotTable, written from the context store
microarchitecture, "Serialization against jobs in flight" and "Context affinity").

Each cycle five random candidates (a few slots and queues, so that they collide) are decided
by the design and by the model; then one or two random events are applied to both: a
dispatch of a candidate the design sent to a core, a park, a job without a slot, and retires
of random cores with random statuses. Prints its seed (HCE_SEED); cycle watchdog by count.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import hce_ctx_model as cm
from model import hce_queue_model as qm

NUM_CORES = int(os.environ.get("HCE_P_NumCores", "4"))
NUM_QUEUES = int(os.environ.get("HCE_P_NumQueues", "8"))
NUM_CTX = int(os.environ.get("HCE_P_NumCtx", "64"))
MAX_JOBS = int(os.environ.get("HCE_P_MaxJobs", "2"))
NUM_CAND = 5
ACT = {0: cm.DISPATCH_RUN, 1: cm.DISPATCH_BUSY, 2: cm.DISPATCH_PARK, 3: cm.DISPATCH_STALL}
CORE_W = max(1, (NUM_CORES - 1).bit_length())
# hce_disp_pkg::slot_ent_t, the window's copy of a slot's entry: {held, hold_queue, hold_core}
# with the package's widths (SLOT_HELD_W 3, QUEUE_W 3, CORE_W 2).
ENT_W = 8


def slot_entry(model, slot):
    """The window's copy of a slot's table entry, as the model's table holds it."""
    if not model.held[slot]:
        return None
    return (model.held[slot], model.owner_queue[slot], model.owner_core[slot])


def pack_entry(ent):
    held, queue, core = ent if ent is not None else (0, 0, 0)
    return (held << 5) | (queue << 2) | core


class _Cfg:
    num_ctx = NUM_CTX
    num_queues = NUM_QUEUES
    num_cores = NUM_CORES


def vec(items, w):
    return sum(v << (w * i) for i, v in enumerate(items))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def slots_random(dut):
    seed = int(os.environ.get("HCE_SEED", "1"), 0)
    print(f"slots_tests: HCE_SEED={seed}")
    rng = random.Random(seed * 7919 + 11)
    cocotb.start_soon(Clock(dut.clk_i, 2000, unit="ps").start())
    for sig in (dut.cand_uses_i, dut.cand_slot_i, dut.cand_queue_i, dut.cand_parked_i,
                dut.cand_ent_i, dut.look_slot_i,
                dut.core_idle_i, dut.core_room_i, dut.usual_valid_i, dut.usual_core_i,
                dut.park_set_i, dut.park_queue_i, dut.park_slot_i, dut.park_clr_i,
                dut.park_clr_queue_i, dut.disp_valid_i,
                dut.disp_uses_i, dut.disp_multi_i, dut.disp_slot_i, dut.disp_queue_i,
                dut.disp_core_i, dut.ret_valid_i, dut.ret_ok_i, dut.ret_ends_i):
        sig.value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    model = cm.HceSlotTable(_Cfg(), max_jobs=MAX_JOBS)
    slots = rng.sample(range(NUM_CTX), min(NUM_CTX, 4))
    queues = rng.sample(range(NUM_QUEUES), min(NUM_QUEUES, 3))
    errors = []
    counts = {a: 0 for a in ACT.values()}
    cycles = 6000
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)
        cands = []
        for _ in range(NUM_CAND):
            q = rng.choice(queues)
            s = rng.choice(slots)
            parked = model.park[q] == s and rng.random() < 0.5
            cands.append((q, s, parked))
        room = [c for c in range(NUM_CORES) if len(model.core_jobs[c]) < MAX_JOBS]
        usual = rng.choice(room) if room and rng.random() < 0.9 else None
        dut.cand_uses_i.value = (1 << NUM_CAND) - 1
        dut.cand_slot_i.value = vec([s for _, s, _ in cands], 6)
        dut.cand_queue_i.value = vec([q for q, _, _ in cands], 3)
        dut.cand_parked_i.value = vec([int(p) for _, _, p in cands], 1)
        # The window keeps each job's copy of its slot's entry equal to the table's
        # (dispatcher microarchitecture): the copy comes from the model's table.
        dut.cand_ent_i.value = vec([pack_entry(slot_entry(model, s)) for _, s, _ in cands],
                                   ENT_W)
        looks = [rng.choice(slots) for _ in range(2)]
        dut.look_slot_i.value = vec(looks, 6)
        dut.core_idle_i.value = (1 << NUM_CORES) - 1
        dut.core_room_i.value = (1 << NUM_CORES) - 1
        dut.usual_valid_i.value = int(usual is not None)
        dut.usual_core_i.value = usual or 0
        await ReadOnly()
        look_ents = int(dut.look_ent_o.value)
        for i, ls in enumerate(looks):
            got_ent = (look_ents >> (ENT_W * i)) & ((1 << ENT_W) - 1)
            want_ent = slot_entry(model, ls)
            if (got_ent >> 5) != (want_ent[0] if want_ent else 0) or \
                    (want_ent is not None and got_ent != pack_entry(want_ent)):
                errors.append(f"cycle {cycle}: table read of slot {ls}: entry 0x{got_ent:02x}, "
                              f"model {want_ent}")
        acts = int(dut.cand_act_o.value)
        cores = int(dut.cand_core_o.value)
        got = []
        for k, (q, s, parked) in enumerate(cands):
            act = ACT[(acts >> (2 * k)) & 3]
            core = (cores >> (CORE_W * k)) & ((1 << CORE_W) - 1)
            want = model.decide(q, s, usual, parked)
            mine = (act, core if act == cm.DISPATCH_RUN else None)
            if mine != want:
                errors.append(f"cycle {cycle}: candidate {(q, s, parked)} -> {mine}, model "
                              f"{want}; held {model.held[s]} queue {model.owner_queue[s]} "
                              f"core {model.owner_core[s]} jobs {model.core_jobs} "
                              f"resident {model.resident} park {model.park}")
            counts[want[0]] += 1
            got.append(want)
        if errors:
            break
        # Events of this cycle, on the next edge: retires first, then one job.
        await FallingEdge(dut.clk_i)
        ret_valid = ret_ok = ret_ends = 0
        for c in range(NUM_CORES):
            if model.core_jobs[c] and rng.random() < 0.25:
                ok = rng.random() < 0.85
                ends = rng.random() < 0.2
                ret_valid |= 1 << c
                ret_ok |= int(ok) << c
                ret_ends |= int(ends) << c
                model.retire(c, qm.ST_OK if ok else qm.ST_RD_SLVERR, ends)
        dut.ret_valid_i.value = ret_valid
        dut.ret_ok_i.value = ret_ok
        dut.ret_ends_i.value = ret_ends
        dut.disp_valid_i.value = 0
        dut.park_set_i.value = 0
        dut.park_clr_i.value = 0
        pick = rng.randrange(NUM_CAND)
        (q, s, parked), (act, core) = cands[pick], got[pick]
        roll = rng.random()
        if roll < 0.15 and usual is not None:
            # A job without a slot (a hash) on the usual core.
            model.dispatch(q, None, usual)
            dut.disp_valid_i.value = 1
            dut.disp_uses_i.value = 0
            dut.disp_multi_i.value = 0
            dut.disp_core_i.value = usual
            dut.disp_queue_i.value = q
            dut.disp_slot_i.value = 0
        elif act == cm.DISPATCH_RUN and roll < 0.8:
            multi = rng.random() < 0.9
            if model.park[q] == s:
                # The queue's parked job leaves its park register.
                dut.park_clr_i.value = 1
                dut.park_clr_queue_i.value = q
            model.dispatch(q, s, core, multi_part=multi)
            dut.disp_valid_i.value = 1
            dut.disp_uses_i.value = 1
            dut.disp_multi_i.value = int(multi)
            dut.disp_core_i.value = core
            dut.disp_queue_i.value = q
            dut.disp_slot_i.value = s
        elif act == cm.DISPATCH_PARK and not parked and model.park[q] is None:
            model.park_job(q, s)
            dut.park_set_i.value = 1
            dut.park_queue_i.value = q
            dut.park_slot_i.value = s
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.ret_valid_i.value = 0
        dut.disp_valid_i.value = 0
        dut.park_set_i.value = 0
        dut.park_clr_i.value = 0
    assert not errors, "\n".join(errors[:5])
    # The counters count one cycle after a dispatch (dispatcher microarchitecture).
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    multi, hits = int(dut.cnt_multi_o.value), int(dut.cnt_resident_o.value)
    print(f"slots_random: decisions {counts}; multi-part {multi}, resident {hits}")
    assert (multi, hits) == (model.dispatched, model.affinity_hits), \
        (multi, hits, model.dispatched, model.affinity_hits)
    for a in (cm.DISPATCH_RUN, cm.DISPATCH_BUSY, cm.DISPATCH_PARK, cm.DISPATCH_STALL):
        assert counts[a] > 20, counts
