"""Coverage exclusion placement"""

import importlib.util
import pathlib
import shutil
import sys

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import exclusions  # noqa: E402

sys.path.remove(str(ROOT / "scripts"))

SLOT = "rtl/lock/ukv_lock_slot.sv"
SOURCE = """\
module m;
  always_ff @(posedge clk) begin
    case (state)
      S_HELD: begin
        case (op)
          OP_FINISH: begin
            state <= S_FREE;
          end
          default: begin
            state <= S_EVENT;
          end
        endcase
      end
      S_OWNED: begin
        case (op)
          OP_FINISH: begin
            state <= S_FREE;
          end
        endcase
      end
      default: begin
        state <= S_FREE;
      end
    endcase
  end
endmodule
"""


def place(tmp_path, text, source=SOURCE):
    (tmp_path / "rtl").mkdir(exist_ok=True)
    (tmp_path / "rtl" / "m.sv").write_text(source)
    entries = exclusions.parse(text)
    return exclusions.resolve_all(entries, tmp_path)


def test_statement_lines(tmp_path):
    placed, errors = place(tmp_path, "file: rtl/m.sv\nwithin: S_HELD: begin\nat: OP_FINISH: begin\nreason: r\n")
    print(f"placed {placed[0].place()}")
    assert not errors
    assert (placed[0].first, placed[0].last) == (6, 8)


def test_moved_statement_keeps_exclusion(tmp_path):
    text = "file: rtl/m.sv\nwithin: S_OWNED: begin\nat: OP_FINISH: begin\nreason: r\n"
    before, _ = place(tmp_path, text)
    moved = SOURCE.replace("  always_ff", "  logic a;\n  // note\n\n  always_ff", 1)
    after, errors = place(tmp_path, text, moved)
    print(f"placed {before[0].place()} before and {after[0].place()} after the move")
    assert not errors
    assert (after[0].first, after[0].last) == (before[0].first + 3, before[0].last + 3)
    assert moved.splitlines()[after[0].first - 1].strip() == "OP_FINISH: begin"


def test_unmatched_anchor_fails(tmp_path):
    placed, errors = place(tmp_path, "file: rtl/m.sv\nat: OP_ACQUIRE: begin\nreason: r\n")
    print(errors)
    assert not placed
    assert len(errors) == 1 and "matches no line" in errors[0]


def test_repeated_anchor_fails(tmp_path):
    placed, errors = place(tmp_path, "file: rtl/m.sv\nat: OP_FINISH: begin\nreason: r\n")
    print(errors)
    assert not placed
    assert len(errors) == 1 and "matches 2 places" in errors[0] and "lines 6, 16" in errors[0]


def test_two_line_anchor(tmp_path):
    placed, errors = place(tmp_path, "file: rtl/m.sv\nwithin: case (state)\nat: default: begin\n"
                                     "at: state <= S_FREE;\nreason: r\n")
    print(f"placed {placed[0].place() if placed else errors}")
    assert not errors
    assert (placed[0].first, placed[0].last) == (21, 23)


def test_end_else_line_left_out(tmp_path):
    source = "module m;\n  always_comb begin\n    if (a) begin\n      x = 1;\n    end else if (b) begin\n" \
             "      x = 2;\n    end\n  end\nendmodule\n"
    placed, errors = place(tmp_path, "file: rtl/m.sv\nat: if (a) begin\nreason: r\n", source)
    print(f"placed {placed[0].place() if placed else errors}")
    assert not errors
    assert (placed[0].first, placed[0].last) == (3, 4)


@pytest.mark.parametrize("text, message", [
    ("at: x\nreason: r\n", "before the entry's 'file:' line"),
    ("file: rtl/m.sv\nreason: r\n", "no 'at:' line"),
    ("file: rtl/m.sv\nat: x\n", "no reason"),
    ("file: rtl/m.sv\nat: x\nreason: r\nwithin: y\n", "'within:' after 'at:'"),
    ("file: rtl/m.sv\nline: 12\nat: x\nreason: r\n", "expected 'file:'"),
])
def test_malformed_entry_fails(text, message):
    with pytest.raises(exclusions.ExclusionError, match=message):
        exclusions.parse(text)


def test_project_exclusions_follow_moved_lines(tmp_path):
    listing = ROOT / "dv" / "coverage_exclusions.txt"
    entries = exclusions.parse(listing.read_text())
    placed, errors = exclusions.resolve_all(entries, ROOT)
    assert not errors, errors
    assert len(placed) == len(entries)

    # Push the lock slot down by five lines and place its entries again
    for entry in entries:
        (tmp_path / entry.file).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / entry.file, tmp_path / entry.file)
    lines = (ROOT / SLOT).read_text().splitlines(keepends=True)
    (tmp_path / SLOT).write_text(lines[0] + "\n// moved\n\n\n\n" + "".join(lines[1:]))
    moved, errors = exclusions.resolve_all(entries, tmp_path)
    assert not errors, errors
    for old, new in zip(placed, moved):
        shift = 5 if old.file == SLOT else 0
        print(f"{old.place()} now at {new.place()}")
        assert (new.first, new.last) == (old.first + shift, old.last + shift)


def test_unused_exclusion_fails_report(tmp_path, capsys):
    spec = importlib.util.spec_from_file_location("coverage_script", ROOT / "scripts" / "coverage.py")
    script = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(script)
    placed, errors = place(tmp_path, "file: rtl/m.sv\nwithin: S_HELD: begin\nat: OP_FINISH: begin\nreason: r\n\n"
                                     "file: rtl/m.sv\nwithin: S_OWNED: begin\nat: OP_FINISH: begin\nreason: r\n")
    assert not errors
    points = {("rtl/lock/ukv_lock_slot.sv", 10, "line", "block", "1"): 1,
              ("rtl/lock/ukv_lock_slot.sv", 11, "branch", "if", "2"): 1,
              ("rtl/m.sv", 6, "line", "case", "3"): 0}
    _below, unused = script.report(points, placed)
    output = capsys.readouterr().out
    print(output)
    assert "excluded rtl/m.sv:6-8 (1 point)" in output
    assert unused == [f"{script.EXCLUSIONS.name}:{placed[1].number}"]
    assert "matched no coverage point" in output
