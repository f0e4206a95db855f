# Top-level tests of resets and random traffic

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from dv.common.frames import OP_GET, build_frame
from dv.common.hostmem import FLAG_DELETED, LINE, decode_object
from dv.common.tlp import CA, MRD, MWR
from dv.common.writers import seqlock_writer
from dv.top.env import HOST_BASE, TestbenchError
from dv.top.tb_base import (UkvBase, build_options, check, expect_current, get, locked_config, make_key, populate, put,
                            random_bytes)


async def repair_odd_versions(tb):
    """Host repair after a reset: an object the engine left locked gets the next even version."""
    mem = tb.host.mem
    held = set()
    for stats in tb.writer_stats:
        held |= stats.holding
    for image in tb.tables.values():
        for entry in image.entries.values():
            version = mem.load32(entry.addr)
            if version % 2 == 0 or entry.addr in held:
                continue

            # Finish a DELETE that the reset cut short
            slot = image.slot_of(entry)
            if slot is None or decode_object(mem.load(entry.addr, LINE))["deleted"]:
                if slot is not None:
                    mem.store(entry.bucket_addr + 8 * slot, bytes(8), source="repair")
                mem.store(entry.addr + 5, bytes([FLAG_DELETED]), source="repair")
            mem.store32(entry.addr, version + 1, source="repair")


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
        for record in tb.model.lose_unreleased():
            self.logger.info("request %d was answered OK before the reset, which dropped its writes; its object "
                             "is left at version %#x", record.request.request_id, record.response.version - 1)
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
