"""Transmit queue reference model and scoreboard."""

import pathlib
import re
from dataclasses import dataclass, field

PKG_PATH = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "ukv_pkg.sv"

CLASS_NAMES = ("P", "NP", "CPL")


class PackageError(Exception):
    """Raised when the package text does not parse."""


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _parse_number(token):
    token = token.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([dhb])([0-9a-fA-F]+)", token)
    if match:
        return int(match.group(2), {"d": 10, "h": 16, "b": 2}[match.group(1)])
    if re.fullmatch(r"\d+", token):
        return int(token)
    raise PackageError(f"cannot read number {token!r}")


class Package:
    """Ordering table, classes and sizes read from ukv_pkg.sv at run time."""

    def __init__(self, path=PKG_PATH):
        text = _strip_comments(pathlib.Path(path).read_text())
        self.enums = {}
        for body, name in re.findall(r"typedef\s+enum\s+logic\s*\[[^\]]*\]\s*\{(.*?)\}\s*(\w+)\s*;",
                                     text, flags=re.S):
            members = {}
            for item in body.split(","):
                item = item.strip()
                if not item:
                    continue
                member, value = item.split("=")
                members[member.strip()] = _parse_number(value)
            self.enums[name] = members
        for needed in ("tlp_type_e", "tlp_class_e", "ord_rule_e"):
            if needed not in self.enums:
                raise PackageError(f"enum {needed} not found")

        self.params = {}
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([0-9_]+)\s*;", text):
            self.params[name] = int(value.replace("_", ""))

        self.order_table = self._parse_order_table(text)
        self.type_class = self._parse_tlp_class(text)
        self._check_must_wait(text)

    def _parse_order_table(self, text):
        match = re.search(r"localparam\s+ord_rule_e\s+ORDER_TABLE\s*\[3\]\s*\[3\]\s*=\s*'\{(.*?)\}\s*;",
                          text, flags=re.S)
        if not match:
            raise PackageError("ORDER_TABLE not found")
        rows = re.findall(r"'\{([^{}]*)\}", match.group(1))
        if len(rows) != 3:
            raise PackageError("ORDER_TABLE does not have three rows")
        rules = self.enums["ord_rule_e"]
        table = []
        for row in rows:
            cells = [cell.strip() for cell in row.split(",")]
            if len(cells) != 3 or any(cell not in rules for cell in cells):
                raise PackageError(f"ORDER_TABLE row {row!r} does not parse")
            table.append(cells)
        return table

    def _parse_tlp_class(self, text):
        match = re.search(r"function\s+automatic\s+tlp_class_e\s+tlp_class\s*\(.*?\);(.*?)endfunction",
                          text, flags=re.S)
        if not match:
            raise PackageError("tlp_class() not found")
        classes = self.enums["tlp_class_e"]
        types = self.enums["tlp_type_e"]
        mapping = {}
        default = None
        for labels, cls in re.findall(r"([\w\s,]+):\s*return\s+(\w+)\s*;", match.group(1)):
            labels = [label.strip() for label in labels.split(",")]
            if cls not in classes:
                raise PackageError(f"tlp_class() returns unknown {cls}")
            for label in labels:
                if label == "default":
                    default = classes[cls]
                elif label in types:
                    mapping[types[label]] = classes[cls]
                else:
                    raise PackageError(f"tlp_class() label {label!r} unknown")
        for value in types.values():
            if value not in mapping:
                if default is None:
                    raise PackageError("tlp_class() has no default")
                mapping[value] = default
        return mapping

    @staticmethod
    def _check_must_wait(text):
        match = re.search(r"function\s+automatic\s+logic\s+ord_must_wait\s*\((.*?)\);(.*?)endfunction",
                          text, flags=re.S)
        if not match:
            raise PackageError("ord_must_wait() not found")
        body = re.sub(r"\s+", "", match.group(2))
        expected = ("caseORDER_TABLE[later_class][earlier_class])ORD_PASS:return1'b0;"
                    "ORD_WAIT:return1'b1;default:return!(later_ro||(later_ido&&(later_id!=earlier_id)));"
                    "endcase")
        body = body.replace("case(", "case")
        if body != expected:
            raise PackageError("ord_must_wait() body differs from the relaxed rule the model implements")

    def rule(self, later_class, earlier_class):
        return self.order_table[later_class][earlier_class]

    def must_wait(self, later_class, later_ro, later_ido, later_id, earlier_class, earlier_id):
        rule = self.rule(later_class, earlier_class)
        if rule == "ORD_PASS":
            return False
        if rule == "ORD_WAIT":
            return True
        return not (later_ro or (later_ido and later_id != earlier_id))

    def tlp_class(self, ttype):
        return self.type_class[ttype]

    def allowed_cells(self, ido_built=True):
        """Cells a later TLP may pass, with the reason (pass, ro or ido)."""
        cells = []
        for later in range(3):
            for earlier in range(3):
                rule = self.rule(later, earlier)
                if rule == "ORD_PASS":
                    cells.append((later, earlier, "pass"))
                elif rule == "ORD_RELAXED":
                    cells.append((later, earlier, "ro"))
                    if ido_built:
                        cells.append((later, earlier, "ido"))
        return cells


@dataclass
class Tlp:
    serial: int
    port: str
    hdr: dict
    beats: list
    cls: int = 0
    seq: int = -1
    accepted_cycle: int = -1


@dataclass
class CreditModel:
    header: list = field(default_factory=lambda: [0, 0, 0])
    data: list = field(default_factory=lambda: [0, 0, 0])

    def reset(self):
        self.header = [0, 0, 0]
        self.data = [0, 0, 0]


