"""The C driver's recovery from failed completion-record writes (sw/hce_drv.c, hce_cpl_poll).

Queue 0 has a ring of four records and the driver runs hash jobs one at a time, so the queue
model knows which descriptor's record lands in which slot. Two record writes fail with SLVERR
on their whole slot (the memory model drops the bytes): one on the first pass over the ring
(the slot still holds the zeros it was set up with, phase 0, which is the second pass's phase)
and one on the second pass (the slot holds the first pass's record, phase 1, which is the third
pass's phase). The driver alone must see the failure and do the programming guide's recovery
("Failed completion record"): hce_cpl_poll returns HCE_CPL_FAILED for the slot, names the
descriptor's sq_index from CPL_FAIL_IDX, leaves the slot with the failed pass's phase and zeros
elsewhere, and gives it back; the queue is halted with LAST_ERR ST_CPL_SLVERR until
hce_queue_restart. The jobs go on for more than three passes, so both failed slots are written
again. Every record the driver takes is checked by the queue model (slot, phase, sq_index, tag,
status, out_bytes) and every output against the model's digest and hashlib.
"""

import ctypes
import hashlib
from pathlib import Path

from cocotb.task import bridge

import hce_queue_model as qm
from hce_drv_lib import HCE_CPL_FAILED, HCE_ST_NO_RECORD, HceDrvBinding
from hce_tb_memory import AXI_SLVERR
from hce_test_base import HceBaseTest

POLL_LIMIT = 20_000
SQ_LOG2 = 3
CQ_LOG2 = 2
JOBS = 14
FAIL_AT = (2, 5)              # slot 2 on the first pass, slot 1 on the second
MODES = (qm.MODE_SHA256, qm.MODE_SHA512, qm.MODE_SHA3_256, qm.MODE_SHA3_512)
TAG_BASE = 0x300


