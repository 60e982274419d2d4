"""Synthesized netlist: one 64-byte SHA-256 job on queue 0, end to end.

The software driver programs the block and queue 0's rings over AXI4-Lite (programming guide),
writes one OP_HASH SHA-256 descriptor of a random 64-byte message with FLAG_IRQ into the
submission ring in the AXI4 memory model and rings the doorbell. The block fetches the
descriptor, reads the message, writes the digest and the completion record; the digest
scoreboard checks the 32 output bytes against hashlib, the completion scoreboard the record
against the queue model, and the driver the queue interrupt and IRQ_STATUS. The message is the
whole of one SHA-256 block, so padding adds a second block (FIPS 180-4 section 5.1.1).
Control outputs stay known through the job (the check of HceNetlistResetTest).

This test runs in a simulation of its own, in which every flop without a reset (DFFHQ cells)
first gets a random 0 or 1 (seeded from HCE_SEED), as a powered-up chip's flops hold a value
and as the Verilator simulations' --x-initial unique gives one. From Icarus's all-X start the
netlist's own structure turns such a register's X into an X of the value loaded over it (the
logic reads the register on several paths that cancel for a 0 or 1 but not for an X), so the
job would read from an address with X bits; the reset check, which needs no such help, is
HceNetlistResetTest. The value is deposited on the flop's output net, which holds it until the
flop's next load. Flops that drive a bit of a port that other cells drive too keep their X.
RAM macro words stay X. HCE_NETLIST names the netlist (dv/netlist/run_netlist.py sets it).
"""

import os
import random
import re

import hce_queue_model as qm
from tc_netlist_reset import HceNetlistResetTest

MSG_BYTES = 64
# A flop without reset and the net on its Q pin, as the flow writes them (one pin per line).
FLOP_RE = re.compile(r"^\s+DFFHQ\w*_ASAP7_75t_R\s")
Q_RE = re.compile(r"^\s+\.Q\((.+)\),?$")
PORT_BIT_RE = re.compile(r"^(\w+)\[(\d+)\]$")


class HceNetlistSha256Test(HceNetlistResetTest):
    """A 64-byte SHA-256 job through the descriptor ring and memory."""

    max_cycles = 6_000

    async def run_phase(self):
        self._randomize_flops()
        await super().run_phase()

    def _randomize_flops(self):
        """Give every flop without a reset a random value (see the module description)."""
        dut = self.env.dut
        rng = random.Random(int(os.environ.get("HCE_SEED", "1")))
        nets, port_bits = [], {}
        in_flop = False
        with open(os.environ["HCE_NETLIST"]) as netlist:
            for line in netlist:
                if FLOP_RE.match(line):
                    in_flop = True
                elif in_flop and (m := Q_RE.match(line)):
                    in_flop = False
                    net = m.group(1).strip()
                    bit = PORT_BIT_RE.match(net)
                    if bit:
                        port_bits.setdefault(bit.group(1), set()).add(int(bit.group(2)))
                    else:
                        nets.append(net)
        # One pass over the top level's objects: a lookup by name searches the whole scope.
        handles = {h._name: h for h in dut}
        for net in nets:
            handles[net[1:].strip() if net.startswith("\\") else net].value = rng.getrandbits(1)
        whole = [p for p, bits in port_bits.items() if len(bits) == len(getattr(dut, p))]
        for port in whole:
            getattr(dut, port).value = rng.getrandbits(len(getattr(dut, port)))
        self.report(f"{self.get_type_name()}: {len(nets) + sum(len(port_bits[p]) for p in whole)}"
                    f" flops without reset given random values, "
                    f"{sum(len(b) for p, b in port_bits.items() if p not in whole)} left X")

    async def body(self):
        env = self.env
        await self.setup_queues([0])
        desc = env.gen.hash_job(qm.MODE_SHA256, MSG_BYTES, flags=1 << qm.FLAG_IRQ)
        await env.driver.submit(0, [desc])
        await env.driver.wait_all(max_idle=4_000)
        await env.driver.check_and_clear_irqs()
        if env.digest_sb.checked != 1:
            self.failures.append(f"{self.get_type_name()}: {env.digest_sb.checked} digests "
                                 f"checked, expected 1")
        self.report(f"{self.get_type_name()}: {env.cpl_sb.summary()}, "
                    f"{env.digest_sb.checked} digest checked against hashlib")
