# Top-level tests of the leave-out builds and eight tables

import pyuvm

from dv.common.frames import OP_GET, OP_PUT
from dv.common.hostmem import decode_object
from dv.common.tlp import CA, CAS, MRD, MWR
from dv.common.writers import seqlock_writer
from dv.top.env import HOST_BASE
from dv.top.tb_base import (UkvBase, build_options, check, expect_current, get, hold_lock, inflight_bound,
                            locked_config, populate, put, random_bytes, release_lock, table_register)


@pyuvm.test()
class MinimalBuild(UkvBase):
    """Build without PUT, IDO and seven of the eight tables."""

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        image = tb.add_table(0, self.geom, 64, put=True, ido=True)
        entries = populate(tb, image, 8)
        await tb.configure()
        build = await tb.read_reg(k.REG_BUILD)
        expected = (tables << k.BUILD_TABLES_LSB) | (ido_built << k.BUILD_IDO) | (put_built << k.BUILD_PUT)
        check(build == expected, f"BUILD {build:#x}, expected {expected:#x}")
        table1 = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE
        await tb.write_reg(table1 + k.REG_TBL_CTRL, 7)
        got = await tb.read_reg(table1 + k.REG_TBL_CTRL)
        check(got == (7 if tables > 1 else 0), f"table 1 CTRL reads {got}")
        put(tb, entries[0].key, b"x", expect={"status": k.ST_OK if put_built else k.ST_UNSUPPORTED})
        get(tb, entries[1].key, table=1, expect={"status": k.ST_BAD_TABLE})
        for entry in entries[2:]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        check(await tb.read_reg(k.REG_ID, ido=1) == k.ID_VALUE, "ID read with IDO")
        await tb.drain()


# leave-out builds

def engine_tlps(tb):
    """Record every TLP the engine sends, with its cycle."""
    seen = []
    original = tb.checker.on_engine_tlp

    def record(tlp, now):
        seen.append((now, tlp))
        original(tlp, now)
    tb.checker.on_engine_tlp = record
    return seen


async def check_build_register(tb):
    k = tb.k
    put_built, ido_built, tables = build_options()
    build = await tb.read_reg(k.REG_BUILD)
    expected = (tables << k.BUILD_TABLES_LSB) | (ido_built << k.BUILD_IDO) | (put_built << k.BUILD_PUT)
    check(build == expected, f"BUILD {build:#x}, expected {expected:#x}")
    tb.log.info("BUILD reads %#x", build)


