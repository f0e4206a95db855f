# Top-level tests of MULTI_GET parsing and admission

import cocotb
import pyuvm

from dv.common.crc32c import bucket_index, key_field, key_hash
from dv.common.frames import BATCH_MAX, OP_GET, OP_MULTI_GET, OP_PUT, MultiGet, build_frame
from dv.top.tb_base import UkvBase, check, expect_current, make_key, populate
from dv.top.tb_frames import DROPS, edited_frame

GEOM = 6
NUM_CTX = 128
SETTLE = 200
# Reads of the enabled tables return this late, so the keys of a batch stay in flight while
# the test looks at their admission
SLOW_READS = 30000

# Bit positions of the admission and reply fields, least significant first
BATCH_BITS = 8
STATUS_BITS = 3
NEW_LINES_BITS = 4
HASH_BITS = 32
REPLY_INDEX_BITS = 3


class Admission:
    """One admission taken by the context unit, decoded from the admission interface."""

    def __init__(self, now, admit, reply):
        self.now = now
        self.multi = admit >> 7 & 1
        self.last = admit >> 6 & 1
        self.index = admit >> 3 & 7
        self.group = admit & 7
        self.status = admit >> BATCH_BITS & 7
        shift = BATCH_BITS + STATUS_BITS + NEW_LINES_BITS
        self.hash = admit >> shift & 0xFFFFFFFF
        shift += HASH_BITS
        self.table = admit >> shift & 7
        self.is_put = admit >> (shift + 3) & 1
        self.drop = admit >> (shift + 4) & 1
        self.ctx = admit >> (shift + 5) & (NUM_CTX - 1)
        self.reply_index = reply & 7
        self.table_byte = reply >> REPLY_INDEX_BITS & 0xFF
        self.opcode = reply >> (REPLY_INDEX_BITS + 8) & 0xFF
        self.request_id = reply >> (REPLY_INDEX_BITS + 16) & 0xFFFFFFFF

    def __repr__(self):
        return (f"admission(cycle {self.now}, id {self.request_id:#x}, op {self.opcode:#x}, drop {self.drop}, "
                f"batch {self.multi}/{self.last}/{self.index}/{self.group}, status {self.status}, "
                f"ctx {self.ctx})")


class AdmissionWatch:
    """Records every admission and the cycles where the MAC stream offered a beat that was not taken."""

    def __init__(self, tb):
        self.tb = tb
        top = cocotb.top.u_top
        try:
            self.bus = top.admit_bus
            self.valid = self.bus.admit_valid
            self.admit = self.bus.admit
            self.reply = self.bus.reply
            self.free_count = self.bus.free_count
            int(self.valid.value)
        except (AttributeError, ValueError) as error:
            raise AssertionError(f"admission interface not visible in the simulation: {error}") from error
        self.admissions = []
        self.stalled = 0
        tb.cycle_hooks.append(self.sample)

    def sample(self, now):
        if int(self.valid.value):
            self.admissions.append(Admission(now, int(self.admit.value), int(self.reply.value)))
        if int(cocotb.top.mac_rx_tvalid.value) and not int(cocotb.top.mac_rx_tready.value):
            self.stalled += 1

    def of(self, request_id):
        return [entry for entry in self.admissions if entry.request_id == request_id]


class AnswerTap:
    """Takes the answers to this module's own frames off the scoreboard, which has no record of them."""

    def __init__(self, tb, request_ids):
        self.tb = tb
        self.request_ids = request_ids
        self.answers = []
        self.original = tb.model.check_response
        tb.model.check_response = self.check_response
        self.original_batch = tb.batch_checker.on_response
        tb.batch_checker.on_response = self.batch_response

    def check_response(self, response, now):
        if response.request_id in self.request_ids:
            self.answers.append((now, response))
            return None
        return self.original(response, now)

    # Keep the batch checker to the batches that the model knows
    def batch_response(self, response, now):
        if response.request_id not in self.request_ids:
            self.original_batch(response, now)

    def of(self, request_id):
        return [response for _, response in self.answers if response.request_id == request_id]


