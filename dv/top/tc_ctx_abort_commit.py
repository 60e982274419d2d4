"""CTRL.ABORT of a session part at its commit request (see tc_ctx_abort_part for what is
checked)."""

from tc_ctx_abort_part import HceCtxAbortPartTest


class HceCtxAbortCommitTest(HceCtxAbortPartTest):
    """CTRL.ABORT at the handshake of an OP_UPDATE's commit request."""

    point = "commit"