@pyuvm.test()
class NoPutLockedGet(UkvBase):
    """Build without the PUT path: PUTs answer UNSUPPORTED and GETs still take the locked path."""

    async def scenario(self, tb):
        k = tb.k
        put_built, _, _ = build_options()
        check(not put_built, "NoPutLockedGet runs in the build without PUT")
        image = tb.add_table(0, self.geom, 128, put=True)
        entries = populate(tb, image, 16)
        await tb.configure(**locked_config(tb, lease=16384, budget=1))
        await check_build_register(tb)
        sent = engine_tlps(tb)

        # Send PUTs to a table whose PUT enable is set
        before = {entry.addr: tb.host.mem.load(entry.addr, 64) for entry in entries[:4]}
        for entry in entries[:4]:
            put(tb, entry.key, random_bytes(tb.rng, 24), expect={"status": k.ST_UNSUPPORTED})
        await tb.drain()
        for entry in entries[:4]:
            check(tb.host.mem.load(entry.addr, 64) == before[entry.addr], f"object {entry.addr:#x} changed by a PUT")
        self.logger.info("4 PUTs answered UNSUPPORTED, objects unchanged")

        # Hold the lock so one GET exhausts its budget and waits on the locked path
        entry = entries[4]
        version = hold_lock(tb, entry)
        value = tb.tables[0].read_object(entry.key)["value"]
        # The CAS takes the host's release, and the locked GET answers with its own release in this build too
        record = get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": (version + 4) & 0xFFFFFFFF})
        await tb.wait_for(lambda: sum(1 for _, t in sent if t.ttype == CAS and t.addr == entry.addr) >= 2, 20000,
                          "two CAS on the held object")
        release_lock(tb, entry, version)
        await tb.wait_for(lambda: record.response is not None, 20000, "locked GET answered")
        await tb.drain()
        final = tb.host.mem.load32(entry.addr)
        check(final == (version + 4) & 0xFFFFFFFF, f"version {final:#x} after the locked GET, expected "
                                                   f"{version + 4:#x} (host release, then the engine's CAS and release)")
        self.logger.info("locked GET answered OK after %d CAS", sum(1 for _, t in sent if t.ttype == CAS))

        # Run GETs against host writers with a retry budget of one
        stats = tb.new_writer_stats()
        hot = entries[8:12]
        until = tb.now + 8000
        for _ in range(2):
            tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: tb.rng.choice(hot), tb.rng, (20, 200), (5, 30),
                                            lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        records = [get(tb, entries[8 + index % 8].key, not_before=tb.now + 25 * index) for index in range(300)]
        await tb.drain(60000)
        statuses = {r.response.status for r in records}
        check(statuses == {k.ST_OK}, f"GET statuses {statuses} under writers, expected OK only")
        counted = await tb.read_stats(["STAT_LOCKED_PATH", "STAT_CAS_ISSUED", "STAT_RESP_UNSUPP", "STAT_RESP_OK"])
        check(counted["STAT_LOCKED_PATH"] > 1 and counted["STAT_CAS_ISSUED"] > 1, f"statistics {counted}")
        check(counted["STAT_RESP_UNSUPP"] == 4 and counted["STAT_RESP_OK"] == 301, f"statistics {counted}")
        images = [t for _, t in sent if t.ttype == MWR and t.ro]
        check(not images, f"{len(images)} image writes in a build without PUT")
        releases = sum(1 for _, t in sent if t.ttype == MWR and not t.ro)
        self.logger.info("%d writer updates, %d locked GETs, %d releases, no image write", stats.updates,
                         counted["STAT_LOCKED_PATH"], releases)


@pyuvm.test()
class NoIdoAttributes(UkvBase):
    """Build without IDO: no TLP carries IDO although every table asks for it."""

    async def scenario(self, tb):
        k = tb.k
        _, ido_built, _ = build_options()
        check(not ido_built, "NoIdoAttributes runs in the build without IDO")
        entries = []
        for table in range(8):
            image = tb.add_table(table, 4 + table % 3, 64, req_id=0x0300 + 0x11 * table, ido=True, put=True)
            entries += populate(tb, image, 6, start=100 * table, value_len=lambda i: [20, 64, 300][i % 3])
        tb.msi_address = HOST_BASE + 0x8000
        await tb.configure(MSI_ADDR_LO=tb.msi_address & 0xFFFFFFFF, MSI_ADDR_HI=tb.msi_address >> 32,
                           MSI_DATA=0x1D0, MSI_CTRL=1, **locked_config(tb, lease=16384, budget=1))
        await check_build_register(tb)
        for table in range(8):
            ctrl = await tb.read_reg(table_register(k, table, "CTRL"))
            check(ctrl & 0x3 == 0x3, f"table {table} CTRL reads {ctrl:#x}")
        sent = engine_tlps(tb)

        # Force an MSI with one error completion
        failed = []

        def inject(tlp, now):
            if tlp.ttype == MRD and tlp.len_dw == 16 and not failed:
                failed.append(tlp.addr)
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(inject)
        stats = tb.new_writer_stats()
        hot = [entries[6 * table] for table in range(8)]
        until = tb.now + 6000
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: tb.rng.choice(hot), tb.rng, (20, 200), (5, 30),
                                        lambda e: None, stats, until, lambda: tb.now), tb.now)
        for index in range(240):
            entry = entries[index % len(entries)] if index % 3 else hot[index % 8]
            if index % 5 == 2:
                size = tb.rng.randint(0, 64 * entry.lines - 40)
                put(tb, entry.key, random_bytes(tb.rng, size), table=entry.table, allowed={k.ST_ERROR},
                    not_before=tb.now + 20 * index)
            else:
                get(tb, entry.key, table=entry.table, allowed={k.ST_ERROR}, not_before=tb.now + 20 * index)
        for ido in (1, 1, 0, 1):
            check(await tb.read_reg(k.REG_ID, ido=ido, ro=ido) == k.ID_VALUE, "ID read with IDO")
        await tb.drain(60000)

        kinds = {}
        for _, tlp in sent:
            kind = "msi" if tlp.ttype == MWR and tlp.addr == tb.msi_address else \
                ("release" if tlp.ttype == MWR and not tlp.ro else tlp.name)
            kinds.setdefault(kind, [0, 0])
            kinds[kind][0] += 1
            kinds[kind][1] += tlp.ido
        self.logger.info("TLPs sent by kind (count, with IDO): %s", kinds)
        check(all(with_ido == 0 for _, with_ido in kinds.values()), f"TLPs with IDO in a build without IDO: {kinds}")
        for kind in ("MRd", "CAS", "MWr", "release", "CplD", "msi"):
            check(kinds.get(kind, [0])[0] > 0, f"no {kind} sent, so its IDO bit went unchecked")
        tables = {tlp.req_id for _, tlp in sent if tlp.ttype in (MRD, CAS)}
        check(tables == {0x0300 + 0x11 * table for table in range(8)}, f"requester IDs seen {sorted(tables)}")


