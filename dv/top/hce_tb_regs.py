"""Register map of hce_top's AXI4-Lite port (byte addresses, 32-bit registers).

Offsets and fields as the specification's register map gives them: the global block at 0x000
and one block of 0x40 bytes per queue at 0x400 + 0x40 * q.
"""


class HceRegs:
    """Register offsets and field positions."""

    VERSION = 0x000
    CAP_CONFIG = 0x004
    CAP_ALGS = 0x008
    CAP_SIZES = 0x00C
    CTRL = 0x010
    STATUS = 0x014
    IRQ_STATUS = 0x020
    IRQ_ENABLE = 0x024
    IRQ_TEST = 0x028
    RAS_BASE = 0x100
    KEY_BASE = 0x200

    CTRL_ENABLE = 1 << 0
    CTRL_ABORT = 1 << 1
    STATUS_IDLE = 1 << 0
    STATUS_HALTED_LSB = 8
    IRQ_ERR = 1 << 8

    QUEUE_BASE = 0x400
    QUEUE_STRIDE = 0x40
    SQ_BASE_LO = 0x00
    SQ_BASE_HI = 0x04
    CQ_BASE_LO = 0x08
    CQ_BASE_HI = 0x0C
    SIZE = 0x10
    QCTRL = 0x14
    SQ_TAIL = 0x18
    SQ_HEAD = 0x1C
    CQ_TAIL = 0x20
    CQ_HEAD = 0x24
    QSTATUS = 0x28

    QCTRL_ENABLE = 1 << 0
    QCTRL_HALT_ON_ERR = 1 << 1
    QCTRL_RESTART = 1 << 2
    QCTRL_WEIGHT_LSB = 8
    QSTATUS_HALTED = 1 << 0
    QSTATUS_BUSY = 1 << 1
    QSTATUS_ERR_LSB = 8

    VERSION_VALUE = 0x0100_0000

    @classmethod
    def q(cls, queue, reg):
        """Byte address of register `reg` (an offset above) of queue `queue`."""
        return cls.QUEUE_BASE + cls.QUEUE_STRIDE * queue + reg

    @staticmethod
    def size_value(sq_log2, cq_log2):
        return (sq_log2 & 0xF) | ((cq_log2 & 0xF) << 8)

    @classmethod
    def qctrl_value(cls, enable=True, halt_on_err=False, weight=1):
        return ((cls.QCTRL_ENABLE if enable else 0) | (cls.QCTRL_HALT_ON_ERR if halt_on_err else 0)
                | ((weight & 0xFF) << cls.QCTRL_WEIGHT_LSB))
