# Top-level tests of MULTI_GET

import pyuvm

from dv.common.crc32c import key_field
from dv.common.fabric import ReadFault
from dv.common.frames import BATCH_MAX, build_frame
from dv.common.tlp import MRD
from dv.top.env import HOST_BASE
from dv.top.tb_base import (UkvBase, build_options, check, distinct_buckets, expect_current, expect_model, get,
                            make_key, multi_get, populate, random_bytes, recovery_config, report_model,
                            table_register)
from dv.top.tb_resets import ResetFirstCycleBase, reset_with_first_cycle

BATCH_STATS = ["STAT_RX_FRAMES", "STAT_GET_REQUESTS", "STAT_MGET_FRAMES", "STAT_MGET_KEYS", "STAT_BUCKET_SHARED",
               "STAT_TX_FRAMES"]


class BatchBase(UkvBase):
    """Batches with no host writer and no failed read, so every group reads its bucket exactly once."""

    exact_reads = True

    def config(self):
        cfg = super().config()
        cfg.pcie_tx_ready = 1.0
        cfg.fabric.credit_withhold_probability = 0.0
        return cfg

    async def run_phase(self):
        self.tb.batch_checker.exact = self.exact_reads
        await super().run_phase()


def bucket_sets(image, sizes):
    """Key lists of the given sizes from make_key, all keys of a list in one bucket and no two lists in one
    bucket."""
    found = {}
    chosen = [None] * len(sizes)
    used = set()
    index = 0
    while None in chosen:
        key = make_key(index)
        index += 1
        bucket = image.bucket_addr(key)
        if bucket in used:
            continue
        found.setdefault(bucket, []).append(key)
        for position, size in enumerate(sizes):
            if chosen[position] is None and len(found[bucket]) == size:
                chosen[position] = found[bucket]
                used.add(bucket)
                break
    return chosen


def insert_all(tb, image, keys, value_len=64):
    return [image.insert(key, random_bytes(tb.rng, value_len), version=tb.rng.randrange(0, 1 << 30) * 2)
            for key in keys]


def bucket_reads(tb, addr, start=0):
    return [t for t in tb.fabric.sent if t.ttype == MRD and t.len_dw == 16 and t.addr == addr and t.time >= start]


def statuses(tb, batch):
    return [tb.k.STATUS_NAMES.get(r.response.status, "?").replace("ST_", "") if r.response else None for r in batch]


async def settle(tb, limit=30000):
    """Drain, and on a time-out name the keys still open and the model's first findings."""
    try:
        await tb.drain(limit)
    except Exception as error:
        batches = [b for b in tb.model.batches.values() if any(r.response is None and r.fate != "lost" for r in b)]
        for batch in batches:
            tb.log.error("MULTI_GET request %d (%d keys, groups %s): answers %s", batch.request.request_id,
                         len(batch), batch.groups, statuses(tb, batch))
        for text in tb.model.problems[:10] + tb.batch_checker.problems[:10]:
            tb.log.error("%s", text)
        raise error


def answered_per_key(tb, batch, text):
    """Each key has its answer, with opcode 0x84 and its own index."""
    for index, record in enumerate(batch):
        check(record.response is not None, f"{text}: key {index} has no answer")
        check(record.response.opcode == 0x84 and record.response.index == index,
              f"{text}: key {index} answered with opcode {record.response.opcode:#x} index {record.response.index}")


async def check_counters(tb, expected, names=BATCH_STATS, since=0):
    """Read the counters and compare them with the test's own figures and with the model's prediction."""
    predicted = tb.model.predicted_counters(since)
    for name, value in expected.items():
        if name in predicted and predicted[name] is not None:
            check(predicted[name] == value, f"model predicts {name} {predicted[name]}, the test was built for "
                                            f"{value}")
    counted = await tb.read_stats(names)
    wanted = {name: expected.get(name, predicted.get(name)) for name in names}
    tb.log.info("counters %s", counted)
    check(counted == wanted, f"statistics {counted}, expected {wanted}")


