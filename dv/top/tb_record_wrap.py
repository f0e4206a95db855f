# Top-level replay of the record wrap case

import pyuvm

from dv.common.hostmem import object_bytes
from dv.common.tlp import CAS, MRD, MWR
from dv.model.lockrec import RecordValidator
from dv.top.tb_base import UkvBase, check, get, locked_config, make_key, random_bytes, release_lock
from dv.top.tb_ordering import record_departures

VERSION_BITS = 32
# Releases from version 6 that bring it through zero to 0
WRAP_WRITES = (1 << 31) - 3


@pyuvm.test()
class CaseRecordWrap(UkvBase):
    """Protocol model case model_record_wrap: a locked GET leaves a read-only lock record (A, 2), and
    host writes bring the version of A through zero back to 2. A second GET samples line 0 under a new
    host lock and line 1 before the host writes it, both after the record's release, and must not
    return the mix."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        values = {name: random_bytes(tb.rng, 80) for name in ("V1", "V2", "V3", "V4", "V5")}
        target = image.insert(key, values["V1"], version=0)
        check(target.lines == 2, "object of the case must have two lines")
        mem = tb.host.mem
        latest = tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter
        await tb.configure(**locked_config(tb, lease=16384, budget=1))
        validator = RecordValidator(VERSION_BITS)
        state = {"grants": [], "pieces": []}

        def at(cycle, action):
            def hook(now):
                if now >= cycle:
                    tb.cycle_hooks.remove(hook)
                    action(now)
            tb.cycle_hooks.append(hook)

        # Feed the record model with the engine's grants and releases on A
        def on_cas(tlp, old, now):
            compare = int.from_bytes(tlp.payload[:4], "little")
            if tlp.addr == target.addr and old == compare:
                validator.grant(target.addr, compare, now)
                state["grants"].append((now, compare))
                self.logger.info("%d: engine CAS %d to %d takes A", now, compare, compare + 1)
        tb.host.cas_hooks.append(on_cas)

        def on_departure(tlp, now):
            if tlp.ttype == MWR and tlp.addr == target.addr and tlp.len_dw == 1:
                record = validator.release(target.addr, now)
                self.logger.info("%d: release of the record (A, %d) sent", now, record.version)
        record_departures(tb, on_departure)

        # Keep the completions of the second GET's object read
        delivered = tb.fabric.delivered

        def on_delivery(tlp, read, now):
            if read is not None and read.tlp is state.get("read"):
                state["pieces"].append((now, tlp))
            delivered(tlp, read, now)
        tb.fabric.delivered = on_delivery

        # Write line 1 of V5 and release, once
        def finish(now, reason):
            if "finished" in state:
                return
            state["finished"] = (now, reason)
            mem.store(target.addr + 64, object_bytes(key, values["V5"], 3, 2)[64:], source="writer")
            release_lock(tb, target, 2)
            self.logger.info("%d: host writes line 1 with V5 and releases with 4 (%s)", now, reason)

        # Lock A as each GET reads it, and write line 0 of V5 for the second
        def on_read(tlp, now):
            if tlp.addr != target.addr:
                return None
            if tlp.ttype == MRD and tlp.len_dw == 32 and "first" not in state:
                state["first"] = now
                mem.cas32(target.addr, 0, 1, source="writer")
                at(now + latest + 100, lambda cycle: release_lock(tb, target, 0))
            elif tlp.ttype == MRD and tlp.len_dw == 32 and "wrapped" in state and "read" not in state:
                state["read"] = tlp
                old = mem.cas32(target.addr, 2, 3, source="writer")
                if old != 2:
                    tb.problem(now, f"version {old} of A at the second GET's read, expected 2 after the wrap")
                mem.store(target.addr + 4, object_bytes(key, values["V5"], 3, 2)[4:64], source="writer")
                self.logger.info("%d: second GET reads A, host locks it (2 to 3) and writes line 0 with V5", now)
                at(now + 4 * latest + 2000, lambda cycle: finish(cycle, "neither a re-read nor a CAS came"))
            elif "read" in state and tlp.ttype == MRD and tlp.len_dw == 1:
                state.setdefault("rereads", []).append(now)
                at(now + latest + 20, lambda cycle: finish(cycle, "after the version re-read was served"))
            elif "read" in state and tlp.ttype == CAS:
                state.setdefault("cas", []).append(now)
                finish(now, "the second GET's CAS left")
            return None
        tb.fabric.add_read_hook(on_read)

        # First GET: fails once on the host lock, then locks A from 2 and answers with its release of 4
        g1 = get(tb, key, expect={"status": k.ST_OK, "value": values["V1"], "version": 4})
        await tb.wait_for(lambda: g1.response is not None, 30000, "answer of the first GET")
        await tb.wait_for(lambda: mem.load32(target.addr) == 4, 5000, "release of the first GET in memory")
        check([version for _, version in state["grants"]] == [2],
              f"first GET grants {state['grants']}, expected one CAS taking version 2")
        record = validator.records[0]
        check(record.released is not None, "release of the first GET was never sent")
        first_sent = [t for t in tb.fabric.sent if t.addr == target.addr and t.time < state["grants"][0][0]]
        kinds = [("CAS" if t.ttype == CAS else "version" if t.len_dw == 1 else "object") for t in first_sent]
        self.logger.info("first GET before its lock: %s", kinds)
        check(kinds == ["object", "CAS"], f"first GET sent {kinds} before its lock, expected one failed attempt "
                                          f"at the odd version and one CAS")

        # Three host writes take A from 4 through zero to 2
        for name, release in (("V2", 6), ("V3", 0), ("V4", 2)):
            version = mem.load32(target.addr)
            check(mem.cas32(target.addr, version, version + 1, source="writer") == version, "host lock of A")
            mem.store(target.addr, object_bytes(key, values[name], version + 1, 2), source="writer")
            mem.store32(target.addr, release, source="writer")
            self.logger.info("%d: host writes %s, version %d to %d", tb.now, name, version, release)
            if release == 0:
                self.logger.info("release stored as 0, the version after %d host writes from 6", WRAP_WRITES)
            await tb.cycles(20)
        state["wrapped"] = tb.now

        # Second GET: must not take line 0 of V5 with line 1 of V4
        g2 = get(tb, key, expect={"status": k.ST_OK})
        await tb.wait_for(lambda: g2.response is not None, 60000, "answer of the second GET")
        await tb.drain()

        # Check that the second GET sampled the torn object after the record's release
        check("read" in state, "the second GET never read A after the wrap")
        data = {}
        for _, piece in state["pieces"]:
            for offset, byte in enumerate(piece.payload):
                data[piece.addr + offset] = byte
        check(all(target.addr + offset in data for offset in range(128)),
              f"completions of the second GET's read cover {len(data)} bytes, expected 128")
        sampled = bytes(data[target.addr + offset] for offset in range(128))
        torn = object_bytes(key, values["V5"], 3, 2)[:64] + object_bytes(key, values["V4"], 2, 2)[64:]
        line0 = min(when for when, piece in state["pieces"] if piece.addr == target.addr)
        self.logger.info("second GET: line 0 arrived at %d (version %d, %s), line 1 of %s, record (A, %d) "
                         "released at %d", line0, int.from_bytes(sampled[:4], "little"),
                         "V5" if sampled[:64] == torn[:64] else "not V5",
                         "V4" if sampled[64:] == torn[64:] else "not V4", record.version, record.released)
        check(sampled == torn, "the second GET did not sample line 0 of V5 at version 3 with line 1 of V4")
        check(line0 > record.released, "line 0 of the second GET arrived before the record's release")
        finished, reason = state.get("finished", (None, "the second GET answered first"))
        check(state.get("cas") or state.get("rereads"), f"host finished at {finished} because {reason}")

        # Check the answer, then the attempt against the record model
        got = g2.response.value
        names = {values["V4"]: "V4", values["V5"]: "V5", torn[40:120]: "line 0 of V5 with line 1 of V4"}
        self.logger.info("second GET answered %s at version %d", names.get(got, "another value"),
                         g2.response.version)
        check(got in (values["V4"], values["V5"]), "second GET returned neither V4 nor V5 whole")
        rereads = validator.rereads(target.addr, int.from_bytes(sampled[:4], "little"), line0)
        check(not rereads, "the record model lets the torn attempt re-read its version")
        self.logger.info("record model: the attempt fails at its odd first version without a re-read; engine "
                         "sent re-reads at %s and CAS at %s", state.get("rereads", []), state.get("cas", []))
        check(not state.get("rereads"), "the engine re-read the version after a first version that no record "
                                        "excuses")
        check(state.get("cas"), "the second GET never took the locked path")
