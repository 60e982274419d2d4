"""CTRL.ABORT of a MAC job timed against the acceptance of the earlier job at its ring position,
at a slow eclk with the key store's acceptance crossing full.

Specification (key store microarchitecture, "Users" and "Acceptance crossing"): a MAC job's
retiring register takes the number of the first accepted completion with its job identity
(queue, sq_index) after the job's end and is freed by that record's done report; a ZEROIZE
waits in its drain for the user and retiring registers of its slot, so its done report comes
after the records of every job that held the key ("Operations", "As built"). The queue manager
hands a descriptor on only after the completion of the earlier job at its ring position has been
accepted; that acceptance crosses to eclk behind at most RecAccDepth + 1 = 9 words, read one per
eclk cycle after 4 to 5 cycles of FIFO latency. The section leaves one case open: a job aborted
in the few cycles after its key response, with eclk far below aclk and the crossing full behind
the earlier job's acceptance, can end before that acceptance is read; its retiring register
would then take the earlier job's number. The programming guide ("Abort"; "Completion record")
says the aborted job ends ST_ABORTED with out_bytes 0 and writes no output once no output beat
has started; the integration guide ("Clocks and resets") allows any ratio of the two clocks, and
with eclk below half of aclk records are accepted at about one per eclk cycle, those of jobs that
need no engine included.

Set-up: the group's clocks (eclk 16 times slower than aclk). Queue 0 (the race queue) has a
submission ring of two entries; the other queues (at most three) carry a flood of descriptors that
need no engine (OP_NOP and ST_BAD_OPCODE ones), read faster than one per eclk cycle, so the
acceptance crossing is full and records are accepted at the eclk rate whenever the race queue's
jobs complete. MAC jobs complete far below that rate (a hundred eclk cycles or more each), so
they cannot fill the crossing themselves. Each iteration (one per abort delay) puts three jobs on
queue 0, each written once SQ_HEAD shows the ring entry free:

1. E at ring position p: an OP_MAC job (KMAC128 or KMAC256, short message) on key slot B;
2. X at p + 1: OP_NOP;
3. J at p again (the job identity of E): an OP_MAC job (HMAC-SHA-256, KMAC128 or KMAC256) on
   key slot A, which no other job uses; its record's write response is held HOLD_J aclk cycles.
   J is fetched while E runs and is handed on only after E's completion has been accepted.

The window is taken from observable events: J's source read (its AR), which the dispatcher
issues with J's engine header once J is handed on, so after E's acceptance. The abort is written
that many aclk cycles after it: every FINE_STEP cycles through the first FINE_ECLK eclk cycles
(J's header crossing and its key request), then one delay per eclk cycle up to SWEEP_ECLK eclk
cycles, each at another aclk phase, which spans J's key response (at most 13 eclk cycles after
its request on an idle RAM port: key store microarchitecture, "Key use") and many eclk cycles
after it; then every aclk delay between the last one that found J without its key and the
first that found J holding it, so that the first is known to the aclk cycle. Slot A is
zeroized over the load port right after the abort's write response. Checks:

- every record names its own job: E, X and J each have one record with their queue, sq_index
  and tag (the completion scoreboard and the queue model also check every record's fields);
- E ends ST_OK with its MAC equal to the openssl command line's (KMAC, NIST SP 800-185 section
  4); the write response of its output came before J's source read;
- J ends ST_ABORTED with out_bytes 0 and nothing written into its output buffer; where the
  abort came before J reached an engine it runs after it and ends as the zeroization allows:
  ST_OK with its MAC equal to cryptography's (HMAC, FIPS 198-1) or openssl's (KMAC), or
  ST_KEY_ZEROIZED or ST_KEY_EMPTY with nothing written;
- the zeroization's done report comes after the record of J where J used the key: J ST_OK or
  ST_KEY_ZEROIZED, or J ST_ABORTED by an abort written SURE_ECLK eclk cycles or more after J's
  source read (by then J has its key response for certain). Slot A has no other user and no
  other key operation is in flight, so a zeroization reports within the load latency (about 30
  eclk cycles) unless it waits for J's retiring register, and then after J's record (held
  HOLD_J cycles): each delay is reported as J aborted as a key user (the report after J's
  record) or without its key (before it). An abort in the few cycles after the key response
  whose J had its retiring register freed by E's record would also report before J's record,
  and from outside it looks like an abort before the request: for those delays the key
  store's bound checker (hce_keys_chk: a retiring register freed only by the record of the job
  that filled it; no accepted completion naming a key user still in its engine) is the check;
- the flood held the crossing full: at least FULL_RECORDS records of the flood queues were
  written in the FULL_WINDOW_ECLK eclk cycles before J's source read;
- the sweep spans the key response: some delays end J without its key and some with it, and
  every delay MONOTONIC_ACLK cycles or more past the first with J a key user finds J a key user
  (J's request and response do not depend on when the abort comes; the margin is the phase of
  J's source read in its eclk cycle).

Every random choice comes from HCE_SEED (printed); the case runs under its cycle watchdog.
"""

