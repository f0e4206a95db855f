# Host memory and table images

import bisect
import struct
from dataclasses import dataclass

from cocotbext.axi.address_space import MemoryRegion

from dv.common.crc32c import key_field, key_hash

LINE = 64
BLOCK = 256
OBJ_HEADER = 40
VALUE_MAX = 472
FLAG_LIVE = 0x01
FLAG_DELETED = 0x02


def run_now(coroutine):
    """Run a coroutine that never suspends, such as a memory region access."""
    try:
        coroutine.send(None)
    except StopIteration as stop:
        return stop.value
    raise RuntimeError("coroutine suspended outside the simulator")


class ObjectHistory:
    """Every state an object range has held, with the cycle it appeared."""

    def __init__(self, addr, size, initial, time):
        self.addr = addr
        self.size = size
        self.times = [time]
        self.states = [bytes(initial)]

    def record(self, time, state):
        if state != self.states[-1]:
            self.times.append(time)
            self.states.append(bytes(state))

    def between(self, start, end):
        """States held at some instant in [start, end]."""
        first = max(bisect.bisect_right(self.times, start) - 1, 0)
        last = bisect.bisect_right(self.times, end)
        return self.states[first:max(last, first + 1)]

    def at(self, time):
        return self.states[max(bisect.bisect_right(self.times, time) - 1, 0)]


