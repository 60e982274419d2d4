"""ctypes binding of the C driver (sw/hce_drv.c) for the testbench.

build_library() compiles the driver into a shared library in the run folder (no
-march=native) and loads it. The structures mirror sw/hce_drv.h: the platform access hooks
(hce_platform_t), whose function pointers the testbench fills with callbacks, and the chain and
tree job fields (hce_chain_t, hce_tree_t) that the descriptor builders take. seq_view() types
the chain and tree views of descriptor bytes 32..63 from the programming model.

HceDrvBinding loads the driver for one test's environment: its platform hooks make a register
access one AXI4-Lite transaction of the CSR agent (a cocotb coroutine resumed from the driver's
thread, which runs while the simulation waits for it) and a ring access a read or write of the
memory model. The driver runs in a thread started with cocotb's bridge().
"""

import ctypes
import subprocess

from cocotb.task import resume

import hce_sim

REG_RD = ctypes.CFUNCTYPE(ctypes.c_uint32, ctypes.c_void_p, ctypes.c_uint32)
REG_WR = ctypes.CFUNCTYPE(None, ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32)
MEM_WR = ctypes.CFUNCTYPE(None, ctypes.c_void_p, ctypes.c_uint64, ctypes.c_void_p,
                          ctypes.c_uint32)
MEM_RD = ctypes.CFUNCTYPE(None, ctypes.c_void_p, ctypes.c_uint64, ctypes.c_void_p,
                          ctypes.c_uint32)


class Chain(ctypes.Structure):
    """hce_chain_t."""
    _fields_ = [("tmpl_addr", ctypes.c_uint64), ("cidx_val", ctypes.c_uint32),
                ("start_ctr", ctypes.c_uint16), ("tmpl_len", ctypes.c_uint8),
                ("n_bytes", ctypes.c_uint8), ("cv_off", ctypes.c_uint8),
                ("step_count", ctypes.c_uint8), ("ctr_off", ctypes.c_uint8),
                ("cidx_off", ctypes.c_uint8), ("ctr_bytes", ctypes.c_uint8),
                ("idx_bytes", ctypes.c_uint8), ("pre_src", ctypes.c_uint8),
                ("xmss", ctypes.c_bool)]


class Tree(ctypes.Structure):
    """hce_tree_t."""
    _fields_ = [("tmpl_addr", ctypes.c_uint64), ("spill_addr", ctypes.c_uint64),
                ("idx_base", ctypes.c_uint32), ("leaf_count", ctypes.c_uint16),
                ("spill_len", ctypes.c_uint16), ("tmpl_len", ctypes.c_uint8),
                ("n_bytes", ctypes.c_uint8), ("left_off", ctypes.c_uint8),
                ("right_off", ctypes.c_uint8), ("hgt_off", ctypes.c_uint8),
                ("idx_off", ctypes.c_uint8), ("hgt_bytes", ctypes.c_uint8),
                ("idx_bytes", ctypes.c_uint8), ("pre_src", ctypes.c_uint8),
                ("xmss", ctypes.c_bool), ("hgt_child", ctypes.c_bool)]


# Bytes 32..63 of the chain and tree views (desc_chain_t, desc_tree_t of the shared package),
# typed from the programming model: tmpl_addr at 32, spill_addr at 40, cidx_val/idx_base at 48,
# start_ctr/leaf_count at 52, spill_len at 54, then tmpl_len, n_bytes, cv_off/left_off,
# step_count/right_off, ctr_off/hgt_off, cidx_off/idx_off, widths (idx_bytes in bits 6:4,
# counter or height bytes in 2:0) and ctl (pre_src 1:0, xmss 2, hgt_child 3).
def seq_view(tmpl, spill, val32, val16, spill_len, b56_61, idx_bytes, ctr_bytes, ctl):
    return (tmpl.to_bytes(8, "little") + spill.to_bytes(8, "little") +
            val32.to_bytes(4, "little") + val16.to_bytes(2, "little") +
            spill_len.to_bytes(2, "little") + bytes(b56_61) +
            bytes([(idx_bytes << 4) | ctr_bytes, ctl]))


class Platform(ctypes.Structure):
    """hce_platform_t."""
    _fields_ = [("ctx", ctypes.c_void_p), ("reg_rd32", REG_RD), ("reg_wr32", REG_WR),
                ("mem_wr", MEM_WR), ("mem_rd", MEM_RD)]


