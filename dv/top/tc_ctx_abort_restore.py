"""CTRL.ABORT of a session part at its restore request (see tc_ctx_abort_part for what is
checked)."""

from tc_ctx_abort_part import HceCtxAbortPartTest


class HceCtxAbortRestoreTest(HceCtxAbortPartTest):
    """CTRL.ABORT at the handshake of an OP_UPDATE's restore request."""

    point = "restore"