@pyuvm.test()
class BatchOneAndEight(BatchBase):
    """A batch of one key, then a batch of eight keys in eight buckets, all present."""

    seed = 1201

    async def scenario(self, tb):
        image = tb.add_table(0, self.geom, 256)
        entries = distinct_buckets(populate(tb, image, 64), 9)
        await tb.configure()

        # Send one key alone
        single = multi_get(tb, [entries[0].key], expect=[expect_current(tb, entries[0].key)])
        await settle(tb)
        answered_per_key(tb, single, "batch of one key")

        # Send eight keys in eight buckets
        keys = [entry.key for entry in entries[1:]]
        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await settle(tb)
        answered_per_key(tb, batch, "batch of eight keys")
        for entry in entries[1:]:
            reads = bucket_reads(tb, entry.bucket_addr, batch.sent)
            check(len(reads) == 1, f"bucket {entry.bucket_addr:#x} read {len(reads)} times, expected once")
        report_model(tb)
        await check_counters(tb, {"STAT_RX_FRAMES": 2, "STAT_GET_REQUESTS": 9, "STAT_MGET_FRAMES": 2,
                                  "STAT_MGET_KEYS": 9, "STAT_BUCKET_SHARED": 0, "STAT_TX_FRAMES": 9})


@pyuvm.test()
class BatchOneBucket(BatchBase):
    """Eight present keys of one bucket in one batch: the leader reads the bucket once for all of them."""

    seed = 1202

    async def scenario(self, tb):
        image = tb.add_table(0, 4, 128)
        keys = bucket_sets(image, [8])[0]
        insert_all(tb, image, keys)
        await tb.configure()

        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await settle(tb)
        answered_per_key(tb, batch, "eight keys of one bucket")
        bucket = image.bucket_addr(keys[0])
        reads = bucket_reads(tb, bucket)
        self.logger.info("bucket %#x read at %s for the batch sent at %d", bucket, [t.time for t in reads],
                         batch.sent)
        check(len(reads) == 1, f"eight keys of bucket {bucket:#x}: {len(reads)} bucket reads at the port, "
                               f"expected one")
        report_model(tb)
        await check_counters(tb, {"STAT_RX_FRAMES": 1, "STAT_GET_REQUESTS": 8, "STAT_MGET_FRAMES": 1,
                                  "STAT_MGET_KEYS": 8, "STAT_BUCKET_SHARED": 7, "STAT_TX_FRAMES": 8})


@pyuvm.test()
class BatchDuplicateKeys(BatchBase):
    """A key repeated in one batch, present and absent: every copy is answered, and each bucket is read once."""

    seed = 1203

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        (alpha,), (beta,), (gamma,), (missing,) = bucket_sets(image, [1, 1, 1, 1])
        insert_all(tb, image, [alpha, beta, gamma])
        await tb.configure()

        # Send copies in groups 0, 1, 4 and 6
        keys = [alpha, beta, alpha, alpha, gamma, beta, missing, missing]
        wanted = {key: expect_current(tb, key) for key in (alpha, beta, gamma)}
        wanted[missing] = {"status": k.ST_NOT_FOUND}
        batch = multi_get(tb, keys, expect=[wanted[key] for key in keys])
        check(batch.groups == [0, 1, 0, 0, 4, 1, 6, 6], f"model groups {batch.groups}")
        await settle(tb)
        answered_per_key(tb, batch, "batch with repeated keys")
        for key in (alpha, beta, gamma, missing):
            reads = bucket_reads(tb, image.bucket_addr(key))
            check(len(reads) == 1, f"key {key!r} repeated {keys.count(key)} times: {len(reads)} bucket reads, "
                                   f"expected one")
        report_model(tb)
        await check_counters(tb, {"STAT_MGET_KEYS": 8, "STAT_BUCKET_SHARED": 4, "STAT_TX_FRAMES": 8})


