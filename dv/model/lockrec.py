# Read-only lock records and the GET verdict

from dataclasses import dataclass

# Versions v, v+1 and v+2 of a record count as unchanged
WINDOW = 3


@dataclass
class LockRecord:
    addr: int
    version: int
    granted: int
    released: int = None


class RecordValidator:
    """Decides a GET attempt from its two versions and the read-only lock records.

    A locked GET whose CAS took version v of an object leaves a record of the
    object and v. An attempt on that object whose line 0 arrived before the
    record's release was sent takes versions v, v+1 and v+2 as unchanged and
    reports v+2.
    Versions are ``bits`` wide and wrap through zero.
    """

    def __init__(self, bits=32):
        self.bits = bits
        self.mask = (1 << bits) - 1
        self.records = []

    def grant(self, addr, version, now):
        record = LockRecord(addr, version & self.mask, now)
        self.records.append(record)
        return record

    def release(self, addr, now):
        for record in self.records:
            if record.addr == addr and record.released is None:
                record.released = now
                return record
        raise ValueError(f"release of {addr:#x} at {now} without a record")

    def in_window(self, record, version):
        return (version - record.version) & self.mask < WINDOW

    def usable(self, record, line0):
        return record.released is None or line0 < record.released

    def excuse(self, addr, first, second, line0):
        """Record that excuses the versions of an attempt, or None."""
        for record in self.records:
            if record.addr != addr or not self.usable(record, line0):
                continue
            if self.in_window(record, first) and (second is None or self.in_window(record, second)):
                return record
        return None

    def rereads(self, addr, first, line0):
        """Whether the attempt sends its version re-read, which an odd first version with no excuse skips."""
        return first % 2 == 0 or self.excuse(addr, first, None, line0) is not None

    def decide(self, addr, first, second, line0):
        """(hit, version answered) of an attempt whose re-read returned second."""
        record = self.excuse(addr, first, second, line0)
        if record is not None:
            # The read-only lock ends in the release of v + 2, which is what the attempt reports
            return True, (record.version + 2) & self.mask
        if first == second and first % 2 == 0:
            return True, first
        return False, None
