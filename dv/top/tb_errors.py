# Top-level tests of errors and recovery

import struct

import cocotb
import pyuvm

from dv.common.fabric import ReadFault
from dv.common.hostmem import lines_for, put_image
from dv.common.tlp import CA, CAS, MRD, MWR, UR
from dv.common.writers import seqlock_writer
from dv.top.tb_base import (MSI_ADDRESS, UkvBase, bucket_range, check, distinct_buckets, expect_current, expect_model,
                            get, hold_lock, locked_config, object_range, populate, put, random_bytes, recovery_config,
                            release_lock, report_model)


# tags, errors and timeouts

@pyuvm.test()
class AllTagsPendingTimeout(UkvBase):
    """All 256 read tags pending, one times out and its GET recovers, then its late completion arrives and is
    dropped."""

    def config(self):
        cfg = super().config()
        cfg.fabric.split_probability = 1.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        timeout = 6000
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 140, value_len=472)
        await tb.configure(CPL_TIMEOUT=timeout)
        hold = 2500
        victim = {}
        peak = [0]

        def shape(tlp, now):
            if tlp.ttype != MRD or tlp.len_dw != 64:
                return None
            if tlp.addr % 512 == 0:
                return {"piece_delay": hold}
            if not victim and len(tb.fabric.pending) >= 200:
                victim.update(tag=tlp.tag, addr=tlp.addr, sent=now, len_dw=tlp.len_dw)
                return {"delay": timeout + 1500, "late": True}
            return {"delay": hold}

        def watch(now):
            peak[0] = max(peak[0], len(tb.fabric.pending))
            if now % 500 == 0:
                self.logger.info("cycle %d: %d read tags pending", now, len(tb.fabric.pending))
        tb.fabric.add_read_hook(shape)
        tb.cycle_hooks.append(watch)
        records = [get(tb, entry.key) for entry in entries[:128]]
        await tb.drain(40000)
        self.logger.info("peak of %d read tags pending, victim %s", peak[0], victim)
        check(peak[0] == 256, f"peak of {peak[0]} read tags pending, expected all 256")
        check(victim, "no victim read was chosen")
        owner = [r for r in records if r.verdict == "recover"]
        check(len(owner) == 1, f"{len(owner)} requests own the timed-out read, expected one")
        errors = [r for r in records if r.response and r.response.status == k.ST_ERROR]
        check(not errors, f"{len(errors)} ERROR responses, expected the timed-out read to recover")
        stats = await tb.read_stats(["STAT_CPL_TIMEOUT", "STAT_CPL_STALE", "STAT_RESP_ERROR", "STAT_ERR_RECOVERED"])
        pieces = 4 * victim["len_dw"] // 64
        check(stats == {"STAT_CPL_TIMEOUT": 1, "STAT_CPL_STALE": pieces, "STAT_RESP_ERROR": 0,
                        "STAT_ERR_RECOVERED": 1},
              f"statistics {stats}, expected one timeout, {pieces} stale completions (the late read's pieces), "
              f"no ERROR and one recovered request")
        await tb.check_errors()
        code = await tb.read_reg(k.REG_ERR_CODE)
        addr = await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32
        info = await tb.read_reg(k.REG_ERR_INFO)
        check(code == k.ERR_CPL_TIMEOUT and addr == victim["addr"] and info == victim["tag"],
              f"error log {code}/{addr:#x}/{info:#x}, expected timeout of {victim['addr']:#x} tag {victim['tag']:#x}")
        for entry in entries[128:]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain(20000)