@pyuvm.test()
class BatchFoundAndMissing(BatchBase):
    """Present and absent keys mixed in shared buckets. The leader of one group answers NOT_FOUND while its
    followers are found, the leader of another is found while its followers are absent."""

    seed = 1204

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        first, second, (alone,) = bucket_sets(image, [4, 3, 1])
        present = first[1:] + second[:1]
        insert_all(tb, image, present)
        await tb.configure()

        # Lead group 0 with an absent key and group 1 with a present one
        keys = [first[0], first[1], second[0], first[2], second[1], alone, first[3], second[2]]
        expect = [expect_current(tb, key) if key in present else {"status": k.ST_NOT_FOUND} for key in keys]
        batch = multi_get(tb, keys, expect=expect)
        check(batch.groups == [0, 0, 2, 0, 2, 5, 0, 2], f"model groups {batch.groups}")
        await settle(tb)
        answered_per_key(tb, batch, "present and absent keys")
        seen = statuses(tb, batch)
        self.logger.info("answers %s at %s", seen, [r.answered for r in batch])
        check(seen == ["NOT_FOUND", "OK", "OK", "OK", "NOT_FOUND", "NOT_FOUND", "OK", "NOT_FOUND"],
              f"answers {seen}")
        for key in (first[0], second[0], alone):
            reads = bucket_reads(tb, image.bucket_addr(key))
            check(len(reads) == 1, f"bucket of {key!r}: {len(reads)} reads, expected one")
        report_model(tb)
        await check_counters(tb, {"STAT_MGET_KEYS": 8, "STAT_BUCKET_SHARED": 5, "STAT_TX_FRAMES": 8,
                                  "STAT_RESP_OK": 4, "STAT_RESP_NOT_FOUND": 4},
                             names=BATCH_STATS + ["STAT_RESP_OK", "STAT_RESP_NOT_FOUND"])


def padded_request(tb, keys, extra):
    """A MULTI_GET whose payload carries extra bytes after its key fields, with every length consistent."""
    fields = [key_field(key) for key in keys] + [bytes(extra)]
    return tb.multi_request(keys, key_fields=fields)


@pyuvm.test()
class BatchFrameChecks(BatchBase):
    """Every frame check of MULTI_GET drops its frame, counted under its reason, with no answer."""

    seed = 1205

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        entries = distinct_buckets(populate(tb, image, 32), 8)
        keys = [entry.key for entry in entries]
        await tb.configure()
        dropped = []

        # Break the length rule
        dropped.append(("16 bytes past three key fields", "LENGTH", tb.send(padded_request(tb, keys[:3], 16))))
        nine = tb.multi_request(keys[:8], key_fields=[key_field(key) for key in keys] + [key_field(keys[0])])
        dropped.append(("nine key fields", "LENGTH", tb.send(nine)))

        # Break the key length rule
        for name, lengths in (("key 1 of length 0", [16, 0, 16] + [0] * 5),
                              ("key 2 of length 33", [16, 16, 33] + [0] * 5),
                              ("absent key 5 of length 4", [16, 16, 16, 0, 0, 4, 0, 0])):
            request = tb.multi_request(keys[:3], key_lengths=lengths)
            dropped.append((name, "KEY_LEN", tb.send(request)))

        # Cut a frame short of its IPv4 length
        dropped.append(("eight keys cut to 300 bytes", "RUNT",
                        tb.send(tb.multi_request(keys), faults={"truncate": 300})))
        dropped.append(("one key cut to 80 bytes", "RUNT", tb.send(tb.multi_request(keys[:1]),
                                                                    faults={"truncate": 80})))

        # Corrupt the last byte of an eight-key frame, in its fifth beat
        request = tb.multi_request(keys)
        frame = bytearray(build_frame(request, tb.engine_endpoint, request.client))
        check(len(frame) == 314, f"eight-key frame of {len(frame)} bytes")
        frame[313] ^= 0x5A
        dropped.append(("last byte of an eight-key frame", "UDP_CSUM", tb.send_raw(bytes(frame), request=request)))

        # Send a good batch behind them
        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await settle(tb)
        for name, reason, record in dropped:
            check(record.fate == "drop" and record.detail == getattr(k, "STAT_DROP_" + reason),
                  f"{name}: model gives {record.fate} {k.STAT_NAMES.get(record.detail, record.detail)}, the test "
                  f"was built for DROP_{reason}")
        answered_per_key(tb, batch, "batch after the dropped frames")
        report_model(tb)
        drops = {"STAT_DROP_LENGTH": 2, "STAT_DROP_KEY_LEN": 3, "STAT_DROP_RUNT": 2, "STAT_DROP_UDP_CSUM": 1}
        others = [name for name in k.STAT_NAMES.values() if name.startswith("STAT_DROP_") and name not in drops]
        await check_counters(tb, dict(drops, STAT_RX_FRAMES=9, STAT_MGET_FRAMES=1, STAT_MGET_KEYS=8,
                                      STAT_GET_REQUESTS=8, STAT_TX_FRAMES=8, **{name: 0 for name in others}),
                             names=BATCH_STATS + list(drops) + others)


