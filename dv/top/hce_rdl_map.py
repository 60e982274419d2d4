"""The register map as the SystemRDL source describes it, read with systemrdl-compiler.

HceRdlMap compiles rtl/csr/hce_regs.rdl and lists every register (arrays unrolled) with its
byte address, queue index (None outside the QUEUE array) and fields: bit range, reset value,
software access (readable, writable, write-1-to-clear, single-pulse) and whether the field
is updated by hardware. The tests compare the design against this list, so a change of the
SystemRDL source changes what they expect.
"""

from dataclasses import dataclass
from pathlib import Path
import re

RDL_PATH = Path(__file__).resolve().parents[2] / "rtl" / "csr" / "hce_regs.rdl"


@dataclass
class RdlField:
    name: str
    lsb: int
    msb: int
    reset: int
    readable: bool
    writable: bool
    w1c: bool
    pulse: bool
    hw_writes: bool

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb

    @property
    def plain_rw(self):
        """Written value reads back (storage, readable, no side effect on write)."""
        return self.readable and self.writable and not self.w1c and not self.pulse


@dataclass
class RdlReg:
    path: str          # e.g. "CTRL", "QUEUE[3].SQ_HEAD"
    name: str          # e.g. "CTRL", "SQ_HEAD"
    addr: int
    queue: int | None
    fields: list

    def reset_value(self):
        return sum(f.reset << f.lsb for f in self.fields if f.readable)

    def readable_mask(self):
        return sum(f.mask for f in self.fields if f.readable)

    def field(self, name):
        return next(f for f in self.fields if f.name == name)


class HceRdlMap:
    """Registers of the SystemRDL source, by address."""

    def __init__(self, path=RDL_PATH):
        from systemrdl import RDLCompiler  # noqa: PLC0415 (only the CSR tests need it)
        from systemrdl.node import RegNode  # noqa: PLC0415
        from systemrdl.rdltypes import OnWriteType  # noqa: PLC0415

        comp = RDLCompiler()
        comp.compile_file(str(path))
        root = comp.elaborate()
        self.regs = []
        for node in root.descendants(unroll=True):
            if not isinstance(node, RegNode):
                continue
            path_text = node.get_path().split(".", 1)[1]
            match = re.match(r"QUEUE\[(\d+)\]\.", path_text)
            fields = []
            for f in node.fields():
                onwrite = f.get_property("onwrite")
                fields.append(RdlField(
                    name=f.inst_name, lsb=f.lsb, msb=f.msb,
                    reset=int(f.get_property("reset") or 0),
                    readable=f.is_sw_readable, writable=f.is_sw_writable,
                    w1c=onwrite == OnWriteType.woclr,
                    pulse=bool(f.get_property("singlepulse")),
                    hw_writes=f.is_hw_writable or bool(f.get_property("hwset"))))
            self.regs.append(RdlReg(path_text, node.inst_name, node.absolute_address,
                                    int(match.group(1)) if match else None, fields))
        self.by_addr = {r.addr: r for r in self.regs}
        self.by_path = {r.path: r for r in self.regs}
        self.num_queue_blocks = 1 + max(r.queue for r in self.regs if r.queue is not None)

    def reg(self, path):
        return self.by_path[path]