def expected_groups(keys, geom):
    """Group of each key: the first key of the batch with the same bucket index."""
    buckets = [bucket_index(key, geom) for key in keys]
    return [buckets.index(bucket) for bucket in buckets]


def shared_bucket_keys(count, geom, start):
    """Keys whose bucket indexes repeat, so that a batch of them has groups of more than one key."""
    keys = []
    index = start
    wanted = None
    while len(keys) < count:
        key = make_key(index, 8 + index % 20)
        index += 1
        bucket = bucket_index(key, geom)
        if wanted is None:
            wanted = bucket
        if bucket == wanted or len(keys) % 3 == 2:
            keys.append(key)
    return keys


async def counters(tb, names):
    k = tb.k
    return {name: await tb.read_reg(k.REG_STAT_BASE + k.REG_STAT_STRIDE * getattr(k, "STAT_" + name))
            for name in names}


async def inflight(tb, table):
    k = tb.k
    return await tb.read_reg(k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * table + k.REG_TBL_INFLIGHT)


class MultiGetBase(UkvBase):
    def multi_get(self, tb, keys, table=0, **fields):
        request_id = tb.next_request_id
        tb.next_request_id += 1
        return MultiGet(table, request_id, list(keys), client=tb.clients[request_id % len(tb.clients)], **fields)

    def frame(self, tb, request):
        return build_frame(request, tb.engine_endpoint, request.client)

    def check_batch(self, tb, watch, request, keys, geom, status):
        """The keys of a batch enter on consecutive cycles in index order, each with its hash and group."""
        entries = watch.of(request.request_id)
        check(len(entries) == len(keys), f"batch {request.request_id:#x}: {len(entries)} admissions for "
                                         f"{len(keys)} keys: {entries}")
        # Groups matter only for keys that read a bucket
        groups = expected_groups(keys, geom) if geom is not None else None
        for index, (entry, key) in enumerate(zip(entries, keys)):
            where = f"batch {request.request_id:#x} key {index}"
            check(entry.now == entries[0].now + index, f"{where} admitted at cycle {entry.now}, "
                                                      f"batch started at {entries[0].now}")
            check(not entry.drop and entry.multi and entry.index == index and entry.reply_index == index,
                  f"{where}: {entry}")
            check(entry.last == (index == len(keys) - 1), f"{where}: last {entry.last}")
            check(groups is None or entry.group == groups[index],
                  f"{where}: group {entry.group}, expected {groups and groups[index]}")
            check(entry.hash == key_hash(key), f"{where}: hash {entry.hash:#010x}, expected {key_hash(key):#010x}")
            check(entry.opcode == OP_MULTI_GET and entry.table_byte == request.table, f"{where}: {entry}")
            check(entry.status == status, f"{where}: status {entry.status}, expected {status}")
        check(len({entry.ctx for entry in entries}) == len(keys), f"batch {request.request_id:#x} shares a "
                                                                  f"context: {entries}")
        self.logger.info("batch %#x: %d keys admitted at cycles %d to %d, groups %s", request.request_id,
                         len(keys), entries[0].now, entries[-1].now, groups)