@pyuvm.test()
class BatchBadTable(BatchBase):
    """Batches to a disabled table and to a table never enabled: BAD_TABLE for every key, no host read."""

    seed = 1206

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 128)
        disabled = tb.add_table(1, self.geom, 128, enable=False, base=HOST_BASE + 0x400000)
        keys = [entry.key for entry in distinct_buckets(populate(tb, image, 32), 8)]
        for key in keys:
            disabled.insert(key, b"never read", version=2)
        await tb.configure()

        # Send to tables 1 and 3, then to table 0
        refused = multi_get(tb, keys, table=1, expect={"status": k.ST_BAD_TABLE})
        never = multi_get(tb, keys[:3], table=3, expect={"status": k.ST_BAD_TABLE})
        served = multi_get(tb, keys[:2], expect=[expect_current(tb, key) for key in keys[:2]])
        await settle(tb)
        for batch, text in ((refused, "disabled table 1"), (never, "table 3, never enabled"),
                            (served, "table 0")):
            answered_per_key(tb, batch, text)
        check(all(record.response.table == record.request.table for record in refused + never),
              "table byte of a BAD_TABLE answer")
        stray = [t for t in tb.fabric.sent if t.ttype == MRD and disabled.base <= t.addr < disabled.base + 0x400000]
        check(not stray, f"{len(stray)} reads of the disabled table")
        report_model(tb)
        await check_counters(tb, {"STAT_MGET_FRAMES": 3, "STAT_MGET_KEYS": 13, "STAT_GET_REQUESTS": 13,
                                  "STAT_RESP_BAD_TABLE": 11, "STAT_TX_FRAMES": 13},
                             names=BATCH_STATS + ["STAT_RESP_BAD_TABLE"])


@pyuvm.test()
class BatchCounters(BatchBase):
    """Batches with known groups beside a GET, a dropped batch and a BAD_TABLE batch: every counter of
    release 1.2, INFLIGHT while a batch waits for its bucket line, and the identity register."""

    seed = 1207
    hold = 1500

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, self.geom, 256)
        four, three, one, pair, single = bucket_sets(image, [4, 3, 1, 2, 1])
        insert_all(tb, image, four + three[:2] + one + pair[:1] + single)
        await tb.configure()
        wanted = {key: expect_current(tb, key) if key in image.entries else {"status": k.ST_NOT_FOUND}
                  for key in four + three + one + pair + single}

        # Hold the first batch's bucket reads, and read INFLIGHT while they are held
        first_keys = [four[0], three[0], four[1], one[0], three[1], four[2], three[2], four[3]]
        held = {image.bucket_addr(key) for key in first_keys}
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": self.hold} if tlp.ttype == MRD and tlp.addr in held
                                else None)
        first = multi_get(tb, first_keys, expect=[wanted[key] for key in first_keys])
        await tb.wait_for(lambda: first.sent is not None, 2000, "last beat of the first batch")
        await tb.cycles(64)
        inflight = await tb.read_reg(table_register(k, 0, "INFLIGHT"))
        check(not any(record.answered for record in first),
              f"first batch answered {statuses(tb, first)} while its bucket reads were held")
        check(inflight == 8, f"INFLIGHT {inflight} while a batch of eight waits for its bucket lines, expected 8")
        await settle(tb)
        tb.fabric.read_hooks.clear()

        # Send a batch with repeated keys, a dropped batch and a BAD_TABLE batch, then a GET
        second_keys = [pair[0], pair[1], single[0], pair[0], single[0]]
        second = multi_get(tb, second_keys, expect=[wanted[key] for key in second_keys])
        bad = tb.send(tb.multi_request(second_keys[:2], key_lengths=[16, 16, 16] + [0] * 5))
        refused = multi_get(tb, second_keys[:2], table=5, expect={"status": k.ST_BAD_TABLE})
        await settle(tb)
        get(tb, single[0], expect=wanted[single[0]])
        await settle(tb)
        check(first.groups == [0, 1, 0, 3, 1, 0, 1, 0] and second.groups == [0, 0, 2, 0, 2],
              f"model groups {first.groups} and {second.groups}")
        check(bad.fate == "drop", "model serves the batch with a third key length")
        for batch in (first, second, refused):
            answered_per_key(tb, batch, f"MULTI_GET request {batch.request.request_id}")
        report_model(tb)
        ok = sum(1 for key in first_keys + second_keys + [single[0]] if key in image.entries)
        await check_counters(tb, {"STAT_RX_FRAMES": 5, "STAT_GET_REQUESTS": 16, "STAT_MGET_FRAMES": 3,
                                  "STAT_MGET_KEYS": 15, "STAT_BUCKET_SHARED": 5 + 3, "STAT_TX_FRAMES": 16,
                                  "STAT_DROP_KEY_LEN": 1, "STAT_RESP_BAD_TABLE": 2, "STAT_RESP_OK": ok,
                                  "STAT_RESP_NOT_FOUND": 14 - ok},
                             names=BATCH_STATS + ["STAT_DROP_KEY_LEN", "STAT_RESP_BAD_TABLE", "STAT_RESP_OK",
                                                  "STAT_RESP_NOT_FOUND"])
        inflight = await tb.read_reg(table_register(k, 0, "INFLIGHT"))
        check(inflight == 0, f"INFLIGHT {inflight} after draining")
        ident = await tb.read_reg(k.REG_ID)
        check(ident == 0x554B0103, f"identity register reads {ident:#010x}, expected 0x554b0103 for release 1.3")


