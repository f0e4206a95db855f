# Checks on the engine's PCIe transmit stream

import struct
from collections import Counter

from dv.common import pkg
from dv.common.frames import OP_PUT
from dv.common.hostmem import FLAG_DELETED, LINE, lines_for, objects_revision, put_image
from dv.common.tlp import CAS, CPL, CPLD, MRD, MWR, SC


class StreamChecker:
    """Format, tag, attribute and lock-order checks on every engine TLP.

    What the top level can see is checked here: tag values, request formats
    and attributes against the table configuration, image writes only while
    the engine holds the object's lock, the release after its image writes on
    the stream and carrying v+2, and, when the release lands in host memory,
    an object that holds either its unchanged bytes (read-only lock) or a
    complete PUT image.
    """

    def __init__(self, tb):
        self.tb = tb
        self.k = pkg.load()
        self.problems = []
        self.tags = Counter()
        self.cas_pending = {}
        self.grants = {}
        self.releases = []
        self.images = Counter()
        self.msi = []
        self.counts = Counter()
        tb.host.cas_hooks.append(self.on_cas)
        tb.host.landing_hooks.append(self.on_landing)
        self._index_revision = None
        self._objects = {}

    def problem(self, now, text):
        self.problems.append(f"{now}: {text}")

    def _objects_by_addr(self):
        revision = objects_revision(self.tb.tables)
        if revision != self._index_revision:
            self._objects = {}
            for table in self.tb.tables.values():
                self._objects.update(table.known)
                self._objects.update({e.addr: e for e in table.entries.values()})
            self._index_revision = revision
        return self._objects

    def _bucket_at(self, addr):
        for image in self.tb.tables.values():
            if image.base <= addr < image.base + (LINE << image.geom):
                return image, addr & ~(LINE - 1)
        return None, None

    def _locks(self):
        model = getattr(self.tb, "model", None)
        return getattr(model, "locks", None)

    def _table_of(self, addr):
        for table_id, image in self.tb.tables.items():
            if image.base <= addr < image.base + (LINE << image.geom):
                return table_id
        obj = self._object_at(addr)
        return obj.table if obj else None

    def _object_at(self, addr):
        objects = self._objects_by_addr()
        for base in (addr & ~255, (addr & ~255) - 256):
            for offset in range(0, 512, 64):
                entry = objects.get(base + offset)
                if entry and entry.addr <= addr < entry.addr + entry.lines * LINE:
                    return entry
        return None

    def _msi_address(self):
        return getattr(self.tb, "msi_address", None)

    def on_engine_tlp(self, tlp, now):
        k = self.k
        cfg = self.tb.cfg.engine
        self.counts[tlp.name] += 1
        if tlp.ttype in (MRD, CAS):
            self.tags[tlp.tag] += 1
            high = tlp.tag >> 8
            if high == 0:
                self.problem(now, f"{tlp!r}: tag bits 9:8 are 00")
            if tlp.ttype == MRD and high not in (1, 2):
                self.problem(now, f"{tlp!r}: read tag bits 9:8 are {high:02b}, not 01 or 10")
            if tlp.ttype == CAS and high != 3:
                self.problem(now, f"{tlp!r}: lock tag bits 9:8 are {high:02b}, not 11")

        if tlp.ttype in (MRD, CAS, MWR):
            msi = self._msi_address()
            if tlp.ttype == MWR and msi is not None and tlp.addr == msi:
                self.msi.append((now, tlp))
                if tlp.req_id != self.tb.completer.value or tlp.ro or tlp.ido or tlp.len_dw != 1:
                    self.problem(now, f"MSI {tlp!r} must be 1 DW, RO and IDO clear, completer ID as requester")
                return
            table_id = self._table_of(tlp.addr)
            if table_id is None:
                self.problem(now, f"{tlp!r} addresses no table or object")
                return
            table = cfg.table(table_id)
            if tlp.req_id != table.req_id:
                self.problem(now, f"{tlp!r}: requester ID is not table {table_id}'s {table.req_id:#06x}")
            want_ido = int(bool(table.ido and cfg.ido_built))
            if tlp.ido != want_ido:
                self.problem(now, f"{tlp!r}: IDO should be {want_ido}")

        if tlp.ttype == MRD:
            self._check_read(tlp, now)
        elif tlp.ttype == CAS:
            self._check_cas(tlp, now)
        elif tlp.ttype == MWR:
            self._check_write(tlp, now)

    def _check_read(self, tlp, now):
        length = 4 * tlp.len_dw
        if tlp.len_dw == 1:
            if tlp.first_be != 0xF or tlp.last_be != 0 or tlp.addr % 64:
                self.problem(now, f"{tlp!r}: version read must be 1 DW, first_be F, last_be 0 at a line")
        elif tlp.len_dw % 16 or not 16 <= tlp.len_dw <= 64 or tlp.addr % 64:
            self.problem(now, f"{tlp!r}: read length must be whole lines up to 64 DW")
        elif tlp.first_be != 0xF or tlp.last_be != 0xF:
            self.problem(now, f"{tlp!r}: byte enables must be F/F")
        if tlp.addr % 256 + length > 256:
            self.problem(now, f"{tlp!r}: read crosses a 256-byte boundary")

    def _check_cas(self, tlp, now):
        if tlp.len_dw != 2 or tlp.addr % 8:
            self.problem(now, f"{tlp!r}: CAS must be 2 DW at an 8-byte aligned address")
            return
        compare, swap = struct.unpack("<II", tlp.payload[:8])
        if compare % 2 or swap != (compare + 1) & 0xFFFFFFFF:
            self.problem(now, f"{tlp!r}: CAS {compare:#x} -> {swap:#x} is not even v to v+1")
        obj = self._object_at(tlp.addr)
        if obj is None or obj.addr != tlp.addr:
            self.problem(now, f"{tlp!r}: CAS not at an object's version")
        grant = self.grants.get(tlp.addr)
        if grant is not None and not grant["released"]:
            self.problem(now, f"{tlp!r}: CAS on an object the engine already holds")
        self.cas_pending[tlp.tag] = (tlp.addr, compare)

    def on_cas(self, tlp, old, now):
        pending = self.cas_pending.pop(tlp.tag, None)
        if pending is None:
            return
        addr, compare = pending
        if old == compare:
            obj = self._object_at(addr)
            snapshot = self.tb.host.mem.load(addr, obj.lines * LINE) if obj else b""
            self.grants[addr] = {"version": compare, "snapshot": snapshot, "released": False, "images": 0,
                                 "granted": now, "clears": 0, "flags": 0}
            locks = self._locks()
            if locks is not None:
                locks.grant(addr, compare, now)

    def _check_write(self, tlp, now):
        image, _ = self._bucket_at(tlp.addr)
        if image is not None:
            self._check_slot_clear(tlp, now)
            return
        obj = self._object_at(tlp.addr)
        if obj is None:
            self.problem(now, f"{tlp!r}: write outside every object")
            return
        grant = self.grants.get(obj.addr)
        if grant is None or grant["released"]:
            self.problem(now, f"{tlp!r}: write to an object the engine does not hold")
            return
        length = 4 * tlp.len_dw
        if tlp.addr == obj.addr:
            if tlp.len_dw != 1 or tlp.ro:
                self.problem(now, f"{tlp!r}: release must be 1 DW with RO clear")
            value = struct.unpack("<I", tlp.payload[:4])[0]
            if value != (grant["version"] + 2) & 0xFFFFFFFF:
                self.problem(now, f"{tlp!r}: release writes {value:#x}, lock took {grant['version']:#x}")
            grant["released"] = True
            grant["release_sent"] = now
            self.releases.append((now, tlp))
            locks = self._locks()
            if locks is not None:
                locks.released(obj.addr, now)
            return
        locks = self._locks()
        if locks is not None:
            locks.wrote(obj.addr)
        if tlp.addr == obj.addr + 4 and tlp.len_dw == 1 and tlp.first_be != 0xF:
            # The flags write of a DELETE: byte 5 alone, live bit clear and deleted bit set
            if tlp.first_be != 0x2 or tlp.last_be != 0 or not tlp.ro or tlp.payload[1] != FLAG_DELETED:
                self.problem(now, f"{tlp!r}: flags write must be 1 DW with first_be 0x2, last_be 0, RO set and "
                                  f"byte 5 equal to 0x02")
            if not grant["clears"]:
                self.problem(now, f"{tlp!r}: flags write before the slot clear of the object's DELETE")
            grant["flags"] += 1
            return
        if grant["clears"] or grant["flags"]:
            self.problem(now, f"{tlp!r}: image write under the lock of a DELETE")
        if not tlp.ro:
            self.problem(now, f"{tlp!r}: image write without RO")
        if tlp.addr % 256 + length > 256:
            self.problem(now, f"{tlp!r}: image write crosses a 256-byte boundary")
        if tlp.addr + length > obj.addr + obj.lines * LINE or tlp.addr < obj.addr + 4:
            self.problem(now, f"{tlp!r}: image write outside object bytes 4 and up")
        grant["images"] += 1
        self.images[obj.addr] += 1

    def _check_slot_clear(self, tlp, now):
        """The slot clear of a DELETE: 8 bytes of zero at the slot that links an object the engine holds,
        ahead of that object's release."""
        if tlp.len_dw != 2 or tlp.addr % 8 or tlp.first_be != 0xF or tlp.last_be != 0xF or not tlp.ro \
                or any(tlp.payload[:8]):
            self.problem(now, f"{tlp!r}: slot clear must be 8 bytes of zero at a slot, byte enables F/F, RO set")

        # Charge the clear to the object the slot links, not to every held object of the bucket. Another
        # context may hold a second object of the same bucket, and under host rule 7 the slot of an object
        # the engine holds cannot change before the release.
        word = struct.unpack("<Q", self.tb.host.mem.load(tlp.addr & ~7, 8))[0]
        addr = (word >> 20) << 6
        grant = self.grants.get(addr)
        if word == 0 or grant is None or grant["released"]:
            self.problem(now, f"{tlp!r}: slot word {word:#018x} does not link an object the engine holds")
            return
        grant["clears"] += 1
        locks = self._locks()
        if locks is not None:
            locks.wrote(addr)

    def _landing_slot_clear(self, tlp, now):
        word = struct.unpack("<Q", self.tb.host.mem.load(tlp.addr & ~7, 8))[0]
        addr = (word >> 20) << 6
        grant = self.grants.get(addr)
        if word == 0 or grant is None or not grant["clears"]:
            self.problem(now, f"{tlp!r}: the slot clear landed on slot word {word:#018x}, which does not link an "
                              f"object whose lock the engine holds for a DELETE")

    def on_landing(self, tlp, now):
        image, _ = self._bucket_at(tlp.addr)
        if image is not None:
            self._landing_slot_clear(tlp, now)
            return
        obj = self._object_at(tlp.addr)
        if obj is None or tlp.addr != obj.addr or tlp.len_dw != 1:
            return
        locks = self._locks()
        if locks is not None:
            locks.landed(obj.addr, now)
        grant = self.grants.pop(obj.addr, None)
        if grant is None:
            return
        current = self.tb.host.mem.load(obj.addr, obj.lines * LINE)
        if current[4:] == grant["snapshot"][4:]:
            if grant["clears"] or grant["flags"]:
                self.problem(now, f"release of {obj.addr:#x} landed after a slot clear without the flags write")
            return
        if grant["clears"] or grant["flags"]:
            deleted = bytearray(grant["snapshot"])
            deleted[5] = FLAG_DELETED
            if grant["clears"] == 1 and grant["flags"] == 1 and current[4:] == bytes(deleted[4:]):
                return
            self.problem(now, f"release of {obj.addr:#x} after a DELETE's writes ({grant['clears']} slot clears, "
                              f"{grant['flags']} flags writes) landed over bytes other than the locked object "
                              f"with flags 0x02")
            return
        for record in self.tb.model.records.values():
            request = record.request
            if request.opcode == OP_PUT and request.key == obj_key(current) and request.table == obj.table:
                if len(request.value) > 472:
                    continue
                image = put_image(request.key, request.value, lines_for(len(request.value)))
                if image == current[4:4 + len(image)]:
                    return
        self.problem(now, f"release of {obj.addr:#x} landed over bytes that are neither the locked object "
                          f"nor a complete PUT image")

    def check_mmio_completion(self, request, cpl, now):
        cfg = self.tb.cfg.engine
        expected_ido = request.ido if cfg.ido_built else 0
        if cpl.req_id != request.req_id or cpl.cpl_id != self.tb.completer.value:
            self.problem(now, f"{cpl!r}: requester/completer ID {cpl.req_id:#06x}/{cpl.cpl_id:#06x}")
        if cpl.ro != request.ro or cpl.ido != expected_ido:
            self.problem(now, f"{cpl!r}: RO/IDO not copied from the request (RO {request.ro} IDO {request.ido})")
        if cpl.cpl_status == SC and cpl.lower_addr != request.addr & 0x7F:
            self.problem(now, f"{cpl!r}: lower address, request at {request.addr:#x}")
        if cpl.ttype == CPLD and (cpl.len_dw != 1 or cpl.byte_count != 4 or cpl.cpl_status != SC):
            self.problem(now, f"{cpl!r}: register read completion must be 1 DW, byte count 4, SC")
        if cpl.ttype == CPL and cpl.cpl_status == SC:
            self.problem(now, f"{cpl!r}: completion without data but successful")

    def reset(self):
        """A reset drops what the engine held; objects it had locked stay odd."""
        self.cas_pending.clear()
        self.grants.clear()

    def final(self):
        problems = list(self.problems)
        for addr, grant in self.grants.items():
            if not grant["released"]:
                problems.append(f"engine took the lock on {addr:#x} at {grant['granted']} and never released it")
        return problems


def obj_key(data):
    length = min(data[4], 32)
    return bytes(data[8:8 + length])
