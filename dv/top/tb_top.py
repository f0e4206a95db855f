# Top-level tests of ukv_top

import os
import random
import statistics
import struct

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import NullTrigger, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_test

from dv.common import pkg
from dv.common.crc32c import colliding_key, key_hash
from dv.common.fabric import FabricConfig, ReadFault
from dv.common.frames import OP_GET, OP_PUT, build_frame
from dv.common.hostmem import Entry, decode_object, lines_for, object_bytes, put_image, slot_word
from dv.common.tlp import CA, CAS, CPL, CPLD, MRD, MWR, UR
from dv.common.pkg import CLASS_CPL, CLASS_P
from dv.common.writers import Zipf, poisson_writers, seqlock_writer
from dv.model.attempts import AttemptTracer, failure_bound, odd_intervals
from dv.model.kvs import EngineConfig
from dv.top.env import CLOCK_NS, COMPLETER_ID, HOST_BASE, TbConfig, Testbench, TestbenchError, UkvEnv


def build_options():
    text = os.environ.get("UKV_BUILD", "PUT_EN=1,IDO_EN=1,TABLES=8")
    options = dict(item.split("=") for item in text.split(","))
    return int(options["PUT_EN"]), int(options["IDO_EN"]), int(options["TABLES"])


def make_key(index, length=16):
    """Keys are unique per index while the index fits in the key's first bytes."""
    text = index.to_bytes(4, "little") + b"-key-filler-abcdefghijklmnopqrstuvwx"
    return text[:length]


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def populate(tb, image, count, key_len=16, value_len=64, start=0, version=None, lines=None):
    entries = []
    for index in range(start, start + count):
        length = key_len(index) if callable(key_len) else key_len
        size = value_len(index) if callable(value_len) else value_len
        key = make_key(index, length)
        ver = tb.rng.randrange(0, 1 << 31) * 2 if version is None else version
        entries.append(image.insert(key, random_bytes(tb.rng, size), version=ver, lines=lines))
    return entries


def expect_current(tb, key, table=0):
    """Expect the value the object holds now (no writer may touch it)."""
    obj = decode_object(tb.host.mem.load(tb.tables[table].entries[key].addr, tb.tables[table].entries[key].lines * 64))
    return {"status": tb.k.ST_OK, "value": obj["value"], "version": obj["version"], "value_len": obj["value_len"]}


def get(tb, key, table=0, expect=None, allowed=None, not_before=0, client=None):
    record = tb.send(tb.request(OP_GET, key, table, client=client), allowed=allowed, not_before=not_before)
    record.expect = expect
    return record


def put(tb, key, value, table=0, expect=None, allowed=None, not_before=0):
    record = tb.send(tb.request(OP_PUT, key, table, value), allowed=allowed, not_before=not_before)
    record.expect = expect
    return record


def stat_names(k, names):
    return {name: getattr(k, "STAT_" + name) for name in names}


def check(condition, text):
    if not condition:
        raise TestbenchError(text)


class UkvBase(uvm_test):
    seed = 1
    geom = 8

    def config(self):
        put_built, ido_built, tables = build_options()
        engine = EngineConfig(put_built=bool(put_built), ido_built=bool(ido_built), tables_built=tables)
        fabric = FabricConfig(ido_built=bool(ido_built))
        return TbConfig(seed=self.seed, engine=engine, fabric=fabric)

    def build_phase(self):
        self.tb = Testbench(cocotb.top, self.config(), self.logger)
        ConfigDB().set(None, "*", "tb", self.tb)
        self.env = UkvEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        tb = self.tb
        tb.env = self.env
        cocotb.top.clk.value = 0
        await Timer(CLOCK_NS, unit="ns")
        cocotb.top.started.value = 1
        cocotb.start_soon(Clock(cocotb.top.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(tb.run())
        await tb.reset(first=True)
        self.logger.info("%s: seed %d, constants from %s", type(self).__name__, self.seed, tb.k.source)
        try:
            await self.scenario(tb)
            tb.final_checks(credits=getattr(self, "check_credits", True))
        finally:
            tb.stopped = True
        self.logger.info("%s finished at cycle %d after %d responses", type(self).__name__, tb.now,
                         tb.model.responses)
        self.drop_objection()

    async def scenario(self, tb):
        raise NotImplementedError


# MMIO and registers

@pyuvm.test()
class MmioRegisters(UkvBase):
    """Reset values, field widths, byte enables, unsupported accesses, error log."""

    check_credits = True

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()

        # Record each mismatch and go on, so one run lists every register that differs
        def check(condition, text):
            if not condition:
                tb.problem(tb.now, text)

        resets = {k.REG_ID: k.ID_VALUE, k.REG_CTRL: 0,
                  k.REG_BUILD: (tables << k.BUILD_TABLES_LSB) | (ido_built << k.BUILD_IDO) | (put_built << k.BUILD_PUT),
                  k.REG_UDP_PORT: k.UDP_PORT_RESET, k.REG_CPL_TIMEOUT: k.CPL_TIMEOUT_RESET, k.REG_LEASE: k.LEASE_RESET,
                  k.REG_BACKOFF_BASE: k.BACKOFF_BASE_RESET, k.REG_BACKOFF_MAX: k.BACKOFF_MAX_RESET,
                  k.REG_RETRY_BUDGET: k.RETRY_BUDGET_RESET, k.REG_ERROR_BUDGET: k.ERROR_BUDGET_RESET, k.REG_MAC_LO: 0, k.REG_MAC_HI: 0, k.REG_IP_ADDR: 0,
                  k.REG_ERR_STATUS: 0, k.REG_ERR_COUNT: 0, k.REG_MSI_CTRL: 0, k.REG_LIFETIME: k.LIFETIME_RESET,
                  k.REG_QUARANTINE_MAX: k.QUARANTINE_MAX_RESET}
        for table in range(8):
            base = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table
            for field in ("BASE_LO", "BASE_HI", "GEOMETRY", "REQ_ID", "CTRL", "INFLIGHT"):
                resets[base + getattr(k, "REG_TBL_" + field)] = 0
        self.logger.info("reading %d reset values", len(resets))
        for offset, value in resets.items():
            got = await tb.read_reg(offset)
            check(got == value, f"register {offset:#06x} resets to {got:#x}, expected {value:#x}")
        for index in range(k.NUM_STATS):
            check(await tb.read_stat(index) == 0, f"statistics counter {index} not zero after reset")

        self.logger.info("checking field widths")
        table1 = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * 1
        writes = [(k.REG_MAC_LO, 0xDEADBEEF, 0xDEADBEEF), (k.REG_MAC_HI, 0x12345678, 0x5678),
                  (k.REG_IP_ADDR, 0x0A000001, 0x0A000001), (k.REG_UDP_PORT, 0x12345, 0x2345),
                  (k.REG_CPL_TIMEOUT, 0x89ABCDEF, 0x89ABCDEF), (k.REG_LEASE, 0x1234, 0x1234),
                  (k.REG_BACKOFF_BASE, 0xFFFF0040, 0x0040), (k.REG_BACKOFF_MAX, 0xFF, 0xF),
                  (k.REG_RETRY_BUDGET, 0xFF, 0x7), (k.REG_ERROR_BUDGET, 0xFF, 0x7), (k.REG_ERROR_BUDGET, 0, 0),
                  (k.REG_RETRY_BUDGET, 0, 1), (k.REG_LIFETIME, 0xFEDCBA98, 0xFEDCBA98),
                  (k.REG_QUARANTINE_MAX, 0x1FF, 0xFF), (k.REG_QUARANTINE_MAX, 0, 1),
                  (k.REG_MSI_ADDR_LO, 0x11223347, 0x11223344),
                  (k.REG_MSI_ADDR_HI, 0x55667788, 0x55667788), (k.REG_MSI_DATA, 0xCAFEF00D, 0xCAFEF00D),
                  (k.REG_TABLE_BASE + k.REG_TBL_BASE_LO, 0x12345678, 0x12345640),
                  (k.REG_TABLE_BASE + k.REG_TBL_BASE_HI, 0x9ABCDEF0, 0x9ABCDEF0),
                  (k.REG_TABLE_BASE + k.REG_TBL_GEOMETRY, 24, 24),
                  (k.REG_TABLE_BASE + k.REG_TBL_REQ_ID, 0xABCDEF01, 0xEF01),
                  (k.REG_TABLE_BASE + k.REG_TBL_CTRL, 0xFF,
                   (1 << k.TBL_CTRL_ENABLE) | (put_built << k.TBL_CTRL_PUT) | (ido_built << k.TBL_CTRL_IDO))]
        if tables > 1:
            writes.append((table1 + k.REG_TBL_GEOMETRY, 30, 24))
        else:
            writes.append((table1 + k.REG_TBL_GEOMETRY, 5, 0))
        for offset, value, expected in writes:
            await tb.write_reg(offset, value)
            got = await tb.read_reg(offset)
            check(got == expected, f"register {offset:#06x} written {value:#x} reads {got:#x}, expected {expected:#x}")

        self.logger.info("checking byte enables")
        await tb.write_reg(k.REG_MAC_LO, 0x000000AA, first_be=0x1)
        got = await tb.read_reg(k.REG_MAC_LO)
        check(got == 0xDEADBEAA, f"MAC_LO after a byte write reads {got:#x}, expected 0xdeadbeaa")
        await tb.write_reg(k.REG_MAC_LO, 0x55000000, first_be=0x8)
        got = await tb.read_reg(k.REG_MAC_LO, first_be=0x8)
        check(got & 0xFF000000 == 0x55000000, f"MAC_LO byte 3 reads {got:#x}")

        self.logger.info("checking unsupported accesses and the error log")
        value, status = await tb.mmio_read(0x3000)
        check(status == 0 and value == 0, f"unmapped read returned {value} status {status}")
        await tb.write_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT, 0x55)
        check(await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT) == 0, "INFLIGHT took a write")
        await tb.write_reg(k.REG_ID, 0x12345678)
        check(await tb.read_reg(k.REG_ID) == k.ID_VALUE, "ID took a write")
        value, status = await tb.mmio_read(k.REG_ID, len_dw=2)
        check(status == 1, f"2-DW read returned status {status}, expected UR")
        value, status = await tb.mmio_read(k.REG_ID, bar=2)
        check(status == 1, f"read of BAR 2 returned status {status}, expected UR")
        await tb.write_reg(k.REG_IP_ADDR, 0, len_dw=2, data=bytes(8))
        await tb.write_reg(k.REG_IP_ADDR, 0, bar=2)
        check(await tb.read_reg(k.REG_IP_ADDR) == 0x0A000001, "dropped MMIO write changed IP_ADDR")
        status = await tb.read_reg(k.REG_ERR_STATUS)
        check(status == 0x3, f"ERR_STATUS {status:#x}, expected VALID and OVERFLOW")
        code = await tb.read_reg(k.REG_ERR_CODE)
        check(code == k.ERR_MMIO, f"ERR_CODE {code}, expected ERR_MMIO")
        addr = await tb.read_reg(k.REG_ERR_ADDR_LO)
        check(addr == 0x3000, f"ERR_ADDR_LO {addr:#x}, expected the unmapped offset 0x3000")
        count = await tb.read_reg(k.REG_ERR_COUNT)
        check(count == 7, f"ERR_COUNT {count}, expected 7")
        unsupported = await tb.read_stat(k.STAT_MMIO_UNSUPP)
        check(unsupported == 4, f"MMIO_UNSUPP {unsupported}, expected 4")
        await tb.write_reg(k.REG_ERR_STATUS, 0x3)
        check(await tb.read_reg(k.REG_ERR_STATUS) == 0, "ERR_STATUS not cleared by writing ones")

        self.logger.info("checking completion attributes")
        for ro, ido in ((1, 0), (0, 1), (1, 1)):
            check(await tb.read_reg(k.REG_ID, ro=ro, ido=ido) == k.ID_VALUE, "ID with attributes")


