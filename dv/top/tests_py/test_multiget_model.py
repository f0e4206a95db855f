# Reference model of MULTI_GET

import struct

import pytest

from dv.common import pkg
from dv.common.crc32c import key_field, key_hash
from dv.common.fabric import FailedRead
from dv.common.frames import OP_MULTI_GET, Endpoint, MultiGet, Request, Response, build_frame, fix_checksums
from dv.model.kvs import Batch, batch_size, classify
from dv.top.tests_py.helpers import make_model

CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def engine(model):
    return Endpoint(model.cfg.mac, model.cfg.ip, model.cfg.port)


def batch_frame(model, keys, table=0, request_id=1, **faults):
    return build_frame(MultiGet(table, request_id, list(keys), client=CLIENT), engine(model), CLIENT, **faults)


def respond(model, record, clock, status, value=b"", version=0, at=None, index=None, opcode=OP_MULTI_GET | 0x80):
    clock.now = at if at is not None else clock.now + 1
    response = Response(opcode, status, record.request.request_id, len(value), record.request.table, version,
                        value, CLIENT.mac, CLIENT.ip, CLIENT.port, index=record.index if index is None else index)
    return model.check_response(response, clock.now)


def padded_frame(model, keys, extra, request_id=1):
    """A MULTI_GET whose UDP payload carries extra bytes after its key fields, with consistent lengths."""
    fields = [key_field(key) for key in keys] + [bytes(extra)]
    request = MultiGet(0, request_id, list(keys), key_fields=fields, client=CLIENT)
    return build_frame(request, engine(model), CLIENT)


def submit(model, keys, table=0, request_id=1, accepted=0, sent=4, allowed=None):
    request = MultiGet(table, request_id, [bytes(key) for key in keys], client=CLIENT)
    batch = model.submit(request, build_frame(request, engine(model), CLIENT), allowed=allowed)
    batch.accepted = accepted
    batch.sent = sent
    return batch


def test_batch_sizes_and_frame_lengths():
    model, image, mem, clock = make_model()
    for count in range(1, 9):
        frame = batch_frame(model, [b"k%d" % i for i in range(count)])
        assert len(frame) == 58 + 32 * count
        assert classify(frame, False, model.cfg) == ("serve", None)
    assert [batch_size(24 + 32 * count) for count in range(10)] == [None, 1, 2, 3, 4, 5, 6, 7, 8, None]
    assert batch_size(57) is None


def test_batch_frame_checks():
    k = pkg.load()
    model, image, mem, clock = make_model()
    cfg = model.cfg
    keys = [b"a", b"bb", b"ccc"]
    for extra in (16, 31, 33):
        assert classify(padded_frame(model, keys, extra), False, cfg)[1] == k.STAT_DROP_LENGTH
    assert classify(padded_frame(model, keys, 32), False, cfg)[1] == k.STAT_DROP_KEY_LEN
    assert classify(padded_frame(model, [b"x"] * 8, 32), False, cfg)[1] == k.STAT_DROP_LENGTH
    assert classify(batch_frame(model, keys, udp_len_delta=-32), False, cfg)[1] == k.STAT_DROP_LENGTH
    for lengths in ([1, 0, 3] + [0] * 5, [1, 33, 3] + [0] * 5, [1, 2, 3, 4] + [0] * 4, [1, 2, 3] + [0] * 4 + [9]):
        request = MultiGet(0, 1, keys, key_lengths=lengths, client=CLIENT)
        frame = build_frame(request, engine(model), CLIENT)
        assert classify(frame, False, cfg) == ("drop", k.STAT_DROP_KEY_LEN), lengths
    assert classify(batch_frame(model, keys)[:80], False, cfg)[1] == k.STAT_DROP_RUNT
    assert classify(batch_frame(model, [b"x"] * 8)[:300], False, cfg)[1] == k.STAT_DROP_RUNT
    frame = bytearray(batch_frame(model, [b"x"] * 8))
    frame[300] ^= 0x40
    assert classify(bytes(frame), False, cfg)[1] == k.STAT_DROP_UDP_CSUM
    fix_checksums(frame)
    assert classify(bytes(frame), False, cfg) == ("serve", None)
    assert classify(batch_frame(model, keys, magic=0x1234), False, cfg)[1] == k.STAT_DROP_MAGIC


def test_batch_to_absent_or_disabled_table_answers_bad_table():
    k = pkg.load()
    model, image, mem, clock = make_model()
    assert classify(batch_frame(model, [b"a", b"b"], table=3), False, model.cfg) == ("answer", k.ST_BAD_TABLE)
    model.cfg.tables[0].enable = False
    batch = submit(model, [b"a", b"b", b"c"])
    assert len(batch) == 3 and batch.fate == "answer"
    for record in reversed(batch):
        respond(model, record, clock, k.ST_BAD_TABLE)
    assert model.problems == []
    assert model.final_checks(clock.now) == []


