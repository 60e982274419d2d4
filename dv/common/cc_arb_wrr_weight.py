"""hce_arb_wrr: weights changed during a turn, under random requests and acks.

Rules checked (common-cell interface, "hce_arb_prio, hce_arb_rr, hce_arb_wrr"): everything
hce_arb_rr promises (one-hot or zero grant, a subset of the requests, gnt_idx_o and gnt_valid_o
consistent), and the weighted turns: the granted requester keeps the grant for up to weight_i
of its acks (0 counts as 1) while it keeps requesting, then priority moves past it in
round-robin order. weight_i is an input like any other and may change in any cycle; the
weight that counts is the one given with the ack, against the acks the holder already has in
its present turn, so a weight lowered to or below the acks already taken ends the turn at the
holder's next ack, and a raised weight lengthens the present turn. The bound checkers
(hce_arb_chk, hce_onehot_chk) run in the simulation and stop it on a failure.

Model: the pointer (the requester priority starts from), the holder of an open turn and its
ack count. An ack of the holder counts one, an ack of another requester makes it the holder
with a count of one; when the count reaches the weight given with that ack the pointer moves
just past it and the turn closes, else the pointer stays at the holder. The grant is the first
requester at or after the pointer. The pointer after reset is not specified: the model starts
with every pointer value possible. Expected grants come from this model only.

Stimulus: requests that rise and fall at random, random acks, and weight writes during turns:
the holder's weight lowered below, to and just above the acks it has used, raised, set to 0,
changed in the cycle of an ack, while the holder does not request and just after its turn
ended; other requesters' weights changed too. One phase repeats the queue case of two busy
requesters with a large weight lowered to 2 or 3 after 4 to 8 acks and raised again. The test
fails unless each kind of change happened. Seeded (cc_util.rng_for, the seed is printed);
watchdog: cocotb's timeout_time and a cycle budget.
"""

import os

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cc_util import param, rng_for, reset, start_clock

CYCLE_BUDGET = 40000  # cycles of the whole test; a longer run is a fault of the test


def pick(req, ptr, n):
    for k in range(n):
        i = (ptr + k) % n
        if (req >> i) & 1:
            return i
    return None


def step(state, g, weight, n):
    """Model state (ptr, holder, count) after an ack of requester g given with `weight`."""
    ptr, holder, count = state
    count = count + 1 if holder == g else 1
    if count >= max(weight, 1):
        return ((g + 1) % n, None, 0)
    return (g, g, count)


class Bench:
    def __init__(self, dut, n, ww, rng):
        self.dut = dut
        self.n = n
        self.ww = ww
        self.wmax = (1 << ww) - 1
        self.rng = rng
        self.weights = [0] * n
        self.states = set()
        self.errors = []
        self.cycles = 0
        self.last_ack = None     # requester of the last ack
        self.kinds = {k: 0 for k in ("lower_below", "lower_to", "lower_above", "raise",
                                     "to_zero", "with_ack", "holder_idle", "after_turn",
                                     "other")}

    def drive_weights(self):
        self.dut.weight_i.value = sum(w << (self.ww * i) for i, w in enumerate(self.weights))

    def turn(self):
        """(holder, count) of the open turn when the model knows it, else None."""
        if len(self.states) != 1:
            return None
        _, holder, count = next(iter(self.states))
        return None if holder is None else (holder, count)

    def write_weight(self, i, value, req, ack_planned):
        """Change requester i's weight to value (this cycle) and count the kind of change."""
        value = max(0, min(self.wmax, value))
        old = self.weights[i]
        if value == old:
            return
        self.weights[i] = value
        turn = self.turn()
        if turn is not None and turn[0] == i:
            count = turn[1]
            new_len, old_len = max(value, 1), max(old, 1)
            if new_len < count:
                self.kinds["lower_below"] += 1
            elif new_len == count:
                self.kinds["lower_to"] += 1
            elif new_len < old_len:
                self.kinds["lower_above"] += 1
            elif new_len > old_len:
                self.kinds["raise"] += 1
            if value == 0:
                self.kinds["to_zero"] += 1
            if ack_planned:
                self.kinds["with_ack"] += 1
            if not (req >> i) & 1:
                self.kinds["holder_idle"] += 1
        elif turn is None and len(self.states) == 1 and self.last_ack == i:
            self.kinds["after_turn"] += 1
        else:
            self.kinds["other"] += 1

    def holder_weight(self, count, old):
        """A new weight for the holder around the acks it has used."""
        choices = [0, 1, count - 1, count, count + 1, count + 2, old - 1, old + 1, self.wmax,
                   self.rng.randint(0, self.wmax)]
        return self.rng.choice(choices)

    async def cycle(self, req, p_ack, change=None):
        """One clock cycle: requests and weights driven after the falling edge, the grant
        checked against the model, an ack drawn; change(bench, req, ack) may write weights."""
        self.cycles += 1
        assert self.cycles <= CYCLE_BUDGET, f"cycle budget of {CYCLE_BUDGET} exceeded"
        dut, n = self.dut, self.n
        await FallingEdge(dut.clk_i)
        dut.req_i.value = req
        ack = req != 0 and self.rng.random() < p_ack
        if change is not None:
            change(self, req, ack)
        self.drive_weights()
        await Timer(1, unit="ns")
        gnt = int(dut.gnt_o.value)
        gv = int(dut.gnt_valid_o.value)
        gi = int(dut.gnt_idx_o.value)
        if gnt & (gnt - 1) or gnt & ~req:
            self.errors.append(f"cycle {self.cycles}: gnt_o {gnt:#x} for req {req:#x}")
        if gv != int(req != 0) or gv != int(gnt != 0):
            self.errors.append(f"cycle {self.cycles}: gnt_valid_o {gv}, req {req:#x}, "
                               f"gnt {gnt:#x}")
        if gnt and gnt != (1 << gi):
            self.errors.append(f"cycle {self.cycles}: gnt_idx_o {gi} for gnt_o {gnt:#x}")
        ack = ack and gv == 1
        dut.ack_i.value = int(ack)
        if gnt:
            g = gnt.bit_length() - 1
            ok = {s for s in self.states if pick(req, s[0], n) == g}
            if not ok:
                self.errors.append(f"cycle {self.cycles}: weights {self.weights} req {req:#x} "
                                   f"granted {g}, model grants "
                                   f"{sorted({pick(req, s[0], n) for s in self.states})} "
                                   f"from {sorted(self.states, key=str)}")
                ok = {(g, g, 0)}
            self.states = ok
            if ack:
                self.states = {step(s, g, self.weights[g], n) for s in self.states}
                self.last_ack = g
        return gnt, ack