def data_credits(pkg, hdr):
    types = pkg.enums["tlp_type_e"]
    if hdr["type"] in (types["TLP_MWR"], types["TLP_CAS"], types["TLP_CPLD"]):
        return (hdr["len"] + 3) // 4
    return 0


class ScoreboardError(AssertionError):
    pass


class Scoreboard:
    """Checks every departure against the table, the credits and the payload."""

    def __init__(self, pkg, ido_built, log):
        self.pkg = pkg
        self.ido_built = ido_built
        self.log = log
        self.pending = {}
        self.next_seq = 0
        self.credits = CreditModel()
        self.released_h = [0, 0, 0]
        self.released_d = [0, 0, 0]
        self.consumed_h = [0, 0, 0]
        self.consumed_d = [0, 0, 0]
        self.pass_counts = {cell: 0 for cell in pkg.allowed_cells(True)}
        self.departed = 0
        self.discarded = 0
        self.accepted = 0
        self.dropped = 0
        self.errors = []

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise ScoreboardError(message)

    def reset(self):
        self.dropped += len(self.pending)
        self.pending.clear()
        self.credits.reset()

    def order_id(self, tlp):
        return tlp.hdr["cpl_id"] if tlp.cls == 2 else tlp.hdr["req_id"]

    def accept(self, tlp, cycle):
        tlp.cls = self.pkg.tlp_class(tlp.hdr["type"])
        tlp.seq = self.next_seq
        tlp.accepted_cycle = cycle
        self.next_seq += 1
        if tlp.serial in self.pending:
            self.fail(f"serial {tlp.serial} accepted twice")
        self.pending[tlp.serial] = tlp
        self.accepted += 1

    def release(self, cls, header, data):
        self.credits.header[cls] += header
        self.credits.data[cls] += data
        self.released_h[cls] += header
        self.released_d[cls] += data

    def discard(self, tag, cycle):
        """Remove the waiting lock CAS that a discard notice names. It was never sent and took no
        credits, so it leaves no trace in the ordering or credit checks of later departures."""
        if tag >> 8 != 3:
            self.fail(f"cycle {cycle}: discard notice with tag {tag:#x}, not a lock tag")
        named = [tlp for tlp in self.pending.values() if tlp.cls == 1 and tlp.hdr["tag"] == tag]
        if len(named) != 1:
            self.fail(f"cycle {cycle}: discard notice for tag {tag:#x} names {len(named)} waiting requests")
        tlp = named[0]
        del self.pending[tlp.serial]
        self.discarded += 1
        return tlp

    def depart(self, hdr, beats, cycle):
        serial = (hdr["addr"] >> 32) & 0xFFFF
        tlp = self.pending.pop(serial, None)
        if tlp is None:
            self.fail(f"cycle {cycle}: TLP with serial {serial} sent but never accepted (or sent twice)")

        # Header fields pass through, IDO only where built
        expected = dict(tlp.hdr)
        if not self.ido_built:
            expected["ido"] = 0
        for name, value in expected.items():
            if hdr[name] != value:
                self.fail(f"cycle {cycle}: serial {serial} field {name} is {hdr[name]:#x}, expected {value:#x}")

        # Payload beats, data compared under the byte enables
        if len(beats) != len(tlp.beats):
            self.fail(f"cycle {cycle}: serial {serial} sent {len(beats)} beats, expected {len(tlp.beats)}")
        for index, ((data, be), (want_data, want_be)) in enumerate(zip(beats, tlp.beats)):
            if be != want_be:
                self.fail(f"cycle {cycle}: serial {serial} beat {index} byte enables {be:#x}, expected {want_be:#x}")
            mask = 0
            for lane in range(64):
                if (be >> lane) & 1:
                    mask |= 0xFF << (8 * lane)
            if (data & mask) != (want_data & mask):
                self.fail(f"cycle {cycle}: serial {serial} beat {index} data differs")

        # Ordering against every older TLP still queued
        later_ido = tlp.hdr["ido"] if self.ido_built else 0
        for other in self.pending.values():
            if other.seq > tlp.seq:
                continue
            if self.pkg.must_wait(tlp.cls, tlp.hdr["ro"], later_ido, self.order_id(tlp), other.cls,
                                  self.order_id(other)):
                self.fail(f"cycle {cycle}: {CLASS_NAMES[tlp.cls]} serial {serial} passed "
                          f"{CLASS_NAMES[other.cls]} serial {other.serial} against the table")
            rule = self.pkg.rule(tlp.cls, other.cls)
            if rule == "ORD_PASS":
                self.pass_counts[(tlp.cls, other.cls, "pass")] += 1
            elif tlp.hdr["ro"]:
                self.pass_counts[(tlp.cls, other.cls, "ro")] += 1
            else:
                self.pass_counts[(tlp.cls, other.cls, "ido")] += 1

        # Credits of the class must cover the TLP
        need_d = data_credits(self.pkg, tlp.hdr)
        self.credits.header[tlp.cls] -= 1
        self.credits.data[tlp.cls] -= need_d
        self.consumed_h[tlp.cls] += 1
        self.consumed_d[tlp.cls] += need_d
        if self.credits.header[tlp.cls] < 0 or self.credits.data[tlp.cls] < 0:
            self.fail(f"cycle {cycle}: serial {serial} sent without {CLASS_NAMES[tlp.cls]} credits "
                      f"(header {self.credits.header[tlp.cls]}, data {self.credits.data[tlp.cls]})")
        self.departed += 1
        return tlp
