"""Capability registers: every bit and field against the specification's feature list.

CSR periphery specification ("IP identification and capabilities", "Capability rule") and the
register reference (CAP_CONFIG, CAP_ALGS, CAP_SIZES, CAP_FEAT). The expected values are typed
in here from the specification, not read from the design: the configuration table of the
requirements and the integration guide (cores, queues, context slots, key slots, AXI4 data
width, read and write bursts outstanding, tree stack entries), the feature list (every SHA-2,
SHA-3, SHAKE, cSHAKE, KMAC and KMACXOF mode, HMAC-SHA2, dual-lane SHA-224/256, chain jobs,
tree jobs, multi-part sessions and the key store, all built in every configuration) and the
periphery features built (SLVERR responses, AxPROT rules, CFG_LOCK, ERR_CAUSE, coalescing, the
RAS unit, the key store's CSR path and its load port; the performance counters read 0 as
their per-queue BYTES counters are not built, as the README's known issues say). Each field is
compared on its own, so that a wrong bit names its field, and the bits outside every field
read 0. The features themselves run in their own groups (pairing, chain, tree, ctx, keys, mac,
csr_access, csr_coal, ras); writes to these read-only registers are refused in csr_access.
"""

import hce_queue_model as qm
from hce_test_base import HceBaseTest

CAP_CONFIG = 0x004
CAP_ALGS = 0x008
CAP_SIZES = 0x00C
CAP_FEAT = 0x01C

# The shipped configurations (requirements, "Configurations"; write bursts outstanding: the
# integration guide, "AXI behaviour seen by the interconnect").
SPEC_CONFIGS = {
    "datacenter_rot": dict(cores=4, queues=8, contexts=64, keys=16, data_bytes=16,
                           rd_outstanding=16, wr_outstanding=8, tree_stack=256),
    "secure_boot": dict(cores=1, queues=2, contexts=4, keys=2, data_bytes=8,
                        rd_outstanding=2, wr_outstanding=2, tree_stack=64),
}
# Register fields: name -> (register, lsb, width).
FIELDS = {
    "cores": (CAP_CONFIG, 0, 4), "queues": (CAP_CONFIG, 4, 4), "contexts": (CAP_CONFIG, 8, 7),
    "keys": (CAP_CONFIG, 15, 5), "data_bytes": (CAP_CONFIG, 20, 8),
    "rd_outstanding": (CAP_SIZES, 0, 8), "wr_outstanding": (CAP_SIZES, 8, 8),
    "tree_stack": (CAP_SIZES, 16, 16),
}
# Every mode of the specification (mode_e values).
SPEC_MODES = (qm.SHA2_MODES + qm.SHA3_MODES + qm.SHAKE_MODES + qm.CSHAKE_MODES +
              qm.KMAC_MODES)
# CAP_ALGS feature bits, all built.
ALGS_FEATURES = {"HMAC": 24, "DUAL_LANE": 25, "CHAIN": 26, "TREE": 27, "MULTI_PART": 28,
                 "KEY_STORE": 29}
# CAP_FEAT bits: name -> (bit, built).
FEAT_BITS = {"SLVERR": (0, True), "AXPROT": (1, True), "CFG_LOCK": (2, True),
             "ERR_CAUSE": (3, True), "COALESCE": (4, True), "PERF": (5, False),
             "RAS": (6, True), "KEY_CSR": (7, True), "KEY_PORT": (8, True)}


class HceCapRegsTest(HceBaseTest):
    """CAP_CONFIG, CAP_ALGS, CAP_SIZES and CAP_FEAT, field by field."""

    max_cycles = 50_000

    def _expect(self, what, got, exp):
        if got != exp:
            self.env.driver.errors.append(f"{self.get_type_name()}: {what}: {got:#x}, "
                                          f"expected {exp:#x}")

    async def body(self):
        env = self.env
        csr = env.csr
        spec = SPEC_CONFIGS[env.cfg.name]
        regs = {addr: await csr.read(addr) for addr in (CAP_CONFIG, CAP_ALGS, CAP_SIZES,
                                                        CAP_FEAT)}
        used = {addr: 0 for addr in regs}
        for name, (addr, lsb, width) in FIELDS.items():
            mask = (1 << width) - 1
            self._expect(f"{name}", (regs[addr] >> lsb) & mask, spec[name])
            used[addr] |= mask << lsb
        modes = 0
        for mode in SPEC_MODES:
            modes |= 1 << mode
        self._expect("CAP_ALGS.MODES", regs[CAP_ALGS] & 0xF_FFFF, modes)
        used[CAP_ALGS] |= 0xF_FFFF
        for name, bit in ALGS_FEATURES.items():
            self._expect(f"CAP_ALGS.{name}", (regs[CAP_ALGS] >> bit) & 1, 1)
            used[CAP_ALGS] |= 1 << bit
        for name, (bit, built) in FEAT_BITS.items():
            self._expect(f"CAP_FEAT.{name}", (regs[CAP_FEAT] >> bit) & 1, int(built))
            used[CAP_FEAT] |= 1 << bit
        # Bits outside every field read 0.
        for addr, mask in used.items():
            self._expect(f"reserved bits of 0x{addr:03x}", regs[addr] & ~mask & 0xFFFF_FFFF, 0)
        self.report(f"{self.get_type_name()} ({env.cfg.name}): CAP_CONFIG 0x{regs[CAP_CONFIG]:08x}"
                    f" CAP_ALGS 0x{regs[CAP_ALGS]:08x} CAP_SIZES 0x{regs[CAP_SIZES]:08x} "
                    f"CAP_FEAT 0x{regs[CAP_FEAT]:08x}")