def random_change(p_change):
    """A weight write with probability p_change a cycle: mostly the holder's, else any."""
    def change(bench, req, ack):
        if bench.rng.random() >= p_change:
            return
        turn = bench.turn()
        if turn is not None and bench.rng.random() < 0.75:
            i, count = turn
            value = bench.holder_weight(count, bench.weights[i])
        else:
            i = bench.rng.randrange(bench.n)
            value = bench.rng.randint(0, bench.wmax)
        bench.write_weight(i, value, req, ack)
    return change


async def phase_random(bench, cycles, p_on, p_off, p_ack, p_change):
    """Requests that rise with p_on and fall with p_off a cycle, random acks and writes."""
    req = 0
    change = random_change(p_change)
    for _ in range(cycles):
        for i in range(bench.n):
            bit = (req >> i) & 1
            if bench.rng.random() < (p_off if bit else p_on):
                req ^= 1 << i
        await bench.cycle(req, p_ack, change)


async def phase_queue_case(bench, rounds):
    """Requesters 0 and 1 busy, requester 0 with a large weight: after 4 to 8 of its acks (or
    fewer where the weight is small) its weight is lowered to 2 or 3 (or to at most the acks
    used), then raised again once requester 1 had its turn."""
    high = bench.wmax if bench.wmax < 200 else 200
    req = 0b11
    for _ in range(rounds):
        bench.weights[0] = high
        bench.weights[1] = bench.rng.randint(0, min(4, bench.wmax))
        # Wait for the start of requester 0's turn.
        for _ in range(4 * (bench.wmax + 2)):
            turn = bench.turn()
            if turn is not None and turn[0] == 0 and turn[1] == 1:
                break
            await bench.cycle(req, 0.8)
        acks = 1
        target = min(bench.rng.randint(4, 8), max(high - 1, 1))
        while acks < target:
            _, ack = await bench.cycle(req, 0.8)
            turn = bench.turn()
            if turn is None or turn[0] != 0:
                break
            acks = turn[1]
        low = bench.rng.choice([2, 3]) if bench.wmax >= 3 else bench.rng.randint(0, acks)

        def lower(b, r, a, low=low):
            b.write_weight(0, low, r, a)
        await bench.cycle(req, 0.8, lower)
        for _ in range(bench.rng.randint(3, 12)):
            await bench.cycle(req, 0.8)

        def lift(b, r, a):
            b.write_weight(0, high, r, a)
        await bench.cycle(req, 0.8, lift)
        for _ in range(bench.rng.randint(2, 10)):
            await bench.cycle(req, 0.8)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def arb_wrr_weight_change(dut):
    n = param(dut, "N")
    ww = param(dut, "WeightW", 8)
    # HCE_SEED reruns the test (dv/conftest.py); the generator is seeded from cocotb's seed
    # of this test, which follows from it.
    seed = os.environ.get("HCE_SEED", "1")
    rng = rng_for(dut)
    print(f"cc_arb_wrr_weight: HCE_SEED={seed} (test seed {cocotb.RANDOM_SEED}), N {n}, "
          f"WeightW {ww}", flush=True)
    await start_clock(dut.clk_i, dut.rst_ni)
    dut.req_i.value = 0
    dut.ack_i.value = 0
    bench = Bench(dut, n, ww, rng)
    bench.weights = [rng.randint(1, min(bench.wmax, 8)) for _ in range(n)]
    bench.drive_weights()
    await reset(dut, dut.clk_i, dut.rst_ni)
    bench.states = {(p, None, 0) for p in range(n)}
    await phase_queue_case(bench, 40)
    # Busy requesters, every ack taken: long turns, frequent writes.
    await phase_random(bench, 3000, 0.3, 0.02, 1.0, 0.1)
    # Random traffic and acks, writes now and then.
    await phase_random(bench, 3000, 0.2, 0.1, 0.6, 0.05)
    # Requests that drop often: writes while the holder does not request.
    await phase_random(bench, 3000, 0.3, 0.3, 0.5, 0.1)
    # Steady weights (no writes), then writes again.
    await phase_random(bench, 1500, 0.3, 0.05, 0.8, 0.0)
    await phase_random(bench, 3000, 0.5, 0.05, 0.9, 0.2)
    await FallingEdge(dut.clk_i)
    dut.ack_i.value = 0
    await RisingEdge(dut.clk_i)
    dut._log.info(f"{bench.cycles} cycles; weight changes: {bench.kinds}")
    print(f"cc_arb_wrr_weight: {bench.cycles} cycles, weight changes {bench.kinds}", flush=True)
    missing = [k for k, v in bench.kinds.items() if v == 0 and not (k == "lower_below" and
                                                                   bench.wmax < 2)]
    if missing:
        bench.errors.append(f"kinds of weight change never made: {missing}")
    for e in bench.errors[:20]:
        dut._log.error(e)
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"
