# Known issues: tests listed in the README run but do not fail the suite

import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parent.parent
KNOWN_LINE = re.compile(r"^\s*[-*]\s+``(dv/[^`]+::[^`]+)``")


def known_issue_ids():
    """Read the test IDs listed under the README's known issues."""
    ids = set()
    in_section = False
    for line in (ROOT / "README.rst").read_text().splitlines():
        if line.strip() == "Known issues":
            in_section = True
            continue
        if in_section and line and not line.startswith((" ", "-", "*", "=", "~")):
            in_section = False
        if in_section:
            match = KNOWN_LINE.match(line)
            if match:
                ids.add(match.group(1))
    return ids


def pytest_collection_modifyitems(config, items):
    known = known_issue_ids()
    for item in items:
        node = item.nodeid
        if node in known:
            item.add_marker(pytest.mark.xfail(reason="listed in the README's known issues", strict=False))