import cocotb
from cocotb.triggers import Event, First

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_sw_driver import HceHang
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS, HceClockCycles, HceTbClock
from hce_tb_regs import HceRegs
from hce_test_base import SEED
from tc_key_slow_eclk import independent_mac

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
MAC_MODES = (qm.MODE_SHA256, qm.MODE_KMAC128, qm.MODE_KMAC256)
E_MODES = (qm.MODE_KMAC128, qm.MODE_KMAC256)   # three passes: a short wait for J's hand-on
DST_FILL = 0x5A            # hce_job_gen fills every output buffer with it
USED = (qm.ST_OK, qm.ST_KEY_ZEROIZED)
RACE_Q = 0
SQ_LOG2 = 1                # two ring entries: J reuses E's ring position two jobs later
CQ_LOG2 = 4
FLOOD_QUEUES = 3           # at most this many flood queues (every other queue at Secure-boot)
# Abort delays from J's source read: every FINE_STEP aclk cycles through the first FINE_ECLK eclk
# cycles, where J's key request goes out and is answered, then one per eclk cycle up to
# SWEEP_ECLK, each at an aclk phase that steps by PHASE_STEP (coprime to 16: every phase of the
# eclk cycle in turn), from a seeded start.
FINE_ECLK = 4
FINE_STEP = 4
SWEEP_ECLK = 18
PHASE_STEP = 7
# After J holds its key at one delay it holds it at every later one (its request and response do
# not depend on when the abort comes) but for the phase of J's source read in its eclk cycle:
# a delay this many aclk cycles past one with J a key user must find J a key user too.
MONOTONIC_ACLK = 32
HOLD_J = 1_200             # aclk cycles J's record write response is held
FULL_WINDOW_ECLK = 32      # the crossing-full check: flood records in this many eclk cycles
FULL_RECORDS = 24          # ... at least this many (the crossing passes one per eclk cycle)
# eclk cycles from J's source read (AR) after which J has its key response for certain: its
# header's crossing to eclk and the framing unit's request (under 12 eclk cycles at the
# architecture's latency table: 4.75 and 11.25 aclk cycles at 1.25 aclk per eclk), the key
# request's latency on an idle RAM port (13, key store microarchitecture, "Key use") and the
# abort's pulse crossing (3); the header leaves the dispatcher with the read command, before
# the AR.
SURE_ECLK = 28
POLL = 8                   # aclk cycles between SQ_HEAD reads
WAIT_CYCLES = 20_000       # bound of each wait for ring room or for J's source read