@pyuvm.test()
class HostReadAfterWriteBurst(UkvBase):
    """A host read after a burst of host writes returns the last value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 32)
        await tb.configure()
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        for burst in range(6):
            values = [tb.rng.getrandbits(32) for _ in range(12)]
            for value in values:
                await tb.write_reg(k.REG_MSI_DATA, value)
            got = await tb.read_reg(k.REG_MSI_DATA, ido=burst % 2, ro=burst // 2 % 2)
            check(got == values[-1], f"burst {burst}: read {got:#x} after writing {values[-1]:#x} last")
            offsets = [k.REG_MSI_ADDR_HI, k.REG_LEASE, k.REG_CPL_TIMEOUT,
                       k.REG_TABLE_BASE + 7 * k.REG_TABLE_STRIDE + k.REG_TBL_BASE_HI]
            written = {}
            for _ in range(10):
                offset = tb.rng.choice(offsets)
                written.setdefault(offset, []).append(tb.rng.getrandbits(20) + 100000)
                await tb.write_reg(offset, written[offset][-1])
            for offset, values in written.items():
                got = await tb.read_reg(offset)
                if got != values[-1]:
                    which = f"write {values.index(got) + 1} of {len(values)}" if got in values else "no write"
                    raise TestbenchError(f"burst {burst}: register {offset:#x} reads {got:#x} ({which} to it in "
                                         f"this burst of 10), last write {values[-1]:#x}")
            self.logger.info("burst %d read back the last values", burst)
        await tb.drain()


# GET path

@pyuvm.test()
class GetBasic(UkvBase):
    """GETs of keys of every length and values of every size, misses and statistics."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 5, 512)
        sizes = [0, 1, 23, 24, 64, 100, 216, 217, 300, 472]
        entries = populate(tb, image, 40, key_len=lambda i: 1 + i % 32, value_len=lambda i: sizes[i % len(sizes)])
        await tb.configure()
        count = 0
        for round_ in range(2):
            for entry in entries:
                get(tb, entry.key, expect=expect_current(tb, entry.key))
                count += 1
        misses = [make_key(1000 + i, 1 + i % 32) for i in range(12)]
        for key in misses:
            get(tb, key, expect={"status": k.ST_NOT_FOUND})
        self.logger.info("sent %d GETs of present keys and %d misses", count, len(misses))
        await tb.drain()
        stats = await tb.read_stats(["STAT_RX_FRAMES", "STAT_GET_REQUESTS", "STAT_RESP_OK", "STAT_RESP_NOT_FOUND",
                                     "STAT_TX_FRAMES", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH"])
        expected = {"STAT_RX_FRAMES": count + len(misses), "STAT_GET_REQUESTS": count + len(misses),
                    "STAT_RESP_OK": count, "STAT_RESP_NOT_FOUND": len(misses), "STAT_TX_FRAMES": count + len(misses),
                    "STAT_ATTEMPT_FAIL": 0, "STAT_LOCKED_PATH": 0}
        check(stats == expected, f"statistics {stats}, expected {expected}")
        inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
        check(inflight == 0, f"INFLIGHT {inflight} after draining")


@pyuvm.test()
class FrameChecks(UkvBase):
    """One frame per drop reason, and the requests answered at once."""

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        image = tb.add_table(0, 6, 64, put=False)
        tb.add_table(1, 6, 64, put=True, base=HOST_BASE + 0x400000)
        tb.cfg.engine.tables[1].enable = True
        entries = populate(tb, image, 8)
        await tb.configure()
        key = entries[0].key
        drops = [
            ("RUNT", {"truncate": 80}), ("RUNT", {"truncate": 89}),
            ("ETHERTYPE", {"ethertype": 0x86DD}), ("IP_HEADER", {"ip_version_ihl": 0x46}),
            ("IP_HEADER", {"ip_version_ihl": 0x65}), ("FRAGMENT", {"ip_flags": 1}), ("FRAGMENT", {"frag": 8}),
            ("DST_MAC", {"dst_mac": "02:00:00:00:00:02"}), ("DST_MAC", {"dst_mac": "ff:ff:ff:ff:ff:ff"}),
            ("DST_IP", {"dst_ip": "10.0.0.2"}), ("PROTOCOL", {"proto": 6}), ("UDP_PORT", {"dport": 7001}),
            ("IP_CSUM", {"bad_ip_csum": True}), ("UDP_CSUM", {"bad_udp_csum": True}),
            ("LENGTH", {"udp_len_delta": -2}), ("MAGIC", {"magic": 0x554C}), ("KEY_LEN", {"key_len": 0}),
            ("KEY_LEN", {"key_len": 33}),
        ]
        counts = {}
        for reason, faults in drops:
            record = tb.send(tb.request(OP_GET, key), faults=faults)
            check(record.fate == "drop" and record.detail == getattr(k, "STAT_DROP_" + reason),
                  f"model classifies {faults} as {record.fate}/{record.detail}, not DROP_{reason}")
            counts[reason] = counts.get(reason, 0) + 1
        tb.send(tb.request(OP_GET, key), tuser=True)
        counts["MAC_ERROR"] = 1
        truncated = tb.request(OP_GET, key)
        frame = build_frame(truncated, tb.engine_endpoint, truncated.client)
        tb.send_raw(frame[:-1])
        counts["RUNT"] += 1

        # accepted with a zero UDP checksum and junk past the key length
        get(tb, key, expect=expect_current(tb, key))
        zero = tb.request(OP_GET, key)
        record = tb.send(zero, faults={"udp_csum_zero": True})
        record.expect = expect_current(tb, key)
        junk = tb.request(OP_GET, key, key_field_bytes=key + b"\xA5" * (32 - len(key)))
        record = tb.send(junk)
        record.expect = expect_current(tb, key)

        answered = [(tb.request(OP_GET, key), {"opcode": 0x03}, k.ST_UNSUPPORTED),
                    (tb.request(OP_PUT, key, 0, b"x" * 8), {}, k.ST_UNSUPPORTED),
                    (tb.request(OP_GET, key, 5), {}, k.ST_BAD_TABLE),
                    (tb.request(OP_GET, key, 7), {}, k.ST_BAD_TABLE)]
        if put_built:
            answered.append((tb.request(OP_PUT, key, 1, b"y" * 473), {}, k.ST_TOO_LARGE))
        for request, faults, status in answered:
            record = tb.send(request, faults=faults)
            check(record.fate == "answer" and record.detail == status,
                  f"model gives {record.fate}/{record.detail} for request {request.request_id}, expected {status}")
        await tb.drain()
        await tb.cycles(200)
        names = ["RUNT", "MAC_ERROR", "ETHERTYPE", "IP_HEADER", "FRAGMENT", "DST_MAC", "DST_IP", "PROTOCOL",
                 "UDP_PORT", "IP_CSUM", "UDP_CSUM", "LENGTH", "MAGIC", "KEY_LEN"]
        for name in names:
            got = await tb.read_stat(getattr(k, "STAT_DROP_" + name))
            check(got == counts.get(name, 0), f"DROP_{name} counted {got}, expected {counts.get(name, 0)}")
        frames = await tb.read_stat(k.STAT_RX_FRAMES)
        total = sum(counts.values()) + 3 + len(answered)
        check(frames == total, f"RX_FRAMES {frames}, expected {total}")
        expected = {"UNSUPP": sum(1 for _, _, s in answered if s == k.ST_UNSUPPORTED),
                    "BAD_TABLE": 2, "TOO_LARGE": int(bool(put_built))}
        for name, value in expected.items():
            got = await tb.read_stat(getattr(k, "STAT_RESP_" + name))
            check(got == value, f"RESP_{name} counted {got}, expected {value}")


# PUT path

@pyuvm.test()
class PutThenGet(UkvBase):
    """PUT stores the object byte for byte and a GET after it returns the new value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 24, value_len=lambda i: [10, 60, 100, 200, 300, 440][i % 6])
        dead = image.insert(make_key(500), b"gone" * 4, version=10, live=False)
        await tb.configure()
        expectations = []
        for entry in entries[:18]:
            old = tb.tables[0].read_object(entry.key)
            value = random_bytes(tb.rng, tb.rng.randint(0, 64 * entry.lines - 40))
            version = (old["version"] + 2) & 0xFFFFFFFF
            put(tb, entry.key, value, expect={"status": k.ST_OK, "version": version})
            get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": version})
            expectations.append((entry, value, version))
        # two PUTs in a row on one key apply in arrival order
        entry = entries[18]
        old = tb.tables[0].read_object(entry.key)
        first, second = random_bytes(tb.rng, 16), random_bytes(tb.rng, 20)
        put(tb, entry.key, first, expect={"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        put(tb, entry.key, second, expect={"status": k.ST_OK, "version": (old["version"] + 4) & 0xFFFFFFFF})
        get(tb, entry.key, expect={"status": k.ST_OK, "value": second, "version": (old["version"] + 4) & 0xFFFFFFFF})
        expectations.append((entry, second, (old["version"] + 4) & 0xFFFFFFFF))
        # too large, missing, and linked but not live, which fails every attempt
        small = entries[19]
        put(tb, small.key, bytes(64 * small.lines - 39), expect={"status": k.ST_TOO_LARGE})
        put(tb, make_key(900), b"new", expect={"status": k.ST_NOT_FOUND})
        put(tb, dead.key, b"new", expect={"status": k.ST_BUSY})
        await tb.drain()
        for entry, value, version in expectations:
            written = lines_for(len(value))
            stored = tb.host.mem.load(entry.addr, written * 64)
            wanted = struct.pack("<I", version) + put_image(entry.key, value, written)
            if stored != wanted:
                offset = next(i for i in range(len(stored)) if stored[i] != wanted[i])
                raise TestbenchError(f"object of {entry.key!r} ({entry.lines} lines, value {len(value)} bytes) "
                                     f"differs from the PUT image from byte {offset}: stored "
                                     f"{stored[offset:offset + 16].hex()}, expected {wanted[offset:offset + 16].hex()}")
        self.logger.info("%d stored objects match their PUT images byte for byte", len(expectations))
        stats = await tb.read_stats(["STAT_PUT_REQUESTS", "STAT_RESP_TOO_LARGE"])
        check(stats["STAT_PUT_REQUESTS"] == 23 and stats["STAT_RESP_TOO_LARGE"] == 1, f"statistics {stats}")


@pyuvm.test()
class Dr1StagedImageAndVersionReread(UkvBase):
    """PUT images staged while GET version re-reads land late; nothing mixes."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 48, value_len=lambda i: 472 if i % 2 else 200)
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": 300} if tlp.ttype == MRD and tlp.len_dw == 1 else None)
        await tb.configure()
        readers, writers = entries[:24], entries[24:]
        stored = []
        for index in range(96):
            entry = readers[index % len(readers)]
            get(tb, entry.key, expect=expect_current(tb, entry.key))
            if index % 3 == 0:
                target = writers[(index // 3) % len(writers)]
                if target.key not in [e.key for e, _ in stored]:
                    value = random_bytes(tb.rng, 64 * target.lines - 40)
                    put(tb, target.key, value, expect={"status": k.ST_OK})
                    stored.append((target, value))
        await tb.drain()
        for entry, value in stored:
            obj = decode_object(tb.host.mem.load(entry.addr, entry.lines * 64))
            if obj["value"] != value:
                offset = next((i for i in range(min(len(value), len(obj["value"]))) if obj["value"][i] != value[i]),
                              None)
                raise TestbenchError(f"object {entry.key!r} ({entry.lines} lines) holds a mixed value after its PUT: "
                                     f"value length {obj['value_len']} for {len(value)}, first difference at value "
                                     f"byte {offset}")


# corner cases of the locked path

def locked_config(base, lease, budget=None, backoff=16):
    registers = {"LEASE": lease, "BACKOFF_BASE": backoff, "BACKOFF_MAX": 2}
    if budget is not None:
        registers["RETRY_BUDGET"] = budget
    return registers


def hold_lock(tb, entry):
    version = tb.host.mem.load32(entry.addr)
    check(version % 2 == 0, "object already locked")
    tb.host.mem.cas32(entry.addr, version, version + 1, source="writer")
    return version


def release_lock(tb, entry, version):
    tb.host.mem.store32(entry.addr, version + 2, source="writer")


@pyuvm.test()
class BusyAfterLease(UkvBase):
    """A host writer holds the lock through the retry budget and past the lease: BUSY, not a hang."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=3000))
        entry = entries[0]
        version = hold_lock(tb, entry)
        start = tb.now
        record = get(tb, entry.key, expect={"status": k.ST_BUSY})
        await tb.wait_for(lambda: record.accepted is not None, 2000, "GET accepted")
        await tb.wait_for(lambda: tb.now >= record.accepted + 200, 400, "GET admitted")
        for _ in range(3):
            inflight = await tb.read_reg(k.REG_TABLE_BASE + k.REG_TBL_INFLIGHT)
            check(inflight == 1 or record.response is not None, f"INFLIGHT {inflight} with one GET waiting")
            await tb.cycles(37)
        await tb.wait_for(lambda: record.response is not None, 20000, "BUSY response")
        self.logger.info("BUSY after %d cycles", tb.now - start)
        check(tb.host.mem.load32(entry.addr) == version + 1, "engine changed a version a host writer holds")
        release_lock(tb, entry, version)
        get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        stats = await tb.read_stats(["STAT_LEASE_EXPIRED", "STAT_RESP_BUSY", "STAT_LOCKED_PATH"])
        check(stats["STAT_LEASE_EXPIRED"] >= 1 and stats["STAT_RESP_BUSY"] == 1 and stats["STAT_LOCKED_PATH"] == 1,
              f"statistics {stats}")


@pyuvm.test()
class Dr3LeaseExpiryWithCasInFlight(UkvBase):
    """The lease ends while a CAS is in flight and the CAS takes the lock: release, then BUSY."""

    async def scenario(self, tb):
        k = tb.k
        lease = 3000
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=lease))
        entry = entries[0]
        version = hold_lock(tb, entry)
        first_cas = {}

        def cas_hook(tlp, now):
            if tlp.ttype != CAS or tlp.addr != entry.addr:
                return None
            if not first_cas:
                first_cas["time"] = now
                release_at = now + lease - 200

                def release(cycle):
                    if cycle >= release_at and "released" not in first_cas:
                        first_cas["released"] = cycle
                        release_lock(tb, entry, version)
                tb.cycle_hooks.append(release)
                return {"delay": lease + 300 - tb.cfg.fabric.read_latency}
            return None
        tb.fabric.add_read_hook(cas_hook)
        record = get(tb, entry.key, expect={"status": k.ST_BUSY})
        await tb.wait_for(lambda: record.response is not None, 30000, "response")
        await tb.drain()
        final = tb.host.mem.load32(entry.addr)
        check("released" in first_cas, "writer release never happened")
        check(final == version + 4, f"version {final:#x} after the late CAS, expected {version + 4:#x} "
                                    f"(CAS then release by the engine)")
        stats = await tb.read_stats(["STAT_LEASE_EXPIRED", "STAT_RESP_BUSY"])
        check(stats["STAT_LEASE_EXPIRED"] == 1 and stats["STAT_RESP_BUSY"] == 1, f"statistics {stats}")


@pyuvm.test()
class Dr2ExitsWithWaiters(UkvBase):
    """Every final exit of a conflict owner wakes the requests chained behind it."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 12, value_len=100)
        await tb.configure(**locked_config(tb, lease=2500, budget=2))

        self.logger.info("PUT owner answering NOT_FOUND")
        missing = make_key(700)
        put(tb, missing, b"v", expect={"status": k.ST_NOT_FOUND})
        for _ in range(3):
            get(tb, missing, expect={"status": k.ST_NOT_FOUND})
        put(tb, missing, b"w", expect={"status": k.ST_NOT_FOUND})
        await tb.drain()

        self.logger.info("PUT owner answering TOO_LARGE")
        entry = entries[0]
        old = expect_current(tb, entry.key)
        put(tb, entry.key, bytes(64 * entry.lines), expect={"status": k.ST_TOO_LARGE})
        get(tb, entry.key, expect=old)
        value = random_bytes(tb.rng, 30)
        put(tb, entry.key, value, expect={"status": k.ST_OK, "version": old["version"] + 2})
        get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": old["version"] + 2},
            not_before=tb.now + 30)
        await tb.drain()

        self.logger.info("locked GET ending BUSY")
        entry = entries[1]
        version = hold_lock(tb, entry)
        first = get(tb, entry.key, expect={"status": k.ST_BUSY})
        waiters = [get(tb, entry.key, allowed={k.ST_BUSY}) for _ in range(3)]
        later_put = put(tb, entry.key, b"after-busy", allowed={k.ST_BUSY})
        await tb.wait_for(lambda: first.response is not None, 30000, "BUSY response")
        release_lock(tb, entry, version)
        await tb.drain(60000)
        del waiters, later_put

        self.logger.info("locked GET ending ERROR")
        entry = entries[2]
        version = hold_lock(tb, entry)
        injected = []

        def cas_error(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr and not injected:
                injected.append(now)
                release_lock(tb, entry, version)
                return {"status": CA}
            return None
        tb.fabric.add_read_hook(cas_error)
        first = get(tb, entry.key, allowed={k.ST_ERROR})
        waiters = [get(tb, entry.key, allowed={k.ST_ERROR}) for _ in range(2)]
        await tb.drain(60000)
        check(injected, "no CAS reached the host")
        errors = [r for r in [first] + waiters if r.response.status == k.ST_ERROR]
        check(len(errors) == 1, f"{len(errors)} ERROR responses for one CAS error")

        self.logger.info("PUT ending ERROR on its first-line read, no error restart allowed")
        await tb.write_reg(k.REG_ERROR_BUDGET, 0)
        check(await tb.read_reg(k.REG_ERROR_BUDGET) == 0, "ERROR_BUDGET did not take 0")
        entry = entries[3]
        hit = []

        def line0_error(tlp, now):
            if tlp.ttype == MRD and tlp.addr == entry.addr and tlp.len_dw == 16 and not hit:
                hit.append(now)
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(line0_error)
        old = expect_current(tb, entry.key)
        put(tb, entry.key, b"never", expect={"status": k.ST_ERROR})
        get(tb, entry.key, expect=old)
        get(tb, entry.key, expect=old)
        await tb.drain(60000)


@pyuvm.test()
class VersionWrap(UkvBase):
    """Versions wrap through zero while GETs and PUTs run against host writers."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4, value_len=150, version=0xFFFFFFF0)
        await tb.configure(**locked_config(tb, lease=16384))
        stats = tb.new_writer_stats()
        until = tb.now + 9000
        for entry in entries[:2]:
            tb.writers.spawn(seqlock_writer(tb.host.mem, lambda e=entry: e, tb.rng, (20, 100), (300, 600),
                                            lambda e: random_bytes(tb.rng, 150), stats, until, lambda: tb.now), tb.now)
        records = []
        for index in range(80):
            entry = entries[index % 2]
            records.append(get(tb, entry.key, allowed=None, not_before=tb.now + index * 100))
        put(tb, entries[2].key, b"wrap", expect={"status": k.ST_OK, "version": 0xFFFFFFF2})
        await tb.drain(40000)
        versions = [r.response.version for r in records if r.response and r.response.status == k.ST_OK]
        check(any(v < 0x100 for v in versions) and any(v >= 0xFFFFFFF0 for v in versions),
              f"GETs did not see both sides of the wrap: {sorted(set(versions))[:8]}")
        self.logger.info("%d writer updates, %d GETs on both sides of the wrap", stats.updates, len(versions))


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


# completion-error recovery

MSI_ADDRESS = HOST_BASE + 0x8000


def recovery_config(tb, timeout=1500, lease=8000, backoff=256, **registers):
    """Short timeouts and leases for error tests, and MSI on for the error log."""
    tb.msi_address = MSI_ADDRESS
    return {"CPL_TIMEOUT": timeout, "LEASE": lease, "BACKOFF_BASE": backoff, "BACKOFF_MAX": 2,
            "MSI_ADDR_LO": MSI_ADDRESS & 0xFFFFFFFF, "MSI_ADDR_HI": MSI_ADDRESS >> 32,
            "MSI_DATA": 0x5A5A0000 | tb.cfg.seed, "MSI_CTRL": 1, **registers}


def object_range(entry):
    return (entry.addr, entry.addr + 64 * entry.lines)


def bucket_range(entry):
    return (entry.bucket_addr, entry.bucket_addr + 64)


def distinct_buckets(entries, count):
    """The first count entries that share no bucket with each other."""
    chosen = []
    for entry in entries:
        if all(entry.bucket_addr != other.bucket_addr for other in chosen):
            chosen.append(entry)
        if len(chosen) == count:
            return chosen
    raise TestbenchError(f"fewer than {count} entries in distinct buckets")


def report_model(tb):
    """Stop on the first wrong responses, so a test fails for the reason the model saw."""
    if tb.model.problems:
        raise TestbenchError("responses differ from the model:\n" + "\n".join(tb.model.problems[:10]))


def expect_model(tb, **wanted):
    """The model must predict the counters the test was built to produce."""
    report_model(tb)
    predicted = tb.errors.expected_counters(tb.now)
    for name, value in wanted.items():
        check(predicted["STAT_" + name] == value, f"model predicts {name} {predicted['STAT_' + name]}, the test "
                                                  f"was built for {value}; predictions {predicted}")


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
        record = get(tb, entry.key, expect=dict(current, version=(held + 2) & 0xFFFFFFFF))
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
class HostReadAmongWrites(UkvBase):
    """Host register writes offered on every cycle with a host read among them.

    The read must return the value of the last write received before it, and its completion must leave
    within the bound of the interface specification, whatever number of writes follow it.
    """

    bound = 32

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        arrivals = []
        departures = []
        delivered = tb.fabric.delivered
        on_engine_tlp = tb.checker.on_engine_tlp

        def watch_delivery(tlp, read, now):
            if read is None:
                arrivals.append((now, tlp))
            delivered(tlp, read, now)

        def watch_departure(tlp, now):
            if tlp.ttype in (CPL, CPLD):
                departures.append((now, tlp))
            on_engine_tlp(tlp, now)
        tb.fabric.delivered = watch_delivery
        tb.checker.on_engine_tlp = watch_departure

        for round_, (offset, before, after) in enumerate([(k.REG_MSI_DATA, 40, 120), (k.REG_MSI_ADDR_HI, 5, 200),
                                                          (k.REG_MSI_DATA, 90, 60), (k.REG_LEASE, 1, 150)]):
            arrivals.clear()
            departures.clear()
            for _ in range(before):
                await tb.write_reg(offset, tb.rng.getrandbits(20) + 0x100000)
            read = cocotb.start_soon(tb.mmio_read(offset))
            await NullTrigger()
            for _ in range(after):
                await tb.write_reg(offset, tb.rng.getrandbits(20) + 0x100000)
            value, status = await read
            await tb.wait_for(lambda: len(arrivals) == before + after + 1, 4000, "every host request delivered")
            position = next(i for i, (_, t) in enumerate(arrivals) if t.ttype == MRD)
            read_time = arrivals[position][0]
            writes = [t for _, t in arrivals[:position]]
            expected = struct.unpack("<I", writes[-1].payload[:4])[0] if writes else None
            following = [time for time, t in arrivals[position + 1:] if t.ttype == MWR]
            span = (arrivals[-1][0] - arrivals[0][0] + 1) / len(arrivals)
            check(status == 0 and len(departures) == 1, f"round {round_}: status {status}, "
                                                        f"{len(departures)} completions")
            latency = departures[0][0] - read_time
            self.logger.info("round %d: read after %d writes, %d writes followed it (%d before its completion), "
                             "%.2f cycles per host request, completion %d cycles after the read", round_,
                             len(writes), len(following), sum(1 for t in following if t <= departures[0][0]), span,
                             latency)
            check(value == expected, f"round {round_}: read {value:#x} of register {offset:#x}, expected "
                                     f"{expected:#x} from the last of the {len(writes)} writes before it")
            check(latency <= self.bound, f"round {round_}: completion {latency} cycles after the read, bound "
                                         f"{self.bound}")
            check(any(t <= departures[0][0] for t in following),
                  f"round {round_}: no write reached the engine while the read waited")
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class HostReadsBackToBack(UkvBase):
    """Eight host reads back to back among host writes offered on every cycle, with pcie_tx_ready random.

    Each read returns the last write to its register before the group, and each completion leaves within the
    bound of the interface specification from the cycle its read was taken, not counting cycles with
    pcie_tx_ready low.
    """

    bound = 32

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        cfg.pcie_tx_ready = 0.6
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        offsets = [k.REG_MSI_DATA, k.REG_MSI_ADDR_HI] + [
            k.REG_TABLE_BASE + table * k.REG_TABLE_STRIDE + k.REG_TBL_BASE_HI for table in range(2, 8)]
        arrivals = []
        departures = {}
        stalled = set()
        delivered = tb.fabric.delivered
        on_engine_tlp = tb.checker.on_engine_tlp

        def watch_delivery(tlp, read, now):
            if read is None:
                arrivals.append((now, tlp))
            delivered(tlp, read, now)

        def watch_departure(tlp, now):
            if tlp.ttype in (CPL, CPLD):
                departures[tlp.tag] = now
            on_engine_tlp(tlp, now)

        def watch_ready(now):
            if not tb.env.pcie.tx_ready.value:
                stalled.add(now)
        tb.fabric.delivered = watch_delivery
        tb.checker.on_engine_tlp = watch_departure
        tb.cycle_hooks.append(watch_ready)

        last = {offset: 0 for offset in offsets}
        for round_, (before, after) in enumerate([(24, 150), (3, 300), (80, 60), (1, 400)]):
            await tb.cycles(100)
            arrivals.clear()
            departures.clear()
            expected_values = dict(last)
            for _ in range(before):
                offset = tb.rng.choice(offsets)
                expected_values[offset] = last[offset] = tb.rng.getrandbits(32)
                await tb.write_reg(offset, last[offset])

            # Queue the eight reads, then keep writes coming behind them
            order = list(offsets)
            tb.rng.shuffle(order)
            reads = []
            for offset in order:
                reads.append(cocotb.start_soon(tb.mmio_read(offset)))
                await NullTrigger()
            for _ in range(after):
                offset = tb.rng.choice(offsets)
                last[offset] = tb.rng.getrandbits(32)
                await tb.write_reg(offset, last[offset])
            values = [await read for read in reads]
            await tb.wait_for(lambda: len(arrivals) == before + after + len(order), 4000,
                              "every host request delivered")

            positions = [i for i, (_, t) in enumerate(arrivals) if t.ttype == MRD]
            times = [arrivals[i][0] for i in positions]
            check(positions == list(range(before, before + len(order))) and times == list(range(times[0],
                                                                                                times[0] + 8)),
                  f"round {round_}: reads taken at {times}, positions {positions}, expected back to back")
            latencies = []
            for index, position in enumerate(positions):
                taken, tlp = arrivals[position]
                left = departures.get(tlp.tag)
                check(left is not None, f"round {round_}: no completion for the read of {order[index]:#x}")
                latencies.append(left - taken - sum(1 for cycle in range(taken + 1, left + 1) if cycle in stalled))
                value, status = values[index]
                expected = expected_values[order[index]]
                check(status == 0 and value == expected,
                      f"round {round_}: read {index} of register {order[index]:#x} returned {value} status "
                      f"{status}, expected {expected:#x} from the last write before it")
            following = sum(1 for time, t in arrivals[before + len(order):] if t.ttype == MWR
                            and time <= max(departures.values()))
            self.logger.info("round %d: %d writes before, %d after (%d before the last completion), latencies in "
                             "ready cycles %s", round_, before, after, following, latencies)
            check(following > 0, f"round {round_}: no write reached the engine while the reads waited")
            late = [(index, latency) for index, latency in enumerate(latencies) if latency > self.bound]
            check(not late, f"round {round_}: reads (index, ready cycles to the completion) {late} exceed the "
                            f"bound of {self.bound}; all {latencies}")
        for entry in entries:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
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


# resets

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


@pyuvm.test()
class DeleteDuringLockedPath(UkvBase):
    """The host deletes a key while a PUT waits for its lock: the check under the lock fails and the PUT
    restarts, finds no slot and answers NOT_FOUND."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(**locked_config(tb, lease=16384))
        entry = entries[0]
        version = hold_lock(tb, entry)
        cas_seen = []

        def watch_cas(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr:
                cas_seen.append(now)
            return None
        tb.fabric.add_read_hook(watch_cas)
        record = put(tb, entry.key, random_bytes(tb.rng, 64), expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: len(cas_seen) >= 1, 20000, "first CAS of the PUT")

        # Unlink and mark not live under the host's lock, then release
        mem = tb.host.mem
        mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8), source="writer")
        flags = mem.load(entry.addr + 5, 1)[0] & 0xFE
        mem.store(entry.addr + 5, bytes([flags]), source="writer")
        release_lock(tb, entry, version)
        await tb.wait_for(lambda: record.response is not None, 40000, "response to the PUT")
        await tb.drain()
        check(record.response.status == k.ST_NOT_FOUND, f"status {record.response.status}, expected NOT_FOUND")
        # The PUT's CAS takes v+2 to v+3 and its restart releases with v+4
        final = mem.load32(entry.addr)
        check(final == (version + 4) & 0xFFFFFFFF, f"object version {final:#x}, expected {version + 4:#x}")
        obj = decode_object(mem.load(entry.addr, 64))
        check(not obj["live"], "the engine wrote into a deleted object")
        stats = await tb.read_stats(["STAT_RESP_NOT_FOUND", "STAT_CAS_ISSUED"])
        cas_sent = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        check(stats["STAT_RESP_NOT_FOUND"] == 1 and stats["STAT_CAS_ISSUED"] == cas_sent == len(cas_seen),
              f"statistics {stats}, {cas_sent} CAS sent")
        get(tb, entries[1].key, expect=expect_current(tb, entries[1].key))
        await tb.drain()


@pyuvm.test()
class LeaseExpiryDuringPutWrites(UkvBase):
    """Posted credits are withheld and the posted partition of the transmit queue fills, so PUTs that hold
    their locks cannot queue their image writes while their leases end. Each PUT still writes its whole
    image, releases and answers OK."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=1, pd=16)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 1500
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 10, value_len=300)
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        link.held_classes = {"ph", "pd"}
        records = [put(tb, entry.key, random_bytes(tb.rng, 300), expect={"status": k.ST_OK})
                   for entry in entries[:8]]
        await tb.wait_for(lambda: len(tb.checker.grants) >= 6, 20000, "locks granted to the PUTs")
        await tb.cycles(3 * lease)
        held = [addr for addr, grant in tb.checker.grants.items() if not grant["released"]]
        answered = [r for r in records if r.response is not None]
        self.logger.info("%d locks held past the lease with writes waiting, %d PUTs answered", len(held),
                         len(answered))
        check(held and len(answered) < len(records), "no PUT held its lock past the lease with writes waiting")
        link.held_classes = set()
        await tb.wait_for(lambda: all(r.response is not None for r in records), 40000, "every PUT answered")
        await tb.drain()
        statuses = [r.response.status for r in records]
        check(statuses == [k.ST_OK] * len(records), f"statuses {statuses}, expected OK for every PUT")
        for entry in entries[:8]:
            final = tb.host.mem.load32(entry.addr)
            check(final % 2 == 0, f"object {entry.addr:#x} left at odd version {final:#x}")
        stats = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_BUSY"])
        check(stats == {"STAT_RESP_OK": 8, "STAT_RESP_BUSY": 0}, f"statistics {stats}")
        for entry in entries[:8]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class CasBackoffSpacing(UkvBase):
    """CAS retries on an odd version wait the backoff of the interface specification: after the n-th
    odd result, between B and 2B cycles with B = BACKOFF_BASE << min(n - 1, BACKOFF_MAX)."""

    def config(self):
        cfg = super().config()
        cfg.progress_window = 20000
        return cfg

    async def scenario(self, tb):
        k = tb.k
        base, most = 1024, 3
        slack = 300
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 4)
        await tb.configure(LEASE=40000, BACKOFF_BASE=base, BACKOFF_MAX=most)
        entry = entries[0]
        version = hold_lock(tb, entry)
        sends, serves = [], []

        def on_send(tlp, now):
            if tlp.ttype == CAS and tlp.addr == entry.addr:
                sends.append(now)
            return None

        def on_serve(tlp, old, now):
            if tlp.addr == entry.addr:
                serves.append((now, old))
        tb.fabric.add_read_hook(on_send)
        tb.host.cas_hooks.append(on_serve)
        record = put(tb, entry.key, random_bytes(tb.rng, 64), expect={"status": k.ST_OK})
        await tb.wait_for(lambda: len(sends) >= 5, 40000, "five CAS attempts")
        release_lock(tb, entry, version)
        await tb.wait_for(lambda: record.response is not None, 40000, "response to the PUT")
        await tb.drain()
        for attempt in range(1, 4):
            check(serves[attempt - 1][1] % 2 == 1, f"CAS {attempt} did not meet an odd version")
            gap = sends[attempt] - serves[attempt - 1][0]
            low = base << min(attempt - 1, most)
            self.logger.info("retry %d after an odd version: %d cycles, window [%d, %d)", attempt, gap, low,
                             2 * low + slack)
            check(low <= gap < 2 * low + slack, f"retry {attempt} came {gap} cycles after the odd result, "
                                                 f"expected [{low}, {2 * low + slack})")


async def repair_odd_versions(tb):
    """Host repair after a reset: an object the engine left locked gets the next even version."""
    held = set()
    for stats in tb.writer_stats:
        held |= stats.holding
    for image in tb.tables.values():
        for entry in image.entries.values():
            version = tb.host.mem.load32(entry.addr)
            if version % 2 and entry.addr not in held:
                tb.host.mem.store32(entry.addr, version + 1, source="repair")


@pyuvm.test()
class Dr4ResetMidTraffic(UkvBase):
    """Reset with reads and MMIO outstanding; a request in the first cycle after reset."""

    check_credits = True

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 512)
        entries = populate(tb, image, 64, value_len=lambda i: 472 if i % 4 == 0 else 64)
        await tb.configure()
        for index in range(100):
            entry = entries[index % len(entries)]
            if index % 7 == 3:
                put(tb, entry.key, random_bytes(tb.rng, 20))
            else:
                get(tb, entry.key)
        await tb.wait_for(lambda: len(tb.fabric.pending) >= 40, 5000, "40 reads outstanding")
        mmio = [cocotb.start_soon(tb.mmio_read(k.REG_STAT_BASE + 8 * i, timeout=4000)) for i in range(3)]
        await tb.cycles(2)
        tb.env.mac_tx.ready_override = 0
        await tb.cycles(30)
        tb.env.mac_tx.ready_override = None
        self.logger.info("reset at cycle %d with %d reads pending", tb.now, len(tb.fabric.pending))
        await tb.reset(cycles=12)
        first = get(tb, entries[1].key, expect=expect_current(tb, entries[1].key))
        probe = cocotb.start_soon(tb.mmio_read(k.REG_ID))
        for task in mmio:
            try:
                await task
            except TestbenchError:
                pass
        tb.expect_no_response_for_lost()
        await repair_odd_versions(tb)
        first.expect = expect_current(tb, entries[1].key)
        await tb.configure()
        check(await probe == (k.ID_VALUE, 0), "MMIO read issued right after reset")
        for entry in entries[:40]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()
        check(first.response is not None and first.response.status == k.ST_OK, "request after reset not answered OK")


@pyuvm.test()
class MacResetMidFrame(UkvBase):
    """Reset inside a receive frame and inside a transmit frame; both streams restart at a frame boundary."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        entries = populate(tb, image, 8, value_len=472)
        await tb.configure()
        hidden = tb.request(OP_GET, entries[0].key)
        hidden_frame = build_frame(hidden, tb.engine_endpoint, hidden.client)
        value = bytearray(random_bytes(tb.rng, 300))
        value[38:38 + len(hidden_frame)] = hidden_frame
        carrier = put(tb, entries[1].key, bytes(value))
        await tb.wait_for(lambda: tb.env.mac_rx.current is not None and tb.env.mac_rx.index >= 2
                          and tb.env.mac_rx.current["record"] is carrier, 3000, "carrier frame half delivered")
        self.logger.info("receive reset after %d beats of the carrier frame", tb.env.mac_rx.index)
        await tb.reset(cycles=6)
        tb.expect_no_response_for_lost()
        await repair_odd_versions(tb)
        await tb.configure()
        get(tb, entries[2].key, expect=expect_current(tb, entries[2].key))
        await tb.drain()

        tb.env.mac_tx.ready_override = 0
        long_get = get(tb, entries[3].key, expect=expect_current(tb, entries[3].key))
        await tb.wait_for(lambda: int(cocotb.top.mac_tx_tvalid.value) == 1, 5000, "response pending")
        beats = [0]

        def trickle(now):
            if tb.env.mac_tx.beats and len(tb.env.mac_tx.beats) >= 3 * 64:
                tb.env.mac_tx.ready_override = 0
            elif beats[0] < 3:
                tb.env.mac_tx.ready_override = 1
                beats[0] += 1
        tb.cycle_hooks.append(trickle)
        await tb.wait_for(lambda: len(tb.env.mac_tx.beats) >= 3 * 64, 200, "three response beats")
        tb.cycle_hooks.remove(trickle)
        self.logger.info("transmit reset after %d response bytes", len(tb.env.mac_tx.beats))
        await tb.reset(cycles=6)
        tb.env.mac_tx.ready_override = None
        tb.expect_no_response_for_lost()
        check(long_get.response is None, "interrupted response was counted")
        await repair_odd_versions(tb)
        await tb.configure()
        for entry in entries[4:8]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


# ordering

@pyuvm.test()
class PostedStarvationAndIdo(UkvBase):
    """Posted credits at zero under a PUT flood; reads and IDO completions wait behind the stuck writes."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=4, pd=64)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        _, ido_built, _ = build_options()
        image = tb.add_table(0, self.geom, 256, req_id=COMPLETER_ID, ido=True)
        entries = populate(tb, image, 40, value_len=20)
        tb.msi_address = HOST_BASE + 0x8000
        await tb.configure(MSI_ADDR_LO=tb.msi_address & 0xFFFFFFFF, MSI_ADDR_HI=tb.msi_address >> 32,
                           MSI_DATA=0x5A5A0001, MSI_CTRL=1)
        link = tb.env.pcie
        departures = []
        original = tb.checker.on_engine_tlp

        def record(tlp, now):
            departures.append((now, tlp))
            original(tlp, now)
        tb.checker.on_engine_tlp = record

        self.logger.info("PUT flood with posted credits withheld")
        link.held_classes = {"ph", "pd"}
        for entry in entries[:12]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(2500)
        stuck = [addr for addr, grant in tb.checker.grants.items()
                 if grant["images"] == 0 and tb.now - grant["granted"] > 300]
        check(stuck, "no PUT is holding a lock with its image unsent: the flood did not stall posted writes")
        block = tb.now
        late = entries[20:24]
        for entry in late:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        reads = [cocotb.start_soon(tb.mmio_read(k.REG_ID, ido=ido)) for ido in (1, 0)]
        await tb.cycles(2000)
        buckets = {tb.tables[0].bucket_addr(e.key) for e in late}
        early = [t for when, t in departures if when > block and t.ttype in (MRD, CAS) and t.addr in buckets]
        early += [t for when, t in departures if when > block + 200 and t.ttype in (CPL, CPLD)]
        check(not early, f"{len(early)} reads or completions passed stuck posted writes: {early[:3]}")
        link.held_classes = set()
        for task in reads:
            check(await task == (k.ID_VALUE, 0), "MMIO read after the stall")
        await tb.drain()

        self.logger.info("MSI stuck behind withheld credits; an IDO completion must wait for it")
        base = k.REG_TABLE_BASE
        await tb.write_reg(base + k.REG_TBL_REQ_ID, 0x0200)
        tb.cfg.engine.tables[0].req_id = 0x0200
        target = entries[30]
        tb.fabric.add_read_hook(lambda tlp, now: {"error_piece": 0, "status": CA, "delay": 2000}
                                if tlp.ttype == MRD and tlp.addr == target.addr else None)
        get(tb, target.key, allowed={k.ST_ERROR})
        await tb.wait_for(lambda: any(t.ttype == MRD and t.addr == target.addr for _, t in departures), 3000,
                          "object read of the erroring GET")
        link.held_classes = {"ph", "pd"}
        for entry in entries[24:30]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(3500)
        check(not tb.checker.msi, "MSI left although posted credits are withheld")
        check(await tb.read_reg(k.REG_ERR_STATUS, ro=1) & 1, "error not captured while credits were withheld")
        mark = len(departures)
        read = cocotb.start_soon(tb.mmio_read(k.REG_ID, ido=1))
        await tb.cycles(1500)
        link.held_classes = set()
        check(await read == (k.ID_VALUE, 0), "IDO MMIO read")
        await tb.drain()
        after = departures[mark:]
        kinds = [("msi" if t.ttype == MWR and t.addr == tb.msi_address else t.name) for _, t in after]
        check("msi" in kinds, "no MSI was sent for the captured error")
        check(kinds.index("msi") < kinds.index("CplD"), f"IDO completion passed the MSI: {kinds}")
        check(tb.host.mem.load32(tb.msi_address) == 0x5A5A0001, "MSI data not written to its address")


def record_departures(tb, hook=None):
    """Log every engine TLP as it leaves, with an optional hook called on each."""
    departures = []
    original = tb.checker.on_engine_tlp

    def record(tlp, now):
        departures.append((now, tlp))
        original(tlp, now)
        if hook:
            hook(tlp, now)
    tb.checker.on_engine_tlp = record
    return departures


@pyuvm.test()
class CompletionBehindPostedWrites(UkvBase):
    """Host reads need completions that wait behind posted writes stuck without credits. A completion
    leaves only as the ordering table allows: plain ones wait, RO ones and IDO ones of another ID pass."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, ph=4, pd=64)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        _, ido_built, _ = build_options()
        writer_id = 0x0200
        image = tb.add_table(0, self.geom, 256, req_id=writer_id)
        entries = populate(tb, image, 24, value_len=20)
        await tb.configure()
        link = tb.env.pcie
        departures = record_departures(tb)

        # Stall the PUT image writes on posted credits
        link.held_classes = {"ph", "pd"}
        for entry in entries[:10]:
            put(tb, entry.key, random_bytes(tb.rng, 20), expect={"status": k.ST_OK})
        await tb.cycles(2500)
        stuck = [addr for addr, grant in tb.checker.grants.items()
                 if grant["images"] == 0 and tb.now - grant["granted"] > 300]
        check(stuck, "no PUT holds a lock with its image unsent, so no posted write is stuck")
        held_since = tb.now

        # Issue host reads in turn. A completion that waits also holds every later one, because
        # completions keep their order among themselves.
        variants = {"RO": dict(ro=1, ido=0), "IDO": dict(ro=0, ido=1), "plain": dict(ro=0, ido=0)}
        reads = {}
        blocked = False
        for name, attrs in variants.items():
            reads[name] = cocotb.start_soon(tb.mmio_read(k.REG_ID, **attrs))
            await tb.cycles(1500)
            waits = blocked or k.must_wait(CLASS_CPL, attrs["ro"], attrs["ido"], COMPLETER_ID, CLASS_P, writer_id,
                                           ido_built=bool(ido_built))
            done = reads[name].done()
            self.logger.info("%s MMIO read with posted credits held: %s (expected %s)", name,
                             "answered" if done else "waiting", "wait" if waits else "pass")
            check(done != waits, f"{name} MMIO completion {'left' if done else 'stayed'} against the table, "
                                 f"which says {'wait' if waits else 'pass'}")
            blocked = waits

        # Return the credits and expect the waiting completion behind a posted write
        link.held_classes = set()
        for name, task in reads.items():
            check(await task == (k.ID_VALUE, 0), f"{name} MMIO read value")
        await tb.drain()
        after = [(when, t) for when, t in departures if when > held_since]
        kinds = [t.ttype for _, t in after]
        first_write = kinds.index(MWR)
        completions = [index for index, kind in enumerate(kinds) if kind in (CPL, CPLD)]
        waited = [index for index in completions if index > first_write]
        check(waited, "no completion left after the stuck posted writes")


@pyuvm.test()
class ReleasePassesStuckReads(UkvBase):
    """Non-posted credits sit at zero while GET reads wait and a PUT holds its lock. The PUT's image
    writes and release pass the stuck reads, and the PUT answers before any of those reads leaves."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credits = dict(cfg.fabric.credits, nph=4, npd=4)
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 16, value_len=40)
        await tb.configure(**locked_config(tb, lease=16384))
        link = tb.env.pcie
        target = entries[0]
        state = {}

        # Hold non-posted credits once the PUT has sent its read under the lock
        def hold_np(tlp, now):
            grant = tb.checker.grants.get(target.addr)
            if "held" not in state and grant and tlp.ttype == MRD and tlp.addr == target.addr:
                link.held_classes = {"nph", "npd"}
                state["held"] = now
        departures = record_departures(tb, hold_np)
        value = random_bytes(tb.rng, 40)
        old = tb.tables[0].read_object(target.key)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        await tb.wait_for(lambda: "held" in state, 20000, "read of the PUT under its lock")

        # Send GETs whose reads must wait for non-posted credits
        for entry in entries[4:12]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer with non-posted credits held")
        answered = tb.now
        await tb.cycles(200)
        buckets = {tb.tables[0].bucket_addr(e.key) for e in entries[4:12]}
        sent_reads = {t.addr for when, t in departures if when > state["held"] and t.ttype == MRD}
        stuck = buckets - sent_reads
        releases = [when for when, t in tb.checker.releases if t.addr == target.addr]
        self.logger.info("PUT answered at %d with %d of %d GET bucket reads still waiting", answered, len(stuck),
                         len(buckets))
        check(stuck, "every GET read left, so non-posted credits never reached zero")
        check(releases and releases[-1] > state["held"], "release did not leave while reads were stuck")

        # Return the credits and expect the stuck reads after the release
        link.held_classes = set()
        await tb.drain()
        late = [when for when, t in departures if t.ttype == MRD and t.addr in stuck]
        check(min(late) > releases[-1], "a stuck read left before the release")


@pyuvm.test()
class CaseReleaseRo(UkvBase):
    """Protocol model case model_release_ro: the fabric holds a PUT's data writes and offers the release
    first. The release has RO clear, so it lands after both data writes and a GET returns the PUT value."""

    def config(self):
        cfg = super().config()
        cfg.fabric.ro_extra_delay = (300, 300)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        value_v1 = random_bytes(tb.rng, 80)
        target = image.insert(make_key(1), value_v1, version=0)
        check(target.lines == 2, "object of the case must have two lines")
        await tb.configure()
        departures = record_departures(tb)
        value = random_bytes(tb.rng, 80)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": 2})
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer")
        await tb.wait_for(lambda: tb.host.mem.load32(target.addr) == 2, 20000, "release in memory")
        await tb.drain()

        writes = [t for _, t in departures if t.ttype == MWR and target.addr <= t.addr < target.addr + 128]
        data = [t for t in writes if t.addr != target.addr]
        release = [t for t in writes if t.addr == target.addr]
        check(len(release) == 1 and not release[0].ro, f"release {release} must be one write with RO clear")
        check(data and all(t.ro for t in data), "data writes must carry RO")
        landed = [(when, t) for when, t in tb.fabric.landed if target.addr <= t.addr < target.addr + 128]
        release_land = [when for when, t in landed if t.addr == target.addr][0]
        data_land = [when for when, t in landed if t.addr != target.addr]
        check(max(data_land) < release_land, f"release landed at {release_land} before data at {data_land}")
        self.logger.info("data writes landed at %s, release at %d", data_land, release_land)
        got = get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": 2})
        await tb.drain()
        check(got.response is not None, "GET after the PUT not answered")


@pyuvm.test()
class CaseLeaseRelease(UkvBase):
    """Protocol model case model_lease_release: a PUT holds its confirmed lock while its image writes
    cannot leave and the lease expires. The PUT keeps the lock, writes both lines, then releases, and
    answers OK."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 1500
        image = tb.add_table(0, self.geom, 64)
        target = image.insert(make_key(1), random_bytes(tb.rng, 80), version=0)
        check(target.lines == 2, "object of the case must have two lines")
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        state = {}

        # Note the read under the lock, whose completion starts the image writes
        def watch(tlp, now):
            if "check" not in state and tlp.ttype == MRD and tlp.addr == target.addr and \
                    target.addr in tb.checker.grants:
                state["check"] = now
        departures = record_departures(tb, watch)
        value = random_bytes(tb.rng, 80)
        record = put(tb, target.key, value, expect={"status": k.ST_OK, "version": 2})

        # Stop the transmit stream before the image writes can leave, past the lease
        await tb.wait_for(lambda: "check" in state, 20000, "read of the PUT under its lock")
        await tb.wait_for(lambda: tb.now >= state["check"] + tb.cfg.fabric.read_latency - 20, 2000,
                          "completion time of the read under the lock")
        link.tx_ready_override = 0
        await tb.cycles(2 * lease)
        link.tx_ready_override = None

        # Wait for the release itself, because the PUT may answer while its writes are still queued
        await tb.wait_for(lambda: record.response is not None, 20000, "PUT answer")
        await tb.wait_for(lambda: any(t.addr == target.addr for _, t in tb.checker.releases), 20000,
                          "release of the PUT")
        await tb.drain()

        # Check both lines written before the one release
        writes = [t for _, t in departures if t.ttype == MWR and target.addr <= t.addr < target.addr + 128]
        release = [index for index, t in enumerate(writes) if t.addr == target.addr]
        check(release == [len(writes) - 1], f"release is not the last and only one of {writes}")
        covered = set()
        for tlp in writes[:-1]:
            covered |= {(addr - target.addr) // 64 for addr in range(tlp.addr, tlp.addr + 4 * tlp.len_dw)}
        self.logger.info("%d image writes cover lines %s before the release", len(writes) - 1, sorted(covered))
        check(covered == {0, 1}, f"image writes before the release cover lines {sorted(covered)}")
        version = tb.host.mem.load32(target.addr)
        check(version == 2, f"object version {version} after the PUT, expected 2")
        get(tb, target.key, expect={"status": k.ST_OK, "value": value, "version": 2})
        await tb.drain()
        stats = await tb.read_stats(["STAT_RESP_OK", "STAT_RESP_BUSY", "STAT_LEASE_EXPIRED"])
        check(stats["STAT_RESP_OK"] == 2 and stats["STAT_RESP_BUSY"] == 0, f"statistics {stats}")


@pyuvm.test()
class CaseMoveLocked(UkvBase):
    """Protocol model case model_move_unlocked: the host moves an object under its lock while a PUT's
    CAS is in flight. The CAS finds the lock held, the PUT later finds the old object not live, restarts
    and writes its value into the new object, and a GET after it returns that value."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        value_v1 = random_bytes(tb.rng, 20)
        object_a = image.insert(key, value_v1, version=0)
        mem = tb.host.mem
        b_addr = image._allocate(object_a.lines)
        mem.store(b_addr, object_bytes(key, b"", 0, object_a.lines, live=False), source="init")
        mem.watch(b_addr, object_a.lines * 64)
        await tb.configure(**locked_config(tb, lease=16384))
        state = {}

        # Lock object A as the PUT's CAS leaves, copy it to B, then move the slot after the CAS is served
        def move(tlp, now):
            if tlp.ttype != CAS or tlp.addr != object_a.addr or state:
                return None
            state["cas"] = now
            mem.cas32(object_a.addr, 0, 1, source="writer")
            mem.store(b_addr, object_bytes(key, value_v1, 0, object_a.lines), source="writer")
            finish = now + tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter + 200

            def finish_move(cycle):
                if cycle < finish or "moved" in state:
                    return
                state["moved"] = cycle
                word = slot_word(key_hash(key) >> 16, object_a.lines, b_addr)
                mem.store(object_a.bucket_addr + 8 * object_a.slot, struct.pack("<Q", word), source="writer")
                # Keep A known to the stream checker under another name, since the PUT still locks it
                image.entries[key] = Entry(key, b_addr, object_a.lines, 0, object_a.bucket_addr, object_a.slot)
                image.entries[key + b"/moved"] = object_a
                flags = mem.load(object_a.addr + 5, 1)[0] & 0xFE
                mem.store(object_a.addr + 5, bytes([flags]), source="writer")
                release_lock(tb, object_a, 0)
            tb.cycle_hooks.append(finish_move)
            return None
        tb.fabric.add_read_hook(move)
        value = random_bytes(tb.rng, 24)
        record = put(tb, key, value, expect={"status": k.ST_OK})
        await tb.wait_for(lambda: record.response is not None, 40000, "PUT answer")
        await tb.wait_for(lambda: mem.load32(b_addr) % 2 == 0 and mem.load32(b_addr) != 0, 20000,
                          "release of B in memory")
        await tb.drain()
        check("moved" in state, "the host move never ran")
        cas_a = [tlp for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == object_a.addr]
        cas_b = [tlp for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == b_addr]
        check(len(cas_a) >= 2 and cas_b, f"{len(cas_a)} CAS on A and {len(cas_b)} on B, expected a retry on A "
                                         f"and then the lock of B")

        # Check the PUT value in B and the old value in A, not live
        new = decode_object(mem.load(b_addr, 64 * object_a.lines))
        old = decode_object(mem.load(object_a.addr, 64 * object_a.lines))
        self.logger.info("after the PUT: A version %d live %s, B version %d live %s", old["version"], old["live"],
                         new["version"], new["live"])
        check(new["live"] and new["value"] == value and new["version"] % 2 == 0, f"object B {new}")
        check(not old["live"] and old["value"] == value_v1 and old["version"] % 2 == 0, f"object A {old}")
        get(tb, key, expect={"status": k.ST_OK, "value": value, "version": new["version"]})
        await tb.drain()


@pyuvm.test()
class CaseReuseEarly(UkvBase):
    """Protocol model case model_reuse_early: the host deletes an object while a PUT's CAS is in flight,
    the retried CAS takes the lock after the lease and its release waits on a stopped transmit stream.
    The PUT answers BUSY, and the host reuses the object only after that release has reached memory."""

    def config(self):
        cfg = super().config()
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        lease = 2000
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        target = image.insert(key, random_bytes(tb.rng, 20), version=0)
        mem = tb.host.mem
        await tb.configure(**locked_config(tb, lease=lease))
        link = tb.env.pcie
        cas = []
        state = {}

        # Delete under the host lock before the first CAS is served, then hold the retry past the lease
        def on_cas(tlp, now):
            if tlp.ttype != CAS or tlp.addr != target.addr:
                return None
            cas.append(now)
            if len(cas) == 1:
                mem.cas32(target.addr, 0, 1, source="writer")
                mem.store(target.bucket_addr + 8 * target.slot, bytes(8), source="writer")
                flags = mem.load(target.addr + 5, 1)[0] & 0xFE
                mem.store(target.addr + 5, bytes([flags]), source="writer")
                release_lock(tb, target, 0)
                return None
            if len(cas) == 2:
                state["served"] = now + lease + 300
                return {"delay": lease + 300 - tb.cfg.fabric.read_latency}
            return None
        tb.fabric.add_read_hook(on_cas)
        record = put(tb, key, random_bytes(tb.rng, 20), expect={"status": k.ST_BUSY})

        # Stop the transmit stream just before the retried CAS is served, so the release waits
        await tb.wait_for(lambda: "served" in state, 20000, "retried CAS")
        await tb.wait_for(lambda: tb.now >= state["served"] - 20, 5000, "serve time of the retried CAS")
        link.tx_ready_override = 0
        await tb.wait_for(lambda: record.response is not None, 5000, "BUSY answer")
        answered = tb.now
        await tb.cycles(300)
        check(mem.load32(target.addr) == 3, f"version {mem.load32(target.addr)} while the release waits, "
                                            f"expected 3 from the retried CAS")

        # Reuse the object only after the release has landed
        link.tx_ready_override = None
        await tb.wait_for(lambda: mem.load32(target.addr) == 4, 5000, "release of 4 in memory")
        landed = tb.now
        check(len(cas) == 2, f"{len(cas)} CAS sent, expected the first and its retry")
        mem.cas32(target.addr, 4, 5, source="writer")
        value = random_bytes(tb.rng, 20)
        mem.store(target.addr, object_bytes(key, value, 5, target.lines), source="writer")
        word = slot_word(key_hash(key) >> 16, target.lines, target.addr)
        mem.store(target.bucket_addr + 8 * target.slot, struct.pack("<Q", word), source="writer")
        release_lock(tb, target, 4)
        self.logger.info("BUSY at %d, release landed at %d, object reused after it", answered, landed)
        await tb.cycles(500)
        final = decode_object(mem.load(target.addr, 64 * target.lines))
        check(final["version"] == 6 and final["live"] and final["value"] == value, f"reused object {final}")
        get(tb, key, expect={"status": k.ST_OK, "value": value, "version": 6})
        await tb.drain()


@pyuvm.test()
class CaseRecordReuse(UkvBase):
    """Protocol model case model_record_reuse: a locked GET leaves a read-only lock record on an object
    that the host deletes and later reuses at the record's version. A GET that waited behind it samples
    line 0 under a new host lock and line 1 before the host writes it, and must not return the mix."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 64)
        key = make_key(1)
        value_v1, value_v2, value_v3 = (random_bytes(tb.rng, 80) for _ in range(3))
        target = image.insert(key, value_v1, version=0)
        check(target.lines == 2, "object of the case must have two lines")
        mem = tb.host.mem
        lines = 64 * target.lines
        latest = tb.cfg.fabric.read_latency + tb.cfg.fabric.read_jitter
        await tb.configure(**locked_config(tb, lease=16384, budget=1))
        state = {}
        slot = target.bucket_addr + 8 * target.slot

        def at(cycle, action):
            def hook(now):
                if now >= cycle and action not in state.setdefault("done", []):
                    state["done"].append(action)
                    action()
            tb.cycle_hooks.append(hook)

        # Delete the object while the first GET reads it
        def delete():
            mem.store(slot, bytes(8), source="writer")
            flags = mem.load(target.addr + 5, 1)[0] & 0xFE
            mem.store(target.addr + 5, bytes([flags]), source="writer")
            release_lock(tb, target, 0)

        # Write line 1 of the new value and release
        def finish_line1():
            mem.store(target.addr, object_bytes(key, value_v3, 3, target.lines), source="writer")
            release_lock(tb, target, 2)

        # Lock the object as each GET reads it, writing line 0 of a new value for the second
        def on_read(tlp, now):
            if tlp.ttype != MRD or tlp.addr != target.addr or tlp.len_dw < 32:
                return None
            if "first" not in state:
                state["first"] = now
                mem.cas32(target.addr, 0, 1, source="writer")
                at(now + latest + 100, delete)
            elif "reused" in state and "second" not in state:
                state["second"] = now
                mem.cas32(target.addr, 2, 3, source="writer")
                new = object_bytes(key, value_v3, 3, target.lines)
                mem.store(target.addr + 4, new[4:64], source="writer")
                at(now + latest + 300, finish_line1)
            return None
        tb.fabric.add_read_hook(on_read)

        g1 = get(tb, key, expect={"status": k.ST_NOT_FOUND})
        await tb.wait_for(lambda: target.addr in tb.checker.grants, 30000, "lock of the first GET")
        g2 = get(tb, key, expect={"status": k.ST_OK})

        # Reuse at the record's version once the first GET has answered and its last write has landed
        def reuse(now):
            if "reused" in state or g1.response is None or mem.load32(target.addr) != 4:
                return
            state["reused"] = now
            mem.store(target.addr, object_bytes(key, value_v2, 2, target.lines), source="writer")
            mem.store(slot, struct.pack("<Q", slot_word(key_hash(key) >> 16, target.lines, target.addr)),
                      source="writer")
        tb.cycle_hooks.append(reuse)
        await tb.wait_for(lambda: g2.response is not None, 60000, "answer of the second GET")
        await tb.drain()
        check("second" in state, "the second GET never read the reused object")
        reads = [tlp.time for tlp in tb.fabric.sent if tlp.ttype == MRD and tlp.addr == target.addr and
                 tlp.time >= state["second"]]
        locks = [tlp.time for tlp in tb.fabric.sent if tlp.ttype == CAS and tlp.addr == target.addr and
                 tlp.time < state["reused"]]
        self.logger.info("lock CAS of the first GET at %s, reads of the reused object at %s", locks, reads)
        check(locks, "the first GET never locked the object, so no lock record was made")
        check(len(reads) >= 2, "the second GET did not read the reused object again after the mixed sample")
        got = g2.response.value
        self.logger.info("first GET %d, second GET returned %s", g1.response.status,
                         "V2" if got == value_v2 else "V3" if got == value_v3 else "neither value")
        check(got in (value_v2, value_v3), "second GET returned neither V2 nor V3 whole")


@pyuvm.test()
class Dr6SignatureCollision(UkvBase):
    """GETs of key A while a host writer hammers key B, which shares A's bucket and signature."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        key_a = make_key(1)
        key_b = colliding_key(key_a, 6, random.Random(5))
        check(key_hash(key_b) != key_hash(key_a), "collision solver returned the same hash")
        entry_b = image.insert(key_b, random_bytes(tb.rng, 64), version=100)
        entry_a = image.insert(key_a, random_bytes(tb.rng, 64), version=200)
        check(entry_b.slot < entry_a.slot and entry_a.bucket_addr == entry_b.bucket_addr, "layout of the pair")
        await tb.configure(**locked_config(tb, lease=16384, budget=4))
        stats = tb.new_writer_stats()
        until = tb.now + 8000
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: entry_b, tb.rng, (20, 200), (5, 30),
                                        lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        for index in range(80):
            get(tb, key_a, expect=expect_current(tb, key_a), not_before=tb.now + index * 80)
        await tb.drain()
        cas_on_b = tb.checker.counts["CAS"]
        check(cas_on_b == 0, f"{cas_on_b} CAS sent for GETs of A")
        counted = await tb.read_stats(["STAT_KEY_MISMATCH", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH", "STAT_RESP_OK"])
        check(counted["STAT_KEY_MISMATCH"] >= 80 and counted["STAT_ATTEMPT_FAIL"] == 0
              and counted["STAT_LOCKED_PATH"] == 0 and counted["STAT_RESP_OK"] == 80, f"statistics {counted}")
        self.logger.info("writer updated B %d times; A answered 80 times without a failed attempt", stats.updates)


@pyuvm.test()
class Dr10TagValues(UkvBase):
    """Every transmitted read tag has bits 9:8 of 01 or 10 and every lock tag 11."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 60, value_len=lambda i: [64, 300][i % 2])
        await tb.configure(**locked_config(tb, lease=8000, budget=1))
        stats = tb.new_writer_stats()
        until = tb.now + 6000
        tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: tb.rng.choice(entries[:4]), tb.rng, (20, 200), (5, 40),
                                        lambda e: None, stats, until, lambda: tb.now), tb.now)
        for index in range(300):
            entry = entries[index % len(entries)]
            if index % 10 == 5:
                put(tb, entry.key, random_bytes(tb.rng, 20), allowed={k.ST_BUSY})
            else:
                get(tb, entry.key, allowed={k.ST_BUSY})
        await tb.drain(40000)
        reads = sum(n for tag, n in tb.checker.tags.items() if tag >> 8 != 3)
        locks = sum(n for tag, n in tb.checker.tags.items() if tag >> 8 == 3)
        self.logger.info("%d read tags and %d lock tags checked, %d distinct", reads, locks, len(tb.checker.tags))
        check(reads > 600 and locks > 0, f"too few tags seen ({reads} read, {locks} lock)")


# targets

def half_load_latencies(tb, records):
    """Engine latency of each GET beyond its three host round trips."""
    sent = {}
    for tlp in tb.fabric.sent:
        if tlp.ttype == MRD:
            sent.setdefault(tlp.addr, []).append(tlp)
    results = []
    for record in records:
        response = record.response
        if response is None or response.status != tb.k.ST_OK:
            continue
        entry = tb.tables[0].entries[record.request.key]
        window = (record.accepted, record.first_response_beat)
        trips = 0
        count = 0
        for addr in (entry.bucket_addr, entry.addr):
            for tlp in sent.get(addr, []):
                if window[0] <= tlp.time <= window[1] and getattr(tlp, "delivered", None):
                    trips += tlp.delivered - tlp.time
                    count += 1
        if count == 3:
            results.append(window[1] - window[0] - trips)
    return results


class TargetBase(UkvBase):
    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.0
        cfg.mac_tx_ready = 1.0
        cfg.pcie_tx_ready = 1.0
        cfg.pcie_rx_gap = 0.0
        cfg.fabric.read_jitter = 0
        cfg.fabric.credit_withhold_probability = 0.0
        cfg.fabric.credits = {"ph": 32, "pd": 512, "nph": 64, "npd": 64, "cplh": 16, "cpld": 64}
        return cfg


@pyuvm.test()
class TargetThroughput(TargetBase):
    """Target 1: one GET per 13 cycles, 16-byte keys, 64-byte values, uniform keys, 400-cycle host latency."""

    count = 900

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 12, 4096)
        entries = populate(tb, image, 2048)
        await tb.configure()
        start = tb.now + 20
        records = []
        for index in range(self.count):
            entry = tb.rng.choice(entries)
            records.append(get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 13 * index))
        await tb.drain(40000)
        accepted = sorted(r.accepted for r in records)
        answered = sorted(r.answered for r in records)
        skip = 150
        inject = (accepted[-1] - accepted[skip]) / (len(accepted) - 1 - skip)
        respond = (answered[-1] - answered[skip]) / (len(answered) - 1 - skip)
        achieved = max(inject, respond)
        self.logger.info("TARGET throughput (TargetThroughput): %.2f cycles per GET accepted, %.2f answered, "
                         "target 13.0, %d GETs", inject, respond, len(records))
        check(achieved <= 13.0 * 1.01, f"throughput {achieved:.2f} cycles per GET misses the target of 13")


