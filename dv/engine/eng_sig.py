"""Fast integer reads of DUT signals for the per-cycle agents.

`handle.value` builds a Logic or LogicArray object on every read, which dominates the cost of
a testbench that samples a few signals every cycle. These readers go to the simulator object
under the cocotb handle and return a plain int (the simulator is two-state Verilator, so no
X or Z can appear). Writes still go through `handle.value` so that cocotb orders them.
"""

_NARROW_BITS = 32


def reader(handle):
    """Return a function of no argument that reads `handle` as an unsigned int."""
    sim = handle._handle  # the simulator object cocotb wraps
    if len(handle) <= _NARROW_BITS:
        return sim.get_signal_val_long
    binstr = sim.get_signal_val_binstr
    return lambda: int(binstr(), 2)
