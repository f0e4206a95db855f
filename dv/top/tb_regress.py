# Mixed traffic on eight tables

import json
import os
import random
from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import NullTrigger, RisingEdge

from dv.common.fabric import CAS_MALFORMED, MALFORMED, ReadFault
from dv.common.frames import FLAG_IF_VERSION, OP_DELETE, OP_GET, OP_MULTI_GET, OP_PUT
from dv.common.hostmem import decode_object
from dv.common.tlp import CA, CAS, MRD, UR
from dv.common.writers import (host_delete, host_insert, host_move, host_update, reclaim_deleted,
                               seqlock_update)
from dv.top.env import TestbenchError
from dv.top.regress import BATCH_SETTINGS, CACHE_SETTINGS, CONDITIONAL_SETTINGS, SETTINGS
from dv.top.tb_base import (UkvBase, build_options, check, get, inflight_bound, make_key, multi_get, object_range,
                            populate, put, random_bytes, recovery_config, table_register)

VALUE_LENGTHS = [0, 8, 24, 64, 120, 200, 216, 300, 472]
BAD_FRAMES = [{"truncate": 70}, "tuser", {"ethertype": 0x86DD}, {"ip_version_ihl": 0x46}, {"ip_flags": 1},
              {"dst_mac": "02:00:00:00:00:99"}, {"dst_ip": "10.0.0.99"}, {"proto": 6}, {"dport": 9},
              {"bad_ip_csum": True}, {"bad_udp_csum": True}, {"udp_len_delta": -2}, {"magic": 0x1234},
              {"key_len": 0}, {"key_len": 33}, {"opcode": 0x07}, {"udp_csum_zero": True}]
# The engine may take a completion that arrives before its timeout sweep acts, up to 260 cycles past the
# limit and one more sweep round when the slot is busy, so a late completion comes later than that
LATE_MARGIN = 600
# A table's INFLIGHT drops when the context is freed, some cycles after the last beat of the response
INFLIGHT_LAG = 64
# Registers the host agent rewrites under traffic, with the values it may write
TUNABLES = {"RETRY_BUDGET": (1, 7), "QUARANTINE_MAX": (32, 255), "LIFETIME": (1 << 22, 1 << 23)}


def first_problem(text):
    """The earliest of the problems in a failure message, which are listed by source and not by cycle."""
    lines = [line for line in text.splitlines() if line.strip()]
    timed = [(int(line.split(":")[0]), line) for line in lines if line.split(":")[0].isdigit()]
    return min(timed)[1] if timed else (lines[0] if lines else "")


def load_settings(defaults=SETTINGS):
    text = os.environ.get("UKV_REGRESS")
    return dict(defaults, **json.loads(text)) if text else dict({"seed": 1}, **defaults)


class OwnerCache:
    """Memoize the owners of a failure once no later request can change them.

    Owners are the requests open both when the read was sent and when it failed, so after the failure's
    cycle the set is fixed. The error model asks for them at every response, which grows with the square
    of the run's length otherwise.
    """

    def __init__(self, tb):
        self.tb = tb
        self.owners = tb.errors.owners
        self.known = {}
        tb.errors.owners = self.lookup

    def lookup(self, failure):
        key = id(failure)
        if key in self.known:
            return self.known[key][1]
        found = self.owners(failure)
        if self.tb.now > failure.detected:
            self.known[key] = (failure, found)
        return found