class HceDrvCplFailTest(HceBaseTest):
    """Failed record writes recovered by the C driver; the ring goes on."""

    max_cycles = 40_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        name = self.get_type_name()
        errors = env.driver.errors
        bind = HceDrvBinding(env, Path.cwd())
        drv = bind.drv
        q = 0
        sq_bus = env.mem.alloc(qm.DESC_BYTES << SQ_LOG2, align=4096, fill=0)
        cq_bus = env.mem.alloc(qm.CPL_BYTES << CQ_LOG2, align=4096, fill=0)
        env.mem.allow_write(("drv", "cq"), cq_bus, qm.CPL_BYTES << CQ_LOG2,
                            "driver completion ring")
        model = qm.HceQueueModel(cfg, env.mem, fault=env.mem.fault)
        model.configure_queue(q, sq_bus, SQ_LOG2, cq_bus, CQ_LOG2)
        st = model.queues[q]
        jobs = []
        for n in range(JOBS):
            mode = rng.choice(MODES)
            msg = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 400)))
            src = env.mem.alloc(max(1, len(msg)))
            env.mem.write(src, msg)
            size = qm.DIGEST_BYTES[mode]
            dst = env.mem.alloc(size, fill=0x5A)
            env.mem.allow_write(("drv", n), dst, size, f"driver job {n}")
            jobs.append((mode, msg, src, dst))
        lost = []
        taken = []

        def check(what, cond):
            if not cond:
                errors.append(f"{name}: {what}")

        def recover_check(n, exp, rec, phase):
            """The lost record's report, the slot left behind, the halt; then RESTART."""
            slot = st.cq_written % st.cq_size
            check(f"job {n}: lost record reported as {rec.describe()}, expected status 0x"
                  f"{HCE_ST_NO_RECORD:02x}, sq_index {exp.sq_index}, phase {phase}",
                  rec.status == HCE_ST_NO_RECORD and rec.sq_index == exp.sq_index and
                  rec.queue == q and rec.phase == phase and rec.tag == 0)
            left = env.mem.read(model.cq_slot_addr(q, st.cq_written), qm.CPL_BYTES)
            check(f"job {n}: failed slot {slot} left as {left.hex()}, expected phase {phase} "
                  f"and zeros", left == qm.HceCompletion(phase=phase).pack())
            last_err = ctypes.c_uint8(0)
            halted = drv.hce_queue_halted(bind.queue, ctypes.byref(last_err))
            check(f"job {n}: after the failed record write halted {halted}, LAST_ERR "
                  f"0x{last_err.value:02x}, expected halted with ST_CPL_SLVERR",
                  halted and last_err.value == qm.ST_CPL_SLVERR)
            model.record_lost(q, exp.sq_index, qm.ST_CPL_SLVERR)
            env.mem.clear_faults()
            drv.hce_queue_restart(bind.queue)
            model.restart(q, [])
            check(f"job {n}: still halted after hce_queue_restart",
                  not drv.hce_queue_halted(bind.queue, None))
            lost.append(exp.sq_index)

        def run_driver():
            if not bind.init():
                errors.append(f"{name}: hce_init_platform failed")
                return
            drv.hce_irq_enable(bind.dev, 0)
            drv.hce_enable(bind.dev, True)
            rc = drv.hce_queue_setup(bind.queue, bind.dev, q, None, sq_bus, SQ_LOG2, None, cq_bus,
                                     CQ_LOG2, 1, False, POLL_LIMIT)
            if rc != 0:
                errors.append(f"{name}: hce_queue_setup returned {rc}")
                return
            desc = ctypes.create_string_buffer(qm.DESC_BYTES)
            cpl = ctypes.create_string_buffer(qm.CPL_BYTES)
            for n, (mode, msg, src, dst) in enumerate(jobs):
                drv.hce_desc_hash(desc, mode, src, len(msg), dst, 0, TAG_BASE + n)
                if n in FAIL_AT:
                    env.mem.add_fault(model.cq_slot_addr(q, st.cq_written), qm.CPL_BYTES,
                                      AXI_SLVERR, True)
                exp = model.submit(q, qm.HceDescriptor.unpack(desc.raw))
                slot = drv.hce_submit(bind.queue, desc)
                if slot != exp.sq_index:
                    errors.append(f"{name}: job {n}: hce_submit returned {slot}, expected "
                                  f"{exp.sq_index}")
                    return
                rc = 0
                for _ in range(POLL_LIMIT):
                    rc = drv.hce_cpl_poll(bind.queue, cpl)
                    if rc != 0:
                        break
                rec = qm.HceCompletion.unpack(cpl.raw)
                phase = model.expected_phase(q, st.cq_written)
                want = hashlib.new(qm.HASHLIB_NAMES[mode], msg).digest()
                got = env.mem.read(dst, len(want))
                # The record alone fails: the output was written before it, in either case.
                check(f"job {n}: output {got.hex()}, model {exp.output.hex()}, hashlib "
                      f"{want.hex()}", got == want == exp.output)
                if n in FAIL_AT:
                    if rc != HCE_CPL_FAILED:
                        errors.append(f"{name}: job {n}: hce_cpl_poll returned {rc} at the "
                                      f"failed record write, expected {HCE_CPL_FAILED}")
                        return
                    recover_check(n, exp, rec, phase)
                    continue
                if rc != 1:
                    errors.append(f"{name}: job {n}: hce_cpl_poll returned {rc}, expected 1")
                    return
                _, mismatches = model.observe(q, rec)
                errors.extend(f"{name}: job {n}: record {rec.describe()}: {m}"
                              for m in mismatches)
                taken.append(rec.sq_index)

        await bridge(run_driver)()
        check(f"lost records {lost}, expected {len(FAIL_AT)}", len(lost) == len(FAIL_AT))
        check(f"{len(taken)} records taken, expected {JOBS - len(FAIL_AT)}",
              len(taken) == JOBS - len(FAIL_AT))
        check(f"descriptors without a record or a loss report: {sorted(st.outstanding)}",
              not st.outstanding)
        self.report(f"{name} ({cfg.name}): {JOBS} jobs through the C driver over "
                    f"{JOBS / (1 << CQ_LOG2):.1f} passes of a {1 << CQ_LOG2}-record ring, "
                    f"{len(lost)} failed record writes recovered by hce_cpl_poll (sq_index "
                    f"{lost}), {len(taken)} records taken")
