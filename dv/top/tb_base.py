# Top-level test base and helpers

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer
from pyuvm import ConfigDB, uvm_test

from dv.common.fabric import FabricConfig
from dv.common.frames import OP_GET, OP_PUT
from dv.common.hostmem import decode_object
from dv.model.kvs import EngineConfig
from dv.top.env import CLOCK_NS, HOST_BASE, TbConfig, Testbench, TestbenchError, UkvEnv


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


def multi_get(tb, keys, table=0, expect=None, allowed=None, not_before=0, client=None):
    """Send one MULTI_GET and return its key records in index order. expect and allowed are given per key as
    a list, or once for every key."""
    batch = tb.send(tb.multi_request(keys, table, client=client), allowed=allowed, not_before=not_before)
    for index, record in enumerate(batch):
        record.expect = expect[index] if isinstance(expect, (list, tuple)) else expect
    return batch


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


# locked path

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


# table registers

def table_register(k, table, field):
    return k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table + getattr(k, "REG_TBL_" + field)


def inflight_bound(tb, table, issued, returned):
    """Requests to a table that may be counted by an INFLIGHT read issued and returned at these cycles."""
    count = 0
    for record in tb.model.records.values():
        if record.request.table != table or record.fate == "drop" or record.accepted is None:
            continue
        if record.accepted <= returned and (record.answered is None or record.answered >= issued):
            count += 1
    return count