def test_batch_keys_judged_each_from_the_last_beat():
    k = pkg.load()
    model, image, mem, clock = make_model()
    alpha = image.insert(b"alpha", b"one", version=4)
    image.insert(b"beta", b"two", version=8)
    clock.now = 2
    mem.store32(alpha.addr, 5)
    mem.store(alpha.addr + 40, b"new")
    mem.store32(alpha.addr, 6)
    batch = submit(model, [b"alpha", b"beta", b"gamma"], accepted=0, sent=4)
    assert all(record.accepted == 0 and record.sent == 4 for record in batch)
    respond(model, batch[2], clock, k.ST_NOT_FOUND, at=10)
    respond(model, batch[1], clock, k.ST_OK, b"two", 8, at=11)
    assert model.problems == []
    respond(model, batch[0], clock, k.ST_OK, b"one", 4, at=12)
    assert model.problems and "never held" in model.problems[0] and "key 0" in model.problems[0]


def test_batch_answers_matched_by_index():
    k = pkg.load()
    model, image, mem, clock = make_model()
    image.insert(b"alpha", b"one", version=4)
    batch = submit(model, [b"alpha", b"alpha"])
    respond(model, batch[1], clock, k.ST_OK, b"one", 4)
    respond(model, batch[1], clock, k.ST_OK, b"one", 4)
    respond(model, batch[0], clock, k.ST_OK, b"one", 4, index=5)
    text = " ".join(model.problems)
    assert "second response" in text and "index 5" in text
    model.final_checks(clock.now)
    assert any("key 0" in problem and "no response" in problem for problem in model.problems)


def test_batch_answer_needs_its_opcode():
    k = pkg.load()
    model, image, mem, clock = make_model()
    batch = submit(model, [b"missing"])
    respond(model, batch[0], clock, k.ST_NOT_FOUND, opcode=0x81)
    assert model.problems and "opcode 0x81" in model.problems[0]


def test_batch_allowed_per_key():
    k = pkg.load()
    model, image, mem, clock = make_model()
    image.insert(b"alpha", b"one", version=4)
    batch = submit(model, [b"alpha", b"alpha"], allowed=[{k.ST_BUSY}, None])
    respond(model, batch[0], clock, k.ST_BUSY)
    assert model.problems == []
    respond(model, batch[1], clock, k.ST_BUSY)
    assert model.problems and "not expected" in model.problems[0]


def test_batch_groups_and_counters():
    k = pkg.load()
    model, image, mem, clock = make_model(geom=4)
    keys = [b"key%d" % i for i in range(8)]
    buckets = [key_hash(key) & 15 for key in keys]
    batch = submit(model, keys)
    assert batch.groups == [buckets.index(bucket) for bucket in buckets]
    assert batch[0] != batch[1] and batch[3] in list(batch)
    dropped = model.submit(MultiGet(0, 9, [b"a"], client=CLIENT), padded_frame(model, [b"a"], 8, request_id=9))
    assert isinstance(dropped, Batch) and dropped.fate == "drop"
    dropped.accepted = 5
    counts = model.predicted_counters()
    assert counts["STAT_RX_FRAMES"] == 2 and counts["STAT_DROP_LENGTH"] == 1
    assert counts["STAT_MGET_FRAMES"] == 1 and counts["STAT_MGET_KEYS"] == 8 and counts["STAT_GET_REQUESTS"] == 8
    assert counts["STAT_BUCKET_SHARED"] == 8 - len(set(buckets))
    assert model.predicted_counters(shared_exact=False)["STAT_BUCKET_SHARED"] is None
    assert model.predicted_counters(since=1)["STAT_MGET_FRAMES"] == 0


def test_batch_key_fields_are_cut_to_their_lengths():
    model, image, mem, clock = make_model()
    fields = [b"alpha".ljust(32, b"z"), key_field(b"beta")]
    request = MultiGet(0, 1, [b"alpha", b"beta"], key_fields=fields, client=CLIENT)
    batch = model.submit(request, build_frame(request, engine(model), CLIENT))
    assert [record.request.key for record in batch] == [b"alpha", b"beta"]


@pytest.mark.parametrize("count", [1, 8])
def test_batch_key_offsets(count):
    model, image, mem, clock = make_model()
    keys = [bytes([65 + i]) * (i + 1) for i in range(count)]
    frame = batch_frame(model, keys)
    assert struct.unpack(">H", frame[38:40])[0] == 24 + 32 * count
    for index, key in enumerate(keys):
        assert frame[58 + 32 * index:58 + 32 * index + len(key)] == key


def checker_for(model, image, reads=(), failures=()):
    """A batch checker over the model, with the engine's 64-byte reads given as (cycle, address)."""
    from types import SimpleNamespace

    from dv.common.tlp import MRD, StreamTlp
    from dv.top.env import BatchChecker

    sent = [StreamTlp(MRD, addr=addr, len_dw=16, time=time) for time, addr in reads]
    log = SimpleNamespace(info=lambda *args: None)
    tb = SimpleNamespace(model=model, tables={0: image}, fabric=SimpleNamespace(sent=sent, failures=list(failures)),
                         log=log, k=pkg.load())
    return BatchChecker(tb)