@pyuvm.test()
class TargetLatencyDr9(TargetBase):
    """Target 2 and DR-9: latency beyond three round trips at half load, objects placed across the table."""

    count = 400

    async def scenario(self, tb):
        image = tb.add_table(0, 12, 4096)
        entries = populate(tb, image, 1024, value_len=64)
        deliveries = {}
        original = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                read.tlp.delivered = now
            original(tlp, read, now)
        tb.fabric.delivered = delivered
        await tb.configure()
        start = tb.now + 20
        keys = tb.rng.sample(entries, self.count)
        records = [get(tb, entry.key, expect=expect_current(tb, entry.key), not_before=start + 26 * index)
                   for index, entry in enumerate(keys)]
        await tb.drain(40000)
        latencies = sorted(half_load_latencies(tb, records))
        del deliveries
        check(len(latencies) > self.count * 0.9, f"only {len(latencies)} GETs matched to their three reads")
        median = statistics.median(latencies)
        p99 = latencies[int(0.99 * (len(latencies) - 1))]
        offsets = {entry.addr % 256 for entry in keys}
        self.logger.info("TARGET latency (TargetLatencyDr9): median %.1f, 99th percentile %d cycles beyond three "
                         "round trips, target 120, %d GETs, object offsets %s", median, p99, len(latencies),
                         sorted(offsets))
        check(offsets == {0, 64, 128}, f"objects not spread over every offset of their block: {offsets}")
        check(p99 <= 120 and median <= 120, f"latency median {median} p99 {p99} misses the target of 120")


