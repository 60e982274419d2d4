"""The C driver (sw/hce_drv.c) run against the RTL: keys, MACs, hashes and the other builders.

The driver is compiled into a shared library for this run and loaded with ctypes, its platform
hooks (hce_platform_t) on the CSR agent and the memory model (HceDrvBinding). Through
the driver's own functions only, the test reads the configuration (hce_init_platform), sets up
queue 0 (hce_queue_setup), loads a key over the CSRs (hce_key_load), builds descriptors
(hce_desc_hash, hce_desc_cust, hce_desc_mac), submits them (hce_submit), polls their records
(hce_cpl_poll) and zeroizes the key (hce_key_zeroize). Expected outputs come from hashlib, the
standard library's hmac and pycryptodome: SHA-256, SHA3-256, HMAC-SHA-256, HMAC-SHA-512 and
KMAC128 with S must match, and an HMAC job after the zeroization must end with ST_KEY_EMPTY.
The chain, tree and session builders (hce_desc_chain, hce_desc_tree, hce_desc_ctx) are run too:
an OP_INIT of an empty slot from hce_desc_ctx must end ST_OK (programming model, "Multi-part
sessions"), and the descriptor bytes of all three are compared with the layout of the
programming model (desc_chain_t, desc_tree_t) as the queue model packs the common fields.
"""

import ctypes
import hashlib
import hmac
import threading
from pathlib import Path

from Crypto.Hash import KMAC128
from cocotb.task import bridge

import hce_queue_model as qm
import hce_seq_model as sm
from hce_drv_lib import Chain, HceDrvBinding, Tree, seq_view
from hce_test_base import HceBaseTest

POLL_LIMIT = 20_000
ALL_KEYED = sum(1 << m for m in qm.MAC_MODES) | (0xFF << 24)