def same_bucket_keys(image, count):
    found = {}
    index = 0
    while True:
        key = b"key%d" % index
        index += 1
        found.setdefault(image.bucket_addr(key), []).append(key)
        if len(found[image.bucket_addr(key)]) == count:
            return found[image.bucket_addr(key)]


def answer_all(model, batch, clock, checker, start=20):
    k = pkg.load()
    for record in batch:
        response = Response(OP_MULTI_GET | 0x80, k.ST_NOT_FOUND, record.request.request_id, 0, 0, 0, b"",
                            CLIENT.mac, CLIENT.ip, CLIENT.port, index=record.index)
        clock.now = start + record.index
        checker.on_response(response, clock.now)
        model.check_response(response, clock.now)


def group_reads(reads, exact, other=False):
    """Problems of a batch of three keys of one bucket whose bucket is read at the given cycles, with a GET of
    the bucket open beside it when other is set."""
    model, image, mem, clock = make_model(geom=4)
    keys = same_bucket_keys(image, 4)
    bucket = image.bucket_addr(keys[0])
    batch = submit(model, keys[:3], accepted=0, sent=4)
    if other:
        request = Request(1, 0, 99, keys[3], client=CLIENT)
        model.submit(request, build_frame(request, engine(model), CLIENT)).accepted = 1
    checker = checker_for(model, image, reads=[(time, bucket) for time in reads])
    checker.exact = exact
    answer_all(model, batch, clock, checker)
    return checker.final()


def test_batch_checker_counts_group_reads():
    assert group_reads([6], exact=True) == []
    assert group_reads([6, 7], exact=False) == []
    assert any("expected one" in problem for problem in group_reads([6, 7], exact=True))
    assert any("more than its 3 keys" in problem for problem in group_reads([6, 7, 8, 9], exact=False))

    # Reads before the last beat or after the first answer are no first attempts
    assert group_reads([2, 6, 40, 41, 42], exact=False) == []

    # Another request of the bucket leaves the group out, which exact mode refuses
    assert group_reads([6, 7, 8, 9], exact=False, other=True) == []
    assert any("cannot be counted" in problem for problem in group_reads([6], exact=True, other=True))


def shared_group(reads, failures=(), other=None):
    """A checker in sharing mode over a batch of three keys of one bucket whose bucket is read at the given
    cycles. other names a key that a GET holds open beside the batch."""
    model, image, mem, clock = make_model(geom=4)
    keys = same_bucket_keys(image, 4)
    bucket = image.bucket_addr(keys[0])
    batch = submit(model, keys[:3], accepted=0, sent=4)
    if other is not None:
        request = Request(1, 0, 99, keys[other], client=CLIENT)
        model.submit(request, build_frame(request, engine(model), CLIENT)).accepted = 1
    failed = [FailedRead(0, bucket, 0, "bucket", time, time + 10, None) for time in failures]
    checker = checker_for(model, image, reads=[(time, bucket) for time in reads], failures=failed)
    checker.sharing = True
    answer_all(model, batch, clock, checker)
    return checker, checker.final()


def test_batch_checker_requires_shared_reads():
    # One read for three keys: two followers took the line
    checker, problems = shared_group([6])
    assert problems == []
    assert (checker.groups_shared, checker.shared_low, checker.shared_high) == (1, 2, 2)

    # An engine that shares nothing reads the bucket once per key
    checker, problems = shared_group([6, 7, 8])
    assert any("expected only the leader's" in problem for problem in problems)
    assert checker.groups_shared == 0

    # A failed leader read releases the followers, so nothing is required
    checker, problems = shared_group([6], failures=[6])
    assert problems == []
    assert (checker.shared_low, checker.shared_high) == (0, 2)


def test_batch_checker_shared_bounds_with_chains():
    # A request of another key of the bucket leaves the group out of the count but holds no key back
    checker, problems = shared_group([6, 7, 8, 9], other=3)
    assert problems == []
    assert (checker.groups_shared, checker.groups_open, checker.shared_low) == (0, 0, 2)

    # A request of the batch's first key may hold it in a chain, so only the other two must share
    checker, problems = shared_group([6, 7, 8, 9], other=0)
    assert problems == []
    assert (checker.groups_open, checker.shared_low, checker.shared_high) == (1, 1, 2)

def test_batch_checker_answers():
    k = pkg.load()
    model, image, mem, clock = make_model(geom=4)
    batch = submit(model, [b"a", b"b"])
    checker = checker_for(model, image, reads=[(6, image.bucket_addr(b"a")), (6, image.bucket_addr(b"b"))])
    response = Response(OP_MULTI_GET | 0x80, k.ST_NOT_FOUND, 1, 0, 0, 0, b"", CLIENT.mac, CLIENT.ip, CLIENT.port,
                        index=0)
    checker.on_response(response, 10)
    checker.on_response(response, 11)
    checker.on_response(Response(0x81, k.ST_NOT_FOUND, 1, 0, 0, 0, b"", CLIENT.mac, CLIENT.ip, CLIENT.port,
                                 index=3), 12)
    problems = " ".join(checker.final())
    assert "second answer to key 0" in problems and "opcode 0x81" in problems and "index 3" in problems
    assert "no answer to keys [1]" in problems
    assert len(batch) == 2