def build_library(out_dir):
    """Compile sw/hce_drv.c into a shared library (no -march=native)."""
    lib = out_dir / "libhce_drv.so"
    subprocess.run(["gcc", "-std=c11", "-O1", "-Wall", "-Wextra", "-Werror", "-shared", "-fPIC",
                    f"-I{hce_sim.ROOT / 'sw'}", str(hce_sim.ROOT / "sw" / "hce_drv.c"), "-o",
                    str(lib)], check=True)
    return ctypes.CDLL(str(lib))


# Return codes and markers of sw/hce_drv.h.
HCE_CPL_FAILED = 2
HCE_ST_NO_RECORD = 0xFF
HCE_SQ_INDEX_UNKNOWN = 0xFFFF
# sizeof(hce_dev_t) and sizeof(hce_queue_t) fit in these buffers.
DEV_BYTES = 64
QUEUE_BYTES = 128


def _signatures(drv):
    """Argument and result types of the driver functions the tests call."""
    c = ctypes
    u8p = c.POINTER(c.c_uint8)
    drv.hce_key_load.argtypes = [c.c_void_p, c.c_uint, u8p, c.c_uint, c.c_uint32, c.c_bool,
                                 c.c_uint]
    drv.hce_queue_setup.argtypes = [c.c_void_p, c.c_void_p, c.c_uint, c.c_void_p, c.c_uint64,
                                    c.c_uint, c.c_void_p, c.c_uint64, c.c_uint, c.c_uint8,
                                    c.c_bool, c.c_uint]
    drv.hce_desc_hash.argtypes = [c.c_void_p, c.c_uint8, c.c_uint64, c.c_uint32, c.c_uint64,
                                  c.c_uint32, c.c_uint16]
    drv.hce_desc_mac.argtypes = [c.c_void_p, c.c_uint8, c.c_uint, c.c_uint64, c.c_uint32,
                                 c.c_uint64, c.c_uint32, c.c_uint16]
    drv.hce_desc_cust.argtypes = [c.c_void_p, c.c_uint64, c.c_uint16, c.c_uint16]
    drv.hce_desc_ctx.argtypes = [c.c_void_p, c.c_uint8, c.c_uint8, c.c_uint, c.c_uint,
                                 c.c_uint64, c.c_uint32, c.c_uint64, c.c_uint32, c.c_uint16]
    drv.hce_desc_chain.argtypes = [c.c_void_p, c.c_uint8, c.c_void_p, c.c_uint64, c.c_uint64,
                                   c.c_uint, c.c_uint16]
    drv.hce_desc_tree.argtypes = drv.hce_desc_chain.argtypes
    for fn in ("hce_desc_hash", "hce_desc_mac", "hce_desc_cust", "hce_desc_ctx",
               "hce_desc_chain", "hce_desc_tree"):
        getattr(drv, fn).restype = None
    drv.hce_irq_enable.argtypes = [c.c_void_p, c.c_uint32]
    drv.hce_enable.argtypes = [c.c_void_p, c.c_bool]
    drv.hce_queue_halted.argtypes = [c.c_void_p, u8p]
    drv.hce_queue_halted.restype = c.c_bool
    drv.hce_queue_restart.argtypes = [c.c_void_p]
    drv.hce_queue_restart.restype = c.c_uint32


class HceDrvBinding:
    """The driver library with platform hooks on one test environment's CSR agent and memory
    model, and the buffers of one device and one queue."""

    def __init__(self, env, out_dir):
        self.drv = build_library(out_dir)
        _signatures(self.drv)

        @resume
        async def csr_read(off):
            return await env.csr.read(off)

        @resume
        async def csr_write(off, value):
            await env.csr.write(off, value)

        def reg_rd(_ctx, off):
            return csr_read(off)

        def reg_wr(_ctx, off, value):
            csr_write(off, value)

        def mem_wr(_ctx, bus, src, length):
            env.mem.write(bus, ctypes.string_at(src, length))

        def mem_rd(_ctx, bus, dst, length):
            ctypes.memmove(dst, env.mem.read(bus, length), length)

        self.plat = Platform(None, REG_RD(reg_rd), REG_WR(reg_wr), MEM_WR(mem_wr),
                             MEM_RD(mem_rd))
        self.dev = ctypes.create_string_buffer(DEV_BYTES)
        self.queue = ctypes.create_string_buffer(QUEUE_BYTES)

    def init(self):
        """hce_init_platform; True when it succeeded."""
        return self.drv.hce_init_platform(self.dev, ctypes.byref(self.plat)) == 0