@pyuvm.test()
class TargetContentionDr8(TargetBase):
    """Target 3 and DR-8: Zipf 0.99 over 64 hot keys, host writes at one ninth of the GET rate."""

    count = 1200

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 10, 256)
        entries = populate(tb, image, 64)
        await tb.configure()
        zipf = Zipf(64, 0.99, random.Random(11))
        order = list(range(64))
        random.Random(12).shuffle(order)
        pick = lambda: entries[order[zipf.sample()]]
        stats = tb.new_writer_stats()
        start = tb.now + 20
        until = start + 13 * self.count
        tb.writers.spawn(poisson_writers(tb.writers, tb.host.mem, pick, tb.rng, (20, 200), 13 * 9,
                                         lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        records = [get(tb, pick().key, not_before=start + 13 * index) for index in range(self.count)]
        await tb.drain(60000)
        counted = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH",
                                       "STAT_RESP_BUSY"])
        gets = counted["STAT_GET_REQUESTS"]
        share = counted["STAT_LOCKED_PATH"] / max(gets, 1)
        statuses = {r.response.status for r in records}
        lifetimes = sorted(r.answered - r.accepted for r in records)
        self.logger.info("GET lifetimes at contention: median %d, 99th percentile %d, longest %d cycles",
                         lifetimes[len(lifetimes) // 2], lifetimes[int(0.99 * (len(lifetimes) - 1))], lifetimes[-1])
        self.logger.info("TARGET contention (TargetContentionDr8): %.2f%% of %d GETs took the locked path "
                         "(target at most 3%%), %d failed attempts, %d host writes, BUSY %d",
                         100 * share, gets, counted["STAT_ATTEMPT_FAIL"], stats.updates, counted["STAT_RESP_BUSY"])
        check(statuses == {k.ST_OK}, f"response statuses {statuses}, expected OK only")
        check(counted["STAT_ATTEMPT_FAIL"] <= 4 * gets, "more than four failed attempts per GET")
        check(share <= 0.03, f"{100 * share:.2f}% of GETs took the locked path, target at most 3%")


class TargetContentionPerGet(TargetBase):
    """Target 3 per GET: each GET's failed attempts and locked-path entries, read from its own TLPs."""

    count = 5000

    def config(self):
        cfg = super().config()
        # A GET of a hot key can wait behind a chain of locked GETs, so use the specification's maximum
        # request lifetime instead of the testbench default
        k = pkg.load()
        largest_backoff = 2 * (k.BACKOFF_BASE_RESET << k.BACKOFF_MAX_RESET)
        cfg.lifetime_limit = k.LEASE_RESET + k.RETRY_BUDGET_RESET * (3 * k.CPL_TIMEOUT_RESET + largest_backoff)
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 10, 256)
        entries = populate(tb, image, 64)
        await tb.configure()
        budget, base, most = k.RETRY_BUDGET_RESET, k.BACKOFF_BASE_RESET, k.BACKOFF_MAX_RESET
        tracer = AttemptTracer(budget, base, most)

        # Feed the tracer from the transmit stream, the completions taken and the responses
        original_tlp = tb.checker.on_engine_tlp

        def on_tlp(tlp, now):
            tracer.engine_tlp(tlp, now)
            original_tlp(tlp, now)
        tb.checker.on_engine_tlp = on_tlp
        original_delivered = tb.fabric.delivered

        def delivered(tlp, read, now):
            if read is not None:
                tracer.completion(read.tlp, tlp, now)
            original_delivered(tlp, read, now)
        tb.fabric.delivered = delivered
        tb.response_listeners.append(lambda record, response: tracer.answer(record, record.first_response_beat))

        zipf = Zipf(64, 0.99, random.Random(self.seed))
        order = list(range(64))
        random.Random(self.seed + 1).shuffle(order)
        pick = lambda: entries[order[zipf.sample()]]
        stats = tb.new_writer_stats()
        start = tb.now + 20
        until = start + 13 * self.count
        tb.writers.spawn(poisson_writers(tb.writers, tb.host.mem, pick, tb.rng, (20, 200), 13 * 9,
                                         lambda e: random_bytes(tb.rng, 64), stats, until, lambda: tb.now), tb.now)
        records = []
        for index in range(self.count):
            entry = pick()
            records.append((get(tb, entry.key, not_before=start + 13 * index), entry))
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 60 * self.count, "every GET received")
        await tb.drain(60000)
        for record, entry in records:
            tracer.add_get(record, entry.key, entry.bucket_addr, entry.addr)
        traces = tracer.run()

        counted = await tb.read_stats(["STAT_GET_REQUESTS", "STAT_ATTEMPT_FAIL", "STAT_LOCKED_PATH",
                                       "STAT_CAS_ISSUED", "STAT_RESP_OK"])
        gets = len(traces)
        locked = sum(1 for t in traces if t.locked)
        share = locked / gets

        # Check the totals without attribution: every optimistic attempt begins with a bucket read, and the
        # last attempt of a GET fails exactly when the GET goes on to the locked path
        buckets = sum(1 for tlp in tb.fabric.sent if tlp.ttype == MRD and tlp.len_dw == 16
                      and image.base <= tlp.addr < image.base + (64 << image.geom))
        cas_sent = sum(1 for tlp in tb.fabric.sent if tlp.ttype == CAS)
        releases = sum(1 for tlp in tb.fabric.sent if tlp.ttype == MWR and tlp.len_dw == 1 and not tlp.ro)
        expected_failed = buckets - gets + counted["STAT_LOCKED_PATH"]
        traced = {"failed": sum(t.failed for t in traces), "locked": locked, "cas": sum(len(t.cas) for t in traces),
                  "skipped rereads": sum(t.skipped_rereads for t in traces)}

        # Bound each GET's failed attempts by the odd intervals of its object while it was open. Its first
        # object read samples after two read latencies, and each attempt samples at least the smallest
        # backoff and two read latencies after the previous one.
        gap = base + 2 * tb.cfg.fabric.read_latency
        intervals = {entry.addr: odd_intervals(tb.host.mem.history[entry.addr]) for entry in entries}
        bounded, over, refuted, troubled = 0, [], 0, 0
        for trace in traces:
            record = trace.record
            bound = failure_bound(intervals[trace.obj], record.accepted, record.answered, gap,
                                  first=2 * tb.cfg.fabric.read_latency)
            beyond = trace.failed > budget or trace.locked > 1
            if bound is not None and bound <= budget and trace.locked <= 1:
                bounded += 1
                refuted += beyond
                continue
            troubled += trace.troubled
            if beyond:
                over.append((record.request.request_id, trace.failed, trace.locked, bound))
        worst = max(traces, key=lambda t: (t.failed + t.locked, len(t.cas)))
        self.logger.info("bucket reads %d, CAS %d, traced %s, %d trace exchanges, %d TLPs or answers that fit no "
                         "GET, %d early retries; counters %s", buckets, cas_sent, traced, tracer.swaps,
                         len(tracer.problems), tracer.early_retries, counted)
        self.logger.info("shortest step latencies used for attribution: %s", tracer.floors)
        self.logger.info("%d GETs within the retry budget by the odd intervals of their object; %d decided by "
                         "attribution, %d of them near a TLP or answer that fits no GET; %d attributed beyond the "
                         "budget but refuted by the bound", bounded, gets - bounded, troubled, refuted)
        waits = sorted(t.start - t.record.sent for t in traces if t.start is not None)
        lifetimes = sorted(t.record.answered - t.record.accepted for t in traces)
        received = sorted(t.record.accepted for t in traces)
        self.logger.info("GETs received over %d cycles for %d offered; admission to first bucket read median %d, "
                         "longest %d cycles; lifetime median %d, longest %d cycles", received[-1] - received[0],
                         13 * (gets - 1), waits[len(waits) // 2], waits[-1], lifetimes[len(lifetimes) // 2],
                         lifetimes[-1])
        self.logger.info("TARGET contention per GET (%s): worst GET %d failed attempts and %d locked-path entries "
                         "with %d CAS (limit %d and 1); %.2f%% of %d GETs took the locked path (target at most 3%%); "
                         "%d host writes", type(self).__name__, worst.failed, worst.locked, len(worst.cas), budget,
                         100 * share, gets, stats.updates)
        for text in tracer.problems[:10]:
            self.logger.info("not attributed: %s", text)
        check(counted["STAT_GET_REQUESTS"] == gets and counted["STAT_RESP_OK"] == gets, f"statistics {counted}")
        check(counted["STAT_ATTEMPT_FAIL"] == expected_failed,
              f"ATTEMPT_FAIL {counted['STAT_ATTEMPT_FAIL']}, expected {expected_failed} from {buckets} bucket reads, "
              f"{gets} GETs and {counted['STAT_LOCKED_PATH']} locked GETs")
        check(counted["STAT_CAS_ISSUED"] == cas_sent, f"CAS_ISSUED {counted['STAT_CAS_ISSUED']}, {cas_sent} sent")
        check(releases == counted["STAT_LOCKED_PATH"],
              f"{releases} releases for LOCKED_PATH {counted['STAT_LOCKED_PATH']}, so a locked GET released twice "
              f"or not at all")
        check(not tracer.violations, f"CAS retries against the locked path rule: {tracer.violations[:4]}")
        check(not over, f"{len(over)} GETs beyond the retry bound (request, failed, locked, bound): {over[:6]}")
        check(share <= 0.03, f"{100 * share:.2f}% of GETs took the locked path, target at most 3%")


@pyuvm.test()
class TargetContentionPerGetSeed1(TargetContentionPerGet):
    seed = 61


@pyuvm.test()
class TargetContentionPerGetSeed2(TargetContentionPerGet):
    seed = 62


@pyuvm.test()
class TargetContentionPerGetShort(TargetContentionPerGet):
    seed = 63
    count = 1500


# random traffic

class RandomTraffic(UkvBase):
    count = 500
    with_reset = False

    def config(self):
        cfg = super().config()
        cfg.mac_rx_gap = 0.2
        cfg.mac_tx_ready = 0.6
        cfg.pcie_tx_ready = 0.7
        cfg.pcie_rx_gap = 0.1
        cfg.fabric.credit_withhold_probability = 0.1
        return cfg

    async def scenario(self, tb):
        k = tb.k
        put_built, _, tables = build_options()
        rng = tb.rng
        image = tb.add_table(0, 7, 512, ido=True)
        entries = populate(tb, image, 96, key_len=lambda i: 1 + i % 32, value_len=lambda i: rng.randint(0, 472))
        if tables > 1:
            other = tb.add_table(3, 5, 128, req_id=0x0300, base=HOST_BASE + 0x500000)
            entries += populate(tb, other, 24, start=200)
        await tb.configure(**locked_config(tb, lease=16384, budget=4), CPL_TIMEOUT=20000)
        stats = tb.new_writer_stats()
        until = tb.now + 13 * self.count * 4
        hot = entries[:16]
        for _ in range(2):
            tb.writers.spawn(seqlock_writer(tb.host.mem, lambda: rng.choice(hot), rng, (20, 200), (50, 400),
                                            lambda e: random_bytes(rng, decode_object(
                                                tb.host.mem.load(e.addr, 8))["value_len"]),
                                            stats, until, lambda: tb.now), tb.now)
        injected = []

        def inject(tlp, now):
            if tlp.ttype == MRD and rng.random() < 0.004:
                injected.append(now)
                return {"error_piece": 0, "status": CA}
            return None
        tb.fabric.add_read_hook(inject)
        allowed = {k.ST_ERROR}
        reset_at = self.count // 2 if self.with_reset else None
        for index in range(self.count):
            if index == reset_at:
                await tb.cycles(400)
                self.logger.info("reset under traffic at cycle %d", tb.now)
                await tb.reset(cycles=rng.randint(3, 20))
                tb.expect_no_response_for_lost()
                await repair_odd_versions(tb)
                await tb.configure(**locked_config(tb, lease=16384, budget=4), CPL_TIMEOUT=20000)
            entry = rng.choice(entries)
            table = entry.table
            roll = rng.random()
            delay = tb.now + rng.randint(0, 30)
            if roll < 0.15 and put_built:
                size = rng.randint(0, 64 * entry.lines - 40 + (8 if rng.random() < 0.2 else 0))
                put(tb, entry.key, random_bytes(rng, size), table=table, allowed=allowed, not_before=delay)
            elif roll < 0.2:
                request = tb.request(OP_GET, entry.key, table)
                tb.send(request, faults=rng.choice([{"bad_udp_csum": True}, {"dport": 9}, {"truncate": 70}]),
                        not_before=delay)
            elif roll < 0.25:
                get(tb, make_key(5000 + index, rng.randint(1, 32)), table=table, allowed=allowed, not_before=delay)
            else:
                get(tb, entry.key, table=table, allowed=allowed, not_before=delay)
            if index % 50 == 0:
                await tb.read_stat(k.STAT_RESP_OK)
            if index % 20 == 0:
                await tb.cycles(rng.randint(0, 150))
        await tb.drain(60000)
        errors = [r for r in tb.model.records.values() if r.response and r.response.status == k.ST_ERROR]
        check(len(errors) <= len(injected), f"{len(errors)} ERROR responses for {len(injected)} injected errors")

        # ERROR needs more failed attempts than the error budget, or a failed read under the lock after the lease
        budget = k.ERROR_BUDGET_RESET
        for record in errors:
            failures = tb.errors.candidates(record)
            check(len(failures) > budget or any(f.kind == "locked" for f in failures),
                  f"request {record.request.request_id} answered ERROR with {len(failures)} failed reads that "
                  f"could be its own ({[(f.kind, f.sent) for f in failures]}), error budget {budget}")
        self.logger.info("%d requests, %d errors injected, %d writer updates", self.count, len(injected),
                         stats.updates)


@pyuvm.test()
class RandomSeed1(RandomTraffic):
    seed = 101


@pyuvm.test()
class RandomSeed2Reset(RandomTraffic):
    seed = 202
    with_reset = True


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


def table_register(k, table, field):
    return k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table + getattr(k, "REG_TBL_" + field)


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
        record = get(tb, entry.key, expect={"status": k.ST_OK, "value": value, "version": (version + 2) & 0xFFFFFFFF})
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

def inflight_bound(tb, table, issued, returned):
    """Requests to a table that may be counted by an INFLIGHT read issued and returned at these cycles."""
    count = 0
    for record in tb.model.records.values():
        if record.request.table != table or record.fate == "drop" or record.accepted is None:
            continue
        if record.accepted <= returned and (record.answered is None or record.answered >= issued):
            count += 1
    return count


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


# first cycle after reset

async def watch_release(tb, probe, window=64):
    """Record the engine's inputs and readies in each of the first cycles after rst_n rises."""
    dut = tb.dut
    edge = RisingEdge(dut.clk)
    while int(dut.rst_n.value) == 1:
        await edge
    while int(dut.rst_n.value) == 0:
        await edge
    for cycle in range(1, window + 1):
        probe[cycle] = {
            "mac_valid": int(dut.mac_rx_tvalid.value), "mac_ready": int(dut.mac_rx_tready.value),
            "rx_valid": int(dut.pcie_rx_valid.value), "rx_sop": int(dut.pcie_rx_sop.value),
            "rx_type": int(dut.pcie_rx_type.value), "rx_ready": int(dut.pcie_rx_ready.value),
            "credits": {name: int(getattr(dut, "pcie_tx_cred_" + name).value) for name in CREDIT_NAMES},
            "engine_nph": int(dut.pcie_rx_cred_nph.value)}
        await edge


CREDIT_NAMES = ("ph", "pd", "nph", "npd", "cplh", "cpld")


async def reset_with_first_cycle(tb, queue_requests, cycles=10):
    """Reset with a request frame, a host register read and the link's credits waiting at the release.

    The frame and the credits are on the ports in the first cycle after reset. The host read is
    on the receive stream in the cycle after the engine first releases a non-posted header credit,
    which is the earliest cycle the link core may send it.
    """
    k = tb.k
    probe = {}
    watcher = cocotb.start_soon(watch_release(tb, probe))
    resetting = cocotb.start_soon(tb.reset(cycles=cycles, drive_at_release=True))
    await tb.cycles(3)
    records = queue_requests()
    host_read = cocotb.start_soon(tb.mmio_read(k.REG_CPL_TIMEOUT))
    await resetting
    await watcher
    first = probe[1]
    check(first["mac_valid"] == 1, "no request beat on the MAC receive stream in the first cycle after reset")
    # Every initial credit is released in the first cycle, so the engine has no other credits to use
    check(first["credits"] == tb.cfg.fabric.credits,
          f"credit inputs in the first cycle after reset {first['credits']}, expected {tb.cfg.fabric.credits}")
    check(first["mac_ready"] == 0 and first["rx_ready"] == 0, f"ready high in the first cycle after reset: {first}")
    announced = next((cycle for cycle in sorted(probe) if probe[cycle]["engine_nph"]), None)
    check(announced is not None, "engine released no non-posted header credit within 64 cycles of reset")
    row = probe[announced + 1]
    check(row["rx_valid"] and row["rx_sop"] and row["rx_type"] == MRD,
          f"host read not on the receive stream in cycle {announced + 1}, the cycle after the engine's "
          f"first non-posted credit: {row}")
    tb.log.info("first cycle after reset: request beat and credits %s on the ports; engine released its first "
                "non-posted credit in cycle %d and the host read was presented in cycle %d", first["credits"],
                announced, announced + 1)
    return records, host_read


class ResetFirstCycleBase(UkvBase):
    check_credits = True

    def config(self):
        cfg = super().config()
        cfg.pcie_rx_gap = 0.0
        return cfg

    async def after_reset(self, tb, records, host_read):
        k = tb.k
        tb.expect_no_response_for_lost()

        # A PUT is answered once its release is queued, so a reset can drop the writes of a PUT already
        # answered OK. Its object is then left odd for host repair and its image is not required.
        odd = {entry.addr for image in tb.tables.values() for entry in image.entries.values()
               if tb.host.mem.load32(entry.addr) % 2}
        dropped = [(record, entry) for record, entry in tb.model.deferred if entry.addr in odd]
        for item in dropped:
            tb.model.deferred.remove(item)
            self.logger.info("PUT request %d was answered OK before the reset, which dropped its writes; object "
                             "%#x left odd", item[0].request.request_id, item[1].addr)
        await repair_odd_versions(tb)
        for record, entry in records:
            if record.request.opcode == OP_GET:
                record.expect = expect_current(tb, entry.key)
            else:
                old = tb.tables[0].read_object(entry.key)
                record.expect = {"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF}
        await tb.configure()
        value, status = await host_read
        check(status == 0 and value == k.CPL_TIMEOUT_RESET,
              f"host read after reset returned {value} status {status}, expected CPL_TIMEOUT {k.CPL_TIMEOUT_RESET}")
        for record, _ in records:
            await tb.wait_for(lambda: record.response is not None, 20000, "answer to the first request after reset")
            check(record.response.status == record.expect["status"], f"first request after reset answered "
                                                                      f"{record.response.status}")
        self.logger.info("first requests after reset answered %s", [r.response.status for r, _ in records])


@pyuvm.test()
class ResetWithGetReads(ResetFirstCycleBase):
    """Reset while GET reads are outstanding; a GET and a host read in the first cycles after it."""

    async def scenario(self, tb):
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 64, value_len=lambda i: [64, 300][i % 2])
        await tb.configure()
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": 3000} if tlp.ttype == MRD else None)
        for entry in entries[:48]:
            get(tb, entry.key)
        await tb.wait_for(lambda: len(tb.fabric.pending) >= 40, 8000, "40 reads outstanding")
        pending = list(tb.fabric.pending.values())
        check(all(read.tlp.ttype == MRD for read in pending), "a pending request that is not a read")
        self.logger.info("reset with %d GET reads outstanding", len(pending))
        tb.fabric.read_hooks.clear()
        target = entries[50]
        records, host_read = await reset_with_first_cycle(tb, lambda: [(get(tb, target.key), target)])
        await self.after_reset(tb, records, host_read)
        for entry in entries[:8]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class ResetWithPutWrites(ResetFirstCycleBase):
    """Reset while a PUT image write is half sent on the PCIe transmit stream; a PUT to the same
    object in the first cycle after it."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        entries = populate(tb, image, 16, value_len=400)
        await tb.configure()
        link = tb.env.pcie
        caught = {}

        def stall_image(now):
            header = link.tx_header
            if not caught and header is not None and header.ttype == MWR and header.len_dw > 16:
                caught.update(addr=header.addr, len_dw=header.len_dw, beats=len(link.tx_beats), cycle=now)
                link.tx_ready_override = 0
        tb.cycle_hooks.append(stall_image)
        for entry in entries[:10]:
            put(tb, entry.key, random_bytes(tb.rng, 400))
        await tb.wait_for(lambda: caught, 10000, "an image write on the stream")
        await tb.cycles(20)
        check(link.tx_header is not None and int(cocotb.top.pcie_tx_valid.value) == 1,
              "image write no longer held on the stream")
        tb.cycle_hooks.remove(stall_image)
        victim = next(e for e in entries if e.addr <= caught["addr"] < e.addr + 64 * e.lines)
        self.logger.info("reset with an image write of %d DW to %#x held after %d beats", caught["len_dw"],
                         caught["addr"], caught["beats"])
        link.tx_ready_override = None
        value = random_bytes(tb.rng, 200)
        records, host_read = await reset_with_first_cycle(
            tb, lambda: [(put(tb, victim.key, value), victim)])
        check(tb.host.mem.load32(victim.addr) % 2 == 1, "engine lock on the written object not left odd by reset")
        await self.after_reset(tb, records, host_read)
        version = records[0][0].response.version
        get(tb, victim.key, expect={"status": k.ST_OK, "value": value, "version": version})
        for entry in entries[10:14]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))
        await tb.drain()


@pyuvm.test()
class ResetWithHostReadWaiting(ResetFirstCycleBase):
    """Reset while host register reads wait in the engine for completion credits; a GET and a host read
    in the first cycles after it."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = populate(tb, image, 16)
        await tb.configure()
        link = tb.env.pcie
        link.held_classes = {"cplh", "cpld"}
        reads = [cocotb.start_soon(tb.mmio_read(k.REG_ID, timeout=6000)) for _ in range(14)]
        for entry in entries[:6]:
            get(tb, entry.key, expect=expect_current(tb, entry.key))

        def waiting():
            queued = {tlp.tag for _, tlp, _ in tb.fabric.rx_queue if tlp.ttype == MRD}
            return [tag for tag in tb.host.mmio_requests if tag not in queued]
        await tb.wait_for(lambda: len(waiting()) >= 2 and all(task.done() for task in reads[:2]), 6000,
                          "host reads taken by the engine and waiting for completion credits")
        await tb.cycles(300)
        stuck = waiting()
        check(stuck, "no host read waiting in the engine")
        self.logger.info("reset with %d host reads waiting in the engine", len(stuck))
        link.held_classes = set()
        target = entries[8]
        records, host_read = await reset_with_first_cycle(tb, lambda: [(get(tb, target.key), target)])
        await self.after_reset(tb, records, host_read)
        answered = 0
        for task in reads:
            try:
                value, status = await task
                check(status == 0 and value == k.ID_VALUE, f"host read before reset returned {value}")
                answered += 1
            except TestbenchError:
                pass
        self.logger.info("%d of %d host reads before reset were answered", answered, len(reads))
        check(answered <= len(reads) - len(stuck), f"{answered} host reads answered, but {len(stuck)} were "
                                                   f"waiting at the reset")
        await tb.drain()