class HceKeyDriverTest(HceBaseTest):
    """The block driven through the C driver's functions."""

    max_cycles = 20_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        bind = HceDrvBinding(env, Path.cwd())
        drv = bind.drv
        dev = bind.dev
        queue = bind.queue
        errors = env.driver.errors
        name = self.get_type_name()

        sq_bus = env.mem.alloc(64 << 4, align=4096, fill=0)
        cq_bus = env.mem.alloc(16 << 4, align=4096, fill=0)
        env.mem.allow_write(("drv", "cq"), cq_bus, 16 << 4, "driver completion ring")
        key = bytes(rng.getrandbits(8) for _ in range(32))
        jobs = []
        tag = [0x100]

        def add_job(kind, mode, msg, out_len, expected, status=qm.ST_OK, s_str=b""):
            src = env.mem.alloc(max(1, len(msg)))
            env.mem.write(src, msg)
            dst = env.mem.alloc(max(1, len(expected)), fill=0x5A)
            if expected:
                env.mem.allow_write(("drv", tag[0]), dst, len(expected), f"driver job {tag[0]}")
            jobs.append((kind, mode, src, len(msg), dst, out_len, tag[0], expected, status,
                         s_str))
            tag[0] += 1

        m1 = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 300)))
        m2 = bytes(rng.getrandbits(8) for _ in range(rng.randint(100, 900)))
        s_str = b"driver run"
        add_job("hash", qm.MODE_SHA256, m1, 0, hashlib.sha256(m1).digest())
        add_job("hash", qm.MODE_SHA3_256, m2, 0, hashlib.sha3_256(m2).digest())
        add_job("mac", qm.MODE_SHA256, m1, 0, hmac.new(key, m1, "sha256").digest())
        add_job("mac", qm.MODE_SHA512, m2, 0, hmac.new(key, m2, "sha512").digest())
        add_job("mac", qm.MODE_KMAC128, m2, 48,
                KMAC128.new(key=key, data=m2, mac_len=48, custom=s_str).digest(), s_str=s_str)
        cust_bus = env.mem.alloc(len(s_str))
        env.mem.write(cust_bus, s_str)
        results = {}
        dst_seq = env.mem.alloc(32, fill=0x5A)
        tmpl = env.mem.alloc(64)
        chain = Chain(tmpl, 0x01020304, 7, 22, 32, 0, 15, 20, 16, 2, 4, 1, False)
        tree = Tree(tmpl, 0x4000, 1 << 10, 8, 512, 22, 32, 0, 0, 20, 16, 4, 4, 0, True, True)

        def run_driver():
            if not bind.init():
                results["init"] = "hce_init_platform failed"
                return
            drv.hce_irq_enable(dev, 0)
            drv.hce_enable(dev, True)
            rc = drv.hce_queue_setup(queue, dev, 0, None, sq_bus, 4, None, cq_bus, 4, 1, False,
                                     POLL_LIMIT)
            results["setup"] = rc
            kbuf = (ctypes.c_uint8 * len(key)).from_buffer_copy(key)
            results["load"] = drv.hce_key_load(dev, 0, kbuf, len(key), ALL_KEYED, False,
                                               POLL_LIMIT)
            results["valid"] = drv.hce_key_slots_valid(dev)
            desc = ctypes.create_string_buffer(64)
            cpl = ctypes.create_string_buffer(16)
            records = []

            def submit_and_wait(descbuf):
                slot = drv.hce_submit(queue, descbuf)
                if slot < 0:
                    return None, bytes(descbuf.raw)
                for _ in range(POLL_LIMIT):
                    rc = drv.hce_cpl_poll(queue, cpl)
                    if rc == 1:
                        return qm.HceCompletion.unpack(cpl.raw), bytes(descbuf.raw)
                    if rc != 0:  # an error, or a lost record (none is expected here)
                        return None, bytes(descbuf.raw)
                return None, bytes(descbuf.raw)

            for kind, mode, src, n, dst, out_len, t, _exp, _st, s in jobs:
                if kind == "hash":
                    drv.hce_desc_hash(desc, mode, src, n, dst, out_len, t)
                else:
                    drv.hce_desc_mac(desc, mode, 0, src, n, dst, out_len, t)
                if s:
                    drv.hce_desc_cust(desc, cust_bus, 0, len(s))
                records.append(submit_and_wait(desc))
            results["zeroize"] = drv.hce_key_zeroize(dev, 0, POLL_LIMIT)
            drv.hce_desc_mac(desc, qm.MODE_SHA256, 0, jobs[0][2], jobs[0][3], jobs[0][4], 0,
                             0x200)
            results["after"] = submit_and_wait(desc)
            # Chain, tree and session descriptors: their units are not built.
            drv.hce_desc_ctx(desc, 0x05, qm.MODE_SHA256, 0, 0, jobs[0][2], 16, 0, 0, 0x201)
            results["init_op"] = submit_and_wait(desc)
            drv.hce_desc_chain(desc, qm.MODE_SHA256, ctypes.byref(chain), jobs[0][2], dst_seq,
                               0, 0x202)
            results["chain"] = submit_and_wait(desc)
            drv.hce_desc_tree(desc, qm.MODE_SHA256, ctypes.byref(tree), jobs[1][2], dst_seq, 0,
                              0x203)
            results["tree"] = submit_and_wait(desc)
            results["records"] = records
            results["thread"] = threading.current_thread().name

        await bridge(run_driver)()
        if "init" in results:
            errors.append(f"{name}: {results['init']}")
            return
        if results["setup"] != 0 or results["load"] != 0 or not results["valid"] & 1:
            errors.append(f"{name}: setup {results['setup']}, key load {results['load']}, "
                          f"KEY_SLOT_VALID {results['valid']:#x}")
        for job, (rec, _raw) in zip(jobs, results["records"]):
            kind, mode, _src, _n, dst, _out, t, expected, status, _s = job
            if rec is None:
                errors.append(f"{name}: job {t} ({kind} mode {mode:#x}): no record")
                continue
            got = env.mem.read(dst, len(expected))
            if rec.status != status or rec.tag != t or got != expected or \
                    rec.out_bytes != len(expected):
                errors.append(f"{name}: job {t} ({kind} mode {mode:#x}): record "
                              f"{rec.describe()}, output {got.hex()}, expected {expected.hex()}")
        rec, _ = results["after"]
        if results["zeroize"] != 0 or rec is None or rec.status != qm.ST_KEY_EMPTY:
            errors.append(f"{name}: zeroize {results['zeroize']}, MAC after it: "
                          f"{rec.describe() if rec else None}")
        rec, raw = results["init_op"]
        if rec is None or rec.status != qm.ST_OK or raw[0] != 0x05 or raw[5] != 0:
            errors.append(f"{name}: OP_INIT from hce_desc_ctx: {rec.describe() if rec else None}")
        views = {"chain": (qm.OP_CHAIN, seq_view(tmpl, 0, 0x01020304, 7, 0,
                                                  [22, 32, 0, 15, 20, 16], 4, 2, 1)),
                 "tree": (qm.OP_TREE, seq_view(tmpl, 0x4000, 1 << 10, 8, 512,
                                               [22, 32, 0, 0, 20, 16], 4, 4, 0x0C))}
        for what, (opcode, view) in views.items():
            rec, raw = results[what]
            # The sequencer model's answer for the descriptor the driver built (its fields are
            # checked as the dispatcher checks them).
            exp_status = env.seq_model.predict(sm.SeqDescriptor.unpack(bytes(raw))).status
            if rec is None or rec.status != exp_status or raw[0] != opcode or raw[32:] != view:
                errors.append(f"{name}: {what} descriptor {raw.hex()} (bytes 32..63 expected "
                              f"{view.hex()}), record {rec.describe() if rec else None}")
        # Descriptor bytes of the common fields, as the queue model packs them.
        mine = qm.HceDescriptor(opcode=qm.OP_MAC, mode=qm.MODE_SHA256, key_slot=0, tag=0x200,
                                src_addr=jobs[0][2], src_len=jobs[0][3], out_len=0,
                                dst_addr=jobs[0][4]).pack()[:32]
        if results["after"][1][:32] != mine:
            errors.append(f"{name}: hce_desc_mac bytes {results['after'][1][:32].hex()}, "
                          f"expected {mine.hex()}")
        self.report(f"{name} ({cfg.name}): {len(jobs) + 2} jobs through the C driver, key "
                    f"loaded and zeroized over the CSRs; driver thread {results['thread']}")
