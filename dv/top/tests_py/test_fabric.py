# Fabric and host writers

import random
import struct

from dv.common.tlp import CA, CAS, CPL, CPLD, MRD, MWR, StreamTlp
from dv.common.writers import SeqlockStats, WriterPool, Zipf, seqlock_update
from dv.top.tests_py.helpers import BASE, Clock, FakeHost, make_fabric, run_until


def mrd(addr, len_dw, tag=0x101, req_id=0x200):
    return StreamTlp(MRD, addr=addr, len_dw=len_dw, first_be=0xF, last_be=0xF if len_dw > 1 else 0, tag=tag,
                     req_id=req_id)


def mwr(addr, data, ro=0, req_id=0x200, ido=0):
    return StreamTlp(MWR, addr=addr, len_dw=len(data) // 4, first_be=0xF, last_be=0xF if len(data) > 4 else 0,
                     ro=ro, ido=ido, req_id=req_id, payload=bytes(data))


def test_read_latency_split_and_byte_count():
    fabric, host, clock = make_fabric(split_probability=1.0, read_jitter=0)
    host.mem.store(BASE + 0x100, bytes(range(256)))
    fabric.from_engine(mrd(BASE + 0x100, 64), 0)
    out = run_until(fabric, clock, 600)
    assert len(out) == 4 and out[0][0] >= 400
    assert [t.byte_count for _, t in out] == [256, 192, 128, 64]
    assert [t.lower_addr for _, t in out] == [0x00, 0x40, 0x00, 0x40]
    assert b"".join(t.payload for _, t in out) == bytes(range(256))
    assert not fabric.pending


def test_lines_sampled_when_formed():
    fabric, host, clock = make_fabric(split_probability=1.0, read_jitter=0, line_gap=(5, 5))
    fabric.from_engine(mrd(BASE, 32), 0)
    out = []
    while len(out) < 1:
        out += run_until(fabric, clock, clock.now + 1)
    host.mem.store(BASE + 64, b"\xAA" * 64)
    out += run_until(fabric, clock, clock.now + 50)
    assert out[0][1].payload == bytes(64) and out[1][1].payload == b"\xAA" * 64


def test_non_ro_write_never_lands_before_earlier_writes():
    for seed in range(20):
        fabric, host, clock = make_fabric(seed=seed)
        fabric.from_engine(mwr(BASE, b"\x01" * 64, ro=1), 0)
        fabric.from_engine(mwr(BASE + 64, b"\x02" * 64, ro=1), 1)
        fabric.from_engine(mwr(BASE + 128, b"\x03\x00\x00\x00", ro=0), 2)
        run_until(fabric, clock, 400)
        times = {t.addr: time for time, t in fabric.landed}
        assert times[BASE + 128] > max(times[BASE], times[BASE + 64])


def test_ro_writes_land_out_of_order_sometimes():
    swapped = 0
    for seed in range(30):
        fabric, host, clock = make_fabric(seed=seed)
        fabric.from_engine(mwr(BASE, b"\x01" * 4, ro=1), 0)
        fabric.from_engine(mwr(BASE + 64, b"\x02" * 4, ro=1), 1)
        run_until(fabric, clock, 400)
        times = {t.addr: time for time, t in fabric.landed}
        swapped += times[BASE + 64] < times[BASE]
    assert swapped > 0


def test_ido_write_passes_other_requester_only():
    for seed in range(10):
        fabric, host, clock = make_fabric(seed=seed, ro_extra_delay=(500, 500), write_delay=(10, 10))
        fabric.from_engine(mwr(BASE, b"\x01" * 4, ro=1, req_id=0x200), 0)
        fabric.from_engine(mwr(BASE + 64, b"\x02" * 4, ido=1, req_id=0x300), 1)
        fabric.from_engine(mwr(BASE + 128, b"\x02" * 4, ido=1, req_id=0x200), 2)
        run_until(fabric, clock, 800)
        times = {t.addr: time for time, t in fabric.landed}
        assert times[BASE + 64] < times[BASE] < times[BASE + 128]


def test_read_waits_for_earlier_write():
    fabric, host, clock = make_fabric(read_latency=10, read_jitter=0, write_delay=(300, 300))
    fabric.from_engine(mwr(BASE, b"\x07" * 64, ro=0), 0)
    fabric.from_engine(mrd(BASE, 16), 1)
    out = run_until(fabric, clock, 500)
    assert out[0][1].payload == b"\x07" * 64