class HceKeyAbortAcceptTest(HceKeyTestBase):
    """CTRL.ABORT swept over the cycles after a MAC job's key response, crossing full."""

    max_cycles = 400_000

    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        self.ratio = ECLK_PERIOD_PS // ACLK_PERIOD_PS
        self.report(f"{name} ({cfg.name}): aclk {ACLK_PERIOD_PS} ps, eclk {ECLK_PERIOD_PS} ps, "
                    f"HCE_SEED={SEED} (rerun with it)")
        if self.ratio < 4:
            drv.errors.append(f"{name}: eclk is not well below half of aclk ({self.ratio} aclk "
                              f"cycles per eclk cycle): the group runs at the wrong clocks")
            return
        if env.wr.beat_visible:
            raise AssertionError(f"{name}: the record holds need whole bursts (beat_visible)")
        self.start_keys()
        env.set_latency(read=(0, 4), write=(0, 4), write_resp=(0, 4))
        await drv.init_global()
        await drv.setup_queue(RACE_Q, sq_log2=SQ_LOG2, cq_log2=CQ_LOG2)
        self.flood_qs = [q for q in range(cfg.num_queues) if q != RACE_Q][:FLOOD_QUEUES]
        for q in self.flood_qs:
            await drv.setup_queue(q, sq_log2=6, cq_log2=6)
        self.slot_a, self.slot_b = rng.sample(range(cfg.num_keys), 2)
        self.expect("load of slot B", await self.load(self.slot_b, self.random_key(
            rng.randint(16, 64)), ALL_MODES), km.KEY_REF_NONE)
        self.key_b = env.model.keys[self.slot_b][0]
        self._hooks()
        counts = {"ran": 0, "no_key": 0, "user": 0, "race": 0}
        self.flood_b = []
        phase = rng.randrange(self.ratio)
        delays = list(range(0, FINE_ECLK * self.ratio, FINE_STEP))
        for k in range(FINE_ECLK, SWEEP_ECLK):
            delays.append(k * self.ratio + (phase + k * PHASE_STEP) % self.ratio)
        kinds = {}
        for delay in delays:
            kinds[delay] = await self._iteration(delay)
        # The first delay with J a key user, to the aclk cycle: the delays between it and the
        # last one before it without the key.
        users = [d for d, kind in kinds.items() if kind == "user"]
        if users:
            first = min(users)
            before = [d for d in kinds if d < first]
            for delay in range(max(before) + 1 if before else 0, first):
                kinds[delay] = await self._iteration(delay)
        for kind in kinds.values():
            counts[kind] += 1
        users = sorted(d for d, kind in kinds.items() if kind == "user")
        late = [d for d, kind in kinds.items()
                if kind != "user" and users and d >= users[0] + MONOTONIC_ACLK]
        if late:
            drv.errors.append(f"{name}: J was not seen to hold its key at delays {sorted(late)} "
                              f"aclk cycles, {MONOTONIC_ACLK} or more past the first delay with "
                              f"J a key user ({users[0]})")
        if not users or not (counts["ran"] + counts["no_key"]):
            drv.errors.append(f"{name}: the sweep did not span J's key response ({counts}): "
                              f"some delays must end J without its key, some with it")
        await drv.check_and_clear_irqs()
        self.report(f"{name} ({cfg.name}): {len(kinds)} abort delays, the first with J a key "
                    f"user {users[0] if users else None} aclk cycles after J's source read: "
                    f"{counts['ran']} with J run after the abort, {counts['no_key']} with J "
                    f"aborted before its key, {counts['user']} with J aborted as a key user, "
                    f"{counts['race']} with J sure to hold its key and the zeroization reported "
                    f"before J's record; "
                    f"{env.cpl_sb.summary()}")

    # ---- observation hooks ----------------------------------------------------------------
    def _hooks(self):
        env = self.env
        ring = env.driver.rings[RACE_Q]
        self.rec_b = {}            # tag -> aclk cycle of the race queue record's write response
        self.rec_holds = {}        # tag -> aclk cycles its record's write response is held
        self.flood_b = []          # aclk cycles of the flood queues' record write responses
        self.out_watch = None      # [dst_addr, length, bytes seen, Event, cycle] of E's output
        self.ar_watch = None       # [src_addr, length, cycle] of J's source read
        flood_rings = [env.driver.rings[q] for q in self.flood_qs]

        def on_b(addr, length, cycle):
            if ring.cq_base <= addr < ring.cq_end:
                base = ring.cq_base + (addr - ring.cq_base) // qm.CPL_BYTES * qm.CPL_BYTES
                rec = qm.HceCompletion.unpack(env.mem.read(base, qm.CPL_BYTES))
                self.rec_b[rec.tag] = cycle
                return
            for fring in flood_rings:
                if fring.cq_base <= addr < fring.cq_end:
                    # A record may be written in more than one burst: counted by its slot.
                    self.flood_b.append((cycle, addr // qm.CPL_BYTES))
                    return
            watch = self.out_watch
            if watch is not None and addr < watch[0] + watch[1] and addr + length > watch[0]:
                watch[2] += min(addr + length, watch[0] + watch[1]) - max(addr, watch[0])
                if watch[2] >= watch[1] and watch[4] is None:
                    watch[4] = cycle
                    watch[3].set()

        def on_ar(addr, length, cycle):
            watch = self.ar_watch
            if watch is not None and watch[2] is None and addr < watch[0] + watch[1] and \
                    addr + length > watch[0]:
                watch[2] = cycle
                watch[3].set()

        orig_held = env.wr._held_cycles

        def held(b):
            # A record's write response is held by its tag, read from the burst's data.
            extra = orig_held(b)
            if ring.cq_base <= b["addr"] < ring.cq_end:
                base = ring.cq_base + (b["addr"] - ring.cq_base) // qm.CPL_BYTES * qm.CPL_BYTES
                rec = bytearray(qm.CPL_BYTES)
                for addr, data in b["ops"]:
                    for i, byte in enumerate(data):
                        if 0 <= addr + i - base < qm.CPL_BYTES:
                            rec[addr + i - base] = byte
                extra = max(extra, self.rec_holds.get(rec[0] | rec[1] << 8, 0))
            return extra

        env.wr._held_cycles = held
        env.wr.listeners.insert(0, on_b)
        env.rd.ar_listeners.append(on_ar)

    # ---- one abort delay ------------------------------------------------------------------
    async def _iteration(self, delay):
        env = self.env
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        where = f"{name}: abort {delay} aclk cycles after J's source read"
        key_a = self.random_key(rng.randint(16, 64))
        self.expect(f"{where}: load of slot A", await self.load(self.slot_a, key_a, ALL_MODES),
                    km.KEY_REF_NONE)
        e_desc = self.mac_desc(rng.choice(E_MODES), self.slot_b, rng.randint(0, 48),
                               rng.choice([0, 32]))
        x_desc = qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=env.gen.tag())
        j_mode = rng.choice(MAC_MODES)
        j_desc = self.mac_desc(j_mode, self.slot_a, rng.randint(1, 200),
                               rng.choice([0, 32, 64] if j_mode in qm.KMAC_MODES else [0, 32]))
        e_len = e_desc.out_len or qm.DIGEST_BYTES[e_desc.mode]
        j_len = j_desc.out_len or qm.DIGEST_BYTES[j_desc.mode]
        self.rec_holds = {j_desc.tag: HOLD_J}
        self.flood_b = []
        self.out_watch = [e_desc.dst_addr, e_len, 0, Event(), None]
        self.ar_watch = [j_desc.src_addr, j_desc.src_len, None, Event()]
        stop = {"flood": False}
        flood = [cocotb.start_soon(self._flood(q, stop)) for q in self.flood_qs]
        e_exp = await self._write_by_head(e_desc)
        x_exp = await self._write_by_head(x_desc)
        j_exp = await self._write_by_head(j_desc)
        if e_exp.sq_index != j_exp.sq_index:
            raise AssertionError(f"{where}: J at ring position {j_exp.sq_index}, E at "
                                 f"{e_exp.sq_index}")
        # J runs in an engine if the abort reaches it there, else after it, against the
        # zeroization: every outcome the specification allows for it is named.
        j_exp.may_abort = True
        j_exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
        # J's source read: J has been handed on (the dispatcher issues its engine header with
        # its read commands), so E's completion has been accepted.
        ar_watch = self.ar_watch
        await First(ar_watch[3].wait(), HceClockCycles(env.clk, WAIT_CYCLES))
        if ar_watch[2] is None:
            stop["flood"] = True
            raise HceHang(f"{where}: J's source read not seen within {WAIT_CYCLES} aclk cycles; "
                          f"outstanding: {drv.outstanding_text()}")
        ar = ar_watch[2]
        b_e = self.out_watch[4]
        window = FULL_WINDOW_ECLK * self.ratio
        full = len({a for c, a in self.flood_b if ar - window < c <= ar})
        if delay:
            await HceClockCycles(env.clk, delay)
        abort_at = HceTbClock.cycle()
        await env.csr.write(HceRegs.CTRL, HceRegs.CTRL_ENABLE | HceRegs.CTRL_ABORT)
        issued = HceTbClock.cycle()
        stop["flood"] = True
        reason = await self.zeroize(self.slot_a)
        done = HceTbClock.cycle()
        self.expect(f"{where}: zeroization of slot A", reason, km.KEY_REF_NONE)
        for task in flood:
            await task
        await drv.wait_all(max_idle=WAIT_CYCLES)
        return self._judge(where, locals())

    def _judge(self, where, v):
        env = self.env
        drv = env.driver
        e_desc, x_desc, j_desc = v["e_desc"], v["x_desc"], v["j_desc"]
        recs = {}
        for cyc, q, rec in drv.records:
            if q == RACE_Q and rec.tag in (e_desc.tag, x_desc.tag, j_desc.tag):
                recs.setdefault(rec.tag, []).append(rec)
        for desc, what, exp in ((e_desc, "E", v["e_exp"]), (x_desc, "X", v["x_exp"]),
                                (j_desc, "J", v["j_exp"])):
            got = recs.get(desc.tag, [])
            if len(got) != 1 or got[0].queue != RACE_Q or got[0].sq_index != exp.sq_index:
                drv.errors.append(f"{where}: {what} (q={RACE_Q} sq_index={exp.sq_index} "
                                  f"tag=0x{desc.tag:04x}): records "
                                  f"{[r.describe() for r in got]}, expected one naming it")
                return "ran"
        e_rec, j_rec = recs[e_desc.tag][0], recs[j_desc.tag][0]
        if e_rec.status != qm.ST_OK:
            drv.errors.append(f"{where}: E {e_rec.describe()}: expected ST_OK (its output's "
                              f"write response came before the abort)")
        else:
            self._check_mac(where, "E", e_desc, self.key_b)
        j_len = v["j_len"]
        if j_rec.status == qm.ST_OK:
            self._check_mac(where, "J", j_desc, v["key_a"])
        elif env.mem.read(j_desc.dst_addr, j_len) != bytes([DST_FILL]) * j_len:
            drv.errors.append(f"{where}: J {j_rec.describe()}: its output buffer was written")
        if j_rec.status != qm.ST_ABORTED and j_rec.status not in USED + (qm.ST_KEY_EMPTY,):
            drv.errors.append(f"{where}: J {j_rec.describe()}: not a status the abort or the "
                              f"zeroization allows")
        e_b, j_b = self.rec_b.get(e_desc.tag), self.rec_b.get(j_desc.tag)
        done, ar = v["done"], v["ar"]
        rel = (lambda c: "-" if c is None else str(c - ar))
        line = (f"delay {v['delay']} aclk: J {qm.STATUS_NAMES.get(j_rec.status)} "
                f"({qm.MODE_NAMES[j_desc.mode]}), aclk cycles from J's source AR: E's output "
                f"response {rel(v['b_e'])}, abort write {v['abort_at'] - ar}..{v['issued'] - ar},"
                f" zeroize done {done - ar}, E's record {rel(e_b)}, J's record {rel(j_b)}; "
                f"{v['full']} flood records in the {FULL_WINDOW_ECLK} eclk cycles before")
        if v["full"] < FULL_RECORDS:
            drv.errors.append(f"{where}: only {v['full']} flood records in the "
                              f"{FULL_WINDOW_ECLK} eclk cycles before E's output response "
                              f"(at least {FULL_RECORDS}): the acceptance crossing was not "
                              f"shown full")
        if v["b_e"] is None or v["b_e"] > ar:
            drv.errors.append(f"{where}: J's source read came before the write response of E's "
                              f"output: J was handed on before E completed: {line}")
        kind = "ran"
        if j_rec.status in USED:
            if j_b is None or done <= j_b:
                drv.errors.append(f"{where}: J used the key ({qm.STATUS_NAMES.get(j_rec.status)})"
                                  f" and the zeroization reported before its record: {line}")
        elif j_rec.status == qm.ST_ABORTED:
            sure = v["issued"] >= ar + SURE_ECLK * self.ratio
            if j_b is not None and done > j_b:
                kind = "user"
            elif sure:
                kind = "race"
                drv.errors.append(f"{where}: J was aborted {SURE_ECLK} eclk cycles or more "
                                  f"after its source read, with its key response, and the "
                                  f"zeroization of slot A reported before J's record (no other "
                                  f"user of slot A): {line}")
            else:
                kind = "no_key"
        self.report(f"{self.get_type_name()}: {kind}: {line}")
        self.rec_holds = {}
        return kind

    def _check_mac(self, where, what, desc, key):
        mem = self.env.mem
        msg = mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
        s_str = mem.read(desc.cust_addr, desc.s_len) \
            if desc.mode in qm.KMAC_MODES and desc.s_len else b""
        want = independent_mac(desc.mode, key, msg, desc.out_len, s_str)
        got = mem.read(desc.dst_addr, len(want))
        if got != want:
            self.env.driver.errors.append(f"{where}: {what} MAC {got.hex()}, "
                                          f"cryptography/openssl give {want.hex()}")

    # ---- submission -----------------------------------------------------------------------
    async def _write_by_head(self, desc):
        """Write desc at the race queue's tail once SQ_HEAD shows the ring entry free (every
        descriptor before it handed on; the earlier job at that position may still have no
        record: the queue model's `reuse`), then ring the doorbell."""
        env = self.env
        st = env.model.queues[RACE_Q]
        start = HceTbClock.cycle()
        while await env.csr.qread(RACE_Q, HceRegs.SQ_HEAD) != st.sq_tail:
            if HceTbClock.cycle() - start > WAIT_CYCLES:
                raise HceHang(f"{self.get_type_name()}: q={RACE_Q}: SQ_HEAD did not reach "
                              f"{st.sq_tail} within {WAIT_CYCLES} aclk cycles; outstanding: "
                              f"{env.driver.outstanding_text()}")
            await HceClockCycles(env.clk, POLL)
        exp = env.driver.write_descriptor(RACE_Q, desc, reuse=True)
        await env.driver.doorbell(RACE_Q)
        return exp

    async def _flood(self, q, stop):
        """Descriptors that need no engine on queue q until stop["flood"]."""
        env = self.env
        while not stop["flood"]:
            descs = []
            for _ in range(env.rng.randint(16, 48)):
                desc = qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=env.gen.tag())
                if env.rng.random() < 0.2:
                    desc.opcode = 0x0F       # not defined: ST_BAD_OPCODE
                descs.append(desc)
            await env.driver.submit(q, descs, max_idle=WAIT_CYCLES)
