"""Scoreboard record of one accepted job lane: what is expected and what came back."""


class EngEntry:
    """One accepted job lane and what the engine has returned for it so far."""

    def __init__(self, item, index):
        self.item = item
        self.index = index
        self.lane = item.lane
        self.exp_data = item.expected.data
        self.exp_status = item.expected.status
        self.out = None
        self.out_first_cycle = None
        self.out_last_cycle = None
        self.sts = None
        self.cut = None  # bytes of output sent before an abort that cut it (expect_cut)
        self.exp_src = None  # RAS source of an injected parity error, where the test knows it

    def describe(self):
        return f"job #{self.index} ({self.item.convert2string()})"
