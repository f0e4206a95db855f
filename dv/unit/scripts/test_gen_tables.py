"""Identity check of the table generator"""

import pathlib
import shutil
import subprocess
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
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
    assert "the package ID reads 0x554B0102, release 1.2" in result.stdout


# Each case changes one file of the copy; the outputs are generated again so that
# only the identity check can fail
CASES = {
    "package minor release": (
        "rtl/ukv_pkg.sv",
        "RELEASE_MINOR = 8'd2;",
        "RELEASE_MINOR = 8'd1;",
        "README.rst names release 1.2, the package 1.1",
    ),
    "package ID value apart from its fields": (
        "rtl/ukv_pkg.sv",
        "ID_VALUE = {ID_MAGIC, RELEASE_MAJOR, RELEASE_MINOR};",
        "ID_VALUE = 32'h554B0101;",
        "ID_VALUE is 0x554B0101, but ID_MAGIC, RELEASE_MAJOR and RELEASE_MINOR give 0x554B0102",
    ),
    "package magic": (
        "rtl/ukv_pkg.sv",
        "ID_MAGIC = 16'h554B;",
        "ID_MAGIC = 16'h554C;",
        "doc/interface.rst gives ID 0x554B0102, the package 0x554C0102",
    ),
    "README release": (
        "README.rst",
        "\nRelease 1.2\n",
        "\nRelease 1.3\n",
        "README.rst names release 1.3, the package 1.2",
    ),
    "README ID value": (
        "README.rst",
        "reads 0x554B0102",
        "reads 0x554B0101",
        "README.rst says the ID register reads 0x554B0101, the package 0x554B0102",
    ),
    "specification ID value": (
        "doc/interface.rst",
        "     - RO\n     - 0x554B0102\n",
        "     - RO\n     - 0x554B0101\n",
        "doc/interface.rst gives ID 0x554B0101, the package 0x554B0102",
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
