"""Transaction of the engine output monitor: the output bytes of one job lane."""


class EngOutPacket:
    """The output bytes of one job lane and the cycles of its first and last beat."""

    def __init__(self, lane, first_cycle):
        self.lane = lane
        self.data = bytearray()
        self.first_cycle = first_cycle
        self.last_cycle = first_cycle