@pyuvm.test()
class MultiGetDrops(MultiGetBase):
    """MULTI_GET frames that break the length and key-length rules, or an earlier check, are counted once
    under the first failing check, get no answer and give back every context they claimed."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, GEOM, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        watch = AdmissionWatch(tb)
        keys = [make_key(100 + i, 4 + 3 * i) for i in range(BATCH_MAX)]
        lengths = [len(key) for key in keys]
        cases = [
            ("LENGTH", dict(keys=keys[:9] + [make_key(200)]), {}),
            ("LENGTH", dict(keys=keys[:3]), {"trailing": 4}),
            ("LENGTH", dict(keys=keys[:3], key_fields=[key_field(key) for key in keys[:2]] + [bytes(16)]), {}),
            ("LENGTH", dict(keys=keys[:4]), {"udp_len_delta": -2}),
            ("RUNT", dict(keys=[], key_lengths=[0] * BATCH_MAX), {}),
            ("KEY_LEN", dict(keys=keys[:5], key_lengths=lengths[:2] + [0] + lengths[3:5] + [0] * 3), {}),
            ("KEY_LEN", dict(keys=keys[:2], key_lengths=[33, lengths[1]] + [0] * 6), {}),
            ("KEY_LEN", dict(keys=keys[:3], key_lengths=lengths[:3] + [0, 0, 0, 0, 7]), {}),
            ("KEY_LEN", dict(keys=keys, key_lengths=lengths[:7] + [0]), {}),
            ("MAGIC", dict(keys=keys[:6]), {"magic": 0x4B55, "key_len": 0}),
            ("UDP_CSUM", dict(keys=keys), {"bad_udp_csum": True}),
            ("IP_CSUM", dict(keys=keys[:2]), {"bad_ip_csum": True, "udp_len_delta": -2}),
            ("DST_MAC", dict(keys=keys[:8]), {"dst_mac": "02:00:00:00:00:02", "key_len": 0}),
            ("RUNT", dict(keys=keys[:5]), {"cut": 20}),
        ]
        names = ["DROP_" + name for name in DROPS] + ["RX_FRAMES", "TX_FRAMES", "GET_REQUESTS", "MGET_FRAMES",
                                                       "MGET_KEYS"]
        seen = await counters(tb, names)
        for number, (reason, fields, edits) in enumerate(cases):
            request = self.multi_get(tb, **fields)
            if len(request.keys) > BATCH_MAX:
                # Nine key fields behind the header of eight lengths, a UDP length of 24 + 32 * 9
                request.key_lengths = [len(key) for key in request.keys[:BATCH_MAX]]
            frame = edited_frame(tb, request, **edits)
            tb.send_raw(frame)
            await tb.wait_for(lambda: tb.env.mac_rx.idle(), 5000, f"case {number}: frame taken")
            await tb.cycles(SETTLE)
            now = await counters(tb, names)
            moved = {name: (now[name] - seen[name]) & 0xFFFFFFFF for name in names if now[name] != seen[name]}
            wanted = {"DROP_" + reason: 1, "RX_FRAMES": 1}
            check(moved == wanted, f"case {number} ({len(frame)} bytes, {sorted(edits)}): counters moved {moved}, "
                                   f"expected {wanted}")
            admitted = watch.of(request.request_id)
            check(admitted and all(entry.drop for entry in admitted),
                  f"case {number}: contexts not given back by dropped admissions: {admitted}")
            self.logger.info("case %d: %d-byte MULTI_GET counted under DROP_%s, %d contexts given back", number,
                             len(frame), reason, len(admitted))
            seen = now

        # every context is free again and the table counts nothing in flight
        free = int(watch.free_count.value)
        check(free == NUM_CTX, f"{free} contexts free after the dropped batches, expected {NUM_CTX}")
        count = await inflight(tb, 0)
        check(count == 0, f"INFLIGHT {count} after dropped batches")

        # a GET still works
        record = tb.send(tb.request(OP_GET, entries[0].key))
        record.expect = expect_current(tb, entries[0].key)
        await tb.drain()
        self.logger.info("%d dropped MULTI_GET frames, %d beats stalled, a GET answered after them", len(cases),
                         watch.stalled)


@pyuvm.test()
class MultiGetAdmission(MultiGetBase):
    """Batches of 1 to 8 keys are admitted on consecutive cycles in index order with their hashes and groups,
    a GET behind a batch follows its last key, and the counters count frames and keys."""

    def config(self):
        cfg = super().config()
        cfg.fabric.read_latency = SLOW_READS
        cfg.fabric.read_jitter = 0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        tb.add_table(0, GEOM, 64)
        await tb.configure()
        watch = AdmissionWatch(tb)
        names = ["RX_FRAMES", "GET_REQUESTS", "MGET_FRAMES", "MGET_KEYS"]
        before = await counters(tb, names)
        start = tb.now

        # send batches of every size, some with keys sharing buckets, and a GET right behind the last
        batches = []
        for count in range(1, BATCH_MAX + 1):
            keys = shared_bucket_keys(count, GEOM, 1000 * count) if count % 2 == 0 else \
                [make_key(1000 * count + i, 1 + (5 * i + count) % 32) for i in range(count)]
            request = self.multi_get(tb, keys)
            batches.append((request, keys))
            tb.send_raw(self.frame(tb, request))
        behind = tb.request(OP_GET, make_key(5000))
        tb.send_raw(build_frame(behind, tb.engine_endpoint, behind.client))
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 5000, "frames taken")
        await tb.cycles(SETTLE)
        check(tb.now - start < SLOW_READS // 2, "admissions took too long to be seen before the first answer")

        for request, keys in batches:
            self.check_batch(tb, watch, request, keys, GEOM, k.ST_OK)
        last = watch.of(batches[-1][0].request_id)[-1]
        single = watch.of(behind.request_id)
        check(len(single) == 1 and not single[0].multi and single[0].index == 0 and single[0].group == 0,
              f"GET behind the batch: {single}")
        check(single[0].now - last.now <= 24, f"GET admitted {single[0].now - last.now} cycles after the batch "
                                              f"ahead of it")
        total = sum(len(keys) for _, keys in batches)
        now = await counters(tb, names)
        moved = {name: (now[name] - before[name]) & 0xFFFFFFFF for name in names}
        wanted = {"RX_FRAMES": len(batches) + 1, "GET_REQUESTS": total + 1, "MGET_FRAMES": len(batches),
                  "MGET_KEYS": total}
        check(moved == wanted, f"counters moved {moved}, expected {wanted}")
        check(tb.now - start < SLOW_READS, "the first answers may have left before the counters were read")
        self.logger.info("%d batches of %d keys admitted, GET behind them %d cycles after the last key, %d beats "
                         "stalled", len(batches), total, single[0].now - last.now, watch.stalled)


@pyuvm.test()
class MultiGetWaitsForContexts(MultiGetBase):
    """A batch of 8 waits with the MAC stream stalled until 8 contexts are free, loses no frame, and the GET
    behind it is admitted right after its keys."""

    def config(self):
        cfg = super().config()
        cfg.fabric.read_latency = 4000
        cfg.fabric.read_jitter = 0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, GEOM, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        watch = AdmissionWatch(tb)

        # hold all but 5 contexts with GETs that wait for their bucket reads
        holders = NUM_CTX - 5
        request_ids = set()
        for index in range(holders):
            request = tb.request(OP_GET, make_key(20000 + index))
            request_ids.add(request.request_id)
            tb.send_raw(build_frame(request, tb.engine_endpoint, request.client))
        tap = AnswerTap(tb, request_ids)
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 8000, "holding GETs taken")
        await tb.cycles(50)
        free = int(watch.free_count.value)
        check(free == 5, f"{free} contexts free with {holders} GETs waiting, expected 5")

        # send a batch of 8 and a GET behind it, then watch the stream stall
        keys = shared_bucket_keys(BATCH_MAX, GEOM, 30000)
        batch = self.multi_get(tb, keys)
        tb.send_raw(self.frame(tb, batch))
        behind = tb.request(OP_GET, entries[0].key)
        request_ids.add(behind.request_id)
        tb.send_raw(build_frame(behind, tb.engine_endpoint, behind.client))
        stalled = watch.stalled
        await tb.cycles(500)
        check(not watch.of(batch.request_id), f"batch admitted with {free} contexts free: "
                                              f"{watch.of(batch.request_id)}")
        check(watch.stalled - stalled >= 400, f"MAC stream stalled {watch.stalled - stalled} of 500 cycles while "
                                              f"the batch waits")
        self.logger.info("batch of 8 waits with %d contexts free, stream stalled %d cycles", free,
                         watch.stalled - stalled)

        # the holding GETs answer, then the batch and the GET behind it enter
        await tb.wait_for(lambda: watch.of(behind.request_id), 8000, "GET behind the batch admitted")
        self.check_batch(tb, watch, batch, keys, GEOM, k.ST_OK)
        last = watch.of(batch.request_id)[-1]
        single = watch.of(behind.request_id)[0]
        check(single.now - last.now <= 24, f"GET admitted {single.now - last.now} cycles after the batch")
        check(len(tap.answers) >= 3, f"batch admitted after {len(tap.answers)} answers freed contexts")
        missing = [request_id for request_id in request_ids if request_id != behind.request_id
                   and not watch.of(request_id)]
        check(not missing, f"{len(missing)} holding GETs never admitted")
        self.logger.info("batch admitted after %d answers, GET behind it %d cycles later", len(tap.answers),
                         single.now - last.now)


@pyuvm.test()
class MultiGetGeometryWhileWaiting(MultiGetBase):
    """A batch that waits for contexts while its table is disabled, given a new geometry and enabled again took
    its snapshot when its frame was checked, before the wait, so its keys are grouped under the old geometry and
    INFLIGHT counts them while they wait."""

    old_geom = 4
    new_geom = 10

    def config(self):
        cfg = super().config()
        cfg.fabric.read_latency = 4000
        cfg.fabric.read_jitter = 0
        return cfg

    async def scenario(self, tb):
        k = tb.k
        tb.add_table(0, self.old_geom, 64)
        await tb.configure()
        watch = AdmissionWatch(tb)

        # choose keys whose groups differ between the two geometries
        keys = []
        index = 40000
        while len(keys) < BATCH_MAX:
            key = make_key(index, 12)
            index += 1
            old = expected_groups(keys + [key], self.old_geom)
            new = expected_groups(keys + [key], self.new_geom)
            if len(keys) < 4 or old[-1] != new[-1]:
                keys.append(key)
        old_groups = expected_groups(keys, self.old_geom)
        new_groups = expected_groups(keys, self.new_geom)
        check(old_groups != new_groups, f"keys group alike under both geometries: {old_groups}")

        # hold all but 5 contexts with GETs that wait for their bucket reads
        request_ids = set()
        for number in range(NUM_CTX - 5):
            request = tb.request(OP_GET, make_key(50000 + number))
            request_ids.add(request.request_id)
            tb.send_raw(build_frame(request, tb.engine_endpoint, request.client))
        AnswerTap(tb, request_ids)
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 8000, "holding GETs taken")

        # send the batch, then reconfigure the table while it waits
        batch = self.multi_get(tb, keys)
        AnswerTap(tb, {batch.request_id})
        tb.send_raw(self.frame(tb, batch))
        await tb.cycles(100)
        check(not watch.of(batch.request_id), "batch admitted before the contexts were freed")
        waiting = await inflight(tb, 0)
        check(waiting == NUM_CTX - 5 + len(keys), f"INFLIGHT reads {waiting} while the batch waits, expected "
                                                  f"{NUM_CTX - 5 + len(keys)}")
        table = k.REG_TABLE_BASE + k.REG_TABLE_STRIDE * 0
        await tb.write_reg(table + k.REG_TBL_CTRL, 0)
        await tb.write_reg(table + k.REG_TBL_GEOMETRY, self.new_geom)
        await tb.write_reg(table + k.REG_TBL_CTRL, 1 << k.TBL_CTRL_ENABLE)
        geometry = await tb.read_reg(table + k.REG_TBL_GEOMETRY)
        check(geometry == self.new_geom, f"GEOMETRY reads {geometry}")
        check(not watch.of(batch.request_id), "batch admitted during the reconfiguration")
        self.logger.info("table reconfigured from geometry %d to %d while the batch waits", self.old_geom,
                         self.new_geom)

        # the batch enters once the holding GETs answer
        await tb.wait_for(lambda: len(watch.of(batch.request_id)) == len(keys), 8000, "batch admitted")
        self.check_batch(tb, watch, batch, keys, self.old_geom, k.ST_OK)
        self.logger.info("batch grouped %s under the geometry of its snapshot, %s under the new one", old_groups,
                         new_groups)


@pyuvm.test()
class MultiGetMixedAdmission(MultiGetBase):
    """Batches, dropped batches, GETs and PUTs of up to 472 bytes in a random order, with gaps in the MAC stream.
    PUT images hold the admission queue, so batches also wait for admission credits."""

    def config(self):
        cfg = super().config()
        cfg.fabric.read_latency = SLOW_READS
        cfg.fabric.read_jitter = 0
        cfg.mac_rx_gap = 0.2
        return cfg

    async def scenario(self, tb):
        k = tb.k
        tb.add_table(0, GEOM, 64)
        await tb.configure()
        watch = AdmissionWatch(tb)
        names = ["RX_FRAMES", "GET_REQUESTS", "PUT_REQUESTS", "MGET_FRAMES", "MGET_KEYS", "DROP_UDP_CSUM",
                 "DROP_KEY_LEN"]
        before = await counters(tb, names)
        rng = tb.rng
        batches, dropped, singles = [], [], []
        contexts = 0
        while contexts < NUM_CTX - 16:
            pick = rng.random()
            if pick < 0.45:
                count = rng.randint(1, BATCH_MAX)
                keys = [make_key(rng.randrange(1 << 20), rng.randint(1, 32)) for _ in range(count)]
                request = self.multi_get(tb, keys)
                batches.append((request, keys))
                tb.send_raw(self.frame(tb, request))
                contexts += count
            elif pick < 0.6:
                count = rng.randint(2, BATCH_MAX)
                keys = [make_key(rng.randrange(1 << 20), 9) for _ in range(count)]
                request = self.multi_get(tb, keys)
                if rng.random() < 0.5:
                    reason = "UDP_CSUM"
                    frame = edited_frame(tb, request, bad_udp_csum=True)
                else:
                    reason = "KEY_LEN"
                    request.key_lengths = [9] * (count - 1) + [0] + [0] * (BATCH_MAX - count)
                    frame = self.frame(tb, request)
                dropped.append((request, count, reason))
                tb.send_raw(frame)
            elif pick < 0.8:
                request = tb.request(OP_GET, make_key(rng.randrange(1 << 20), rng.randint(1, 32)))
                singles.append(request)
                tb.send_raw(build_frame(request, tb.engine_endpoint, request.client))
                contexts += 1
            else:
                value = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 40, 200, 472))))
                request = tb.request(OP_PUT, make_key(rng.randrange(1 << 20), 16), 0, value)
                singles.append(request)
                tb.send_raw(build_frame(request, tb.engine_endpoint, request.client))
                contexts += 1
        self.logger.info("sent %d batches, %d dropped batches and %d GETs and PUTs", len(batches), len(dropped),
                         len(singles))
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 20000, "frames taken")
        await tb.cycles(SETTLE)

        # check every admission and the counters
        for request, keys in batches:
            self.check_batch(tb, watch, request, keys, GEOM, k.ST_OK)
        for request, count, reason in dropped:
            entries = watch.of(request.request_id)
            check(len(entries) == count and all(entry.drop for entry in entries),
                  f"dropped batch {request.request_id:#x} ({reason}): {entries}")
        for request in singles:
            entries = watch.of(request.request_id)
            check(len(entries) == 1 and not entries[0].drop and not entries[0].multi, f"request "
                  f"{request.request_id:#x}: {entries}")
        keys = sum(len(keys) for _, keys in batches)
        gets = sum(1 for request in singles if request.opcode == OP_GET)
        now = await counters(tb, names)
        moved = {name: (now[name] - before[name]) & 0xFFFFFFFF for name in names}
        wanted = {"RX_FRAMES": len(batches) + len(dropped) + len(singles), "GET_REQUESTS": keys + gets,
                  "PUT_REQUESTS": len(singles) - gets, "MGET_FRAMES": len(batches), "MGET_KEYS": keys,
                  "DROP_UDP_CSUM": sum(1 for _, _, reason in dropped if reason == "UDP_CSUM"),
                  "DROP_KEY_LEN": sum(1 for _, _, reason in dropped if reason == "KEY_LEN")}
        check(moved == wanted, f"counters moved {moved}, expected {wanted}")
        check(tb.now < SLOW_READS, "the first answers may have left before the admissions were checked")
        self.logger.info("%d keys of %d batches admitted in order, %d beats stalled", keys, len(batches),
                         watch.stalled)


@pyuvm.test()
class MultiGetBadTable(MultiGetBase):
    """Batches to a disabled table and to tables that are not built answer BAD_TABLE for every key, with
    opcode 0x84 and each key's index."""

    async def scenario(self, tb):
        k = tb.k
        tb.add_table(0, GEOM, 64)
        tb.add_table(2, GEOM, 64, enable=False)
        await tb.configure()
        watch = AdmissionWatch(tb)
        names = ["RX_FRAMES", "TX_FRAMES", "GET_REQUESTS", "MGET_FRAMES", "MGET_KEYS", "RESP_BAD_TABLE"]
        before = await counters(tb, names)
        batches = []
        for table, count in ((2, 8), (9, 3), (255, 1), (2, 5)):
            keys = [make_key(300 * table + i, 3 + i) for i in range(count)]
            batches.append((self.multi_get(tb, keys, table), keys))
        tap = AnswerTap(tb, {request.request_id for request, _ in batches})
        for request, _ in batches:
            tb.send_raw(self.frame(tb, request))
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 5000, "frames taken")
        total = sum(len(keys) for _, keys in batches)
        await tb.wait_for(lambda: len(tap.answers) >= total, 5000, "every key answered")
        await tb.cycles(SETTLE)
        for request, keys in batches:
            self.check_batch(tb, watch, request, keys, None, k.ST_BAD_TABLE)
            answers = tap.of(request.request_id)
            check(sorted(answer.index for answer in answers) == list(range(len(keys))),
                  f"batch {request.request_id:#x}: answered indexes {[answer.index for answer in answers]}")
            for answer in answers:
                check(answer.opcode == OP_MULTI_GET | 0x80 and answer.status == k.ST_BAD_TABLE and
                      answer.table == request.table and not answer.problems, f"answer {answer}")
        now = await counters(tb, names)
        moved = {name: (now[name] - before[name]) & 0xFFFFFFFF for name in names}
        wanted = {"RX_FRAMES": len(batches), "TX_FRAMES": total, "GET_REQUESTS": total,
                  "MGET_FRAMES": len(batches), "MGET_KEYS": total, "RESP_BAD_TABLE": total}
        check(moved == wanted, f"counters moved {moved}, expected {wanted}")
        for table in (0, 2):
            count = await inflight(tb, table)
            check(count == 0, f"INFLIGHT of table {table} reads {count} after every answer")
        self.logger.info("%d batches answered BAD_TABLE for all %d keys", len(batches), total)