@pyuvm.test()
class CasTimeout(UkvBase):
    """A CAS whose completion never comes: ERROR, no release write, and the object logged for repair."""

    async def scenario(self, tb):
        k = tb.k
        timeout = 3000
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(CPL_TIMEOUT=timeout, **locked_config(tb, lease=16384))
        entry = entries[0]
        version = tb.host.mem.load32(entry.addr)
        dropped = []

        def drop_cas(tlp, now):
            if tlp.ttype != CAS or tlp.addr != entry.addr or dropped:
                return None
            dropped.append(now)
            return {"drop": True}
        tb.fabric.add_read_hook(drop_cas)
        sent_before = len(tb.fabric.sent)
        record = put(tb, entry.key, random_bytes(tb.rng, 64), allowed={k.ST_ERROR})
        await tb.wait_for(lambda: record.response is not None, 6 * timeout, "response to the PUT")
        await tb.drain()
        check(dropped and record.response.status == k.ST_ERROR, f"status {record.response.status}, expected ERROR")
        writes = [t for t in tb.fabric.sent[sent_before:] if t.ttype == MWR and entry.addr <= t.addr < entry.addr + 64]
        check(not writes, f"{len(writes)} writes to the object after a CAS timeout")
        check(tb.host.mem.load32(entry.addr) == version, "object version changed without a CAS")
        code = await tb.read_reg(k.REG_ERR_CODE)
        addr = await tb.read_reg(k.REG_ERR_ADDR_LO) | await tb.read_reg(k.REG_ERR_ADDR_HI) << 32
        info = await tb.read_reg(k.REG_ERR_INFO)
        check(code == k.ERR_CAS_TIMEOUT and addr == entry.addr and info == (version + 1) & 0xFFFFFFFF,
              f"error log {code}/{addr:#x}/{info:#x}, expected CAS_TIMEOUT/{entry.addr:#x}/{version + 1:#x}")
        stats = await tb.read_stats(["STAT_CPL_TIMEOUT", "STAT_RESP_ERROR"])
        check(stats == {"STAT_CPL_TIMEOUT": 1, "STAT_RESP_ERROR": 1}, f"statistics {stats}")

        # Let the timed-out lock slot leave its quarantine, then lock every other object
        await tb.cycles(3 * timeout)
        for entry in entries[1:]:
            put(tb, entry.key, random_bytes(tb.rng, 64), expect={"status": k.ST_OK})
        await tb.drain()


# completion-error recovery

def check_resend_without_backoff(tb, entry, backoff):
    """The read after the latest failure on the object leaves before a backoff could have ended."""
    failure = [f for f in tb.errors.failures() if entry.addr <= f.addr < entry.addr + 64 * entry.lines][-1]
    resend = [t for t in tb.fabric.sent if t.ttype == MRD and t.addr == entry.addr and t.time > failure.detected]
    check(resend and resend[0].time - failure.detected < backoff,
          f"read under the lock sent again {resend[0].time - failure.detected if resend else None} cycles after "
          f"the failure at {failure.detected}, expected no backoff (base {backoff})")