@pyuvm.test()
class MixedTraffic(UkvBase):
    """GET, PUT and bad frames on all eight tables with host writers, every fabric freedom, completion faults,
    host register traffic and tables disabled and enabled again under load."""

    defaults = SETTINGS

    def config(self):
        self.settings = settings = load_settings(self.defaults)
        self.seed = settings["seed"]
        cfg = super().config()
        cfg.mac_rx_gap = settings["mac_rx_gap"]
        cfg.mac_tx_ready = settings["mac_tx_ready"]
        cfg.pcie_tx_ready = settings["pcie_tx_ready"]
        cfg.pcie_rx_gap = settings["pcie_rx_gap"]
        cfg.fabric.credit_withhold_probability = settings["credit_withhold"]
        cfg.lifetime_limit = settings["lifetime_watch"]
        return cfg

    async def run_phase(self):
        self.submitted = []
        self.injected = Counter()
        failure = None
        try:
            await super().run_phase()
        except BaseException as error:
            failure = first_problem(str(error)) or type(error).__name__
            raise
        finally:
            self.write_summary(failure)

    def write_summary(self, failure):
        path = os.environ.get("UKV_REGRESS_SUMMARY")
        if not path:
            return
        summary = {"seed": self.seed, "cycles": self.tb.now, "requests": len(self.submitted),
                   "responses": self.tb.model.responses, "failure": failure, "injected": dict(self.injected)}
        with open(path, "w") as handle:
            json.dump(summary, handle)

    def rng(self, actor):
        return random.Random(f"{self.seed}:{actor}")

    async def scenario(self, tb):
        k = tb.k
        s = self.settings
        _, _, self.table_count = build_options()
        self.running = True
        self.quiet = set()
        self.disabling = None
        self.issued = 0
        self.limit = s["cycle_limit"] or 100 * s["requests"] + 100000
        self.logger.info("mixed traffic: seed %d, settings %s", self.seed, json.dumps(s, sort_keys=True))

        # Place every table
        layout = self.rng("layout")
        self.entries = {}
        for table in range(self.table_count):
            image = tb.add_table(table, 3 + table, 96, req_id=0x0210 + 0x101 * table, ido=bool(table % 2),
                                 put=table % 3 != 2)
            self.entries[table] = populate(tb, image, s["entries_per_table"], start=1000 * table,
                                           key_len=lambda i: 1 + i % 32,
                                           value_len=lambda i: layout.choice(VALUE_LENGTHS))
        await tb.configure(**recovery_config(tb, timeout=s["cpl_timeout"], lease=s["lease"], backoff=s["backoff"],
                                             RETRY_BUDGET=s["retry_budget"]))
        OwnerCache(tb)
        self.follow_reconfiguration(tb)
        tb.fabric.add_read_hook(self.fault_hook(tb))
        tb.cycle_hooks.append(self.watchdog)
        if s["trace"]:
            self.trace_stream(tb)

        # Start the actors beside the request stream
        stats = tb.new_writer_stats()
        hot = [entry for table in self.entries for entry in self.entries[table][:2]]
        for index in range(s["writers"]):
            tb.writers.spawn(self.writer(tb, hot, self.rng(f"writer{index}"), stats), tb.now)
        actors = [cocotb.start_soon(self.actor(tb, work)) for work in (self.host_agent(tb), self.toggler(tb),
                                                                        self.bursts(tb))]

        try:
            await self.requests(tb)
        finally:
            self.running = False
        for actor in actors:
            await actor
        self.stop_on_problem(tb)
        self.logger.info("traffic done at cycle %d: %d frames, faults %s, %d writer updates", tb.now,
                         len(self.submitted), dict(self.injected), stats.updates)
        await self.drain(tb)
        tb.final_checks()
        await self.check_accounts(tb)

    # cycle watchdog
    def watchdog(self, now):
        if now > self.limit and not getattr(self, "expired", False):
            self.expired = True
            tb = self.tb
            tb.problem(now, f"cycle watchdog: the run passed {self.limit} cycles with {len(tb.model.outstanding())} "
                            f"requests open and {len(tb.fabric.pending)} reads pending")

    async def actor(self, tb, work):
        """Run one actor and keep its failure for the request stream to report."""
        try:
            await work
        except TestbenchError as error:
            tb.problem(tb.now, str(error))

    async def until(self, condition, what):
        while not condition():
            if getattr(self, "expired", False):
                raise TestbenchError(f"cycle watchdog: {what} not reached by cycle {self.limit}")
            await RisingEdge(self.tb.dut.clk)

    def stop_on_problem(self, tb):
        """Stop the traffic at the first problem, so the run reports it while it is fresh."""
        if not self.settings["stop_early"]:
            return
        found = tb.problems + tb.model.problems + tb.fabric.problems + tb.checker.problems
        if found:
            raise TestbenchError(f"{len(found)} problems:\n" + "\n".join(found[:20]))

    async def drain(self, tb):
        mac = tb.env.mac_rx
        await self.until(mac.idle, "MAC receive queue drained")
        await self.until(lambda: not [r for r in tb.model.outstanding() if r.fate != "lost"], "every answer")
        await self.until(lambda: not [r for r in tb.fabric.pending.values() if not r.abandoned],
                         "every engine read completed")
        await self.until(lambda: not tb.fabric.posted_in_flight(), "every engine write landed")
        await tb.cycles(50)
        self.logger.info("drained at cycle %d after %d responses", tb.now, tb.model.responses)

    # requests
    async def requests(self, tb):
        s = self.settings
        rng = self.rng("traffic")
        mac = tb.env.mac_rx
        for index in range(s["requests"]):
            self.issued = index
            while len(mac.queue) > 6:
                await tb.cycles(4)
            table = rng.choice([t for t in range(self.table_count) if t not in self.quiet])
            entries = self.entries[table]
            entry = rng.choice(entries[:4]) if rng.random() < s["hot_share"] else rng.choice(entries)
            roll = rng.random()
            allowed = {tb.k.ST_ERROR} | ({tb.k.ST_BAD_TABLE} if table == self.disabling else set())
            if roll < s["bad_frame_share"]:
                self.bad_frame(tb, rng, entry, allowed)
            elif roll < s["bad_frame_share"] + s["miss_share"]:
                self.submit(get(tb, make_key(50000 + index, rng.randint(1, 32)), table=table, allowed=allowed))
            elif roll < s["bad_frame_share"] + s["miss_share"] + s["put_share"]:
                size = rng.randint(0, 64 * entry.lines - 40)
                if rng.random() < s["oversize_share"]:
                    size = rng.choice([64 * entry.lines - 39, rng.randint(64 * entry.lines - 39, 480)])
                self.submit(put(tb, entry.key, random_bytes(rng, size), table=table, allowed=allowed))
            else:
                self.submit(get(tb, entry.key, table=table, allowed=allowed))
            if index % 100 == 99:
                self.logger.info("%d frames sent by cycle %d, %d answered, %d open", index + 1, tb.now,
                                 tb.model.responses, len(tb.model.outstanding()))
                self.stop_on_problem(tb)
            await tb.cycles(rng.randint(*s["request_gap"]))

    def submit(self, record):
        self.submitted.append(record)
        return record

    def bad_frame(self, tb, rng, entry, allowed):
        fault = rng.choice(BAD_FRAMES)
        request = tb.request(OP_GET, entry.key, entry.table)
        if fault == "tuser":
            self.submit(tb.send(request, tuser=True))
        else:
            self.submit(tb.send(request, faults=fault, allowed=allowed))
        self.injected["bad frame"] += 1

    # host writers
    def writer(self, tb, hot, rng, stats):
        s = self.settings

        def new_value(entry):
            return random_bytes(rng, decode_object(tb.host.mem.load(entry.addr, 8))["value_len"])
        while self.running:
            yield rng.randint(*s["writer_gap"])
            yield from seqlock_update(tb.host.mem, rng.choice(hot), rng, tuple(s["writer_hold"]), new_value, stats)

    @staticmethod
    def kind_of(record):
        conditional, _ = record.condition
        name = {OP_GET: "GET", OP_PUT: "PUT", OP_DELETE: "DELETE", OP_MULTI_GET: "MULTI_GET"}.get(record.opcode,
                                                                                                "other")
        return ("IF " if conditional else "") + name

    def trace_stream(self, tb):
        """Log every request frame received, every TLP the engine sends, every host request and CAS completion
        it takes, and every completion of a read that has ended."""
        for table, entries in self.entries.items():
            for entry in entries:
                self.logger.info("table %d object %#x of %d lines, bucket %#x, key %r", table, entry.addr,
                                 entry.lines, entry.bucket_addr, entry.key)
        fabric = tb.fabric
        sent, delivered = fabric.from_engine, fabric.delivered

        def on_sent(tlp, now):
            self.logger.info("%d: engine sends %r", now, tlp)
            sent(tlp, now)

        def on_delivered(tlp, read, now):
            if read is None:
                self.logger.info("%d: engine takes host request %r", now, tlp)
            elif read.tlp.ttype == CAS or read.ended is not None:
                self.logger.info("%d: engine takes %r for the %s sent at %d", now, tlp, read.tlp.name, read.sent)
            delivered(tlp, read, now)
        fabric.from_engine, fabric.delivered = on_sent, on_delivered

        def on_cycle(now):
            for record in self.submitted[-16:]:
                if record.sent == now:
                    request = record.request
                    self.logger.info("%d: request %d received, %s of %r on table %d", now, request.request_id,
                                     self.kind_of(record), request.key, request.table)
        tb.cycle_hooks.append(on_cycle)

    # completion faults
    def fault_hook(self, tb):
        s = self.settings
        rng = self.rng("faults")
        kinds = list(s["fault_mix"])
        weights = [s["fault_mix"][kind] for kind in kinds]

        def inject(tlp, now):
            if not self.running:
                return None
            if tlp.ttype == CAS:
                if rng.random() >= s["cas_fault_rate"]:
                    return None
                # A late CAS would take the lock after the engine gave it up, so a CAS is never served late
                kind = rng.choice(s["cas_faults"])
                self.injected[f"cas {kind}"] += 1
                self.logger.info("%d: CAS %s on %r", now, kind, tlp)
                if kind == "status":
                    return {"status": rng.choice([UR, CA])}
                if kind == "malformed":
                    return {"malformed": rng.choice(CAS_MALFORMED)}
                return {"drop": True}
            if tlp.ttype != MRD or rng.random() >= s["read_fault_rate"]:
                return None
            kind = rng.choices(kinds, weights)[0]
            pieces = max(1, tlp.len_dw // 16)
            self.injected[f"read {kind}"] += 1
            self.logger.info("%d: read %s on %r", now, kind, tlp)
            if kind == "status":
                return {"error_piece": rng.randrange(pieces), "status": rng.choice([UR, CA])}
            if kind == "malformed":
                variants = [v for v in MALFORMED if tlp.len_dw > 1 or v != "short"]
                return {"malformed": rng.choice(variants), "bad_piece": rng.randrange(pieces)}
            if kind == "lost":
                return {"drop": True}
            timeout = tb.fabric.cpl_timeout
            late = rng.randint(LATE_MARGIN, max(LATE_MARGIN, timeout // 2))
            return {"late": True, "serve_at": now + timeout + late}
        return inject

    async def bursts(self, tb):
        """Fail every read of one object for a while, so its requests run out of error restarts."""
        s = self.settings
        rng = self.rng("bursts")
        starts = sorted(rng.randint(s["requests"] // 10, s["requests"] * 8 // 10) for _ in range(s["error_bursts"]))
        for start in starts:
            await self.until(lambda: self.issued >= start or not self.running, "error burst start")
            if not self.running:
                return
            table = rng.randrange(self.table_count)
            entry = rng.choice(self.entries[table][:4])
            fault = tb.fabric.add_fault(ReadFault(("object", "chunk0", "chunk1", "line", "version", "locked"),
                                                  status=rng.choice([UR, CA]), persistent=True,
                                                  where=object_range(entry)))
            length = rng.randint(*s["burst_length"])
            self.logger.info("error burst on table %d object %#x for %d cycles", table, entry.addr, length)
            await tb.cycles(length)
            fault.active = False
            self.injected["burst read"] += len(fault.hits)

    # host registers
    async def host_agent(self, tb):
        k = tb.k
        s = self.settings
        rng = self.rng("host")
        counters = {}
        while self.running:
            await tb.cycles(rng.randint(*s["mmio_gap"]))
            roll = rng.random()
            if roll < 0.3 and s["tunables"]:
                name = rng.choice(s["tunables"])
                values = [rng.randint(*TUNABLES[name]) for _ in range(rng.randint(1, 6))]
                offset = getattr(k, "REG_" + name)
                if s["trace"]:
                    self.logger.info("%d: host writes %s %s", tb.now, name, values)
                for value in values:
                    await tb.write_reg(offset, value)
                # Queue writes to another register behind the read
                reading = cocotb.start_soon(tb.read_reg(offset))
                await NullTrigger()
                other = rng.choice([n for n in sorted(TUNABLES) if n != name and n in s["tunables"]] or [name])
                for _ in range(rng.randint(0, 4)):
                    value = rng.randint(*TUNABLES[other])
                    if s["trace"]:
                        self.logger.info("%d: host writes %s %d behind the read", tb.now, other, value)
                    await tb.write_reg(getattr(k, "REG_" + other), value)
                value = await reading
                check(value == values[-1], f"{name} reads {value:#x} after writes of {[hex(v) for v in values]}")
                self.injected["host write"] += len(values)
            elif roll < 0.55:
                table = rng.randrange(self.table_count)
                issued = tb.now
                value = await tb.read_reg(table_register(k, table, "INFLIGHT"))
                bound = inflight_bound(tb, table, issued - INFLIGHT_LAG, tb.now)
                if s["trace"]:
                    self.logger.info("%d: table %d INFLIGHT %d, at most %d", tb.now, table, value, bound)
                check(value <= bound, f"table {table} INFLIGHT {value} exceeds the {bound} requests that may be "
                                      f"in flight between cycles {issued} and {tb.now}")
            elif roll < 0.85:
                index = rng.randrange(k.STAT_READ_REFUSED + 1)
                value = await tb.read_stat(index)
                check(value >= counters.get(index, 0), f"counter {index} went back from {counters.get(index)} "
                                                        f"to {value}")
                counters[index] = value
            else:
                table = rng.randrange(self.table_count)
                cfg = tb.cfg.engine.tables[table]
                expected = {"BASE_LO": cfg.base & 0xFFFFFFFF, "BASE_HI": cfg.base >> 32, "GEOMETRY": cfg.geom,
                            "REQ_ID": cfg.req_id}
                field = rng.choice(sorted(expected))
                value = await tb.read_reg(table_register(k, table, field))
                check(value == expected[field], f"table {table} {field} reads {value:#x}, expected "
                                                f"{expected[field]:#x}")
                check(await tb.read_reg(k.REG_ID) == k.ID_VALUE, "ID register changed under traffic")
            self.injected["host read"] += 1

    # table reconfiguration
    def follow_reconfiguration(self, tb):
        """Requests in flight when their table is disabled may answer NOT_FOUND, ERROR or BAD_TABLE."""
        k = tb.k
        model = tb.model
        errors = tb.errors
        loose = {k.ST_NOT_FOUND, k.ST_ERROR, k.ST_BAD_TABLE}
        verdict = model.verdict
        model.verdict = lambda record, now: None if getattr(record, "reconfigured", False) else verdict(record, now)
        for name in ("_check_get", "_check_put", "_check_delete"):
            def checked(record, where, original=getattr(model, name)):
                if getattr(record, "reconfigured", False) and record.response.status in loose:
                    return []
                return original(record, where)
            setattr(model, name, checked)
        restarts = errors._check_restarts
        errors._check_restarts = lambda record, own: [] if getattr(record, "reconfigured", False) \
            else restarts(record, own)

    async def toggler(self, tb):
        s = self.settings
        rng = self.rng("tables")
        count = s["table_toggles"]
        starts = [s["requests"] * (index + 1) // (count + 1) + rng.randint(-50, 50) for index in range(count)]
        for start in starts:
            await self.until(lambda: self.issued >= start or not self.running, "table toggle start")
            if not self.running:
                return
            await self.toggle(tb, rng, rng.randrange(self.table_count))

    async def toggle(self, tb, rng, table):
        k = tb.k
        cfg = tb.cfg.engine.tables[table]
        ctrl = (cfg.put << k.TBL_CTRL_PUT) | (cfg.ido << k.TBL_CTRL_IDO) | (cfg.delete << k.TBL_CTRL_DELETE)

        # Disable, then switch the model once a read shows the write applied
        self.disabling = table
        open_records = self.mark_in_flight(tb, table)
        await tb.write_reg(table_register(k, table, "CTRL"), ctrl)
        check(await tb.read_reg(table_register(k, table, "CTRL")) == ctrl, f"table {table} CTRL after the disable")
        cfg.enable = False
        self.disabling = None
        open_records += self.mark_in_flight(tb, table)
        self.logger.info("table %d disabled at cycle %d with %d requests open", table, tb.now, len(open_records))
        self.injected["table disable"] += 1

        # Rewrite the descriptor at once while requests are in flight, or later once INFLIGHT is zero
        in_use = rng.random() < 0.5
        if in_use:
            await self.rewrite(tb, table)

        # Keep sending to it, then stop and let its last frames arrive
        await tb.cycles(rng.randint(300, 3000))
        self.quiet.add(table)
        mac = tb.env.mac_rx
        await self.until(lambda: not any(job["record"] is not None and job["record"].request.table == table
                                         for job in list(mac.queue) + ([mac.current] if mac.current else [])),
                         f"table {table} frames received")
        await tb.cycles(64)
        if not in_use:
            while await tb.read_reg(table_register(k, table, "INFLIGHT")):
                if getattr(self, "expired", False):
                    raise TestbenchError(f"cycle watchdog: table {table} INFLIGHT not zero by cycle {self.limit}")
                await tb.cycles(100)
            await self.rewrite(tb, table)

        # Enable, and send to it again once a read shows the write applied
        await tb.write_reg(table_register(k, table, "CTRL"), ctrl | 1 << k.TBL_CTRL_ENABLE)
        check(await tb.read_reg(table_register(k, table, "CTRL")) == ctrl | 1 << k.TBL_CTRL_ENABLE,
              f"table {table} CTRL after the enable")
        cfg.enable = True
        self.quiet.discard(table)
        self.logger.info("table %d enabled again at cycle %d", table, tb.now)

    def mark_in_flight(self, tb, table):
        """Requests in flight on a table being disabled may answer NOT_FOUND, ERROR or BAD_TABLE."""
        k = tb.k
        found = [r for r in tb.model.outstanding() if r.request.table == table and not getattr(r, "reconfigured",
                                                                                                False)]
        for record in found:
            record.reconfigured = True
            record.allowed = (record.allowed or set()) | {k.ST_NOT_FOUND, k.ST_ERROR, k.ST_BAD_TABLE}
        return found

    async def rewrite(self, tb, table):
        """Write the descriptor of a disabled table again with its own values."""
        k = tb.k
        cfg = tb.cfg.engine.tables[table]
        inflight = await tb.read_reg(table_register(k, table, "INFLIGHT"))
        await tb.write_reg(table_register(k, table, "BASE_LO"), cfg.base & 0xFFFFFFFF)
        await tb.write_reg(table_register(k, table, "BASE_HI"), cfg.base >> 32)
        await tb.write_reg(table_register(k, table, "GEOMETRY"), cfg.geom)
        await tb.write_reg(table_register(k, table, "REQ_ID"), cfg.req_id)
        self.logger.info("table %d descriptor written at cycle %d with INFLIGHT %d", table, tb.now, inflight)

    # accounting at the end
    async def check_accounts(self, tb):
        k = tb.k
        records = list(tb.model.records.values())
        drops = Counter(r.detail for r in self.submitted if r.fate == "drop")

        # Counters the testbench can count itself
        statuses = {"OK": k.ST_OK, "NOT_FOUND": k.ST_NOT_FOUND, "BUSY": k.ST_BUSY, "ERROR": k.ST_ERROR,
                    "TOO_LARGE": k.ST_TOO_LARGE, "UNSUPP": k.ST_UNSUPPORTED, "BAD_TABLE": k.ST_BAD_TABLE,
                    "MISMATCH": k.ST_MISMATCH}
        expected = {f"STAT_RESP_{name}": sum(1 for r in records if r.response.status == status)
                    for name, status in statuses.items()}
        expected["STAT_TX_FRAMES"] = len(records)
        expected["STAT_RX_FRAMES"] = tb.env.mac_rx.accepted_frames
        for name in dir(k):
            if name.startswith("STAT_DROP_"):
                expected[name] = drops.get(getattr(k, name), 0)
        expected["STAT_CAS_ISSUED"] = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        expected["STAT_READ_REFUSED"] = 0
        expected["STAT_LIFETIME_EXPIRED"] = 0
        expected["STAT_MMIO_UNSUPP"] = 0
        predicted = tb.errors.expected_counters(tb.now)
        unknown = sorted(name for name, value in predicted.items() if value is None)
        expected.update({name: value for name, value in predicted.items() if value is not None})
        counted = await tb.read_stats(sorted(expected))
        wrong = {name: (counted[name], expected[name]) for name in sorted(expected) if counted[name] != expected[name]}
        check(not wrong, f"counters (read, expected) {wrong}")
        for opcode, name in ((OP_GET, "STAT_GET_REQUESTS"), (OP_PUT, "STAT_PUT_REQUESTS"),
                             (OP_DELETE, "STAT_DELETE_REQUESTS")):
            served = sum(1 for r in records if r.request.opcode == opcode and r.fate == "serve"
                         and r.response.status != k.ST_BAD_TABLE)
            total = sum(1 for r in records if r.request.opcode == opcode)
            got = await tb.read_stat(getattr(k, name))
            check(served <= got <= total, f"{name} {got}, expected between {served} served and {total} received")
        self.logger.info("%d counters match%s", len(expected),
                         f", {' and '.join(unknown)} not predicted (shared failures)" if unknown else "")

        # Error log and MSI
        check(not await tb.check_errors(counters=False), "error log or MSI writes differ from the error model")

        # Every table drained
        for table in range(self.table_count):
            value = await tb.read_reg(table_register(k, table, "INFLIGHT"))
            check(value == 0, f"table {table} INFLIGHT {value} after draining")

        # ERROR only with more failed reads than the error budget, a failed locked read or CAS, or a reconfiguration
        budget = k.ERROR_BUDGET_RESET
        for record in records:
            if record.response.status != k.ST_ERROR or record.fate != "serve" or getattr(record, "reconfigured",
                                                                                          False):
                continue
            failures = tb.errors.candidates(record)
            check(len(failures) > budget or any(f.kind == "cas" or tb.errors.under_lock(record, f) for f in failures),
                  f"request {record.request.request_id} answered ERROR with {len(failures)} failed reads that could "
                  f"be its own ({[(f.kind, f.sent) for f in failures]}), error budget {budget}")
        by_status = Counter(r.response.status for r in records)
        self.logger.info("responses by status %s, %d failed reads or CAS, %d stale completions",
                         dict(sorted(by_status.items())), len(tb.fabric.failures), tb.fabric.stale)


@pyuvm.test()
class MixedConditional(MixedTraffic):
    """GET, PUT, DELETE and conditional PUT and DELETE on eight tables, with host updates, inserts, deletes and
    moves under the host rules, every fabric freedom and credit starvation."""

    defaults = CONDITIONAL_SETTINGS

    async def scenario(self, tb):
        k = tb.k
        s = self.settings
        _, _, self.table_count = build_options()
        self.running = True
        self.quiet = set()
        self.disabling = None
        self.issued = 0
        self.limit = s["cycle_limit"] or 100 * s["requests"] + 100000
        self.logger.info("conditional traffic: seed %d, settings %s", self.seed, json.dumps(s, sort_keys=True))

        # Place every table, DELETE enabled on all but the last
        layout = self.rng("layout")
        self.entries = {}
        self.pool = {}
        for table in range(self.table_count):
            image = tb.add_table(table, 3 + table, s["object_blocks"], req_id=0x0210 + 0x101 * table,
                                 ido=bool(table % 2), put=table % 3 != 2, delete=table != 7)
            self.entries[table] = populate(tb, image, s["entries_per_table"], start=1000 * table,
                                           key_len=lambda i: 1 + i % 32,
                                           value_len=lambda i: layout.choice(VALUE_LENGTHS))
            spare = [make_key(index, 1 + index % 32) for index in
                     range(1000 * table + s["entries_per_table"], 1000 * table + s["key_pool"])]
            self.pool[table] = [entry.key for entry in self.entries[table]] + spare
        registers = recovery_config(tb, timeout=s["cpl_timeout"], lease=s["lease"], backoff=s["backoff"],
                                    RETRY_BUDGET=s["retry_budget"])
        await tb.configure(**registers)
        OwnerCache(tb)
        self.follow_reconfiguration(tb)
        if s["read_fault_rate"] or s["cas_fault_rate"]:
            tb.fabric.add_read_hook(self.fault_hook(tb))
        tb.cycle_hooks.append(self.watchdog)
        if s["trace"]:
            self.trace_stream(tb)

        # Follow the versions that the clients see
        self.seen = {}
        tb.response_listeners.append(self.remember_version)

        # Start the host threads beside the request stream
        self.host_stats = stats = tb.new_writer_stats()
        for index in range(s["writers"]):
            tb.writers.spawn(self.host_thread(tb, self.rng(f"host{index}"), stats), tb.now)
        actors = [cocotb.start_soon(self.actor(tb, work)) for work in (self.host_agent(tb), self.toggler(tb),
                                                                        self.bursts(tb))]
        try:
            await self.requests(tb)
        finally:
            self.running = False
        for actor in actors:
            await actor
        self.stop_on_problem(tb)
        self.logger.info("traffic done at cycle %d: %d frames, host updates %d, inserts %d, deletes %d, moves %d, "
                         "engine deletes reclaimed %d, host operations skipped %d", tb.now, len(self.submitted),
                         stats.updates, stats.inserts, stats.deletes, stats.moves, stats.reclaims, stats.skipped)
        await self.drain(tb)
        tb.final_checks()
        await self.check_accounts(tb)
        by_kind = Counter((self.kind_of(r), r.response.status) for r in self.submitted if r.response is not None)
        self.logger.info("answers by kind and status %s", dict(sorted(by_kind.items())))
        check(stats.inserts + stats.deletes + stats.moves > 0 or s["writers"] == 0, "no host insert, delete or move ran")

    def remember_version(self, record, response):
        k = self.tb.k
        if response.status in (k.ST_OK, k.ST_MISMATCH) and response.version % 2 == 0 and record.fate == "serve":
            request = record.request
            self.seen.setdefault((request.table, request.key), []).append(response.version)

    def expected_version(self, tb, rng, table, key):
        """A version the client saw, an older one, an odd one, the one in memory now, or any even one."""
        seen = self.seen.get((table, key), [])
        roll = rng.random()
        if seen and roll < 0.45:
            return seen[-1]
        if seen and roll < 0.6:
            return rng.choice(seen) - 2 * rng.randint(0, 2) & 0xFFFFFFFF
        if roll < 0.7:
            return rng.getrandbits(32) | 1
        entry = tb.tables[table].entries.get(key)
        if entry is not None and roll < 0.9:
            return tb.host.mem.load32(entry.addr) & ~1
        return rng.getrandbits(31) << 1

    # requests
    async def requests(self, tb):
        s = self.settings
        rng = self.rng("traffic")
        mac = tb.env.mac_rx
        shares = s["mix"]
        kinds = sorted(shares)
        weights = [shares[kind] for kind in kinds]
        loose = {tb.k.ST_ERROR} if s["read_fault_rate"] or s["cas_fault_rate"] or s["error_bursts"] else set()
        for index in range(s["requests"]):
            self.issued = index
            while len(mac.queue) > 6:
                await tb.cycles(4)
            table = rng.choice([t for t in range(self.table_count) if t not in self.quiet])
            pool = self.pool[table]
            key = rng.choice(pool[:s["hot_keys"]]) if rng.random() < s["hot_share"] else rng.choice(pool)
            entry = tb.tables[table].entries.get(key)
            allowed = loose | ({tb.k.ST_BAD_TABLE} if table == self.disabling else set())
            kind = rng.choices(kinds, weights)[0]
            if kind == "get":
                self.submit(get(tb, key, table=table, allowed=allowed))
            elif kind in ("put", "if_put"):
                room = 64 * entry.lines - 40 if entry is not None else 200
                size = rng.randint(0, room)
                if rng.random() < s["oversize_share"]:
                    size = rng.randint(room + 1, 480)
                self.send_request(tb, OP_PUT, key, table, random_bytes(rng, size), kind == "if_put", rng, allowed)
            else:
                self.other_request(tb, rng, kind, table, key, allowed)
            if index % 100 == 99:
                self.logger.info("%d frames sent by cycle %d, %d answered, %d open", index + 1, tb.now,
                                 tb.model.responses, len(tb.model.outstanding()))
                self.stop_on_problem(tb)
            await tb.cycles(rng.randint(*s["request_gap"]))

    def other_request(self, tb, rng, kind, table, key, allowed):
        if kind in ("delete", "if_delete"):
            self.send_request(tb, OP_DELETE, key, table, b"", kind == "if_delete", rng, allowed)

    def send_request(self, tb, opcode, key, table, value, conditional, rng, allowed):
        options = {}
        if conditional:
            options = {"flags": FLAG_IF_VERSION, "expected": self.expected_version(tb, rng, table, key)}
        elif rng.random() < 0.1:
            # The expected version is ignored without IF_VERSION
            options = {"expected": rng.getrandbits(32)}
        self.submit(tb.send(tb.request(opcode, key, table, value, **options), allowed=allowed))

    # host threads
    def host_thread(self, tb, rng, stats):
        s = self.settings
        mix = s["host_mix"]
        kinds = sorted(mix)
        weights = [mix[kind] for kind in kinds]
        hold = tuple(s["writer_hold"])

        def lifetime():
            return s["host_lifetime"]

        def new_value(entry):
            return random_bytes(rng, decode_object(tb.host.mem.load(entry.addr, 8))["value_len"])
        while self.running:
            yield rng.randint(*s["writer_gap"])
            table = rng.randrange(self.table_count)
            image = tb.tables[table]
            for key in reclaim_deleted(tb.host.mem, image, stats, lifetime):
                image.note(key, "absent", None)
            kind = rng.choices(kinds, weights)[0]
            present = [key for key in self.pool[table] if key in image.entries]
            absent = [key for key in self.pool[table] if key not in image.entries]
            if kind == "insert" and absent:
                key = rng.choice(absent)
                yield from host_insert(tb.host.mem, image, key, random_bytes(rng, rng.choice(VALUE_LENGTHS[:7])),
                                       rng, stats)
            elif present and kind in ("update", "delete", "move"):
                hot = [key for key in present if key in self.pool[table][:s["hot_keys"]]]
                key = rng.choice(hot if hot and rng.random() < 0.5 else present)
                entry = image.entries[key]
                if kind == "update":
                    yield from host_update(tb.host.mem, image, entry, rng, hold, new_value, stats)
                elif kind == "delete":
                    yield from host_delete(tb.host.mem, image, entry, rng, hold, stats, lifetime)
                else:
                    yield from host_move(tb.host.mem, image, entry, rng, hold, stats, lifetime,
                                         keep_version=rng.random() < 0.7)


@pyuvm.test()
class MixedConditionalShort(MixedConditional):
    """A short fixed-seed run of the conditional traffic for the regular test suite."""

    defaults = dict(CONDITIONAL_SETTINGS, requests=500, seed=7)


@pyuvm.test()
class MixedBatches(MixedConditional):
    """The conditional traffic with MULTI_GET batches of 1 to 8 keys that share buckets and repeat keys, beside
    single GETs, under host inserts, deletes and moves, every fabric freedom and credit starvation."""

    defaults = BATCH_SETTINGS

    async def scenario(self, tb):
        self.batches = []
        tb.batch_checker.sharing = True
        await super().scenario(tb)
        self.logger.info("%d batches, %d keys, sizes %s", len(self.batches), sum(len(b) for b in self.batches),
                         dict(sorted(Counter(len(b) for b in self.batches).items())))

    def batch_keys(self, tb, rng, table, first):
        """Keys of one batch after the first: each from a bucket the batch already holds or from the pool."""
        s = self.settings
        image = tb.tables[table]
        pool = self.pool[table]
        keys = [first]
        for _ in range(rng.randint(*s["batch_keys"]) - 1):
            if rng.random() < s["same_bucket"]:
                buckets = {image.bucket_addr(key) for key in keys}
                keys.append(rng.choice([key for key in pool if image.bucket_addr(key) in buckets]))
            elif rng.random() < s["hot_share"]:
                keys.append(rng.choice(pool[:s["hot_keys"]]))
            else:
                keys.append(rng.choice(pool))
        return keys

    def other_request(self, tb, rng, kind, table, key, allowed):
        if kind != "batch":
            return super().other_request(tb, rng, kind, table, key, allowed)
        batch = multi_get(tb, self.batch_keys(tb, rng, table, key), table=table, allowed=allowed)
        self.batches.append(batch)
        for record in batch:
            self.submit(record)

    async def check_accounts(self, tb):
        await super().check_accounts(tb)
        k = tb.k
        predicted = tb.model.predicted_counters()
        names = ["STAT_MGET_FRAMES", "STAT_MGET_KEYS", "STAT_BUCKET_SHARED"]
        counted = await tb.read_stats(names)
        wanted = {name: predicted[name] for name in names[:2]}
        check({name: counted[name] for name in names[:2]} == wanted,
              f"batch counters {counted}, expected {wanted}")

        # Keys that wait in a chain or follow a failed read take no line, so the model gives only a bound
        shared = counted["STAT_BUCKET_SHARED"]
        check(shared <= predicted["STAT_BUCKET_SHARED"],
              f"BUCKET_SHARED {shared}, more than the {predicted['STAT_BUCKET_SHARED']} followers of every batch")

        # Check the followers that could not wait in a chain took their leader's line
        checker = tb.batch_checker
        check(checker.groups_shared > 0 and checker.shared_low > 0,
              f"no batch group of two or more keys was seen sharing a bucket read ({checker.groups_shared} groups "
              f"counted, BUCKET_SHARED at least {checker.shared_low}), so sharing was not checked")
        check(checker.shared_low <= shared <= checker.shared_high,
              f"BUCKET_SHARED {shared}, expected {checker.shared_low} to {checker.shared_high}: every follower "
              f"that no open request with its hash could hold in a chain must take its leader's line")
        self.logger.info("batch counters %s, BUCKET_SHARED within %d to %d, at most %d followers", counted,
                         checker.shared_low, checker.shared_high, predicted["STAT_BUCKET_SHARED"])


@pyuvm.test()
class MixedBatchesShort(MixedBatches):
    """A short fixed-seed run of the batch traffic for the regular test suite."""

    defaults = dict(BATCH_SETTINGS, requests=400, seed=9)


@pyuvm.test()
class MixedCache(MixedBatches):
    """The batch traffic with the object cache on half of the tables, host deletes and moves whose memory is
    reused after a small LIFETIME, and cache bits cleared and LIFETIME rewritten under traffic."""

    defaults = CACHE_SETTINGS

    async def scenario(self, tb):
        s = self.settings
        cached = set(s["cache_tables"])
        add_table, configure = tb.add_table, tb.configure

        def add_cached(table, *args, **options):
            return add_table(table, *args, cache=table in cached, **options)

        async def configure_lifetime(**registers):
            await configure(**dict(registers, LIFETIME=s["lifetime"]))
        tb.add_table, tb.configure = add_cached, configure_lifetime
        self.flushes = Counter()
        self.cache_actor = cocotb.start_soon(self.actor(tb, self.cache_agent(tb)))
        await super().scenario(tb)

    async def cache_agent(self, tb):
        """Clear and set a table's cache bit, or rewrite LIFETIME, which flushes every entry."""
        k = tb.k
        s = self.settings
        rng = self.rng("cache")
        await self.until(lambda: getattr(self, "issued", 0) > 0, "traffic start")
        while self.running:
            await tb.cycles(rng.randint(*s["cache_flush_gap"]))
            if not self.running:
                return
            if rng.random() < 0.3:
                await tb.write_reg(k.REG_LIFETIME, s["lifetime"])
                self.flushes["LIFETIME"] += 1
                continue
            table = rng.choice([t for t in s["cache_tables"] if t < self.table_count])
            cfg = tb.cfg.engine.tables[table]
            ctrl = ((cfg.enable << k.TBL_CTRL_ENABLE) | (cfg.put << k.TBL_CTRL_PUT) | (cfg.ido << k.TBL_CTRL_IDO)
                    | (cfg.delete << k.TBL_CTRL_DELETE))
            await tb.write_reg(table_register(k, table, "CTRL"), ctrl)
            await tb.cycles(rng.randint(50, 800))
            await tb.write_reg(table_register(k, table, "CTRL"), ctrl | 1 << k.TBL_CTRL_CACHE)
            self.flushes[f"table {table}"] += 1

    async def check_accounts(self, tb):
        await super().check_accounts(tb)
        await self.cache_actor
        names = ["STAT_CACHE_HITS", "STAT_CACHE_STALE", "STAT_CACHE_FILLS", "STAT_CACHE_FILL_DROPS",
                 "STAT_RESP_OK"]
        counted = await tb.read_stats(names)
        self.logger.info("cache counters %s after flushes %s", counted, dict(self.flushes))
        check(counted["STAT_CACHE_HITS"] > 0 and counted["STAT_CACHE_STALE"] > 0 and counted["STAT_CACHE_FILLS"] > 0,
              f"the run did not exercise the cache: {counted}")
        check(counted["STAT_CACHE_HITS"] <= counted["STAT_RESP_OK"], f"more hits than OK answers: {counted}")
        reuse = sum(1 for image in tb.tables.values() for log in image.key_log.values()
                    for _, what, _ in log if what in ("delete", "move"))
        self.logger.info("%d host deletes and moves, whose memory the host may reuse after %d cycles", reuse,
                         self.settings["host_lifetime"])


@pyuvm.test()
class MixedCacheShort(MixedCache):
    """A short fixed-seed run of the cache traffic for the regular test suite."""

    defaults = dict(CACHE_SETTINGS, requests=800, seed=11)