def test_cas_semantics_and_completion():
    fabric, host, clock = make_fabric(read_jitter=0)
    host.mem.store32(BASE + 0x40, 6)
    cas = StreamTlp(CAS, addr=BASE + 0x40, len_dw=2, tag=0x3A1, req_id=0x200, payload=struct.pack("<II", 6, 7))
    fabric.from_engine(cas, 0)
    out = run_until(fabric, clock, 500)
    (time, cpl), = out
    assert cpl.ttype == CPLD and cpl.byte_count == 4 and cpl.lower_addr == 0x40 and cpl.payload == struct.pack("<I", 6)
    assert host.mem.load32(BASE + 0x40) == 7 and host.cas[0][2] == 6


def test_error_piece_ends_the_read():
    fabric, host, clock = make_fabric(read_jitter=0)
    fabric.add_read_hook(lambda tlp, now: {"error_piece": 2, "status": CA})
    fabric.from_engine(mrd(BASE, 64), 0)
    out = run_until(fabric, clock, 600)
    assert [t.ttype for _, t in out] == [CPLD, CPLD, CPL] and out[2][1].cpl_status == CA
    assert out[2][1].byte_count == 128 and not fabric.pending


def test_credit_overrun_detected_and_returned():
    fabric, host, clock = make_fabric(credits={"ph": 1, "pd": 4, "nph": 1, "npd": 1, "cplh": 1, "cpld": 1},
                                      credit_withhold_probability=0.0)
    released = fabric.take_credit_release({n: 255 for n in fabric.cfg.credits})
    assert released["ph"] == 1 and released["pd"] == 4
    fabric.from_engine(mwr(BASE, b"\x00" * 64), 0)
    fabric.from_engine(mwr(BASE, b"\x00" * 4), 0)
    assert any("without" in p for p in fabric.problems)
    run_until(fabric, clock, 100)
    assert fabric.take_credit_release({n: 255 for n in fabric.cfg.credits})["pd"] == 5


def test_host_requests_need_engine_credits_and_completions_wait_for_host_writes():
    fabric, host, clock = make_fabric(read_jitter=0, read_latency=5)
    write = StreamTlp(MWR, addr=0x10, len_dw=1, first_be=0xF, payload=bytes(4), bar_hit=1)
    fabric.host_request(write)
    fabric.from_engine(mrd(BASE, 16), 0)
    no_credit = {"ph": 0, "pd": 0, "nph": 0, "npd": 0}
    assert run_until(fabric, clock, 50, credits=no_credit) == []
    out = run_until(fabric, clock, 60)
    assert [t.ttype for _, t in out] == [MWR, CPLD]


def test_reset_drops_completions_and_host_requests():
    fabric, host, clock = make_fabric(read_jitter=0)
    fabric.from_engine(mrd(BASE, 16), 0)
    fabric.host_request(StreamTlp(MRD, addr=0, len_dw=1, first_be=0xF, bar_hit=1))
    fabric.reset(5)
    assert run_until(fabric, clock, 600) == [] and not fabric.pending


def test_tag_reuse_flagged():
    fabric, host, clock = make_fabric()
    fabric.from_engine(mrd(BASE, 16, tag=0x105), 0)
    fabric.from_engine(mrd(BASE, 16, tag=0x105), 1)
    assert any("reused" in p for p in fabric.problems)


def test_seqlock_update_sequence():
    clock = Clock()
    host = FakeHost(clock)
    entry = type("E", (), {"addr": BASE + 0x80})()
    host.mem.store32(entry.addr, 10)
    pool = WriterPool()
    stats = SeqlockStats()
    pool.spawn(seqlock_update(host.mem, entry, random.Random(1), (20, 20), lambda e: b"new!", stats), 0)
    seen = []
    for now in range(100):
        clock.now = now
        pool.tick(now)
        seen.append(host.mem.load32(entry.addr))
    assert seen[0] == 11 and seen[-1] == 12 and stats.updates == 1 and not stats.holding
    assert host.mem.load(entry.addr + 40, 4) == b"new!"


def test_zipf_prefers_low_ranks():
    zipf = Zipf(64, 0.99, random.Random(2))
    samples = [zipf.sample() for _ in range(5000)]
    assert samples.count(0) > samples.count(10) > 0 and max(samples) <= 63
