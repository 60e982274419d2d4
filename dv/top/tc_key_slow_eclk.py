"""Key store at a slow eclk: records that need no engine at a rate above eclk's, MAC jobs on two
key slots, and zeroizations racing queued MAC jobs.

The integration guide allows any ratio of the two clocks ("Clocks and resets"); this group runs
eclk 16 times slower than aclk (dv/top/hce_tb_clock.py, GROUP_CLOCKS). Records that need no
engine (OP_NOP and descriptors that fail a dispatcher check: programming guide, "Descriptor
checks") complete at the pace of the descriptor reads, one per 4 aclk cycles of read data at
Datacenter-RoT's 128-bit bus and one per 8 at Secure-boot's 64-bit bus, so at this ratio several
are accepted in each eclk cycle; the key store still takes every accepted completion in order to
retire its users (key store microarchitecture, "Users"). The case reports the highest number of
records written to the rings in a window of 16 eclk cycles.

Each round loads slots 0 and 1 (alternately over the load port and the CSR path) with random
keys of 4 to 64 bytes, gives half the queues (one at Secure-boot: the flood queues) long runs of
such records and the others runs mixed with OP_MAC jobs (HMAC-SHA-256, KMAC128, KMAC256; short
messages) on slot 0 or 1, and zeroizes the round's victim slot over the load port at the AW of
the output of its 1st to 4th MAC job (seeded): that job has passed its release point (key store
microarchitecture, "Zeroization") and must end ST_OK with its whole, correct MAC. More runs, with
a MAC job on the victim on every queue, follow the zeroization's done report. Checks:
- every completion record against the queue model (the completion scoreboard), every ST_OK MAC
  against cryptography (HMAC, FIPS 198-1) or the openssl command line (KMAC, NIST SP 800-185
  section 4), as well as the digest scoreboard's (the standard library's hmac, pycryptodome);
- a MAC job on the victim written before the done report ends ST_OK with its correct MAC or
  ST_KEY_ZEROIZED or ST_KEY_EMPTY with out_bytes 0 and nothing written into its output buffer;
  one that used the key (ST_OK or ST_KEY_ZEROIZED) has its record written before key_done_o
  (a zeroization waits for the slot's users to drain: key store microarchitecture,
  "Operations", "Zeroization");
- a MAC job on the victim written after the done report (one per queue and round) ends
  ST_KEY_EMPTY and writes nothing (programming guide, "Keys and MAC jobs");
- every zeroization and load gets its done report, KEY_SLOT_VALID follows them, and every
  descriptor gets its record (the cycle watchdog and the driver's idle limit: no hang).
"""

import subprocess

import cocotb
from cocotb.triggers import Event, First
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives import hmac as crypto_hmac

import hce_key_model as km
import hce_queue_model as qm
from hce_key_test_base import HceKeyTestBase
from hce_tb_clock import ACLK_PERIOD_PS, ECLK_PERIOD_PS, HceClockCycles, HceTbClock
from hce_test_base import SEED

ALL_MODES = km.policy_word(qm.SHA2_MODES, qm.KMAC_MODES)
MAC_MODES = (qm.MODE_SHA256, qm.MODE_KMAC128, qm.MODE_KMAC256)
DST_FILL = 0x5A  # hce_job_gen fills every output buffer with it
USED = (qm.ST_OK, qm.ST_KEY_ZEROIZED)
# Window of the record rate measurement, in eclk cycles.
RATE_WINDOW_ECLK = 16


def independent_mac(mode, key, msg, out_len, s_str):
    """The MAC from cryptography (HMAC-SHA-256) or the openssl command line (KMAC): neither the
    queue model nor the digest scoreboard's libraries. KMAC's N is "KMAC", its L 8 x out_len."""
    if mode == qm.MODE_SHA256:
        mac = crypto_hmac.HMAC(key, hashes.SHA256())
        mac.update(msg)
        return mac.finalize()[:out_len or 32]
    size = out_len or qm.DIGEST_BYTES[mode]
    cmd = ["openssl", "mac", "-macopt", f"hexkey:{key.hex()}", "-macopt", f"size:{size}"]
    if s_str:
        cmd += ["-macopt", f"hexcustom:{s_str.hex()}"]
    cmd.append("KMAC128" if mode == qm.MODE_KMAC128 else "KMAC256")
    out = subprocess.run(cmd, input=msg, capture_output=True, check=True)
    return bytes.fromhex(out.stdout.decode().strip())