class TransientReadError(UkvBase):
    """One GET whose read of the given kind fails once recovers to the current value.

    RETRY_BUDGET is 1, so an error restart counted as a failed attempt would send the GET to the locked path.
    """

    kind = "bucket"
    value_len = 64
    status = CA
    piece = 0

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=self.value_len), 4)
        await tb.configure(**recovery_config(tb, RETRY_BUDGET=1))
        entry = entries[0]
        where = bucket_range(entry) if self.kind == "bucket" else object_range(entry)
        fault = tb.fabric.add_fault(ReadFault(self.kind, status=self.status, piece=self.piece, where=where))
        self.logger.info("GET with a %s read failing once (status %d, piece %d)", self.kind, self.status, self.piece)
        record = get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        report_model(tb)
        check(len(fault.hits) == 1, f"{len(fault.hits)} {self.kind} reads hit, expected one")
        check(record.verdict == "recover", f"model verdict {record.verdict}, expected recover")
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()
        expect_model(tb, CPL_ERROR=1, CPL_TIMEOUT=0, CPL_MALFORMED=0, CPL_STALE=0, ERR_RECOVERED=1, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH",
                                       "STAT_CAS_ISSUED"])
        check(counted == {"STAT_RESP_OK": 4, "STAT_RESP_ERROR": 0, "STAT_ATTEMPT_FAIL": 0, "STAT_LOCKED_PATH": 0,
                          "STAT_CAS_ISSUED": 0}, f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class TransientErrorBucket(TransientReadError):
    kind = "bucket"


@pyuvm.test()
class TransientErrorFirstChunk(TransientReadError):
    kind = "chunk0"
    value_len = 472
    status = UR
    piece = 2


@pyuvm.test()
class TransientErrorSecondChunk(TransientReadError):
    kind = "chunk1"
    value_len = 472
    piece = 1


@pyuvm.test()
class TransientErrorVersion(TransientReadError):
    kind = "version"
    value_len = 100
    status = UR


@pyuvm.test()
class TransientErrorLocked(UkvBase):
    """A read under the held lock fails once, for a PUT and for a locked GET: sent again under the lock."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=100), 3)
        await tb.configure(**recovery_config(tb, RETRY_BUDGET=1))

        self.logger.info("PUT whose first-line read under the lock fails once")
        entry = entries[0]
        old = tb.tables[0].read_object(entry.key)
        fault = tb.fabric.add_fault(ReadFault("locked", status=CA, where=object_range(entry)))
        value = random_bytes(tb.rng, 60)
        version = (old["version"] + 2) & 0xFFFFFFFF
        put(tb, entry.key, value, expect={"status": k.ST_OK, "version": version})
        await tb.drain()
        check(len(fault.hits) == 1, f"{len(fault.hits)} reads under the PUT's lock hit, expected one")
        check_resend_without_backoff(tb, entry, 256)
        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": version})
        await tb.drain()

        self.logger.info("locked GET whose read under the lock fails once")
        entry = entries[1]
        fault = tb.fabric.add_fault(ReadFault("locked", status=UR, where=object_range(entry)))
        held = hold_lock(tb, entry)
        current = expect_current(tb, entry.key)
        # The CAS takes the host's release held + 2, and the locked GET answers with its own release
        record = get(tb, entry.key, expect=dict(current, version=(held + 4) & 0xFFFFFFFF))
        await tb.wait_for(lambda: any(t.ttype == CAS and t.addr == entry.addr for t in tb.fabric.sent), 8000,
                          "CAS of the locked GET")
        await tb.cycles(300)
        release_lock(tb, entry, held)
        await tb.drain()
        check(len(fault.hits) == 1, f"{len(fault.hits)} reads under the GET's lock hit, expected one")
        check_resend_without_backoff(tb, entry, 256)
        check(record.verdict == "recover", f"model verdict {record.verdict}, expected recover")
        get(tb, entries[2].key, expect=expect_current(tb, entries[2].key))
        await tb.drain()
        expect_model(tb, CPL_ERROR=2, CPL_TIMEOUT=0, CPL_MALFORMED=0, ERR_RECOVERED=2, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR", "STAT_LOCKED_PATH"])
        check(counted == {"STAT_RESP_OK": 4, "STAT_RESP_ERROR": 0, "STAT_LOCKED_PATH": 1}, f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class TransientErrorPutLine0(UkvBase):
    """A PUT whose first-line read before the lock fails once starts again at the bucket read and answers OK."""

    async def scenario(self, tb):
        k = tb.k
        backoff = 256
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=100), 3)
        await tb.configure(**recovery_config(tb, backoff=backoff, RETRY_BUDGET=1))
        entry = entries[0]
        check(entry.lines > 1, f"object of {entry.lines} line, the first-line read needs more")
        old = tb.tables[0].read_object(entry.key)
        fault = tb.fabric.add_fault(ReadFault("line", status=CA, where=object_range(entry)))
        value = random_bytes(tb.rng, 120)
        version = (old["version"] + 2) & 0xFFFFFFFF
        self.logger.info("PUT of %d bytes whose first-line read fails once", len(value))
        record = put(tb, entry.key, value, expect={"status": k.ST_OK, "version": version})
        await tb.drain()
        report_model(tb)
        check(len(fault.hits) == 1, f"{len(fault.hits)} first-line reads hit, expected one")
        check(record.verdict == "recover", f"model verdict {record.verdict}, expected recover")

        # Check the restart point and its backoff
        failure, = tb.errors.failures()
        following = [t for t in tb.fabric.sent if t.ttype == MRD and t.time > failure.detected]
        check(following and following[0].addr == entry.bucket_addr and following[0].len_dw == 16,
              f"read after the failed first-line read: {following[:1]}, expected the bucket read at "
              f"{entry.bucket_addr:#x}")
        check(following[0].time >= failure.detected + backoff - 4,
              f"bucket read at {following[0].time}, {following[0].time - failure.detected} cycles after the "
              f"failure, before the backoff of {backoff}")
        problems = tb.errors.restart_problems()
        check(not problems, "restart points differ from the model:\n" + "\n".join(problems))

        # Compare the stored object byte for byte
        stored = tb.host.mem.load(entry.addr, entry.lines * 64)
        expected = struct.pack("<I", version) + put_image(entry.key, value, lines_for(len(value)))
        differ = [i for i in range(len(expected)) if stored[i] != expected[i]]
        check(not differ, f"stored object differs from the PUT image at {len(differ)} bytes, first at offset "
                          f"{differ[0] if differ else 0}")
        self.logger.info("object holds version %#x and the %d-byte image", version, len(expected))

        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": version})
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()
        expect_model(tb, CPL_ERROR=1, CPL_TIMEOUT=0, CPL_MALFORMED=0, CPL_STALE=0, ERR_RECOVERED=1, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH"])
        check(counted == {"STAT_RESP_OK": 4, "STAT_RESP_ERROR": 0, "STAT_ATTEMPT_FAIL": 0, "STAT_LOCKED_PATH": 0},
              f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class PersistentErrorBudget(UkvBase):
    """Reads that keep failing answer ERROR after ERROR_BUDGET restarts, or at once with a budget of 0."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 10, value_len=100), 4)
        await tb.configure(**recovery_config(tb))

        self.logger.info("GET whose object read always fails, default budget of %d", k.ERROR_BUDGET_RESET)
        entry = entries[0]
        fault = tb.fabric.add_fault(ReadFault("object", status=UR, persistent=True, where=object_range(entry)))
        record = get(tb, entry.key, expect={"status": k.ST_ERROR})
        await tb.drain()
        fault.active = False
        report_model(tb)
        check(len(fault.hits) == k.ERROR_BUDGET_RESET + 1,
              f"{len(fault.hits)} object reads sent, expected {k.ERROR_BUDGET_RESET + 1}")
        check(record.verdict == "error", f"model verdict {record.verdict}, expected error")
        first = fault.hits[0][1]
        log, msis = tb.errors.expected_log(tb.now)
        check(log == {"ERR_STATUS": 3, "ERR_COUNT": 3, "ERR_CODE": k.ERR_CPL_STATUS, "ERR_ADDR": first.addr,
                      "ERR_INFO": first.tag} and len(msis) == 1, f"model predicts log {log} and MSI {msis}")
        await tb.check_errors()

        self.logger.info("PUT whose read under the lock always fails: release, then ERROR")
        await tb.write_reg(k.REG_ERR_STATUS, 3)
        entry = entries[1]
        version = tb.host.mem.load32(entry.addr)
        fault = tb.fabric.add_fault(ReadFault("locked", status=CA, persistent=True, where=object_range(entry)))
        record = put(tb, entry.key, random_bytes(tb.rng, 50), expect={"status": k.ST_ERROR})
        await tb.drain()
        fault.active = False
        check(len(fault.hits) == k.ERROR_BUDGET_RESET + 1,
              f"{len(fault.hits)} reads under the lock, expected {k.ERROR_BUDGET_RESET + 1}")
        final = tb.host.mem.load32(entry.addr)
        check(final == (version + 2) & 0xFFFFFFFF, f"object version {final:#x}, expected the release {version + 2:#x}")
        await tb.check_errors()

        self.logger.info("ERROR_BUDGET 0: the first failed bucket read answers ERROR")
        await tb.write_reg(k.REG_ERR_STATUS, 3)
        await tb.write_reg(k.REG_ERROR_BUDGET, 0)
        check(await tb.read_reg(k.REG_ERROR_BUDGET) == 0, "ERROR_BUDGET did not take 0")
        entry = entries[2]
        fault = tb.fabric.add_fault(ReadFault("bucket", status=CA, persistent=True, where=bucket_range(entry)))
        record = get(tb, entry.key, expect={"status": k.ST_ERROR})
        await tb.drain()
        fault.active = False
        check(len(fault.hits) == 1, f"{len(fault.hits)} bucket reads with a budget of 0, expected one")
        expect_model(tb, CPL_ERROR=7, CPL_TIMEOUT=0, ERR_RECOVERED=0, ERR_FAILED=3)
        await tb.check_errors()

        await tb.write_reg(k.REG_ERROR_BUDGET, k.ERROR_BUDGET_RESET)
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        counted = await tb.read_stats(["STAT_RESP_ERROR", "STAT_RESP_OK"])
        check(counted == {"STAT_RESP_ERROR": 3, "STAT_RESP_OK": 4}, f"statistics {counted}")
        check(len(tb.checker.msi) == 3, f"{len(tb.checker.msi)} MSI writes, expected one per captured error")
        check(tb.host.mem.load32(MSI_ADDRESS) == 0x5A5A0000 | tb.cfg.seed, "MSI data not in host memory")


@pyuvm.test()
class TimeoutLateCompletion(UkvBase):
    """A read times out and its late completion arrives while the GET recovers: dropped, counted as stale."""

    async def scenario(self, tb):
        k = tb.k
        timeout = 1500
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=150), 3)
        await tb.configure(**recovery_config(tb, timeout=timeout))

        entry = entries[0]
        fault = tb.fabric.add_fault(ReadFault("object", fault="timeout", late=timeout + 150,
                                              where=object_range(entry)))
        record = get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        report_model(tb)
        check(len(fault.hits) == 1, f"{len(fault.hits)} object reads hit, expected one")
        failure = tb.errors.failures()[0]
        late = tb.fabric.stale_times
        check(late and failure.detected < late[0] and late[-1] < record.answered,
              f"late pieces at {late}, expected after the timeout at {failure.detected} and before the response "
              f"at {record.answered}")
        self.logger.info("timeout at %d, %d late pieces at %s, answered at %d", failure.detected, len(late), late,
                         record.answered)

        self.logger.info("bucket read dropped outright")
        entry = entries[1]
        fault = tb.fabric.add_fault(ReadFault("bucket", fault="timeout", where=bucket_range(entry)))
        get(tb, entry.key, expect=expect_current(tb, entry.key))
        get(tb, entries[2].key, expect=expect_current(tb, entries[2].key))
        await tb.drain()
        check(len(fault.hits) == 1, f"{len(fault.hits)} bucket reads hit, expected one")
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=2, CPL_MALFORMED=0, CPL_STALE=len(late), ERR_RECOVERED=2,
                     ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR"])
        check(counted == {"STAT_RESP_OK": 3, "STAT_RESP_ERROR": 0}, f"statistics {counted}")
        await tb.check_errors()


