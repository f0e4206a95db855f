"""Reference model of host memory, the link core and the read engine's outputs."""

import random
from dataclasses import dataclass, field

LINE = 64
RD_BUCKET, RD_OBJECT, RD_VERSION, RD_LINE0 = 0, 1, 2, 3
RS_OK, RS_CPL_ERROR, RS_TIMEOUT, RS_MALFORMED, RS_REFUSED = 0, 1, 2, 3, 4
TLP_MRD, TLP_CPL, TLP_CPLD = 0, 3, 4
CPL_SC, CPL_UR, CPL_CA = 0, 1, 4
ERR_CPL_STATUS, ERR_CPL_TIMEOUT, ERR_CPL_MALFORMED = 1, 2, 6
MALFORMED_KINDS = ("lower_addr", "byte_count", "no_data", "too_long", "short_unaligned")
KIND_NAMES = {RD_BUCKET: "bucket", RD_OBJECT: "object", RD_VERSION: "version", RD_LINE0: "line0"}


class HostMemory:
    """Host memory filled with random lines on first touch."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = {}

    def line(self, line_addr):
        if line_addr not in self.lines:
            self.lines[line_addr] = self.rng.randbytes(LINE)
        return self.lines[line_addr]

    def read(self, addr, size):
        out = bytearray()
        while len(out) < size:
            line_addr = (addr + len(out)) // LINE
            offset = (addr + len(out)) % LINE
            take = min(LINE - offset, size - len(out))
            out += self.line(line_addr)[offset : offset + take]
        return bytes(out)


@dataclass
class Command:
    """One read command and what the read engine must answer for it."""

    ctx: int
    kind: int
    table: int
    addr: int
    lines: int = 1
    meta: int = 0
    expect_status: int = RS_OK
    expect_line: bool | None = True
    requests: list = field(default_factory=list)
    got_line: bool = False
    push_cycle: int | None = None
    done_cycle: int | None = None

    def split(self):
        """Requests as (address, length in DW, first line index, line count)."""
        if self.kind == RD_VERSION:
            return [(self.addr, 1, 0, 1)]
        if self.kind != RD_OBJECT:
            return [(self.addr, 16, 0, 1)]
        out = []
        start = self.addr
        end = self.addr + LINE * self.lines
        while start < end:
            stop = min(end, (start // 256 + 1) * 256)
            count = (stop - start) // LINE
            out.append((start, count * 16, (start - self.addr) // LINE, count))
            start = stop
        return out

    def expected_line(self, mem):
        if self.kind == RD_VERSION:
            lane = self.addr % LINE
            data = bytearray(LINE)
            data[lane : lane + 4] = mem.read(self.addr, 4)
            return bytes(data)
        return mem.line(self.addr // LINE)

    def describe(self):
        return f"ctx {self.ctx} {KIND_NAMES[self.kind]} at {self.addr:#x} lines {self.lines}"


class Request:
    """One MRd seen on the request stream, with the completions the link core will return."""

    def __init__(self, cmd, index, tag, addr, len_dw, first_line, cycle):
        self.cmd = cmd
        self.index = index
        self.tag = tag
        self.addr = addr
        self.len_dw = len_dw
        self.first_line = first_line
        self.issue_cycle = cycle
        self.completions = []
        self.delivered = 0
        self.hold_after = None
        self.ready_cycle = cycle
        self.latency = 0
        self.sent_cycle = None
        self.first_cpl_cycle = None

    def build(self, mem, split, error_at=None, error_status=CPL_CA):
        """Make completions, split at every line or not at all, optionally ending in an error."""
        nbytes = self.len_dw * 4
        if self.len_dw == 1 or not split:
            groups = [(0, max(1, nbytes // LINE))]
        else:
            groups = [(i, 1) for i in range(nbytes // LINE)]
        self.completions = []
        for number, (first, count) in enumerate(groups):
            remaining = nbytes - first * LINE
            if error_at is not None and number == error_at:
                self.completions.append(
                    [
                        beat(
                            sop=1,
                            eop=1,
                            ttype=TLP_CPL,
                            tag=self.tag,
                            status=error_status,
                            byte_count=remaining,
                            lower_addr=(self.addr + first * LINE) & 0x7F,
                            length=0,
                            data=0,
                            be=0,
                        )
                    ]
                )
                break
            beats = []
            for i in range(count):
                addr = self.addr + (first + i) * LINE
                if self.len_dw == 1:
                    lane = addr % LINE
                    payload = bytearray(LINE)
                    payload[lane : lane + 4] = mem.read(addr, 4)
                    be = 0xF << lane
                    length = 1
                else:
                    payload = mem.line(addr // LINE)
                    be = (1 << LINE) - 1
                    length = count * 16
                beats.append(
                    beat(
                        sop=int(i == 0),
                        eop=int(i == count - 1),
                        ttype=TLP_CPLD,
                        tag=self.tag,
                        status=CPL_SC,
                        byte_count=remaining & 0xFFF,
                        lower_addr=(self.addr + first * LINE) & 0x7F,
                        length=length,
                        data=int.from_bytes(payload, "little"),
                        be=be,
                    )
                )
            self.completions.append(beats)

    def expected_next(self, number):
        """Next byte address and bytes still expected once pieces before `number` have arrived."""
        taken = sum(4 * (piece[0]["length"] or 1024) for piece in self.completions[:number])
        return self.addr + taken, self.len_dw * 4 - taken

    def malformed_piece(self, number, kind, rng):
        """Piece `number` of the completions with one defect of the given kind."""
        good = self.completions[number]
        head = good[0]
        if kind == "lower_addr":
            return [dict(b, lower_addr=(b["lower_addr"] + 0x40) & 0x7F if self.len_dw > 1
                         else (b["lower_addr"] + 4) & 0x7F) for b in good]
        if kind == "byte_count":
            return [dict(b, byte_count=b["byte_count"] + LINE) for b in good]
        if kind == "no_data":
            return [beat(sop=1, eop=1, ttype=TLP_CPL, tag=self.tag, status=CPL_SC,
                         byte_count=head["byte_count"], lower_addr=head["lower_addr"], length=0, data=0, be=0)]
        if kind == "too_long":
            length = head["byte_count"] // 4 + 16
            beats = [dict(b, length=length, eop=0) for b in good]
            beats.append(dict(good[-1], sop=0, eop=1, length=length,
                              data=int.from_bytes(rng.randbytes(LINE), "little")))
            return beats
        if kind == "short_unaligned":
            lane = head["lower_addr"] % LINE
            return [dict(head, sop=1, eop=1, length=8, be=((1 << 32) - 1) << lane)]
        raise ValueError(kind)

    def schedulable(self, cycle):
        if self.delivered >= len(self.completions):
            return False
        if self.hold_after is not None and self.delivered >= self.hold_after:
            return False
        return self.ready_cycle is not None and cycle >= self.ready_cycle


def beat(**fields):
    return dict(fields)


def cpl_malformed(head, next_addr, left):
    """A successful completion that disagrees with the rest of its read, by the interface specification."""
    if head["status"] != CPL_SC:
        return False
    length = 4 * (head["length"] or 1024)
    return (head["lower_addr"] != next_addr & 0x7F
            or head["byte_count"] != left
            or head["ttype"] != TLP_CPLD
            or length > head["byte_count"]
            or (length < head["byte_count"] and (head["lower_addr"] + length) % LINE != 0))


class QuarantineModel:
    """Quarantined read slots per table, entered on a malformed completion or a timeout."""

    def __init__(self, tables):
        self.tables = tables
        self.slots = {}

    def enter(self, slot, table):
        assert slot not in self.slots, f"slot {slot} entered quarantine twice"
        self.slots[slot] = table

    def leave(self, slot):
        del self.slots[slot]

    def counts(self):
        out = [0] * self.tables
        for table in self.slots.values():
            out[table] += 1
        return out

    def refuses(self, table, limit):
        return self.counts()[table] >= limit


class BufferModel:
    """Expected request data buffer contents; None marks a line the test cannot predict."""

    def __init__(self):
        self.lines = {}

    def set(self, ctx, line, data):
        self.lines[(ctx, line)] = data

    def forget(self, ctx, line):
        self.lines[(ctx, line)] = None

    def get(self, ctx, line):
        return self.lines.get((ctx, line))


def random_object(rng, lines=None, cross=True):
    """Line count and 64-byte offset within a 256-byte block for an object read."""
    if lines is None:
        lines = rng.randint(1, 8)
    if cross:
        offset = rng.randrange(0, 4)
    elif lines <= 4:
        offset = rng.randrange(0, 5 - lines)
    else:
        offset = 0
    return lines, offset


def new_rng(seed):
    return random.Random(seed)