@pyuvm.test()
class MultiGetAnswers(MultiGetBase):
    """Each key of a batch is answered as a GET with opcode 0x84 and its index, present and absent keys
    alike, and INFLIGHT returns to zero."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, GEOM, 64)
        entries = populate(tb, image, 24)
        await tb.configure()
        watch = AdmissionWatch(tb)
        batches = []
        for start, count in ((0, 8), (8, 3), (11, 1), (12, 6)):
            keys = [entry.key for entry in entries[start:start + count]]
            if count > 2:
                keys[1] = make_key(7000 + start)
            expect = {key: expect_current(tb, key) if key in image.entries else {"status": k.ST_NOT_FOUND}
                      for key in keys}
            batches.append((self.multi_get(tb, keys), keys, expect))
        tap = AnswerTap(tb, {request.request_id for request, _, _ in batches})
        for request, _, _ in batches:
            tb.send_raw(self.frame(tb, request))
        total = sum(len(keys) for _, keys, _ in batches)
        await tb.wait_for(lambda: tb.env.mac_rx.idle(), 5000, "frames taken")
        await tb.wait_for(lambda: len(tap.answers) >= total, 20000, "every key answered")
        await tb.cycles(SETTLE)
        for request, keys, expect in batches:
            self.check_batch(tb, watch, request, keys, GEOM, k.ST_OK)
            answers = {answer.index: answer for answer in tap.of(request.request_id)}
            check(sorted(answers) == list(range(len(keys))), f"batch {request.request_id:#x}: indexes "
                                                              f"{sorted(answers)}")
            for index, key in enumerate(keys):
                answer = answers[index]
                check(answer.opcode == OP_MULTI_GET | 0x80 and not answer.problems, f"answer {answer}")
                for name, value in expect[key].items():
                    check(getattr(answer, name) == value, f"batch {request.request_id:#x} key {index}: {name} "
                                                          f"{getattr(answer, name)!r:.60}, expected {value!r:.60}")
        count = await inflight(tb, 0)
        check(count == 0, f"INFLIGHT reads {count} after every answer")
        self.logger.info("%d batches, %d keys answered with their indexes", len(batches), total)