@pyuvm.test()
class OneTableAbsent(UkvBase):
    """Build with one table: tables 1 to 7 are absent, table 0 serves GET and PUT."""

    async def scenario(self, tb):
        k = tb.k
        _, _, tables = build_options()
        check(tables == 1, "OneTableAbsent runs in the build with one table")
        image = tb.add_table(0, 6, 128, put=True)
        entries = populate(tb, image, 16)
        await tb.configure()
        await check_build_register(tb)

        # Write every descriptor field of the absent tables
        fields = {"BASE_LO": 0x12345640, "BASE_HI": 0x2, "GEOMETRY": 6, "REQ_ID": 0x0500, "CTRL": 0x7}
        for table in range(1, 8):
            for name, value in fields.items():
                await tb.write_reg(table_register(k, table, name), value + table)
        for table in range(1, 8):
            for name in list(fields) + ["INFLIGHT"]:
                got = await tb.read_reg(table_register(k, table, name))
                check(got == 0, f"table {table} {name} reads {got:#x} in the build with one table, expected 0")
        self.logger.info("descriptors of tables 1 to 7 read zero after writes")

        # Mix requests to the absent tables with GETs and PUTs on table 0
        target = entries[3]
        expected = []
        for index in range(56):
            entry = entries[index % len(entries)]
            absent = 1 + index % 7
            expected.append(get(tb, entry.key, table=absent, expect={"status": k.ST_BAD_TABLE}))
            if index % 4 == 0:
                record = tb.send(tb.request(OP_PUT, entry.key, absent, b"absent"))
                check(record.fate == "answer", f"model serves a PUT to absent table {absent}")
                record.expect = {"status": record.detail}
            # A GET of the PUT's key may still be in flight when the PUT below is
            # admitted, and may then return either value, so the linearizability
            # check judges it
            if entry is target:
                get(tb, entry.key, expect={"status": k.ST_OK})
            else:
                get(tb, entry.key, expect=expect_current(tb, entry.key))
        old = tb.tables[0].read_object(target.key)
        value = random_bytes(tb.rng, 50)
        put(tb, target.key, value, expect={"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": (old["version"] + 2) & 0xFFFFFFFF},
            not_before=tb.now + 3000)
        await tb.drain()
        counted = await tb.read_stats(["STAT_RESP_BAD_TABLE", "STAT_RESP_UNSUPP", "STAT_RESP_OK"])
        check(counted == {"STAT_RESP_BAD_TABLE": 56, "STAT_RESP_UNSUPP": 14, "STAT_RESP_OK": 58},
              f"statistics {counted}, expected 56 BAD_TABLE, 14 UNSUPPORTED and 58 OK")
        for table in range(8):
            inflight = await tb.read_reg(table_register(k, table, "INFLIGHT"))
            check(inflight == 0, f"table {table} INFLIGHT {inflight} after draining")


# eight tables

async def read_inflight(tb, table):
    issued = tb.now
    value = await tb.read_reg(table_register(tb.k, table, "INFLIGHT"))
    return value, inflight_bound(tb, table, issued, tb.now)


