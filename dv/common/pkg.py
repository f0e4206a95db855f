# Package constants

import importlib
import logging
import re
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).resolve().parents[2]
PKG_PATH = ROOT / "rtl" / "ukv_pkg.sv"

log = logging.getLogger("ukv.pkg")

ORDER_NAMES = {"ORD_PASS": 0, "ORD_WAIT": 1, "ORD_RELAXED": 2}
CLASS_P, CLASS_NP, CLASS_CPL = 0, 1, 2


def _sv_literal(text):
    """Turn SystemVerilog sized literals into Python integers."""

    def convert(match):
        base = match.group(2).lower()
        digits = match.group(3).replace("_", "")
        radix = {"h": 16, "d": 10, "b": 2, "o": 8}[base]
        return str(int(digits, radix))

    text = re.sub(r"(\d*)'([hdbo])([0-9a-fA-F_xz]+)", convert, text)
    text = re.sub(r"(?<![\w'])(\d+)_(\d+)", lambda m: m.group(1) + m.group(2), text)
    return text


def _evaluate(expr, names):
    expr = _sv_literal(expr.strip())
    expr = re.sub(r"\b\d+'\(", "(", expr)
    if "$" in expr or "'{" in expr:
        raise ValueError(expr)
    return int(eval(expr, {"__builtins__": {}}, dict(names)))


def parse_package_fallback(path=PKG_PATH):
    """Read constants, enums and the ordering table from the package source.

    Used only while dv/common/ukv_tables.py has not been generated.
    """
    text = path.read_text()
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    names = {}
    enums = {}
    skipped = []

    # enums
    for match in re.finditer(r"typedef\s+enum\s+[^{]*\{([^}]*)\}\s*(\w+)\s*;", text):
        members = {}
        for item in match.group(1).split(","):
            item = item.strip()
            if not item:
                continue
            member, value = (part.strip() for part in item.split("="))
            members[member] = _evaluate(value, names)
        names.update(members)
        enums[match.group(2)] = members

    # scalar localparams
    for match in re.finditer(r"localparam\s+([^;=]*?)\b(\w+)\s*(\[[^\]=]*\]\s*)*=\s*([^;]*);", text):
        name, expr = match.group(2), match.group(4)
        if expr.strip().startswith("'{"):
            continue
        try:
            names[name] = _evaluate(expr, names)
        except Exception:
            skipped.append(name)

    # arrays
    def array(name):
        found = re.search(name + r"\s*\[3\]\[3\]\s*=\s*'\{(.*?)\};", text, flags=re.S)
        if not found:
            raise ValueError(f"{name} not found in {path}")
        rows = re.findall(r"'\{([^}]*)\}", found.group(1))
        table = []
        for row in rows:
            cells = [cell.strip() for cell in row.split(",")]
            table.append([ORDER_NAMES[c] if c in ORDER_NAMES else _evaluate(c, names) for c in cells])
        if len(table) != 3 or any(len(row) != 3 for row in table):
            raise ValueError(f"{name} is not 3x3")
        return table

    names["ORDER_TABLE"] = array("ORDER_TABLE")
    names["ORDER_FREE"] = array("ORDER_FREE")
    return names, enums, skipped


def _normalize_order(table):
    """Accept the ordering table as numbers, names or enum members."""
    out = []
    for row in table:
        cells = []
        for cell in row:
            if hasattr(cell, "value") and not isinstance(cell, (int, str)):
                cell = cell.value
            if isinstance(cell, str):
                key = cell.upper()
                key = key if key.startswith("ORD_") else "ORD_" + key
                cell = ORDER_NAMES[key]
            cells.append(int(cell))
        out.append(cells)
    return out


class Package(SimpleNamespace):
    """Constants of ukv_pkg with helpers for the ordering rule."""

    def must_wait(self, later_class, later_ro, later_ido, later_id, earlier_class, earlier_id, ido_built=True):
        rule = self.ORDER_TABLE[later_class][earlier_class]
        if rule == ORDER_NAMES["ORD_PASS"]:
            return False
        if rule == ORDER_NAMES["ORD_WAIT"]:
            return True
        ido_pass = ido_built and later_ido and later_id != earlier_id
        return not (later_ro or ido_pass)

    def stat_names(self):
        return {value: name for name, value in self.enums["stat_e"].items()}

    def status_names(self):
        return {value: name for name, value in self.enums["status_e"].items()}


_cached = None


def load():
    """Return the package constants, from the generated tables when present."""
    global _cached
    if _cached is not None:
        return _cached
    names, enums, skipped = parse_package_fallback()
    source = "package source (fallback parse)"
    try:
        generated = importlib.import_module("dv.common.ukv_tables")
    except ImportError:
        generated = None
    if generated is not None:
        parsed_only = set(names)
        for attr in dir(generated):
            if attr.isupper() and not attr.startswith("_"):
                value = getattr(generated, attr)
                if attr in ("ORDER_TABLE", "ORDER_FREE"):
                    value = _normalize_order(value)
                names[attr] = value
                parsed_only.discard(attr)
        source = "dv/common/ukv_tables.py"
        used = {"RESP_IP_TTL"} & parsed_only
        if used:
            source += " and the package source for " + ", ".join(sorted(used))
    else:
        log.warning("dv/common/ukv_tables.py is not generated yet, parsing rtl/ukv_pkg.sv instead")
    _cached = Package(**names, enums=enums, skipped=skipped, source=source)
    return _cached


def tlp_class(ttype):
    k = load()
    if ttype == k.TLP_MWR:
        return CLASS_P
    if ttype in (k.TLP_MRD, k.TLP_CAS):
        return CLASS_NP
    return CLASS_CPL