class HceKeySlowEclkTest(HceKeyTestBase):
    """Records that need no engine faster than eclk, MAC jobs and zeroization races."""

    max_cycles = 500_000
    rounds = 3
    # Share of MAC jobs in the runs of the mixed queues: about 10 MAC jobs per core and round
    # (each of 1,500 to 6,000 aclk cycles at this eclk), so that the case ends within the
    # simulation budget of its configuration with a margin.
    mixed_mac = {"secure_boot": 0.35, "datacenter_rot": 0.15}

    # ---- descriptors ------------------------------------------------------------------------
    def no_engine_desc(self):
        """OP_NOP, or a descriptor that fails one of the dispatcher's checks 3 to 8."""
        env = self.env
        rng = env.rng
        kind = rng.randrange(8)
        if kind < 3:
            return qm.HceDescriptor(opcode=qm.OP_NOP, mode=0, tag=env.gen.tag())
        desc = env.gen.hash_job(qm.MODE_SHA256, rng.randint(0, 64))
        if kind == 3:
            desc.opcode = 0x0F                       # not defined: ST_BAD_OPCODE
        elif kind == 4:
            desc.mode = qm.MODE_KMAC128              # OP_HASH with a KMAC mode: ST_BAD_MODE
        elif kind == 5:
            desc.flags = 0x40                        # a reserved flag bit: ST_BAD_FIELD
        elif kind == 6:
            desc.opcode = qm.OP_MAC                  # a slot not present: ST_BAD_FIELD
            desc.key_slot = env.cfg.num_keys + rng.randrange(16 - env.cfg.num_keys + 1)
        else:
            desc.out_len = 33                        # above SHA-256's digest: ST_BAD_LENGTH
        return desc

    def mac_job(self, slot):
        rng = self.env.rng
        mode = rng.choice(MAC_MODES)
        out_len = 0
        if mode != qm.MODE_SHA256:
            out_len = rng.choice([0, 1, 16, 32, 64, rng.randint(1, 64)])
        elif rng.random() < 0.3:
            out_len = rng.randint(1, 32)
        return self.mac_desc(mode, slot, rng.choice([0, 1, 55, 64, rng.randint(0, 200)]),
                             out_len)

    def run_list(self, length, p_mac, slots):
        rng = self.env.rng
        return [self.mac_job(rng.choice(slots)) if rng.random() < p_mac
                else self.no_engine_desc() for _ in range(length)]

    # ---- the test ---------------------------------------------------------------------------
    async def body(self):
        env = self.env
        cfg = env.cfg
        rng = env.rng
        drv = env.driver
        name = self.get_type_name()
        ratio = ECLK_PERIOD_PS / ACLK_PERIOD_PS
        self.report(f"{name} ({cfg.name}): aclk {ACLK_PERIOD_PS} ps, eclk {ECLK_PERIOD_PS} ps "
                    f"({ratio:g} aclk cycles per eclk cycle), HCE_SEED={SEED} (rerun with it)")
        if ratio < 4:
            drv.errors.append(f"{name}: eclk is not well below half of aclk ({ratio:g} aclk "
                              f"cycles per eclk cycle): the group runs at the wrong clocks")
        self.start_keys()
        env.set_latency(read=(0, 4), write=(0, 4), write_resp=(0, 4))
        await self.setup_queues(sq_log2=6, cq_log2=6)
        slots = [0, 1]
        keys = {}              # slot -> key loaded now
        macs = {}              # (q, sq_index, tag) -> [exp, key at submission]
        closing = {}           # slot -> the zeroization's set of raced jobs, while in flight
        written = {}           # (q, completion slot) -> aclk cycle of the record's write
        rec_cycle = {}         # (q, sq_index, tag) -> (status, aclk cycle of its record write)
        counts = {"mac_ok": 0, "checked": 0, "raced": 0, "late_users": 0, "no_engine": 0}
        by_status = {}
        rate = {"window": [], "peak": 0}
        window_aclk = RATE_WINDOW_ECLK * ECLK_PERIOD_PS // ACLK_PERIOD_PS
        model_predict = env.model.predict

        def predict(q, index, desc):
            exp = model_predict(q, index, desc)
            if desc.opcode == qm.OP_MAC and desc.key_slot in slots:
                key = keys.get(desc.key_slot)
                macs[(q, index, desc.tag)] = [exp, key]
                raced = closing.get(desc.key_slot)
                if raced is not None:
                    # Written while the zeroization is in flight: it may find the slot
                    # closing or empty (or, with its request before the take, the key).
                    exp.alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
                    raced.add((q, index, desc.tag))
            return exp

        env.model.predict = predict

        def on_write(addr, length, cycle):
            for q, ring in drv.rings.items():
                if ring.cq_base <= addr < ring.cq_end:
                    written[(q, (addr - ring.cq_base) // qm.CPL_BYTES)] = cycle
                    win = rate["window"]
                    win.append(cycle)
                    while win and win[0] <= cycle - window_aclk:
                        win.pop(0)
                    rate["peak"] = max(rate["peak"], len(win))

        def on_record(q, rec, cycle):
            by_status[rec.status] = by_status.get(rec.status, 0) + 1
            ring = drv.rings[q]
            slot = (ring.consumed - 1) % ring.cq_size
            job = (q, rec.sq_index, rec.tag)
            entry = macs.pop(job, None)
            if entry is None:
                counts["no_engine"] += 1
                return
            exp, key = entry
            desc = exp.desc
            rec_cycle[job] = (rec.status, written.get((q, slot), cycle))
            where = f"{name}: q={q} sq_index={rec.sq_index} {desc.describe()}"
            length = desc.out_len or qm.DIGEST_BYTES[desc.mode]
            if rec.status != qm.ST_OK:
                if env.mem.read(desc.dst_addr, length) != bytes([DST_FILL]) * length:
                    drv.errors.append(f"{where}: status {qm.STATUS_NAMES.get(rec.status)} but "
                                      f"its output buffer was written")
                return
            counts["mac_ok"] += 1
            if key is None:
                return      # the scoreboard reports an ST_OK that the model did not expect
            msg = env.mem.read(desc.src_addr, desc.src_len) if desc.src_len else b""
            s_str = env.mem.read(desc.cust_addr, desc.s_len) \
                if desc.mode in qm.KMAC_MODES and desc.s_len else b""
            want = independent_mac(desc.mode, key, msg, desc.out_len, s_str)
            got = env.mem.read(desc.dst_addr, len(want))
            counts["checked"] += 1
            if got != want:
                drv.errors.append(f"{where}: MAC {got.hex()}, cryptography/openssl give "
                                  f"{want.hex()}")

        env.wr.listeners.insert(0, on_write)
        drv.record_listeners.append(on_record)
        queues = list(range(cfg.num_queues))
        for rnd in range(self.rounds):
            # ---- load both slots (nothing in flight) ----
            for slot in slots:
                key = self.random_key(rng.randint(4, 64))
                self.expect(f"round {rnd} load of slot {slot}",
                            await self.load(slot, key, ALL_MODES, via_csr=bool(rnd & 1)), 0)
                keys[slot] = key
            self.expect(f"round {rnd} KEY_SLOT_VALID after the loads",
                        await env.csr.read(km.KEY_SLOT_VALID), 0b11)
            victim = slots[rnd % 2]
            flood = set(rng.sample(queues, max(1, len(queues) // 2)))
            lists = {q: self.run_list(rng.randint(90, 150) if q in flood else
                                      rng.randint(24, 40),
                                      0.03 if q in flood else self.mixed_mac[cfg.name], slots)
                     for q in queues}
            # A MAC job on the victim in a mixed queue, so that there is an output to trigger on.
            mixed = [q for q in queues if q not in flood] or queues
            lists[rng.choice(mixed)].insert(rng.randint(0, 8), self.mac_job(victim))
            victims = sum(d.opcode == qm.OP_MAC and d.key_slot == victim
                          for descs in lists.values() for d in descs)
            skip = rng.randint(0, min(3, victims - 1))
            trigger = {"job": None, "event": Event()}

            def on_aw(addr, beats, cycle, victim=victim, trigger=trigger):
                if trigger["job"] is not None:
                    return
                end = addr + beats * cfg.axi_bytes
                for job, (exp, _) in macs.items():
                    desc = exp.desc
                    if desc.key_slot == victim and addr < desc.dst_addr + \
                            (desc.out_len or qm.DIGEST_BYTES[desc.mode]) and \
                            end > desc.dst_addr:
                        trigger["skip"] = trigger.get("skip", skip) - 1
                        if trigger["skip"] < 0:
                            trigger["job"] = job
                            trigger["event"].set()
                        return

            env.wr.aw_listeners.append(on_aw)
            tasks = [cocotb.start_soon(self.submitter(q, lists[q])) for q in queues]
            drained = cocotb.start_soon(self.drain(tasks))
            await First(trigger["event"].wait(), drained)
            env.wr.aw_listeners.remove(on_aw)
            if trigger["job"] is None:
                drv.errors.append(f"{name}: round {rnd}: every job ended and no output write "
                                  f"of a MAC job on slot {victim} was seen")
                trigger["job"] = (None, None, None)
            # ---- the zeroization: every MAC job on the victim without a record is raced ----
            raced = {job for job, (exp, _) in macs.items() if exp.desc.key_slot == victim}
            for job in raced:
                if job != trigger["job"]:
                    macs[job][0].alt_status = (qm.ST_KEY_ZEROIZED, qm.ST_KEY_EMPTY)
            closing[victim] = raced
            sent = HceTbClock.cycle()
            reason = await self.zeroize(victim)
            done = HceTbClock.cycle()
            del closing[victim]
            keys.pop(victim)
            self.expect(f"round {rnd} zeroize of slot {victim}", reason, 0)
            counts["raced"] += len(raced)
            # ---- later users of the victim, behind more records that need no engine ----
            late = []
            for q in queues:
                extra = self.run_list(rng.randint(20, 40), 0.05, slots)
                extra.insert(rng.randint(0, len(extra)), self.mac_job(victim))
                late.append(q)
                tasks.append(cocotb.start_soon(self.submitter(q, extra)))
            for task in tasks:
                await task
            await drv.wait_all(max_idle=60_000)
            trig = trigger["job"]
            status, _ = rec_cycle.get(trig, (None, None))
            if trig[0] is not None and status != qm.ST_OK:
                drv.errors.append(f"{name}: round {rnd}: q={trig[0]} sq_index={trig[1]} had "
                                  f"started its output write before the zeroization and ended "
                                  f"{qm.STATUS_NAMES.get(status, status)}, not ST_OK")
            for job in raced:
                status, cycle = rec_cycle.get(job, (None, None))
                if status in USED and cycle >= done:
                    drv.errors.append(f"{name}: round {rnd}: q={job[0]} sq_index={job[1]} used "
                                      f"slot {victim}'s key ({qm.STATUS_NAMES.get(status)}) and "
                                      f"its record was written at aclk cycle {cycle}, after the "
                                      f"zeroization's key_done_o at {done} (sent at {sent})")
            counts["late_users"] += len(late)
            self.expect(f"round {rnd} KEY_SLOT_VALID after the zeroization",
                        await env.csr.read(km.KEY_SLOT_VALID), 0b11 & ~(1 << victim))
            await drv.check_and_clear_irqs()
            self.report(f"{name} ({cfg.name}): round {rnd}: slot {victim} zeroized at aclk "
                        f"cycle {sent}, done at {done} ({done - sent} cycles), "
                        f"{len(raced)} raced MAC jobs, flood queues {sorted(flood)}")
        for slot in slots:
            if slot in keys:
                self.expect(f"final zeroize of slot {slot}", await self.zeroize(slot), 0)
        self.expect("KEY_SLOT_VALID at the end", await env.csr.read(km.KEY_SLOT_VALID), 0)
        if not by_status.get(qm.ST_KEY_EMPTY):
            drv.errors.append(f"{name}: no MAC job ended ST_KEY_EMPTY: the later users of a "
                              f"zeroized slot were not run")
        self.report(f"{name} ({cfg.name}): {counts['no_engine']} records that need no engine, "
                    f"{counts['mac_ok']} MAC jobs ST_OK ({counts['checked']} checked against "
                    f"cryptography/openssl), {counts['raced']} raced, {counts['late_users']} "
                    f"after a zeroization's done report, peak "
                    f"{rate['peak']} records in {RATE_WINDOW_ECLK} eclk cycles; "
                    f"{env.cpl_sb.summary()}")

    async def drain(self, tasks):
        for task in tasks:
            await task
        await self.env.driver.wait_all(max_idle=60_000)

    async def submitter(self, q, descs):
        """Submit descs on queue q in batches of up to the ring's room, with short gaps."""
        env = self.env
        pos = 0
        while pos < len(descs):
            n = env.rng.randint(8, 40)
            await env.driver.submit(q, descs[pos:pos + n], max_idle=60_000)
            pos += n
            await HceClockCycles(env.clk, env.rng.randint(0, 20))