class MalformedCompletion(UkvBase):
    """A malformed completion in an object read is logged, counted and recovered. Later pieces of its read
    are stale."""

    variant = None

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=200), 3)
        await tb.configure(**recovery_config(tb))
        entry = entries[0]
        fault = tb.fabric.add_fault(ReadFault("object", fault="malformed", variant=self.variant, piece=1,
                                              where=object_range(entry)))
        self.logger.info("GET whose object read has a malformed completion (%s)", self.variant)
        record = get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        report_model(tb)
        check(len(fault.hits) == 1, f"{len(fault.hits)} object reads hit, expected one")
        check(record.verdict == "recover", f"model verdict {record.verdict}, expected recover")
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()
        stale = {"beyond": 0, "short": 3}.get(self.variant, 2)
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=1, CPL_STALE=stale, ERR_RECOVERED=1, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR"])
        check(counted == {"STAT_RESP_OK": 3, "STAT_RESP_ERROR": 0}, f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class MalformedLowerAddress(MalformedCompletion):
    variant = "lower_addr"


@pyuvm.test()
class MalformedByteCount(MalformedCompletion):
    variant = "byte_count"


@pyuvm.test()
class MalformedNoData(MalformedCompletion):
    variant = "no_data"


@pyuvm.test()
class MalformedBeyondByteCount(MalformedCompletion):
    variant = "beyond"


@pyuvm.test()
class MalformedShort(MalformedCompletion):
    variant = "short"


@pyuvm.test()
class NonPostedCreditsWithheld(UkvBase):
    """Non-posted credits withheld for three completion timeouts: reads wait unsent, so nothing times out."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, nph=2, npd=2)
        cfg.progress_window = 20000
        return cfg

    async def scenario(self, tb):
        k = tb.k
        timeout = 1500
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 12, value_len=64)
        await tb.configure(**recovery_config(tb, timeout=timeout))
        link = tb.env.pcie
        link.held_classes = {"nph", "npd"}
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key)) for entry in entries]
        await tb.cycles(3 * timeout)
        reads = sum(1 for t in tb.fabric.sent if t.ttype == MRD)
        answered = sum(1 for r in records if r.response is not None)
        inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
        self.logger.info("after %d cycles without non-posted credits: %d reads sent, %d answered, INFLIGHT %d",
                         3 * timeout, reads, answered, inflight)
        report_model(tb)
        statuses = [r.response.status for r in records if r.response is not None]
        check(reads <= 2 and not statuses and inflight == len(records),
              f"{reads} reads sent, responses {statuses} and INFLIGHT {inflight} while credits were withheld, "
              f"expected at most 2 reads, no response and INFLIGHT {len(records)}")
        link.held_classes = set()
        await tb.drain()
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=0, CPL_STALE=0, ERR_RECOVERED=0, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR"])
        check(counted == {"STAT_RESP_OK": len(entries), "STAT_RESP_ERROR": 0}, f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class CasCreditsWithheld(UkvBase):
    """A PUT's CAS waits for non-posted credits for more than twice the completion timeout.

    The timeout of a CAS counts from the cycle it is sent, so the wait is no timeout: the PUT answers OK and
    the object ends even.
    """

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, nph=1, npd=1)
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.progress_window = 20000
        return cfg

    async def scenario(self, tb):
        k = tb.k
        timeout = 1500
        hold = 2 * timeout + 600
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 8, value_len=64), 3)
        await tb.configure(**recovery_config(tb, timeout=timeout, lease=16384))
        entry = entries[0]
        link = tb.env.pcie
        held = {}

        # Withhold non-posted credits from the PUT's first-line read on
        def hold_credits(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and not held:
                held["from"] = now
                link.held_classes = {"nph", "npd"}
            return None

        def give_back(now):
            if "from" in held and "until" not in held and now >= held["from"] + hold:
                held["until"] = now
                link.held_classes = set()
        tb.fabric.add_read_hook(hold_credits)
        tb.cycle_hooks.append(give_back)

        version = tb.host.mem.load32(entry.addr)
        value = random_bytes(tb.rng, 60)
        self.logger.info("PUT whose CAS waits %d cycles for non-posted credits, timeout %d", hold, timeout)
        record = put(tb, entry.key, value, expect={"status": k.ST_OK, "version": (version + 2) & 0xFFFFFFFF})
        await tb.wait_for(lambda: record.response is not None, 4 * hold, "response to the PUT")
        await tb.drain()
        report_model(tb)
        check("until" in held, "non-posted credits were never withheld")
        line = [t for t in tb.fabric.sent if t.ttype == MRD and t.addr == entry.addr]
        cas = [t for t in tb.fabric.sent if t.ttype == CAS and t.addr == entry.addr]
        check(len(cas) == 1 and cas[0].time >= held["until"],
              f"CAS sent at {[t.time for t in cas]}, expected one CAS after the credits came back at "
              f"{held['until']}")
        served = line[0].time + tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter + 16 * 6
        check(cas[0].time - served > timeout, f"CAS left {cas[0].time - served} cycles after the first-line read "
                                              f"was served, not beyond the timeout of {timeout}")
        self.logger.info("first-line read at %d, CAS at %d, answered at %d", line[0].time, cas[0].time,
                         record.answered)
        final = tb.host.mem.load32(entry.addr)
        check(final == (version + 2) & 0xFFFFFFFF, f"object version {final:#x}, expected {version + 2:#x} "
                                                   f"(even, after the PUT's release)")
        for other in entries[1:]:
            get(tb, other.key, expect=expect_current(tb, other.key))
        await tb.drain()
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=0, CPL_STALE=0, ERR_RECOVERED=0, ERR_FAILED=0)
        counted = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_ERROR", "STAT_CPL_TIMEOUT", "STAT_CAS_ISSUED"])
        check(counted == {"STAT_RESP_OK": 3, "STAT_RESP_ERROR": 0, "STAT_CPL_TIMEOUT": 0, "STAT_CAS_ISSUED": 1},
              f"statistics {counted}")
        await tb.check_errors()


@pyuvm.test()
class MalformedCasCompletion(UkvBase):
    """A malformed completion to a PUT's CAS is a CAS error: ERROR without a release, counted in
    CPL_MALFORMED and in neither recovery counter, with the object logged for repair."""

    variants = ("no_data", "length", "byte_count", "lower_addr")

    async def scenario(self, tb):
        k = tb.k
        timeout = 1500
        image = tb.add_table(0, self.geom, 64)
        entries = distinct_buckets(populate(tb, image, 12, value_len=64), len(self.variants) + 1)
        await tb.configure(**recovery_config(tb, timeout=timeout))
        for entry, variant in zip(entries, self.variants):
            version = tb.host.mem.load32(entry.addr)
            sent_before = len(tb.fabric.sent)
            fault = tb.fabric.add_fault(ReadFault("cas", fault="malformed", variant=variant,
                                                  where=object_range(entry)))
            self.logger.info("PUT whose CAS completion is malformed (%s)", variant)
            record = put(tb, entry.key, random_bytes(tb.rng, 50), expect={"status": k.ST_ERROR})
            await tb.drain()
            report_model(tb)
            check(len(fault.hits) == 1, f"{variant}: {len(fault.hits)} CAS hit, expected one")
            check(record.verdict == "error", f"{variant}: model verdict {record.verdict}, expected error")
            writes = [t for t in tb.fabric.sent[sent_before:]
                      if t.ttype == MWR and entry.addr <= t.addr < entry.addr + 64 * entry.lines]
            check(not writes, f"{variant}: {len(writes)} writes to the object after a malformed CAS completion")
            check(tb.host.mem.load32(entry.addr) == version, f"{variant}: object version changed")
        expect_model(tb, CPL_ERROR=0, CPL_TIMEOUT=0, CPL_MALFORMED=len(self.variants), CPL_STALE=0,
                     ERR_RECOVERED=0, ERR_FAILED=0)
        log, _ = tb.errors.expected_log(tb.now)
        check(log.get("ERR_CODE") == k.ERR_CAS_STATUS and log.get("ERR_ADDR") == entries[0].addr,
              f"model predicts the error log {log}, expected CAS_STATUS at {entries[0].addr:#x}")
        await tb.check_errors()
        counted = await tb.read_stats(["STAT_RESP_ERROR", "STAT_CAS_ISSUED"])
        check(counted == {"STAT_RESP_ERROR": len(self.variants), "STAT_CAS_ISSUED": len(self.variants)},
              f"statistics {counted}")

        # Let the lock slots leave quarantine, then lock every object again
        await tb.cycles(3 * timeout)
        for entry in entries:
            version = tb.host.mem.load32(entry.addr)
            put(tb, entry.key, random_bytes(tb.rng, 50),
                expect={"status": k.ST_OK, "version": (version + 2) & 0xFFFFFFFF})
        await tb.drain()


@pyuvm.test()
class ErrorMidObject(UkvBase):
    """Error-status completions in the middle of object reads recover while a writer races the object.

    Each key has one GET open at a time, so every failed read has one owner and the model checks where it
    restarts. A recovery that read the failed chunk again alone would show up as a restart read other than
    the first chunk.
    """

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = distinct_buckets(populate(tb, image, 12, value_len=lambda i: [472, 100, 300][i % 3]), 3)
        await tb.configure(**recovery_config(tb, lease=16384))
        stats = tb.new_writer_stats()
        until = tb.now + 12000
        racer, small, mid = entries
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: racer, tb.rng, (20, 200), (100, 300),
                                        lambda e: random_bytes(tb.rng, 472), stats, until, lambda: tb.now), tb.now)
        faults = [tb.fabric.add_fault(ReadFault("chunk1", status=CA, piece=1, where=object_range(racer))),
                  tb.fabric.add_fault(ReadFault("chunk0", status=UR, piece=2, skip=8, where=object_range(racer))),
                  tb.fabric.add_fault(ReadFault("object", status=CA, piece=1, where=object_range(small))),
                  tb.fabric.add_fault(ReadFault("chunk1", status=CA, piece=1, skip=3, where=object_range(mid)))]

        async def reader(entry, count):
            for _ in range(count):
                record = get(tb, entry.key)
                await tb.wait_for(lambda: record.response is not None, 40000, f"GET of {entry.key!r} answered")
        tasks = [cocotb.start_soon(reader(entry, 20)) for entry in entries]
        for task in tasks:
            await task
        await tb.drain(40000)
        report_model(tb)
        hits = [len(fault.hits) for fault in faults]
        check(hits == [1, 1, 1, 1], f"fault hits {hits}, expected one each")
        owned = [r for r in tb.model.records.values() if r.verdict is not None]
        check(len(owned) >= 3 and all(r.verdict == "recover" for r in owned),
              f"verdicts {[r.verdict for r in owned]}, expected every hit request to recover")
        predicted = tb.errors.expected_counters(tb.now)
        check(predicted["STAT_CPL_ERROR"] == 4 and predicted["STAT_ERR_RECOVERED"] == len(owned),
              f"model predicts {predicted}")
        counted = await tb.read_stats(["STAT_RESP_ERROR", "STAT_RESP_OK"])
        check(counted == {"STAT_RESP_ERROR": 0, "STAT_RESP_OK": 60}, f"statistics {counted}")
        await tb.check_errors()
        self.logger.info("writer made %d updates during the test", stats.updates)
