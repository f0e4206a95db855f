# Source list of the top level

from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNITS = ("rx", "ctx", "val", "lock", "wr", "rd", "txq", "rxq", "tx", "cache", "csr")


class SourceListError(RuntimeError):
    pass


def _read_list(path):
    if not path.is_file():
        raise SourceListError(f"file list {path.relative_to(ROOT)} is missing")
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += _read_list(ROOT / line[3:].strip())
            continue
        if line.startswith(("+incdir", "-")):
            raise SourceListError(f"{path.relative_to(ROOT)}: option '{line}' is not a source file")
        source = ROOT / line
        if not source.is_file():
            raise SourceListError(f"{path.relative_to(ROOT)} names {line}, which does not exist")
        files.append(source)
    return files


def top_sources(with_checkers=True):
    """Every source of ukv_top in compile order; raises when a list or file is missing."""
    sources = [ROOT / "rtl" / "ukv_pkg.sv"]
    sources += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    sources += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    models = sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    if not models:
        raise SourceListError("no RAM macro models in rtl/ram/models")
    sources += models
    common = ROOT / "rtl" / "common" / "common.f"
    if common.is_file():
        sources += _read_list(common)
    for unit in UNITS:
        sources += _read_list(ROOT / "rtl" / unit / f"{unit}.f")
    if with_checkers:
        sources += _read_list(ROOT / "rtl" / "common" / "common_chk.f")
        for unit in UNITS:
            sources += _read_list(ROOT / "rtl" / unit / f"{unit}_chk.f")
    sources.append(ROOT / "rtl" / "ukv_top.sv")
    for source in sources:
        if not source.is_file():
            raise SourceListError(f"{source} is missing")
    seen = set()
    ordered = []
    for source in sources:
        if source not in seen:
            seen.add(source)
            ordered.append(source)
    return ordered


def lint_control_files():
    control = ROOT / "rtl" / "lint" / "verilator.vlt"
    return [control] if control.is_file() else []


if __name__ == "__main__":
    for path in top_sources():
        print(path.relative_to(ROOT))