class HostMemory(MemoryRegion):
    """Host DRAM seen by the root complex, with a history of watched objects."""

    def __init__(self, base, size, clock=lambda: 0):
        super().__init__(size, mem=bytearray(size))
        self.origin = base
        self.clock = clock
        self.history = {}
        self.line_owner = {}
        self.write_log = []
        self.windows = []

    async def _read(self, address, length, **kwargs):
        return bytes(self.mem[address:address + length])

    async def _write(self, address, data, **kwargs):
        self.store(self.origin + address, data, source=kwargs.get("source", "pcie"))

    def add_window(self, base, size):
        """Sparse memory at another address, zero until written."""
        window = SparseWindow(base, size)
        if any(base < other.base + other.size and other.base < base + size for other in self.windows) or \
                (base < self.origin + self.size and self.origin < base + size):
            raise ValueError(f"window {base:#x}+{size:#x} overlaps host memory")
        self.windows.append(window)
        return window

    def _window(self, addr, length):
        for window in self.windows:
            if window.base <= addr and addr + length <= window.base + window.size:
                return window
        return None

    def contains(self, addr, length=1):
        if self.origin <= addr and addr + length <= self.origin + self.size:
            return True
        return self._window(addr, length) is not None

    def load(self, addr, length):
        offset = addr - self.origin
        if offset < 0 or offset + length > self.size:
            window = self._window(addr, length)
            if window is None:
                raise IndexError(f"host address {addr:#x}+{length} outside memory")
            return window.load(addr, length)
        return bytes(self.mem[offset:offset + length])

    def load32(self, addr):
        return struct.unpack("<I", self.load(addr, 4))[0]

    def store(self, addr, data, source="cpu"):
        offset = addr - self.origin
        if offset < 0 or offset + len(data) > self.size:
            window = self._window(addr, len(data))
            if window is None:
                raise IndexError(f"host address {addr:#x}+{len(data)} outside memory")
            window.store(addr, data)
        else:
            self.mem[offset:offset + len(data)] = bytes(data)
        now = self.clock()
        self.write_log.append((now, addr, bytes(data), source))
        touched = set()
        for line in range(addr // LINE, (addr + len(data) - 1) // LINE + 1):
            owner = self.line_owner.get(line)
            if owner is not None:
                touched.add(owner)
        for owner in touched:
            hist = self.history[owner]
            hist.record(now, self.load(owner, hist.size))

    def store32(self, addr, value, source="cpu"):
        self.store(addr, struct.pack("<I", value & 0xFFFFFFFF), source)

    def cas32(self, addr, compare, swap, source="cas"):
        """Atomic compare-and-swap of a 32-bit word, returns the old value."""
        old = self.load32(addr)
        if old == compare & 0xFFFFFFFF:
            self.store32(addr, swap, source)
        return old

    def watch(self, addr, size):
        # Keep the history of a range watched again with the same size, so a reused object keeps its past
        history = self.history.get(addr)
        if history is not None and history.size == size:
            history.record(self.clock(), self.load(addr, size))
        else:
            self.history[addr] = ObjectHistory(addr, size, self.load(addr, size), self.clock())
        for line in range(addr // LINE, (addr + size - 1) // LINE + 1):
            self.line_owner[line] = addr


class SparseWindow:
    """Host memory kept as 4 KB pages that appear when first written."""

    PAGE = 4096

    def __init__(self, base, size):
        self.base = base
        self.size = size
        self.pages = {}

    def load(self, addr, length):
        out = bytearray()
        while length > 0:
            page, offset = divmod(addr, self.PAGE)
            count = min(length, self.PAGE - offset)
            data = self.pages.get(page)
            out += data[offset:offset + count] if data is not None else bytes(count)
            addr += count
            length -= count
        return bytes(out)

    def store(self, addr, data):
        data = bytes(data)
        while data:
            page, offset = divmod(addr, self.PAGE)
            count = min(len(data), self.PAGE - offset)
            self.pages.setdefault(page, bytearray(self.PAGE))[offset:offset + count] = data[:count]
            addr += count
            data = data[count:]


def object_bytes(key, value, version, lines, live=True, flags=None):
    size = lines * LINE
    flags = (FLAG_LIVE if live else 0) if flags is None else flags
    body = struct.pack("<IBBH", version & 0xFFFFFFFF, len(key), flags, len(value)) + key_field(key) + bytes(value)
    if len(body) > size:
        raise ValueError("object does not fit its lines")
    return body + bytes(size - len(body))


def lines_for(value_len):
    return -(-(OBJ_HEADER + value_len) // LINE)


def put_image(key, value, lines):
    """Object bytes 4 to the end of the new object's last line, as a PUT writes them."""
    return object_bytes(key, value, 0, lines)[4:]


def slot_word(sig, lines, addr):
    return (sig & 0xFFFF) | ((lines & 0xF) << 16) | ((addr >> 6) << 20)


class CountedDict(dict):
    """A dict that counts its changes.

    An index built over the table's objects is keyed on this count and not on the number of objects, because
    a retire and a place between two lookups leave the number unchanged.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.changes = 0

    def __setitem__(self, key, value):
        super().__setitem__(key, value)
        self.changes += 1

    def __delitem__(self, key):
        super().__delitem__(key)
        self.changes += 1

    def pop(self, *args):
        self.changes += 1
        return super().pop(*args)

    def popitem(self):
        self.changes += 1
        return super().popitem()

    def setdefault(self, key, default=None):
        self.changes += 1
        return super().setdefault(key, default)

    def update(self, *args, **kwargs):
        self.changes += 1
        super().update(*args, **kwargs)

    def clear(self):
        self.changes += 1
        super().clear()


def objects_revision(tables):
    """A value that changes whenever an object of any table is placed, linked or retired."""
    return tuple((table_id, id(image), image.entries.changes, image.known.changes)
                 for table_id, image in tables.items())


@dataclass
class Entry:
    key: bytes
    addr: int
    lines: int
    table: int
    bucket_addr: int
    slot: int
    size: int = 0


class TableImage:
    """A table in host memory: buckets at the base and objects in their own area.

    Objects go to random 256-byte blocks of the object area, so they are
    spread over the whole table and never cross a 256-byte boundary when they
    fit in one (a larger object starts on a 256-byte boundary).
    """

    def __init__(self, mem, table_id, base, geom, object_base, object_blocks, rng, clear=True):
        self.mem = mem
        self.table_id = table_id
        self.base = base
        self.geom = geom
        self.object_base = object_base
        self.rng = rng
        self.free_blocks = set(range(object_blocks))
        self.entries = CountedDict()
        self.placed = {}
        self.known = CountedDict()
        self.key_log = {}
        self.quarantine = []
        self.busy = set()
        # A fresh sparse window already reads zero, and a large table is too big to clear
        if clear:
            mem.store(base, bytes(LINE << geom), source="init")

    def bucket_addr(self, key):
        return self.base + (key_hash(key) & ((1 << self.geom) - 1)) * LINE

    def _allocate(self, lines):
        self._reclaim()
        if lines <= BLOCK // LINE:
            block = self.rng.choice(sorted(self.free_blocks))
            self.free_blocks.discard(block)
            offset = self.rng.randrange(0, BLOCK // LINE - lines + 1) * LINE
            return self.object_base + block * BLOCK + offset
        pairs = [b for b in sorted(self.free_blocks) if b + 1 in self.free_blocks and b % 2 == 0]
        block = self.rng.choice(pairs)
        self.free_blocks -= {block, block + 1}
        return self.object_base + block * BLOCK

    def insert(self, key, value, version=0, lines=None, live=True, sig=None, slot_lines=None, addr=None,
               source="init"):
        bucket = self.bucket_addr(key)
        if self.free_slot(bucket) is None:
            raise ValueError(f"bucket {bucket:#x} full")
        entry = self.place(key, value, version, lines, live, addr, source)
        return self.link(entry, sig=sig, slot_lines=slot_lines, source=source)

    def place(self, key, value, version=0, lines=None, live=True, addr=None, source="init"):
        """Write an object that no slot links yet, watched from now on."""
        lines = lines or lines_for(len(value))
        if addr is None:
            addr = self._allocate(lines)
        else:
            self.free_blocks -= {(addr - self.object_base) // BLOCK, (addr + lines * LINE - 1 - self.object_base) // BLOCK}
        self.mem.store(addr, object_bytes(key, value, version, lines, live), source=source)
        self.mem.watch(addr, lines * LINE)
        entry = Entry(bytes(key), addr, lines, self.table_id, self.bucket_addr(key), None, lines)
        self.known[addr] = entry
        return entry

    def free_slot(self, bucket):
        words = struct.unpack("<8Q", self.mem.load(bucket, LINE))
        return words.index(0) if 0 in words else None

    def slot_of(self, entry):
        """Slot of its bucket that links the object now, or None."""
        words = struct.unpack("<8Q", self.mem.load(entry.bucket_addr, LINE))
        for index, word in enumerate(words):
            if word and word >> 20 == entry.addr >> 6:
                return index
        return None

    def link(self, entry, slot=None, sig=None, slot_lines=None, source="init"):
        """Fill an empty slot of the bucket with the object by one aligned 8-byte store."""
        bucket = entry.bucket_addr
        if bucket not in self.mem.history:
            self.mem.watch(bucket, LINE)
        slot = self.free_slot(bucket) if slot is None else slot
        size = entry.lines if slot_lines is None else slot_lines
        word = slot_word(key_hash(entry.key) >> 16 if sig is None else sig, size, entry.addr)
        self.mem.store(bucket + 8 * slot, struct.pack("<Q", word), source=source)
        entry.slot = slot
        entry.size = size
        self.entries[entry.key] = entry
        self.known[entry.addr] = entry
        placed = self.placed.setdefault(entry.key, [])
        if entry not in placed:
            placed.append(entry)
        self.note(entry.key, "link", entry.addr)
        return entry

    def note(self, key, what, addr):
        self.key_log.setdefault(bytes(key), []).append((self.mem.clock(), what, addr))

    def retire(self, entry, lifetime, what="unlink"):
        """Forget an unlinked object. Its blocks are reused only lifetime cycles from now."""
        if self.entries.get(entry.key) is entry:
            del self.entries[entry.key]
        self.note(entry.key, what, entry.addr)
        first = (entry.addr - self.object_base) // BLOCK
        last = (entry.addr + entry.lines * LINE - 1 - self.object_base) // BLOCK
        self.quarantine.append((self.mem.clock() + lifetime, set(range(first, last + 1))))

    def _reclaim(self):
        now = self.mem.clock()
        for item in [q for q in self.quarantine if q[0] <= now]:
            self.quarantine.remove(item)
            self.free_blocks |= item[1]

    def has_room(self, lines):
        self._reclaim()
        if lines <= BLOCK // LINE:
            return bool(self.free_blocks)
        return any(b + 1 in self.free_blocks and b % 2 == 0 for b in self.free_blocks)

    def read_object(self, key):
        entry = self.entries[bytes(key)]
        return decode_object(self.mem.load(entry.addr, entry.lines * LINE))


def decode_object(data):
    version, key_len, flags, value_len = struct.unpack("<IBBH", data[:8])
    key = bytes(data[8:8 + min(key_len, 32)])
    value = bytes(data[OBJ_HEADER:OBJ_HEADER + value_len])
    return {"version": version, "key_len": key_len, "live": bool(flags & FLAG_LIVE), "value_len": value_len,
            "key": key, "value": value, "flags": flags, "deleted": bool(flags & FLAG_DELETED)}
