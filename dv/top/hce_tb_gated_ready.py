"""A READY signal shared by a cocotbext-axi sink and a gate of the testbench.

The sink keeps writing the READY it wants (its queue room and pause generator) and reading
the port for its handshakes; the port gets the sink's wish AND the gate, which the testbench
sets at any time in the cycle (HceTbAwHold, hce_tb_aw_hold.py, sets it at the falling edge).
"""


class HceTbGatedReady:
    """READY as the sink sees it: a read gives the port's value, a write is the sink's wish,
    which reaches the port ANDed with the gate."""

    def __init__(self, signal):
        self.signal = signal
        self.want = False
        self.open = True

    @property
    def value(self):
        return self.signal.value

    @value.setter
    def value(self, val):
        self.want = bool(val)
        self.signal.value = int(self.want and self.open)

    def setimmediatevalue(self, val):
        self.want = bool(val)
        self.signal.setimmediatevalue(int(self.want and self.open))

    def gate(self, is_open):
        if is_open != self.open:
            self.open = is_open
            self.signal.value = int(self.want and is_open)
