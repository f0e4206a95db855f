# Reference model on keys moved under host rules 6 and 7

from dv.common import pkg
from dv.common.frames import Endpoint, Request, Response, build_frame
from dv.common.hostmem import FLAG_LIVE
from dv.top.tests_py.helpers import make_model

CLIENT = Endpoint("02:00:00:00:01:05", "10.0.1.5", 40005)


def submit(model, key, at):
    request = Request(1, 0, len(model.records) + 1, key, b"", CLIENT)
    frame = build_frame(request, Endpoint(model.cfg.mac, model.cfg.ip, model.cfg.port), CLIENT)
    record = model.submit(request, frame, False)
    record.accepted = record.sent = at
    return record


def respond(model, record, clock, status, at):
    clock.now = at
    response = Response(0x81, status, record.request.request_id, 0, 0, 0, b"", CLIENT.mac, CLIENT.ip, CLIENT.port)
    return model.check_response(response, at)


def move_in_slot(mem, image, entry, version, clock, at):
    """Lock, link a copy in the same slot, clear the old live bit and release, one step per cycle from at."""
    held = mem.load32(entry.addr)
    clock.now = at
    mem.cas32(entry.addr, held, held + 1)
    clock.now += 1
    copy = image.place(entry.key, image.read_object(entry.key)["value"], version, entry.lines)
    clock.now += 1
    image.link(copy, slot=entry.slot)
    clock.now += 1
    flags = mem.load(entry.addr + 5, 1)[0] & ~FLAG_LIVE
    mem.store(entry.addr + 5, bytes([flags]))
    clock.now += 1
    mem.store32(entry.addr, held + 2)
    return copy


def test_get_not_found_across_moves_in_one_slot():
    k = pkg.load()
    model, image, mem, clock = make_model()
    old = image.insert(b"alpha", b"one", version=10)
    record = submit(model, b"alpha", at=0)
    middle = move_in_slot(mem, image, old, 40, clock, at=10)
    move_in_slot(mem, image, middle, 80, clock, at=20)
    assert not model.absent_within(0, b"alpha", 0, 40)
    respond(model, record, clock, k.ST_NOT_FOUND, at=40)
    assert model.problems and "present throughout" in model.problems[-1]


def test_get_not_found_after_host_delete():
    k = pkg.load()
    model, image, mem, clock = make_model()
    entry = image.insert(b"alpha", b"one", version=10)
    record = submit(model, b"alpha", at=0)
    clock.now = 10
    mem.store(entry.bucket_addr + 8 * entry.slot, bytes(8))
    respond(model, record, clock, k.ST_NOT_FOUND, at=20)
    assert model.problems == []