@pyuvm.test()
class BatchContextsBusy(BatchBase):
    """A batch of eight arrives while only four contexts are free: the MAC stream stalls until eight are free,
    then the batch and the GETs behind it are served and nothing is lost."""

    seed = 1208

    async def scenario(self, tb):
        k = tb.k
        free = 4
        image = tb.add_table(0, 10, 512)

        # Draw random keys, because keys of make_key that differ in their first two bytes reach few buckets
        keys = list({random_bytes(tb.rng, 16) for _ in range(400)})
        entries = distinct_buckets(insert_all(tb, image, keys), k.NUM_CTX - free + 12)
        fillers, batch_entries, behind = entries[:k.NUM_CTX - free], entries[-12:-4], entries[-4:]
        await tb.configure()

        # Hold the bucket reads of the fillers, each a little longer than the one before
        delays = {entry.bucket_addr: 1500 + 20 * index for index, entry in enumerate(fillers)}
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": delays[tlp.addr]} if tlp.ttype == MRD and tlp.addr in delays
                                else None)
        filling = [get(tb, entry.key, expect=expect_current(tb, entry.key)) for entry in fillers]
        await tb.wait_for(lambda: all(record.sent is not None for record in filling), 4000, "fillers received")
        await tb.cycles(100)
        check(not any(record.answered for record in filling), "a filler answered before the batch was sent")

        # Send the batch and four GETs behind it, and note the cycles the MAC stream is held
        stalled = []
        tb.cycle_hooks.append(lambda now: stalled.append(now) if tb.env.mac_rx.holding else None)
        keys = [entry.key for entry in batch_entries]
        queued = tb.now
        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        after = [get(tb, entry.key, expect=expect_current(tb, entry.key)) for entry in behind]
        await settle(tb)
        answered_per_key(tb, batch, "batch behind busy contexts")

        # Check the batch started only after four fillers had answered, and the MAC stream waited meanwhile
        freed = sorted(record.answered for record in filling)[free - 1]
        first_read = min(t.time for entry in batch_entries for t in bucket_reads(tb, entry.bucket_addr))
        waiting = [now for now in stalled if queued <= now <= first_read]
        self.logger.info("batch first beat at %d, last at %d, fourth filler answered at %d, first batch bucket read "
                         "at %d, GETs behind it received at %s, MAC stream held for %d cycles meanwhile",
                         batch.accepted, batch.sent, freed, first_read, [record.sent for record in after],
                         len(waiting))
        check(first_read > freed, f"first bucket read of the batch at {first_read}, before the fourth filler's answer "
                                  f"at {freed} gave it eight free contexts")
        check(waiting, f"the MAC stream was never held between the batch's send at {queued} and its first bucket "
                       f"read at {first_read}")
        report_model(tb)


