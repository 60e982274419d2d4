"""hce_secded_ram: read latency, single and double error injection, the failing address.

Rules checked (common-cell interface): rd_valid_o, rd_data_o, rd_corr_o and rd_uncorr_o come
exactly two cycles after rd_en_i and rd_valid_o only then; clean words read back unchanged with
no flag; a word written with inj_wr_i high and one bit set in inj_wmask_i reads back
corrected with rd_corr_o = 1, with two bits set it reads back with rd_uncorr_o = 1, and
inj_wdone_o pulses with exactly those writes; a read with inj_rd_i high decodes the word
with inj_rmask_i applied for that read only (inj_rdone_o pulses with it) and the stored
word stays right for the next read; err_addr_o gives
the address of the read that raised either flag; rewriting a word without injection clears
its error; back-to-back reads are answered in order one per cycle; with TwoPort = 1 a write and
a read of different addresses in one cycle both take effect (with TwoPort = 0 the two ports
are never used in one cycle, since the interface makes that an assertion failure).
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from cc_util import param, rng_for, reset, start_clock

READ_LATENCY = 2


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def secded_ram_inject(dut):
    depth = param(dut, "Depth")
    dw = param(dut, "DataWidth")
    two_port = param(dut, "TwoPort", 1)
    rng = rng_for(dut)
    await start_clock(dut.clk_i, dut.rst_ni)
    for sig in (dut.wr_en_i, dut.wr_addr_i, dut.wr_data_i, dut.rd_en_i, dut.rd_addr_i,
                dut.inj_wr_i, dut.inj_wmask_i, dut.inj_rd_i, dut.inj_rmask_i):
        sig.value = 0
    code_w = len(dut.inj_wmask_i)
    await reset(dut, dut.clk_i, dut.rst_ni)
    mem = {}          # address -> (data, error kind: None, "single", "double")
    pending = []      # reads issued: [cycles to go, address, data, error kind]
    errors = []
    stats = {"single": 0, "double": 0, "clean": 0}

    def mask_of(kind):
        """A codeword mask of one or two random bit positions (data or check bits)."""
        b0 = rng.randrange(code_w)
        if kind == "single":
            return 1 << b0
        b1 = rng.choice([b for b in range(code_w) if b != b0])
        return (1 << b0) | (1 << b1)

    async def cycle(wr=None, rd=None, inj=None, rd_inj=None):
        """Drive one cycle: optional write (addr, data), read addr, write injection kind,
        read injection kind."""
        await FallingEdge(dut.clk_i)
        dut.wr_en_i.value = int(wr is not None)
        dut.wr_addr_i.value = wr[0] if wr else 0
        dut.wr_data_i.value = wr[1] if wr else 0
        dut.rd_en_i.value = int(rd is not None)
        dut.rd_addr_i.value = rd if rd is not None else 0
        dut.inj_wr_i.value = int(inj is not None)
        dut.inj_wmask_i.value = mask_of(inj) if inj else 0
        dut.inj_rd_i.value = int(rd_inj is not None)
        dut.inj_rmask_i.value = mask_of(rd_inj) if rd_inj else 0
        await ReadOnly()
        if int(dut.inj_wdone_o.value) != int(inj is not None and wr is not None):
            errors.append(f"inj_wdone_o {int(dut.inj_wdone_o.value)} with write {wr} "
                          f"injection {inj}")
        if int(dut.inj_rdone_o.value) != int(rd_inj is not None and rd is not None):
            errors.append(f"inj_rdone_o {int(dut.inj_rdone_o.value)} with read {rd} "
                          f"injection {rd_inj}")
        # Outputs in this cycle answer the read issued READ_LATENCY cycles ago.
        due = [p for p in pending if p[0] == 0]
        valid = int(dut.rd_valid_o.value)
        if due:
            addr, exp_data, kind = due[0][1], due[0][2], due[0][3]
            if valid != 1:
                errors.append(f"no rd_valid_o {READ_LATENCY} cycles after a read of {addr}")
            else:
                data = int(dut.rd_data_o.value)
                corr = int(dut.rd_corr_o.value)
                unc = int(dut.rd_uncorr_o.value)
                exp_flags = {None: (0, 0), "single": (1, 0), "double": (0, 1)}[kind]
                if (corr, unc) != exp_flags:
                    errors.append(f"read of {addr} ({kind or 'clean'}): corr {corr} uncorr {unc}")
                if kind != "double" and data != exp_data:
                    errors.append(f"read of {addr} ({kind or 'clean'}): data {data:#x} != "
                                  f"{exp_data:#x}")
                if kind is not None:
                    err_addr = int(dut.err_addr_o.value)
                    if err_addr != addr:
                        errors.append(f"err_addr_o {err_addr} for an error read at {addr}")
                stats[kind or "clean"] += 1
        elif valid:
            errors.append("rd_valid_o without a read two cycles before")
        pending[:] = [[p[0] - 1] + p[1:] for p in pending if p[0] > 0]
        if rd is not None:
            # The word as stored when the read is issued (a later write does not change it);
            # a read injection adds its flips to this read only.
            kind = mem[rd][1]
            if rd_inj is not None:
                kind = "double" if (kind is not None or rd_inj == "double") else "single"
            pending.append([READ_LATENCY - 1, rd, mem[rd][0], kind])
        if wr is not None:
            mem[wr[0]] = (wr[1], inj)

    # Fill every address clean, read all back to back.
    for a in range(depth):
        await cycle(wr=(a, rng.getrandbits(dw)))
    for a in range(depth):
        await cycle(rd=a)
    # Injection: single and double errors on random addresses.
    kinds = {}
    for a in range(depth):
        kinds[a] = rng.choice([None, "single", "double"])
        await cycle(wr=(a, rng.getrandbits(dw)), inj=kinds[a])
    order = list(range(depth))
    rng.shuffle(order)
    for a in order:
        await cycle(rd=a)
    for _ in range(4):
        await cycle()
    # Reads with gaps and random order, writes mixed in (in separate cycles if one port).
    for _ in range(6 * depth):
        r = rng.random()
        wr = rd = inj = None
        if r < 0.4:
            wr = (rng.randrange(depth), rng.getrandbits(dw))
            inj = rng.choice([None, None, "single", "double"])
        if r > 0.3 or (two_port and r < 0.4):
            rd = rng.randrange(depth)
            while wr is not None and rd == wr[0]:
                rd = rng.randrange(depth)
        if not two_port and wr is not None and rd is not None:
            rd = None
        # A read of an address whose write is still in this cycle must see the new word
        # only from the next cycle on; reads here never target the written address.
        await cycle(wr=wr, rd=rd, inj=inj)
    for _ in range(4):
        await cycle()
    # Read injection: clean words read with one or two flips, then read clean again.
    for a in range(depth):
        await cycle(wr=(a, rng.getrandbits(dw)))
    for a in range(depth):
        await cycle(rd=a, rd_inj=rng.choice(["single", "double"]))
    for a in range(depth):
        await cycle(rd=a)
    for _ in range(4):
        await cycle()
    # Rewrite clean: errors go away.
    for a in range(depth):
        await cycle(wr=(a, rng.getrandbits(dw)))
    for a in range(depth):
        await cycle(rd=a)
    for _ in range(4):
        await cycle()
    await RisingEdge(dut.clk_i)
    dut._log.info(f"reads checked: {stats}")
    assert stats["single"] > 0 and stats["double"] > 0, "no injected error was read"
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
