# Top-level tests of the frame rules

import struct

import pyuvm

from dv.common.frames import MAGIC, OP_GET, OP_PUT, RESP_HDR, build_frame, fix_checksums, ip_to_int, mac_to_bytes
from dv.model.kvs import EngineConfig
from dv.top.tb_base import UkvBase, check, expect_current, make_key, populate, random_bytes

DROPS = ["RUNT", "MAC_ERROR", "ETHERTYPE", "IP_HEADER", "FRAGMENT", "DST_MAC", "DST_IP", "PROTOCOL", "UDP_PORT",
         "IP_CSUM", "UDP_CSUM", "LENGTH", "MAGIC", "KEY_LEN"]
WATCHED = ["DROP_" + name for name in DROPS] + ["RX_FRAMES", "TX_FRAMES"]
ADMITTED = ["GET_REQUESTS", "PUT_REQUESTS"]
OTHER_MAC = "02:00:00:00:00:02"
BROADCAST = "ff:ff:ff:ff:ff:ff"
OTHER_IP = "10.0.0.2"
OTHER_PORT = EngineConfig().port + 1
SETTLE = 200

# offset and width of the header fields a test may overwrite
FIELDS = {"ethertype": (12, 2), "version_ihl": (14, 1), "flags_frag": (20, 2), "proto": (23, 1), "dport": (36, 2),
          "magic": (42, 2), "key_len": (50, 1), "flags": (51, 1), "value_len": (52, 2), "reserved": (54, 4)}

# each later fault of the frame checks at once
EVERY_FAULT = {"ethertype": 0x86DD, "version_ihl": 0x46, "flags_frag": 0x2001, "dst_mac": OTHER_MAC,
               "dst_ip": OTHER_IP, "proto": 6, "dport": OTHER_PORT, "bad_ip_csum": True, "bad_udp_csum": True,
               "udp_len_delta": -2, "magic": 0x4B55, "key_len": 0}

# two or more faults, the first in the order of the frame checks named
PRECEDENCE = [
    ("RUNT", {"cut": 10}, True),
    ("RUNT", {"cut": 10, **EVERY_FAULT}, True),
    ("MAC_ERROR", {"ethertype": 0x86DD}, True),
    ("MAC_ERROR", EVERY_FAULT, True),
    ("ETHERTYPE", EVERY_FAULT, False),
    ("ETHERTYPE", {"ethertype": 0x86DD, "version_ihl": 0x60}, False),
    ("ETHERTYPE", {"ethertype": 0x0806, "dst_mac": OTHER_MAC}, False),
    ("IP_HEADER", {"version_ihl": 0x46, "flags_frag": 0x2000}, False),
    ("IP_HEADER", {"version_ihl": 0x65, "dst_mac": BROADCAST}, False),
    ("FRAGMENT", {"flags_frag": 0x0001, "dst_mac": OTHER_MAC}, False),
    ("FRAGMENT", {"flags_frag": 0x2000, "dst_ip": OTHER_IP}, False),
    ("DST_MAC", {"dst_mac": OTHER_MAC, "dst_ip": OTHER_IP}, False),
    ("DST_MAC", {"dst_mac": BROADCAST, "bad_ip_csum": True}, False),
    ("DST_IP", {"dst_ip": OTHER_IP, "proto": 6}, False),
    ("DST_IP", {"dst_ip": OTHER_IP, "bad_ip_csum": True}, False),
    ("PROTOCOL", {"proto": 6, "dport": OTHER_PORT}, False),
    ("UDP_PORT", {"dport": OTHER_PORT, "bad_ip_csum": True}, False),
    ("IP_CSUM", {"bad_ip_csum": True, "bad_udp_csum": True}, False),
    ("IP_CSUM", {"bad_ip_csum": True, "magic": 0x4B55, "key_len": 0}, False),
    ("UDP_CSUM", {"bad_udp_csum": True, "udp_len_delta": -2}, False),
    ("UDP_CSUM", {"bad_udp_csum": True, "magic": 0x4B55}, False),
    ("LENGTH", {"udp_len_delta": -2, "magic": 0x4B55}, False),
    ("LENGTH", {"trailing": 4, "key_len": 33}, False),
    ("MAGIC", {"magic": 0x4B55, "key_len": 0}, False),
]