def within_bound(tb, record, bound, text):
    check(record.answered is not None and record.answered - record.accepted <= bound,
          f"{text}: key {record.index} answered at {record.answered}, {record.answered - record.accepted} cycles "
          f"after its first beat, past the bound of {bound}")


@pyuvm.test()
class BatchLifetimeLimit(BatchBase):
    """Eight keys of one bucket whose bucket line returns past their lifetime limit: every key answers ERROR
    as soon as the line is in, and counts LIFETIME_EXPIRED."""

    seed = 1209
    exact_reads = False
    lifetime = 2000
    late = 4000

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 4, 128)
        keys = bucket_sets(image, [8])[0]
        insert_all(tb, image, keys)
        await tb.configure(**recovery_config(tb, timeout=20000, LIFETIME=self.lifetime))
        bucket = image.bucket_addr(keys[0])
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": self.late} if tlp.ttype == MRD and tlp.addr == bucket
                                else None)
        batch = multi_get(tb, keys, expect={"status": k.ST_ERROR})
        await settle(tb)
        answered_per_key(tb, batch, "batch past its lifetime limit")
        reads = bucket_reads(tb, bucket)
        check(len(reads) == 1, f"{len(reads)} bucket reads, expected the leader's alone")
        # A follower released rather than given the line waits one backoff before it answers
        returned = min(tb.batch_checker.delivered.get(bucket, [tb.now]))
        slack = 2 * tb.errors.regs.at(k.REG_BACKOFF_BASE, tb.now) + 200
        for record in batch:
            within_bound(tb, record, returned - record.accepted + slack, "line returned past the limit")
        expect_model(tb, LIFETIME_EXPIRED=8)
        counted = await tb.read_stats(["STAT_LIFETIME_EXPIRED", "STAT_RESP_ERROR", "STAT_BUCKET_SHARED"])
        check(counted["STAT_LIFETIME_EXPIRED"] == 8 and counted["STAT_RESP_ERROR"] == 8,
              f"eight keys past their limit: expected LIFETIME_EXPIRED 8 and RESP_ERROR 8, seen {counted}")


@pyuvm.test()
class BatchLeaderTimeout(BatchBase):
    """The leader's bucket read of eight keys of one bucket times out. The followers are released, each charged
    one error restart, and every key reads its own bucket and answers OK within a single request's bound."""

    seed = 1210
    exact_reads = False
    timeout = 1500

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 4, 128)
        keys = bucket_sets(image, [8])[0]
        insert_all(tb, image, keys)
        registers = recovery_config(tb, timeout=self.timeout, RETRY_BUDGET=1)
        await tb.configure(**registers)
        bucket = image.bucket_addr(keys[0])
        fault = tb.fabric.add_fault(ReadFault("bucket", fault="timeout", where=(bucket, bucket + 64)))
        batch = multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await settle(tb)
        answered_per_key(tb, batch, "batch whose leader's read timed out")
        check(len(fault.hits) == 1, f"{len(fault.hits)} bucket reads dropped, expected one")

        # Each key reads its own bucket after the failure
        detected = tb.fabric.failures[0].detected
        later = bucket_reads(tb, bucket, detected)
        check(len(bucket_reads(tb, bucket)) == 9 and len(later) == 8,
              f"{len(bucket_reads(tb, bucket))} bucket reads, {len(later)} after the time-out at {detected}: "
              f"expected the leader's first read and then one read by each key")

        # Bound: LEASE + 2T + (R + E)(4T + B), B the largest backoff
        largest = 2 * (registers["BACKOFF_BASE"] << registers["BACKOFF_MAX"]) - 1
        bound = (registers["LEASE"] + 2 * self.timeout
                 + (registers["RETRY_BUDGET"] + k.ERROR_BUDGET_RESET) * (4 * self.timeout + largest))
        for record in batch:
            within_bound(tb, record, bound, "followers released by a timed-out leader")
        report_model(tb)
        counted = await tb.read_stats(["STAT_ERR_RECOVERED", "STAT_ERR_FAILED", "STAT_CPL_TIMEOUT",
                                       "STAT_BUCKET_SHARED", "STAT_RESP_OK"])
        expected = {"STAT_ERR_RECOVERED": 8, "STAT_ERR_FAILED": 0, "STAT_CPL_TIMEOUT": 1, "STAT_BUCKET_SHARED": 0,
                    "STAT_RESP_OK": 8}
        check(counted == expected, f"statistics {counted}, expected {expected}")


