"""Identity check of the table generator"""

import pathlib
import shutil
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))
from common import ukv_tables as k  # noqa: E402

sys.path.remove(str(ROOT / "dv"))

IDENT = k.ID_VALUE
MAJOR = k.RELEASE_MAJOR
MINOR = k.RELEASE_MINOR
WRONG = IDENT ^ 1

FILES = (
    "scripts/gen_tables.py",
    "rtl/ukv_pkg.sv",
    "README.rst",
    "doc/interface.rst",
    "include/ukv_regs.h",
    "dv/common/ukv_tables.py",
)


def scratch(tmp_path):
    for name in FILES:
        (tmp_path / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy(ROOT / name, tmp_path / name)
    return tmp_path


def edit(path, old, new):
    text = path.read_text()
    if old is None:
        path.write_text(text + new)
        return
    assert text.count(old) == 1, f"{old!r} is not found exactly once in {path.name}"
    path.write_text(text.replace(old, new))


def run(tree, *args):
    result = subprocess.run(
        [sys.executable, str(tree / "scripts" / "gen_tables.py"), *args],
        capture_output=True,
        text=True,
        check=False,
    )
    print(result.stdout + result.stderr)
    return result


def test_tree_passes(tmp_path):
    tree = scratch(tmp_path)
    result = run(tree, "--check")
    assert result.returncode == 0
    assert f"the package ID reads 0x{IDENT:08X}, release {MAJOR}.{MINOR}" in result.stdout


# Each case changes one file of the copy; the outputs are generated again so that
# only the identity check can fail
CASES = {
    "package minor release": (
        "rtl/ukv_pkg.sv",
        f"RELEASE_MINOR = 8'd{MINOR};",
        f"RELEASE_MINOR = 8'd{MINOR + 1};",
        f"README.rst names release {MAJOR}.{MINOR}, the package {MAJOR}.{MINOR + 1}",
    ),
    "package ID value apart from its fields": (
        "rtl/ukv_pkg.sv",
        "ID_VALUE = {ID_MAGIC, RELEASE_MAJOR, RELEASE_MINOR};",
        f"ID_VALUE = 32'h{WRONG:08X};",
        f"ID_VALUE is 0x{WRONG:08X}, but ID_MAGIC, RELEASE_MAJOR and RELEASE_MINOR give 0x{IDENT:08X}",
    ),
    "package magic": (
        "rtl/ukv_pkg.sv",
        f"ID_MAGIC = 16'h{k.ID_MAGIC:04X};",
        f"ID_MAGIC = 16'h{k.ID_MAGIC ^ 1:04X};",
        f"doc/interface.rst gives ID 0x{IDENT:08X}, the package 0x{IDENT ^ 0x10000:08X}",
    ),
    "README release": (
        "README.rst",
        f"\nRelease {MAJOR}.{MINOR}\n",
        f"\nRelease {MAJOR}.{MINOR + 1}\n",
        f"README.rst names release {MAJOR}.{MINOR + 1}, the package {MAJOR}.{MINOR}",
    ),
    "README ID value": (
        "README.rst",
        None,
        f"\nThe ID register reads 0x{WRONG:08X}.\n",
        f"README.rst says the ID register reads 0x{WRONG:08X}, the package 0x{IDENT:08X}",
    ),
    "specification ID value": (
        "doc/interface.rst",
        f"     - RO\n     - 0x{IDENT:08X}\n",
        f"     - RO\n     - 0x{WRONG:08X}\n",
        f"doc/interface.rst gives ID 0x{WRONG:08X}, the package 0x{IDENT:08X}",
    ),
}


@pytest.mark.parametrize("case", list(CASES))
def test_wrong_identity_fails(tmp_path, case):
    name, old, new, message = CASES[case]
    tree = scratch(tmp_path)
    print(f"case {case}: {name}")
    edit(tree / name, old, new)

    # Regenerate the outputs from the changed package
    assert run(tree).returncode == 0

    result = run(tree, "--check")
    assert result.returncode == 1
    assert message in result.stdout