def edited_frame(tb, request, **edits):
    """Request frame with header fields overwritten and checksums refreshed, then the checksum faults and cuts."""
    data = bytearray(build_frame(request, tb.engine_endpoint, request.client))
    for name, (offset, width) in FIELDS.items():
        if name in edits:
            data[offset:offset + width] = edits[name].to_bytes(width, "big")
    if "dst_mac" in edits:
        data[0:6] = mac_to_bytes(edits["dst_mac"])
    if "dst_ip" in edits:
        data[30:34] = ip_to_int(edits["dst_ip"]).to_bytes(4, "big")
    if "udp_len_delta" in edits:
        data[38:40] = struct.pack(">H", struct.unpack(">H", data[38:40])[0] + edits["udp_len_delta"])
    data += bytes(edits.get("trailing", 0))
    fix_checksums(data)

    # break checksums and cut
    if edits.get("bad_ip_csum"):
        data[24] ^= 0x01
    if edits.get("bad_udp_csum"):
        data[41] ^= 0x01
        # A UDP checksum of zero means none, so flip another bit
        if data[40:42] == b"\x00\x00":
            data[41] ^= 0x03
    if edits.get("cut"):
        del data[-edits["cut"]:]
    return bytes(data)


def ones_sum(data):
    data = bytes(data) + b"\x00" * (len(data) % 2)
    total = sum(struct.unpack(f">{len(data) // 2}H", data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def zero_checksum_id(tb, client, high, opcode, status, table, version=0, value=b""):
    """Request ID of high bits `high` whose response has a UDP checksum that computes to zero."""
    engine = tb.engine_endpoint

    def total(request_id):
        header = RESP_HDR.pack(MAGIC, opcode, status, request_id, len(value), table, 0, version)
        segment = struct.pack(">HHHH", engine.port, client.port, 8 + len(header) + len(value), 0) + header + value
        pseudo = struct.pack(">IIBBH", ip_to_int(engine.ip), ip_to_int(client.ip), 0, 17, len(segment))
        return ones_sum(pseudo + segment)

    request_id = high << 16 | (0xFFFF - total(high << 16))
    check(total(request_id) == 0xFFFF, f"request ID {request_id:#x} does not zero the response checksum")
    return request_id


async def low_counters(tb, names):
    k = tb.k
    return {name: await tb.read_reg(k.REG_STAT_BASE + k.REG_STAT_STRIDE * getattr(k, "STAT_" + name))
            for name in names}


class DropCounters:
    """Sends one dropped frame at a time and checks that exactly its own drop counter moved."""

    def __init__(self, tb):
        self.tb = tb
        self.seen = None
        self.sent = {}

    async def start(self):
        self.seen = await low_counters(self.tb, WATCHED + ADMITTED)
        check(all(self.seen["DROP_" + name] == 0 for name in DROPS), f"drop counters not zero at start: {self.seen}")

    async def send(self, request, frame, reason, tuser=False, label=""):
        tb = self.tb
        record = tb.send_raw(frame, tuser=tuser, request=request)
        check(record.fate == "drop" and record.detail == getattr(tb.k, "STAT_DROP_" + reason),
              f"{label}: model gives {record.fate}/{record.detail}, not DROP_{reason}")
        await tb.wait_for(lambda: record.sent is not None, 5000, f"{label}: last beat taken")
        await tb.cycles(SETTLE)
        now = await low_counters(tb, WATCHED + ADMITTED)
        moved = {name: (now[name] - self.seen[name]) & 0xFFFFFFFF for name in now if now[name] != self.seen[name]}
        wanted = {"DROP_" + reason: 1, "RX_FRAMES": 1}
        if moved != wanted:
            tb.problem(tb.now, f"{label} ({len(frame)} bytes, tuser {int(tuser)}): counters moved {moved}, "
                               f"expected {wanted}")
        else:
            tb.log.info("%s: counted under DROP_%s only", label, reason)
        self.seen = now
        self.sent[reason] = self.sent.get(reason, 0) + 1

    async def check_totals(self, gets, puts):
        """Totals after draining: every drop counted once, and only the served requests admitted and answered."""
        tb = self.tb
        served = gets + puts
        now = await low_counters(tb, WATCHED + ADMITTED)
        wanted = {"DROP_" + name: self.sent.get(name, 0) for name in DROPS}
        wanted.update(RX_FRAMES=sum(self.sent.values()) + served, TX_FRAMES=served, GET_REQUESTS=gets,
                      PUT_REQUESTS=puts)
        for name, value in wanted.items():
            if now[name] != value:
                tb.problem(tb.now, f"{name} {now[name]} after draining, expected {value}")
        tb.log.info("%d dropped frames counted under their first failing check, %d served", sum(self.sent.values()),
                    served)


def send_request(tb, request, expect, **edits):
    record = tb.send_raw(edited_frame(tb, request, **edits), request=request)
    record.expect = expect
    return record


@pyuvm.test()
class FramePrecedence(UkvBase):
    """GET and PUT frames with two or more faults count only the first failing check and get no answer."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        entries = populate(tb, image, 4)
        await tb.configure()
        drops = DropCounters(tb)
        await drops.start()
        key = entries[0].key
        for opcode, name in ((OP_GET, "GET"), (OP_PUT, "PUT")):
            for index, (reason, edits, tuser) in enumerate(PRECEDENCE):
                request = tb.request(opcode, key, 0, bytes(40) if opcode == OP_PUT else b"")
                await drops.send(request, edited_frame(tb, request, **edits), reason, tuser,
                                 f"{name} case {index} {sorted(edits)}")

        # send the same GET and PUT without faults
        send_request(tb, tb.request(OP_GET, key), expect_current(tb, key))
        other = tb.tables[0].read_object(entries[1].key)
        value = random_bytes(tb.rng, 40)
        send_request(tb, tb.request(OP_PUT, entries[1].key, 0, value),
                     {"status": k.ST_OK, "version": (other["version"] + 2) & 0xFFFFFFFF})
        await tb.drain()
        await drops.check_totals(gets=1, puts=1)


@pyuvm.test()
class FrameLengths(UkvBase):
    """Bytes past the IPv4 total length, frames cut short of it, and PUT value lengths against the UDP length."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        entries = populate(tb, image, 4, lines=4)
        await tb.configure()
        drops = DropCounters(tb)
        await drops.start()
        key = entries[0].key

        # send frames longer than 14 bytes plus the IPv4 total length
        for trailing in (4, 1):
            request = tb.request(OP_GET, key)
            await drops.send(request, edited_frame(tb, request, trailing=trailing), "LENGTH",
                             label=f"GET with {trailing} bytes past the IPv4 total length")
        request = tb.request(OP_PUT, key, 0, bytes(30))
        await drops.send(request, edited_frame(tb, request, trailing=4), "LENGTH",
                         label="PUT with 4 bytes past the IPv4 total length")

        # cut a 200-byte PUT short of 14 bytes plus its IPv4 total length
        for cut in (50, 1):
            request = tb.request(OP_PUT, key, 0, bytes(110))
            await drops.send(request, edited_frame(tb, request, cut=cut), "RUNT",
                             label=f"200-byte PUT cut to {200 - cut} bytes")

        # send PUTs whose value length field disagrees with the UDP length
        for field, size in ((10, 20), (20, 10)):
            request = tb.request(OP_PUT, key, 0, bytes(size), value_len_field=field)
            await drops.send(request, edited_frame(tb, request), "LENGTH",
                             label=f"PUT of {size} value bytes with value length {field}")

        # send the same frames whole
        send_request(tb, tb.request(OP_GET, key), expect_current(tb, key))
        for entry, size in ((entries[1], 110), (entries[2], 20)):
            old = tb.tables[0].read_object(entry.key)
            request = tb.request(OP_PUT, entry.key, 0, random_bytes(tb.rng, size))
            send_request(tb, request, {"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF})
        await tb.drain()
        await drops.check_totals(gets=1, puts=2)


@pyuvm.test()
class ResponseHeaderFields(UkvBase):
    """PUTs answered OK carry value length 0, and a UDP checksum that computes to zero is sent as 0xFFFF."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        entries = populate(tb, image, 8, lines=8)
        await tb.configure()

        # store values of 0 to 472 bytes
        for entry, size in zip(entries[:5], (0, 1, 100, 300, 472)):
            old = tb.tables[0].read_object(entry.key)
            request = tb.request(OP_PUT, entry.key, 0, random_bytes(tb.rng, size))
            send_request(tb, request, {"status": k.ST_OK, "value_len": 0,
                                       "version": (old["version"] + 2) & 0xFFFFFFFF})
        await tb.drain()

        # choose request IDs whose response checksums compute to zero
        zeroed = []
        request = tb.request(OP_GET, entries[5].key, 6)
        request.request_id = zero_checksum_id(tb, request.client, 0xC0DE, OP_GET | 0x80, k.ST_BAD_TABLE, 6)
        zeroed.append(send_request(tb, request, {"status": k.ST_BAD_TABLE}))
        expect = expect_current(tb, entries[6].key)
        request = tb.request(OP_GET, entries[6].key)
        request.request_id = zero_checksum_id(tb, request.client, 0xC0DF, OP_GET | 0x80, k.ST_OK, 0,
                                              expect["version"], expect["value"])
        zeroed.append(send_request(tb, request, expect))
        old = tb.tables[0].read_object(entries[7].key)
        version = (old["version"] + 2) & 0xFFFFFFFF
        request = tb.request(OP_PUT, entries[7].key, 0, random_bytes(tb.rng, 24))
        request.request_id = zero_checksum_id(tb, request.client, 0xC0E0, OP_PUT | 0x80, k.ST_OK, 0, version)
        zeroed.append(send_request(tb, request, {"status": k.ST_OK, "value_len": 0, "version": version}))
        await tb.drain()

        # find each response on the wire
        for record in zeroed:
            request_id = record.request.request_id
            frames = [frame for _, _, frame in tb.env.scoreboard.frames
                      if len(frame) >= 50 and struct.unpack(">I", frame[46:50])[0] == request_id]
            check(len(frames) == 1, f"{len(frames)} responses carry request ID {request_id:#x}")
            frame = frames[0]
            udp_length = struct.unpack(">H", frame[38:40])[0]
            segment = bytearray(frame[34:34 + udp_length])
            segment[6:8] = b"\x00\x00"
            computed = 0xFFFF - ones_sum(frame[26:34] + struct.pack(">BBH", 0, 17, udp_length) + segment)
            check(computed == 0, f"response to {request_id:#x} computes checksum {computed:#06x}, so it is not the "
                                 f"response the test predicted")
            check(frame[40:42] == b"\xff\xff", f"response to {request_id:#x} carries UDP checksum "
                                               f"{frame[40:42].hex()}, expected ffff for a computed zero")
        self.logger.info("%d responses with a computed UDP checksum of zero carry 0xFFFF", len(zeroed))


@pyuvm.test()
class IgnoredRequestFields(UkvBase):
    """GET value length, flags and reserved bytes are ignored, as are the flags of a PUT other than IF_VERSION, and
    the DF flag drops nothing."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        entries = populate(tb, image, 8)
        await tb.configure()
        cases = [({}, {"value_len_field": 0x1234}), ({}, {"value_len_field": 0xFFFF}),
                 ({}, {"value_len_field": 472}), ({}, {"flags": 0xFF}), ({"reserved": 0xFFFFFFFF}, {}),
                 ({"reserved": 0x01020304, "flags_frag": 0x4000}, {"flags": 0x5A, "value_len_field": 8})]
        for entry, (edits, fields) in zip(entries, cases):
            send_request(tb, tb.request(OP_GET, entry.key, **fields), expect_current(tb, entry.key), **edits)
        send_request(tb, tb.request(OP_GET, make_key(900), flags=0xFF, value_len_field=0xFFFF),
                     {"status": k.ST_NOT_FOUND}, reserved=0xFFFFFFFF)
        old = tb.tables[0].read_object(entries[7].key)
        # Bit 0 of the flags makes a PUT conditional, the other bits stay ignored
        request = tb.request(OP_PUT, entries[7].key, 0, random_bytes(tb.rng, 12), flags=0xFE)
        send_request(tb, request, {"status": k.ST_OK, "version": (old["version"] + 2) & 0xFFFFFFFF},
                     reserved=0xA5A5A5A5)
        await tb.drain()
        stats = await low_counters(tb, WATCHED + ["GET_REQUESTS", "PUT_REQUESTS", "RESP_OK", "RESP_NOT_FOUND"])
        wanted = {name: 0 for name in WATCHED}
        wanted.update(RX_FRAMES=8, TX_FRAMES=8, GET_REQUESTS=7, PUT_REQUESTS=1, RESP_OK=7, RESP_NOT_FOUND=1)
        check(stats == wanted, f"statistics {stats}, expected {wanted}")


@pyuvm.test()
class OversizePutAndTableNumbers(UkvBase):
    """PUT values over 472 bytes answer TOO_LARGE in the order of the early checks, and tables 8 to 255 are absent
    for GETs and PUTs."""

    async def scenario(self, tb):
        k = tb.k
        image = tb.add_table(0, 6, 64)
        entries = populate(tb, image, 2)
        tb.add_table(1, 6, 64, put=False)
        tb.add_table(2, 6, 64, enable=False)
        await tb.configure()
        key = entries[0].key
        answered = [(OP_PUT, 0, 528, k.ST_TOO_LARGE), (OP_PUT, 0, 1424, k.ST_TOO_LARGE),
                    (OP_PUT, 1, 528, k.ST_UNSUPPORTED), (OP_PUT, 3, 528, k.ST_UNSUPPORTED),
                    (OP_PUT, 2, 528, k.ST_TOO_LARGE), (OP_PUT, 2, 8, k.ST_BAD_TABLE)]
        answered += [(OP_GET, table, 0, k.ST_BAD_TABLE) for table in (2, 3, 8, 9, 10, 15, 16, 127, 128, 255)]
        # A table number not built has its PUT enable clear, whatever the table with its low bits holds
        answered += [(OP_PUT, table, size, k.ST_UNSUPPORTED) for table, size in
                     ((8, 8), (9, 8), (10, 8), (11, 8), (136, 528), (255, 8))]
        for opcode, table, size, status in answered:
            record = send_request(tb, tb.request(opcode, key, table, bytes(size)), {"status": status})
            check(record.fate == "answer" and record.detail == status,
                  f"model gives {record.fate}/{record.detail} for table {table} value {size}, expected {status}")
        send_request(tb, tb.request(OP_GET, key), expect_current(tb, key))
        await tb.drain()
        stats = await low_counters(tb, WATCHED + ["RESP_OK", "RESP_TOO_LARGE", "RESP_UNSUPP", "RESP_BAD_TABLE"])
        wanted = {name: 0 for name in WATCHED}
        wanted.update(RX_FRAMES=len(answered) + 1, TX_FRAMES=len(answered) + 1, RESP_OK=1, RESP_TOO_LARGE=3,
                      RESP_UNSUPP=8, RESP_BAD_TABLE=11)
        check(stats == wanted, f"statistics {stats}, expected {wanted}")