@pyuvm.test()
class BatchResetMidBatch(ResetFirstCycleBase):
    """Reset while batches are partly answered, then a batch in the first cycle after reset. The keys in
    flight at the reset get no answer, and every key of the new batch is answered."""

    seed = 1211

    async def scenario(self, tb):
        image = tb.add_table(0, 4, 256)
        entries = populate(tb, image, 64)
        await tb.configure()

        # Spread the reads so that batches answer key by key
        tb.fabric.add_read_hook(lambda tlp, now: {"delay": tb.rng.randrange(0, 1500)} if tlp.ttype == MRD else None)
        batches = [multi_get(tb, [entry.key for entry in tb.rng.sample(entries, BATCH_MAX)]) for _ in range(6)]
        await tb.wait_for(lambda: any(0 < sum(r.answered is not None for r in b) < len(b) for b in batches), 8000,
                          "a batch partly answered")
        partly = [b.request.request_id for b in batches if 0 < sum(r.answered is not None for r in b) < len(b)]
        self.logger.info("reset at cycle %d with batches %s partly answered", tb.now, partly)
        tb.fabric.read_hooks.clear()

        # Queue a batch for the first cycle after reset
        chosen = tb.rng.sample(entries, BATCH_MAX)
        records, host_read = await reset_with_first_cycle(
            tb, lambda: list(zip(multi_get(tb, [entry.key for entry in chosen]), chosen)))
        await self.after_reset(tb, records, host_read)
        answered_per_key(tb, [record for record, _ in records], "batch in the first cycle after reset")
        late = [(b.request.request_id, r.index) for b in batches for r in b if r.fate == "lost" and r.response]
        check(not late, f"keys in flight at the reset answered after it: {late}")
        keys = [entry.key for entry in tb.rng.sample(entries, BATCH_MAX)]
        multi_get(tb, keys, expect=[expect_current(tb, key) for key in keys])
        await settle(tb)


@pyuvm.test()
class BatchInBuild(BatchBase):
    """Batches in the build under test. With one table, a batch to each of tables 1 to 7 answers BAD_TABLE
    for every key; otherwise table 1 serves as table 0 does."""

    seed = 1212

    async def scenario(self, tb):
        k = tb.k
        put_built, ido_built, tables = build_options()
        self.logger.info("build PUT_EN=%d IDO_EN=%d TABLES=%d", put_built, ido_built, tables)
        image = tb.add_table(0, 6, 128, put=bool(put_built))
        three, two, (alone,) = bucket_sets(image, [3, 2, 1])
        keys = three + two + [alone] + three[:1] + two[:1]
        insert_all(tb, image, three[:2] + two + [alone])
        second = None
        if tables > 1:
            second = tb.add_table(1, 6, 128, base=HOST_BASE + 0x400000)
            insert_all(tb, second, keys[:4])
        await tb.configure()

        # Send to table 0, then to every other table
        wanted = [expect_current(tb, key) if key in image.entries else {"status": k.ST_NOT_FOUND} for key in keys]
        batches = [multi_get(tb, keys, expect=wanted)]
        if second is not None:
            batches.append(multi_get(tb, keys[:4], table=1, expect=[expect_current(tb, key, 1) for key in keys[:4]]))
        else:
            for table in range(1, 8):
                batches.append(multi_get(tb, keys[:table + 1], table=table, expect={"status": k.ST_BAD_TABLE}))
        await settle(tb)
        for batch in batches:
            answered_per_key(tb, batch, f"batch to table {batch.request.table}")
        report_model(tb)
        shared = 8 - 3 + (0 if second is None else 4 - len(set(batches[1].groups)))
        bad = 0 if second is not None else sum(range(2, 9))
        await check_counters(tb, {"STAT_MGET_FRAMES": len(batches), "STAT_BUCKET_SHARED": shared,
                                  "STAT_RESP_BAD_TABLE": bad}, names=BATCH_STATS + ["STAT_RESP_BAD_TABLE"])
