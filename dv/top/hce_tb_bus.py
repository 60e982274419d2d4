"""Signal bundles of the hce_top AXI4 manager and AXI4-Lite subordinate ports for cocotbext-axi.

hce_top names its ports with direction suffixes (m_axi_awaddr_o, m_axi_awready_i,
s_axil_rdata_o ...), while cocotbext-axi's from_prefix expects m_axi_awaddr. HceTbBus maps each
channel signal cocotbext-axi knows to the suffixed port name and builds the bus objects that
AxiRam-style models and AxiLiteMaster take.
"""

from cocotb_bus.bus import Bus
from cocotbext.axi.axi_channels import (AxiAWBus, AxiWBus, AxiBBus, AxiARBus, AxiRBus,
                                        AxiWriteBus, AxiReadBus, AxiBus)
from cocotbext.axi.axil_channels import (AxiLiteAWBus, AxiLiteWBus, AxiLiteBBus, AxiLiteARBus,
                                         AxiLiteRBus, AxiLiteWriteBus, AxiLiteReadBus,
                                         AxiLiteBus)



def _manager_drives(sig):
    """True for a channel signal that the AXI manager drives."""
    if sig in ("bready", "rready"):
        return True
    return sig.startswith(("aw", "w", "ar")) and not sig.endswith("ready")


class HceTbBus:
    """Builds cocotbext-axi bus objects from suffixed hce_top port names."""

    @staticmethod
    def _channel(entity, prefix, bus_cls, manager_is_dut):
        def port_name(sig):
            dut_drives = _manager_drives(sig) == manager_is_dut
            return f"{prefix}_{sig}_{'o' if dut_drives else 'i'}"

        signals = {sig: port_name(sig) for sig in bus_cls._signals}
        optional = {sig: port_name(sig) for sig in bus_cls._optional_signals
                    if hasattr(entity, port_name(sig))}
        bus = Bus(entity, None, signals, optional_signals=optional)
        # cocotbext-axi lists a bus's signal names through these two attributes.
        bus._signals = dict(bus._signals)
        bus._optional_signals = list(optional)
        return bus

    @classmethod
    def axi_manager(cls, dut, prefix="m_axi"):
        """AxiBus of the DUT's AXI4 manager port (the testbench is the subordinate)."""
        ch = {name: cls._channel(dut, prefix, bus_cls, True)
              for name, bus_cls in (("aw", AxiAWBus), ("w", AxiWBus), ("b", AxiBBus),
                                    ("ar", AxiARBus), ("r", AxiRBus))}
        return AxiBus(AxiWriteBus(ch["aw"], ch["w"], ch["b"]), AxiReadBus(ch["ar"], ch["r"]))

    @classmethod
    def axil_subordinate(cls, dut, prefix="s_axil"):
        """AxiLiteBus of the DUT's AXI4-Lite subordinate port (the testbench is the manager)."""
        ch = {name: cls._channel(dut, prefix, bus_cls, False)
              for name, bus_cls in (("aw", AxiLiteAWBus), ("w", AxiLiteWBus),
                                    ("b", AxiLiteBBus), ("ar", AxiLiteARBus),
                                    ("r", AxiLiteRBus))}
        return AxiLiteBus(AxiLiteWriteBus(ch["aw"], ch["w"], ch["b"]),
                          AxiLiteReadBus(ch["ar"], ch["r"]))
