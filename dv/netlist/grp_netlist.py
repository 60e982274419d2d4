"""cocotb module: the synthesized netlist of hce_top in Icarus (dv/netlist/run_netlist.py).

dv/netlist/run_netlist.py runs each test in a simulation of its own.
"""

import pyuvm

from tc_netlist_reset import HceNetlistResetTest
from tc_netlist_sha256 import HceNetlistSha256Test

pyuvm.test()(HceNetlistResetTest)
pyuvm.test()(HceNetlistSha256Test)
