"""ctypes binding of the C driver (sw/hce_drv.c) for the testbench.

build_library() compiles the driver into a shared library in the run folder (no
-march=native) and loads it. The structures mirror sw/hce_drv.h: the platform access hooks
(hce_platform_t), whose function pointers the testbench fills with callbacks, and the chain and
tree job fields (hce_chain_t, hce_tree_t) that the descriptor builders take. seq_view() types
the chain and tree views of descriptor bytes 32..63 from the programming model.
"""

import ctypes
import subprocess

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
