"""Queue model of the top-level environment: the queue model with the context model behind it.

Multi-part session parts (OP_INIT, OP_UPDATE, OP_FINAL, OP_SQUEEZE, OP_CLEAR) run in every
shipped configuration (programming model, "Multi-part sessions"), so every test's model
predicts them with the context model (tc_ctx_model.HceSeqCtxModel). OP_CHAIN and OP_TREE have
no sequencer in this build and are predicted by the queue model alone (ST_BAD_OPCODE).
"""

import hce_queue_model as qm
from tc_ctx_model import SEQ_OPCODES, HceSeqCtxModel


class HceSessQueueModel(HceSeqCtxModel):
    """Sessions from the context model, chain and tree jobs as not built."""

    def predict(self, q, index, desc):
        if desc.opcode in SEQ_OPCODES:
            return qm.HceQueueModel.predict(self, q, index, desc)
        return super().predict(q, index, desc)