@pyuvm.test()
class EightTables(UkvBase):
    """All eight tables live with their own base, geometry, requester ID, IDO and PUT enables; one is
    disabled and drained while the others keep running."""

    tables = 8
    disabled = 3

    def config(self):
        cfg = super().config()
        cfg.lifetime_limit = 80000
        return cfg

    async def scenario(self, tb):
        k = tb.k
        rng = tb.rng
        entries = {}
        for table in range(self.tables):
            geom = 3 + table
            image = tb.add_table(table, geom, 96, req_id=0x0210 + 0x101 * table, ido=bool(table % 2),
                                 put=table % 3 != 2)
            entries[table] = populate(tb, image, 12, start=1000 * table,
                                      key_len=lambda i: 1 + i % 32, value_len=lambda i: [8, 64, 200, 400][i % 4])
        await tb.configure(**locked_config(tb, lease=16384, budget=2))
        sent = engine_tlps(tb)
        base = {table: (0x0210 + 0x101 * table, int(table % 2)) for table in range(self.tables)}

        self.logger.info("holding one key per table: INFLIGHT must count the waiting GETs of each table")
        held = {}
        waiting = {}
        for table in range(self.tables):
            entry = entries[table][0]
            held[table] = (entry, hold_lock(tb, entry))
            value = tb.tables[table].read_object(entry.key)["value"]
            waiting[table] = [get(tb, entry.key, table=table, expect={"status": k.ST_OK, "value": value})
                              for _ in range(1 + table % 3)]
        everything = [r for records in waiting.values() for r in records]
        await tb.wait_for(lambda: all(r.sent is not None for r in everything), 5000, "waiting GETs received")
        await tb.cycles(400)
        for table in range(self.tables):
            value = await tb.read_reg(table_register(k, table, "INFLIGHT"))
            check(value == len(waiting[table]), f"table {table} INFLIGHT {value} with {len(waiting[table])} "
                                                f"GETs waiting on a held lock")
        check(all(r.response is None for r in everything), "a GET was answered while its lock was held")
        for entry, version in held.values():
            release_lock(tb, entry, version)
        await tb.drain(40000)
        for table in range(self.tables):
            value = await tb.read_reg(table_register(k, table, "INFLIGHT"))
            check(value == 0, f"table {table} INFLIGHT {value} after its GETs were answered")

        self.logger.info("mixed traffic on every table with host writers")
        stats = tb.new_writer_stats()
        hot = [entries[table][index] for table in range(self.tables) for index in (1, 2)]
        until = tb.now + 20000
        for _ in range(3):
            tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: rng.choice(hot), rng, (20, 200), (20, 120),
                                            lambda e: random_bytes(rng, decode_object(
                                                tb.host.mem.load(e.addr, 8))["value_len"]),
                                            stats, until, lambda: tb.now), tb.now)
        samples = []
        disabled_at = None
        after_disable = []
        drained_at = None
        for index in range(640):
            if index == 320:
                disabled_at = await self.disable(tb, self.disabled)
            table = index % self.tables if index % 5 else rng.randrange(self.tables)
            entry = rng.choice(entries[table][:6]) if rng.random() < 0.5 else rng.choice(entries[table])
            delay = tb.now + rng.randint(0, 20)
            if rng.random() < 0.25:
                size = rng.randint(0, 64 * entry.lines - 40)
                record = put(tb, entry.key, random_bytes(rng, size), table=table, not_before=delay)
            else:
                record = get(tb, entry.key, table=table, not_before=delay)
            if disabled_at is not None and table == self.disabled:
                after_disable.append(record)
            if index % 16 == 0:
                sampled = index // 16 % self.tables
                value, bound = await read_inflight(tb, sampled)
                samples.append((sampled, value, bound))
                check(value <= bound, f"table {sampled} INFLIGHT {value} exceeds the {bound} requests that may be "
                                      f"in flight")
            if disabled_at is not None and drained_at is None and index % 8 == 0:
                value, bound = await read_inflight(tb, self.disabled)
                self.logger.info("disabled table INFLIGHT %d at cycle %d, at most %d in flight", value, tb.now, bound)
                check(value <= bound, f"disabled table INFLIGHT {value} exceeds {bound}")
                if value == 0:
                    drained_at = tb.now
            await tb.cycles(rng.randint(0, 12))
        await tb.drain(60000)
        if drained_at is None:
            value, _ = await read_inflight(tb, self.disabled)
            check(value == 0, f"disabled table INFLIGHT {value} after draining")
            drained_at = tb.now
        self.logger.info("table %d disabled at cycle %d, INFLIGHT zero by cycle %d while the others ran",
                         self.disabled, disabled_at, drained_at)
        check(max(value for _, value, _ in samples) > 0, "INFLIGHT never read above zero during traffic")

        statuses = [r.response.status for r in after_disable]
        check(len(statuses) >= 20 and all(s == k.ST_BAD_TABLE for s in statuses),
              f"{len(statuses)} requests to the disabled table after the disable, statuses {sorted(set(statuses))}")
        others = [r for r in tb.model.records.values() if r.request.table != self.disabled
                  and r.accepted is not None and r.accepted > disabled_at]
        check(others and all(r.response.status not in (k.ST_BAD_TABLE,) for r in others),
              "a live table answered BAD_TABLE after another table was disabled")
        for table in range(self.tables):
            value = await tb.read_reg(table_register(k, table, "INFLIGHT"))
            check(value == 0, f"table {table} INFLIGHT {value} after draining")
        await self.check_statistics(tb)

        by_table = {}
        for _, tlp in sent:
            if tlp.ttype in (MRD, CAS) or (tlp.ttype == MWR and tlp.addr != getattr(tb, "msi_address", None)):
                table = tb.checker._table_of(tlp.addr)
                by_table.setdefault(table, set()).add((tlp.req_id, tlp.ido))
        for table in range(self.tables):
            check(by_table.get(table) == {base[table]}, f"table {table} TLPs carry (requester ID, IDO) "
                                                        f"{by_table.get(table)}, expected {base[table]}")
        self.logger.info("requester ID and IDO per table: %s; %d writer updates", by_table, stats.updates)

    async def disable(self, tb, table):
        """Clear a table's ENABLE and switch the model once a read shows the write applied."""
        k = tb.k
        cfg = tb.cfg.engine.tables[table]
        written = tb.now
        ctrl = (cfg.put << k.TBL_CTRL_PUT) | (cfg.ido << k.TBL_CTRL_IDO)
        await tb.write_reg(table_register(k, table, "CTRL"), ctrl)
        check(await tb.read_reg(table_register(k, table, "CTRL")) == ctrl, "TBL_CTRL after the disable")
        cfg.enable = False
        # Requests received shortly before the write may be admitted on either side of it
        for record in tb.model.outstanding():
            if record.request.table == table and (record.sent is None or record.sent > written - 100):
                record.allowed = (record.allowed or set()) | {k.ST_BAD_TABLE}
        tb.log.info("table %d disabled at cycle %d", table, tb.now)
        return tb.now

    async def check_statistics(self, tb):
        k = tb.k
        records = list(tb.model.records.values())
        names = {"OK": k.ST_OK, "NOT_FOUND": k.ST_NOT_FOUND, "BUSY": k.ST_BUSY, "ERROR": k.ST_ERROR,
                 "TOO_LARGE": k.ST_TOO_LARGE, "UNSUPP": k.ST_UNSUPPORTED, "BAD_TABLE": k.ST_BAD_TABLE}
        expected = {f"STAT_RESP_{name}": sum(1 for r in records if r.response.status == status)
                    for name, status in names.items()}
        expected["STAT_TX_FRAMES"] = len(records)
        expected["STAT_RX_FRAMES"] = tb.env.mac_rx.accepted_frames
        counted = await tb.read_stats(list(expected))
        check(counted == expected, f"statistics {counted}, expected {expected}")
        for opcode, name in ((OP_GET, "STAT_GET_REQUESTS"), (OP_PUT, "STAT_PUT_REQUESTS")):
            served = sum(1 for r in records if r.request.opcode == opcode and r.fate == "serve"
                         and r.response.status != k.ST_BAD_TABLE)
            total = sum(1 for r in records if r.request.opcode == opcode)
            got = await tb.read_stat(getattr(k, name))
            check(served <= got <= total, f"{name} {got}, expected between {served} served and {total} received")
        per_table = {}
        for record in records:
            per_table.setdefault(record.request.table, {}).setdefault(record.response.status, 0)
            per_table[record.request.table][record.response.status] += 1
        tb.log.info("responses per table by status: %s", per_table)
