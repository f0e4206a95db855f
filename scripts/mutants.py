#!/usr/bin/env python3
"""RTL mutant draw and run"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.csv"
BUILD = ROOT / "build" / "mutants"
SEED = "updraft-kvs mutants, first draw"
UNITS = ["rx", "ctx", "val", "lock", "wr", "rd", "txq", "rxq", "tx", "csr", "cache"]
PER_UNIT = 3

# Give the object cache a larger share, since its whole RTL is new
QUOTAS = {"cache": {"control": 2, "data": 2}}
TITLE = "# Deliberate test faults. A row is applied only to a copy of the tree, never to the RTL."
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# Name the unit's own testbench where there is one, else the top-level test that drives the unit most
UNIT_TESTS = {
    "rx": "dv/top/test_top.py::test_frame_checks",
    "ctx": "dv/unit/ctx/test_ctx.py",
    "val": "dv/top/test_top.py::test_version_wrap",
    "lock": "dv/top/test_top.py::test_busy_after_lease",
    "wr": "dv/top/test_top.py::test_put_then_get",
    "rd": "dv/unit/rd/test_rd.py",
    "txq": "dv/unit/txq/test_txq.py",
    "rxq": "dv/top/test_top.py::test_host_read_after_write_burst",
    "tx": "dv/top/test_top.py::test_get_basic",
    "csr": "dv/top/test_top.py::test_mmio_registers",
    "cache": "dv/unit/cache/test_cache.py",
}

# Select candidate lines
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|inout|"
    r"import|export|module|endmodule|package|endpackage|interface|endinterface|modport|task|endtask|"
    r"function|endfunction|struct|enum|\w+_[te]\b|\w+::\w+_[te]\b|\w+\s+#\(|\)\s*\w+\s*\(|`)"
)
SKIPPED = re.compile(r"^(for\s*\(|if\s*\(\s*!\s*rst_n\s*\)|\.[A-Z]\w*\s*\()")
CODE = re.compile(r"[^\s;:,(){}]")
BLOCK_WORDS = re.compile(r"\b(begin|end|else|always_ff|always_comb|always_latch|default|endcase|endgenerate|generate)\b")
CONTROL_NAMES = re.compile(
    r"valid|ready|state|phase|count|cnt|ptr|sel|pick|grant|busy|full|empty|pop|push|accept|fire|"
    r"take|credit|avail|pend|stall|hit|match|enable|_en\b|timer|retry|lease|head|tail|done|last|"
    r"sop|eop|free|alloc|owner|wait|block|start|stop|ack|_we\b|_re\b|^we\b|^re\b"
)
CONDITION_OPS = re.compile(r"==|!=|&&|\|\||(?<![<])<(?![<])|(?<![->])>(?![>])")
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-*' ]+?\s*)(<=|=)(?!=)(\s*)")
IF_LINE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")


def strip_comments(lines):
    """Return the lines with comments blanked, keeping line numbers."""
    code = []
    in_block = False
    for line in lines:
        out = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            elif line.startswith("//", index):
                break
            else:
                out += line[index]
                index += 1
        code.append(out.rstrip())
    return code


def mask_brackets(text):
    """Blank bracketed index and range text so that operators there are left alone."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        if depth:
            out.append("\0" if char not in "[]" else char)
        else:
            out.append(char)
        if char == "]" and depth:
            depth -= 1
    return "".join(out)


def split_assignment(code):
    """Split a statement into its target part and the expression that may be mutated."""
    if IF_LINE.match(code) or re.match(r"^\s*(end\s+)?(else\b|case\b|unique\b|priority\b)", code):
        return "", code
    match = ASSIGNMENT.match(code)
    if match:
        return code[: match.end()], code[match.end():]
    return "", code


def target_name(code):
    port = re.match(r"^\s*\.(\w+)\s*\(", code)
    if port:
        return port.group(1)
    match = ASSIGNMENT.match(code)
    if not match:
        return ""
    return re.sub(r"^\s*assign\s+", "", match.group(1)).strip()


def classify(code):
    """Tell control lines (conditions, selects, state, valid, ready, counters) from the rest."""
    stripped = code.strip()
    if re.match(r"^(end\s+)?(else\s+)?if\b|^(unique\s+|priority\s+)?case\b", stripped):
        return "control"
    _, expression = split_assignment(code)
    expression = mask_brackets(expression)
    if "?" in expression or CONDITION_OPS.search(expression):
        return "control"
    if CONTROL_NAMES.search(target_name(code).lower()):
        return "control"
    return "data"


def substitute(pattern, replacement):
    def apply(expression):
        masked = mask_brackets(expression)
        match = re.search(pattern, masked)
        if not match:
            return None
        return expression[: match.start()] + match.expand(replacement) + expression[match.end():]
    return apply


def swap_ternary(expression):
    masked = mask_brackets(expression)
    body_end = masked.rfind(";")
    if body_end < 0 or masked.count("?") != 1:
        return None
    question = masked.index("?")
    depth = 0
    colon = -1
    for index in range(question + 1, body_end):
        char = masked[index]
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif char == ":" and depth == 0 and masked[index - 1] != ":" and masked[index + 1] != ":":
            if colon >= 0:
                return None
            colon = index
    prefix_depth = sum(1 if c in "({" else -1 if c in ")}" else 0 for c in masked[:question])
    if colon < 0 or prefix_depth != 0:
        return None
    condition = expression[:question].rstrip()
    first = expression[question + 1:colon].strip()
    second = expression[colon + 1:body_end].strip()
    return f"{condition} ? {second} : {first}{expression[body_end:]}"


def negate_if(code):
    match = IF_LINE.match(code)
    if not match:
        return None
    condition = match.group(2)
    depth = 0
    for char in condition:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return None
    if depth:
        return None
    return f"{match.group(1)}(!({condition})){match.group(3) or ''}"


# Try the fault operators in this order and use the first that applies
OPERATORS = [
    ("eq-to-ne", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", substitute(r"!=(?!=)", "==")),
    ("and-to-or", substitute(r"&&", "||")),
    ("or-to-and", substitute(r"\|\|", "&&")),
    ("lt-to-le", substitute(r"(?<![<])<(?![<=])", "<=")),
    ("le-to-lt", substitute(r"(?<![<])<=", "<")),
    ("gt-to-ge", substitute(r"(?<![->=])>(?![>=])", ">=")),
    ("ge-to-gt", substitute(r"(?<![>])>=", ">")),
    ("plus-one-to-minus-one", substitute(r"\+(\s*(?:1|\d*'[bdh]0*1|\w+'\((?:1|1'b1)\)))(?![\w'.]|\s*\)\s*')", r"-\1")),
    ("minus-one-to-plus-one", substitute(r"(?<!-)-(\s*(?:1|\d*'[bdh]0*1|\w+'\((?:1|1'b1)\)))(?![\w'.]|\s*\)\s*')", r"+\1")),
    ("one-to-zero", substitute(r"1'b1", "1'b0")),
    ("zero-to-one", substitute(r"1'b0", "1'b1")),
    ("drop-not", substitute(r"!(?!=)\s*", "")),
    ("drop-invert", substitute(r"~\s*", "")),
    ("swap-ternary", swap_ternary),
    ("negate-if", None),
]


def mutate(line):
    """Return (operator, new line) for the first operator that applies, or None."""
    code = strip_comments([line])[0]
    comment = line[len(code):]
    target, expression = split_assignment(code)
    for name, apply in OPERATORS:
        if apply is None:
            new_code = negate_if(code)
        else:
            new_expression = apply(expression)
            new_code = None if new_expression is None else target + new_expression
        if new_code is not None and new_code != code:
            return name, new_code + comment
    return None


def rtl_files(unit):
    folder = ROOT / "rtl" / unit
    return sorted(path for path in folder.glob("*.sv") if not path.name.endswith("_chk.sv"))


def candidate_lines(unit):
    """Yield (file, line number, kind) for every logic statement of a unit."""
    for path in rtl_files(unit):
        lines = path.read_text().splitlines()
        code = strip_comments(lines)
        in_header = False
        for number, text in enumerate(code, start=1):
            stripped = text.strip()
            if re.match(r"^module\b", stripped):
                in_header = True
            if in_header:
                if re.search(r"\)\s*;\s*$", stripped):
                    in_header = False
                continue
            if not stripped or DECLARATION.match(stripped) or SKIPPED.match(stripped):
                continue
            if not CODE.search(BLOCK_WORDS.sub("", stripped)):
                continue
            yield path.relative_to(ROOT).as_posix(), number, classify(text)


def random_source(stream):
    """Write a repeatable byte stream for shuf, made from the seed string."""
    path = BUILD / "random" / f"{stream}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("wb") as out:
        for counter in range(8192):
            out.write(hashlib.sha256(f"{SEED}/{stream}/{counter}".encode()).digest())
    return path


def shuffled(items, stream):
    source = random_source(stream)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(table=TABLE):
    """Return the active rows and the retired ones (lines starting with '#')."""
    if not table.exists():
        return [], []
    active, retired = [], []
    text = table.read_text().splitlines()
    body = [line for line in text if line and not line.startswith("#")]
    for row in csv.DictReader(body):
        active.append(row)
    for line in text:
        match = re.match(r"^# retired: (.*?): (M\d+,.*)$", line)
        if match:
            row = dict(zip(FIELDS, next(csv.reader([match.group(2)]))))
            row["reason"] = match.group(1)
            retired.append(row)
    return active, retired


def write_table(rows, comment_lines):
    """Write the comment lines (title and retired rows) ahead of the rows."""
    with TABLE.open("w", newline="") as out:
        for line in comment_lines or [TITLE]:
            out.write(line + "\n")
        writer = csv.DictWriter(out, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def quota(unit):
    """Alternate two control lines and one data line between units, for 15 of each."""
    if unit in QUOTAS:
        return dict(QUOTAS[unit])
    control = 2 if UNITS.index(unit) % 2 == 0 else 1
    return {"control": control, "data": PER_UNIT - control}


def added_lines(path, since):
    """Return the line numbers of a file that were added or changed after a revision."""
    result = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT, capture_output=True,
                            text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def draw(args):
    active, retired = read_table()
    comment_lines = [line for line in TABLE.read_text().splitlines() if line.startswith("#")] if TABLE.exists() else []
    taken = {(row["file"], row["old"]) for row in active + retired}
    next_id = 1 + max([int(row["id"][1:]) for row in active + retired] or [0])
    added = []
    for unit in UNITS:
        if not rtl_files(unit):
            print(f"draw: {unit}: no RTL yet, no rows drawn")
            continue
        have = [row for row in active if row["unit"] == unit]
        candidates = list(candidate_lines(unit))
        stream = f"{unit}-{{}}"

        # Draw a further share from the lines added since a revision, on top of the rows there are
        if args.since:
            fresh = {file: added_lines(file, args.since) for file in {entry[0] for entry in candidates}}
            candidates = [entry for entry in candidates if entry[1] in fresh[entry[0]]]
            have = []
            stream = f"{unit}-{{}}-since-{args.since}"
        # A unit whose added lines of one kind run short takes the rest from the other kind
        shares = list(quota(unit).items())
        if args.since:
            shares += [(kind, 0) for kind, _ in shares]
        carry = 0
        for kind, wanted in shares:
            missing = wanted + carry - sum(1 for row in have if row["kind"] == kind)
            carry = 0
            if missing <= 0:
                continue
            pool = [f"{file}:{number}" for file, number, line_kind in candidates if line_kind == kind]
            print(f"draw: {unit} {kind}: {len(pool)} lines, {missing} to draw")
            for entry in shuffled(pool, stream.format(kind)):
                if missing == 0:
                    break
                file, number = entry.rsplit(":", 1)
                line = (ROOT / file).read_text().splitlines()[int(number) - 1]
                if (file, line.strip()) in taken:
                    continue
                fault = mutate(line)
                if fault is None:
                    print(f"draw: {entry}: no operator applies, drawing again")
                    continue
                operator, new_line = fault
                row = {"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number, "kind": kind,
                       "operator": operator, "old": line.strip(), "new": new_line.strip(),
                       "test": UNIT_TESTS[unit], "waiver": ""}
                next_id += 1
                missing -= 1
                taken.add((file, line.strip()))
                added.append(row)
                print(f"draw: {row['id']} {entry} {operator}")
            if missing and args.since:
                print(f"draw: {unit} {kind}: {missing} lines short, taken from the other kind")
                carry = missing
            elif missing:
                print(f"draw: {unit} {kind}: {missing} lines short, pool exhausted")
                return 1
        if carry:
            print(f"draw: {unit}: {carry} rows short, every added line with an operator is drawn")
    if not args.dry_run:
        write_table(active + added, comment_lines)
    print(f"draw: {len(added)} rows added, {len(active) + len(added)} in the table")
    return 0


# Run the mutants

def copy_tree(destination):
    """Copy the files git tracks or would track into a fresh folder."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    listing = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                             cwd=ROOT, capture_output=True, check=True).stdout.decode().split("\0")
    for name in filter(None, listing):
        source = ROOT / name
        if not source.is_file():
            continue
        target = destination / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(source, target)


def same_text(line, old):
    """Compare a line with a row's old text, ignoring the spacing that the formatter realigns."""
    return line.split() == old.split()


def locate(row, lines):
    """Find the row's old text, at its own line number or, if the file moved it, uniquely elsewhere."""
    number = int(row["line"])
    if 0 < number <= len(lines) and same_text(lines[number - 1], row["old"]):
        return number, ""
    matches = [index + 1 for index, line in enumerate(lines) if same_text(line, row["old"])]
    if len(matches) == 1:
        return matches[0], f"old text moved from line {number} to {matches[0]}"
    if matches:
        return None, f"old text not at line {number} and found {len(matches)} times"
    return None, "old text is gone"


def apply_mutant(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number, note = locate(row, lines)
    if number is None:
        return False, note
    old = lines[number - 1]
    indent = old[: len(old) - len(old.lstrip())]
    ending = old[len(old.rstrip("\r\n")):]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True, note


def cores():
    return len(os.sched_getaffinity(0))


def run_name(test):
    """File name of a test's copy and log, with a hash because the readable part alone can collide."""
    readable = re.sub(r"[^\w.-]", "_", test)
    return f"{readable}-{hashlib.sha256(test.encode()).hexdigest()[:8]}"


def run_test(tree, test, log, timeout, build_jobs):
    """Run one pytest node in a tree; return (outcome, seconds)."""
    marker = tree / f"build-failed-{run_name(test)}"
    marker.unlink(missing_ok=True)
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([str(tree / "dv"), str(tree)])
    env["UKV_BUILD_JOBS"] = str(build_jobs)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    command = [sys.executable, str(Path(__file__).resolve()), "pytest", str(tree), test, str(marker)]
    started = time.time()
    with log.open("w") as out:
        process = subprocess.Popen(command, cwd=tree, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.time() - started
    elapsed = time.time() - started
    if marker.exists():
        return "build-error", elapsed
    if code == 0:
        return "passed", elapsed
    if code == 1:
        return "failed", elapsed
    return "error", elapsed


def source_files():
    """List the RTL of the engine and the RAM macro models in compile order, as the formal proofs read them."""
    files = []

    def expand(listing):
        for entry in (ROOT / listing).read_text().split():
            if entry.startswith("-f"):
                continue
            if entry.endswith(".f"):
                expand(entry)
            elif entry.endswith(".sv") and entry not in files:
                files.append(entry)

    expand("rtl/ukv_models.f")
    for entry in (ROOT / "rtl/ukv.f").read_text().split():
        if entry.endswith(".f"):
            expand(entry)
        elif entry.endswith(".sv") and entry not in files:
            files.append(entry)
    files.remove("rtl/ukv_pkg.sv")
    return ["rtl/ukv_pkg.sv"] + files


PROOFS = ("eqy:", "eqy-ports:")


def is_proof(test):
    return test.startswith(PROOFS)


def parse_proof(test):
    """Split a proof row's test column, eqy:<module>[:NAME=value,...] or eqy-ports:..., into the module and its
    overrides."""
    fields = test.split(":")
    module = fields[1]
    overrides = [item for item in ",".join(fields[2:]).split(",") if item]
    return module, overrides


def front_end(module, overrides, files):
    """Read one side of the proof with slang, flattened, with memories as flops and dead logic removed."""
    parameters = " ".join(f"-G {item}" for item in overrides)
    # Turn interface ports into plain ports, so that the module itself is the top
    # Keep only the bits that reach an output; opt_clean keeps a dead loop, such as a memory column written from itself
    # Tie the bits left undriven by the deletion to zero, because eqy would give each side its own free value
    # Start every flop of both sides at zero, because eqy otherwise gives the two sides unrelated first states
    return (f"read_slang --allow-toplevel-iface-ports --top {module} {parameters} {' '.join(files)}\n"
            f"prep -flatten -top {module}\n"
            "memory_map\n"
            "opt -full\n"
            "simplemap\n"
            "delete o:* %ci* i:* %u %n\n"
            "setundef -undriven -zero\n"
            "opt_clean -purge\n"
            "opt -full -purge\n"
            "zinit -all\n")


def run_proof(row, tree, log, timeout):
    """Prove the mutated module equivalent to the original with eqy; return (outcome, seconds)."""
    module, overrides = parse_proof(row["test"])
    work = tree / "build" / "eqy"
    gold = work / "gold"
    (gold / row["file"]).parent.mkdir(parents=True, exist_ok=True)
    shutil.copy2(ROOT / row["file"], gold / row["file"])
    files = source_files()
    gold_files = [str(gold / name) if name == row["file"] else str(tree / name) for name in files]
    gate_files = [str(tree / name) for name in files]

    # Match only the ports for eqy-ports, so that each side keeps its own registers. PDR then finds the
    # invariant that a fault in a reset value needs, which the induction over matched registers cannot.
    gold_script = front_end(module, overrides, gold_files)
    gate_script = front_end(module, overrides, gate_files)
    strategy = "depth 2\nxprop off\nengine smtbmc yices\n"
    if row["test"].startswith("eqy-ports:"):
        gold_script += "rename -hide w:* i:* o:* %u %d\n"
        gate_script += "rename -hide w:* i:* o:* %u %d\n"
        strategy = "xprop off\nengine abc pdr\n"

    # Group every matched net into one partition, because a partition per memory bit takes hours
    config = work / f"{row['id']}.eqy"
    config.write_text(f"[gold]\n{gold_script}\n[gate]\n{gate_script}\n"
                      "[collect *]\ngroup *\n\n"
                      f"[strategy sby]\nuse sby\n{strategy}")
    started = time.time()
    with log.open("w") as out:
        try:
            process = subprocess.Popen(["eqy", "-f", config.name], cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except FileNotFoundError:
            out.write("eqy is not installed\n")
            return "error", time.time() - started
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.time() - started
    elapsed = time.time() - started
    text = log.read_text(errors="replace")
    proved = (code == 0 and (work / row["id"] / "PASS").exists()
              and "Successfully proved designs equivalent" in text)
    if proved:
        return "proved", elapsed
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    if done:
        return f"eqy {done[-1]}", elapsed
    return "error", elapsed


def first_failure(log):
    """Return the first assertion, error or failed test named in a log."""
    for line in log.read_text(errors="replace").splitlines():
        match = re.search(r"(Assertion failed.*|%Error: [^/].*|\S+ failed$|FAILED \S+)", line)
        if match:
            return match.group(1).strip()[:90]
    return "see log"


def pytest_in_tree(args):
    """Run pytest inside a copy, marking the copy when a simulator build fails."""
    tree = Path(args.tree).resolve()
    marker = Path(args.marker)
    os.chdir(tree)
    sys.path[:0] = [str(tree / "dv"), str(tree)]
    from cocotb_tools import runner

    build = runner.Verilator.build

    # Mark a failed build, because a mutant that does not build is no kill
    def guarded_build(self, *build_args, **build_kwargs):
        try:
            return build(self, *build_args, **build_kwargs)
        except BaseException as error:
            marker.write_text(f"{error}\n")
            raise

    runner.Verilator.build = guarded_build
    import pytest

    return int(pytest.main(["-p", "no:cacheprovider", "-q", "-x", "-rxXf", args.test]))


def known_survivors():
    """Row IDs that the README's known issues list as surviving, which are reported but do not fail."""
    text = (ROOT / "README.rst").read_text()
    section = text.split("\nKnown issues\n", 1)[-1] if "\nKnown issues\n" in text else ""
    known = set()
    for bullet in re.split(r"\n(?=\* )", section):
        if bullet.startswith("* Mutant rows"):
            known.update(re.findall(r"``(M\d+)``", bullet))
    return known


PRINT_LOCK = threading.Lock()


def say(text):
    """Print a line in one piece, because the rows print from several threads."""
    with PRINT_LOCK:
        print(text, flush=True)


def test_file(test):
    return test.split("::", 1)[0]


def case_name(test):
    """Name of the case that a test node runs, or None for a whole test file."""
    if "::" not in test:
        return None
    node = test.split("::", 1)[1]
    match = re.search(r"\[(.*)\]$", node)
    return match.group(1) if match else node


def overlap(first, second):
    """Tell whether two tests of one file may write the same results files in a shared copy."""
    if first == second or "::" not in first or "::" not in second:
        return True
    for outer, inner in ((first, second), (second, first)):
        if inner.startswith((outer + "::", outer + "[")):
            return True
    return case_name(first) == case_name(second)


class Task:
    def __init__(self, action, ready=None, weight=None, started=None, finished=None):
        self.action = action
        self.ready = ready or (lambda: True)
        self.weight = weight or (lambda: 0)
        self.started = started or (lambda: None)
        self.finished = finished or (lambda: None)


def make_ancestor():
    """Return the nearest make process above this one and its child on the way down to here, or None."""
    pid = os.getpid()
    while pid > 1:
        try:
            parent = int(Path(f"/proc/{pid}/stat").read_text().rsplit(")", 1)[1].split()[1])
            name = Path(f"/proc/{parent}/comm").read_text().strip()
        except (OSError, IndexError, ValueError):
            return None, None
        if name in ("make", "gmake"):
            return parent, pid
        pid = parent
    return None, None


class IdleCores:
    """Tell whether this process's cores have a whole core to spare, from the idle time in /proc/stat.

    The first task waits until the last half minute shows a spare core as well as the last few seconds, so
    that a run started beside other jobs does not start while they start up and build. Later tasks need only
    the last few seconds. Once the other jobs of the make that started this run have ended, every task may
    start, so that the load of other users of the machine cannot hold the run back.
    """

    def __init__(self, window=30.0, recent=5.0):
        self.window = window
        self.recent = recent
        self.cores = sorted(os.sched_getaffinity(0))
        self.samples = [self.sample()]
        self.opened = False
        self.make, self.branch = make_ancestor()

    def sample(self):
        idle = total = 0
        names = {f"cpu{core}" for core in self.cores}
        with open("/proc/stat") as stat:
            for line in stat:
                fields = line.split()
                if fields and fields[0] in names:
                    ticks = [int(value) for value in fields[1:]]
                    idle += ticks[3] + ticks[4]
                    total += sum(ticks[:8])
        return time.monotonic(), idle, total

    def spare(self, since):
        now = self.samples[-1]
        older = [sample for sample in self.samples if now[0] - sample[0] >= since]
        if not older:
            return 0.0
        then = older[-1]
        return len(self.cores) * (now[1] - then[1]) / max(1, now[2] - then[2])

    def others_running(self):
        """Tell whether the make that started this run still runs other jobs."""
        if self.make is None:
            return False
        children = set()
        try:
            for task in Path(f"/proc/{self.make}/task").iterdir():
                children.update(int(pid) for pid in (task / "children").read_text().split())
        except OSError:
            return False
        return bool(children - {self.branch})

    def __call__(self):
        if not self.others_running():
            return True
        self.samples.append(self.sample())
        self.samples = [sample for sample in self.samples if self.samples[-1][0] - sample[0] <= 2 * self.window]
        if self.spare(self.recent) < 1.0 or (not self.opened and self.spare(self.window) < 1.0):
            return False
        self.opened = True
        return True


class Schedule:
    """Run tasks on a fixed number of threads, taking the heaviest task whose condition holds.

    With a gate, a task starts only while the gate allows it, and the gate is asked again every few seconds.
    """

    def __init__(self, jobs, gate=None, poll=5.0):
        self.jobs = jobs
        self.queue = []
        self.running = 0
        self.condition = threading.Condition()
        self.error = None
        self.gate = gate
        self.poll = poll
        self.opened = 0.0

    def add(self, task):
        self.queue.append(task)

    def next_task(self):
        with self.condition:
            while self.error is None and self.queue:
                ready = [task for task in self.queue if task.ready()]
                if ready and not self.gate_open():
                    self.condition.wait(self.poll)
                    continue
                if ready:
                    task = max(ready, key=lambda task: task.weight())
                    self.queue.remove(task)
                    self.running += 1
                    task.started()
                    return task
                if not self.running:
                    self.error = RuntimeError(f"{len(self.queue)} tasks wait on tasks that never finish")
                    self.condition.notify_all()
                    break
                self.condition.wait()
            return None

    def gate_open(self):
        """Ask the gate at most once per poll, so that a started task shows in the load before the next."""
        if self.gate is None:
            return True
        if time.monotonic() - self.opened < self.poll:
            return False
        if self.gate():
            self.opened = time.monotonic()
            return True
        return False

    def work(self):
        while True:
            task = self.next_task()
            if task is None:
                return
            try:
                task.action()
            except BaseException as error:
                with self.condition:
                    self.error = self.error or error
                    self.condition.notify_all()
                return
            with self.condition:
                self.running -= 1
                task.finished()
                self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if self.error is not None:
            raise self.error


def run(args):
    active, _ = read_table(Path(args.table).resolve())
    if not active:
        print("mutants: the table has no rows")
        return 1
    units = set(args.units.split())
    only = args.only.replace(",", " ").split()
    unknown = sorted(set(only) - {row["id"] for row in active})
    if unknown:
        print(f"mutants: no active row {', '.join(unknown)} in the table")
        return 1
    selected = [row for row in active if not only or row["id"] in only]
    to_run = [row for row in selected if row["unit"] in units]
    if not to_run:
        print("mutants: no row selected to run")
        return 1
    for row in selected:
        if row["unit"] not in units:
            print(f"mutants: {row['id']} {row['unit']}: not run, unit not in the mutant run list")

    # Run each catching test once without a mutant; a proof row needs no baseline
    tests = sorted({row["test"] for row in to_run if not is_proof(row["test"])})
    (BUILD / "logs").mkdir(parents=True, exist_ok=True)
    build_jobs = max(1, 2 * cores() // args.jobs)
    say(f"mutants: {len(to_run)} rows, {args.jobs} at a time, {build_jobs} C++ jobs per build")
    gate = None
    if args.beside:
        gate = IdleCores()
        say("mutants: running beside other jobs, so each task starts only when a core is idle")
    schedule = Schedule(args.jobs, gate=gate)

    # Share one copy and its simulator builds between the baselines of a test file
    #
    # The first test of a file builds the models in the copy alone. The others then find them up to date
    # and run side by side, except that two tests of which one contains the other, or that run a case of
    # the same name, never run at once, because the runners delete and read their results files by case.
    groups = {}
    for test in tests:
        groups.setdefault(test_file(test), []).append(test)
    if tests:
        copies = "1 copy" if len(groups) == 1 else f"{len(groups)} copies"
        say(f"mutants: baselines of {len(tests)} tests in {copies}, one per test file, under "
            f"{(BUILD / 'base').relative_to(ROOT)}")
        shutil.rmtree(BUILD / "base", ignore_errors=True)
    baseline = {}

    def add_baselines(file, members):
        # Put a whole test file first, since it runs alone in the copy and takes longest
        members = sorted(members, key=lambda test: ("::" in test, test))
        first = members[0]
        group = {"tree": BUILD / "base" / run_name(file), "built": False, "running": set(),
                 "left": len(members), "passed": True}

        def base(test):
            tree = group["tree"]
            if test == first:
                copy_tree(tree)
            say(f"mutants: baseline {test} running in {tree.relative_to(ROOT)}")
            outcome, seconds = run_test(tree, test, BUILD / "logs" / f"base-{run_name(test)}.log", args.timeout,
                                        build_jobs)
            say(f"mutants: baseline {test}: {outcome} in {seconds:.0f} s")
            with schedule.condition:
                baseline[test] = outcome, seconds
                group["left"] -= 1
                group["passed"] = group["passed"] and outcome == "passed"
                remove = not group["left"] and group["passed"] and not args.keep
            if remove:
                shutil.rmtree(tree, ignore_errors=True)

        def ready(test):
            if test == first:
                return True
            return group["built"] and not any(overlap(test, other) for other in group["running"])

        def finished(test):
            group["running"].discard(test)
            group["built"] = True

        # Take the first tests ahead of the rest, and the files with most tests first
        for test in members:
            weight = 3 * 10**9 if test == first else 2 * 10**9
            schedule.add(Task(lambda test=test: base(test), ready=lambda test=test: ready(test),
                              weight=lambda weight=weight: weight + len(members),
                              started=lambda test=test: group["running"].add(test),
                              finished=lambda test=test: finished(test)))
        return first

    first_tests = {add_baselines(file, members) for file, members in groups.items()}

    # Estimate a row's time from its baseline, adding the build that a later test of its file did not need
    def estimate(row):
        if is_proof(row["test"]):
            return 10**9
        seconds = baseline[row["test"]][1]
        if row["test"] not in first_tests:
            first = next(test for test in first_tests if test_file(test) == test_file(row["test"]))
            seconds += baseline[first][1]
        return seconds

    results = {}

    def one(row):
        tree = BUILD / row["id"]
        log = BUILD / "logs" / f"{row['id']}.log"
        if is_proof(row["test"]):
            return prove(row, tree, log)
        outcome = baseline[row["test"]][0]
        if outcome != "passed":
            return row, "not-run", f"test does not pass without the mutant ({outcome})"
        copy_tree(tree)
        applied, note = apply_mutant(row, tree)
        if not applied:
            return row, "line-gone", note
        say(f"mutants: {row['id']} {row['file']}:{row['line']} running {row['test']}")
        outcome, seconds = run_test(tree, row["test"], log, args.timeout, build_jobs)
        verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
        detail = f"{seconds:.0f} s" + (f", {note}" if note else "")
        if outcome == "failed":
            detail += f", {first_failure(log)}"
        if outcome in ("failed", "passed") and not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
        say(f"mutants: {row['id']} {verdict} ({detail})")
        return row, verdict, detail

    def prove(row, tree, log):
        copy_tree(tree)
        applied, note = apply_mutant(row, tree)
        if not applied:
            return row, "line-gone", note
        say(f"mutants: {row['id']} {row['file']}:{row['line']} proving {row['test']}")
        try:
            parse_proof(row["test"])
        except IndexError:
            return row, "error", f"no module in {row['test']}"
        outcome, seconds = run_proof(row, tree, log, args.timeout)
        verdict = "equivalent" if outcome == "proved" else "survived"
        detail = f"{seconds:.0f} s" + (f", {note}" if note else "")
        if outcome != "proved":
            detail += f", not proved: {outcome}, see {log.relative_to(ROOT)}"
        if not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
        say(f"mutants: {row['id']} {verdict} ({detail})")
        return row, verdict, detail

    def record(row):
        outcome = one(row)
        with schedule.condition:
            results[row["id"]] = outcome

    # Start each row once its baseline is done, the longest first, so that rows overlap the last baselines
    if not args.baselines_only:
        for row in to_run:
            schedule.add(Task(lambda row=row: record(row),
                              ready=lambda row=row: is_proof(row["test"]) or row["test"] in baseline,
                              weight=lambda row=row: estimate(row)))
    schedule.run()

    # Report the baselines alone when asked, failing on any that did not pass
    if args.baselines_only:
        failed = sorted(test for test, (outcome, _) in baseline.items() if outcome != "passed")
        say(f"mutants: {len(baseline) - len(failed)} of {len(baseline)} baselines passed")
        for test in failed:
            say(f"mutants: baseline {test} {baseline[test][0]}, see "
                f"{(BUILD / 'logs' / ('base-' + run_name(test) + '.log')).relative_to(ROOT)}")
        return 1 if failed or len(baseline) != len(tests) or not baseline else 0
    results = [results[row["id"]] for row in to_run]

    print()
    print(f"{'id':4} {'unit':5} {'kind':8} {'result':12} {'location':34} detail")
    known = known_survivors()
    bad = 0
    for row, verdict, detail in results:
        waived = verdict == "survived" and row["waiver"]
        listed = verdict == "survived" and row["id"] in known
        if verdict not in ("killed", "equivalent") and not waived and not listed:
            bad += 1
        shown = "waived" if waived else "known issue" if listed else verdict
        print(f"{row['id']:4} {row['unit']:5} {row['kind']:8} {shown:12} {row['file'] + ':' + row['line']:34} {detail}")
    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{value} {key}" for key, value in sorted(counts.items()))
    print(f"mutants: {len(results)} run of {len(selected)} rows: {summary or 'none'}")
    waivers = sum(1 for row in active if row["waiver"])
    if waivers > 2:
        print(f"mutants: {waivers} rows carry a waiver, at most two are allowed")
        bad += 1
    return 1 if bad else 0


def check(args):
    """Confirm every row still applies to the tree, without running anything."""
    active, _ = read_table()
    bad = 0
    for row in active:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
        number, note = locate(row, lines)
        state = "ok" if number is not None else "gone"
        bad += number is None
        print(f"{row['id']} {row['file']}:{row['line']} {state}{', ' + note if note else ''}")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for units that have fewer than their share")
    draw_parser.add_argument("--dry-run", action="store_true")
    draw_parser.add_argument("--since", default="", help="draw a further share from lines added after this revision")
    run_parser = commands.add_parser("run", help="apply each mutant to a copy and run its test")
    run_parser.add_argument("--units", default=" ".join(UNITS))
    run_parser.add_argument("--only", default="", help="row ids to run, separated by spaces or commas")
    run_parser.add_argument("--jobs", type=int, default=cores(), help="rows run at the same time")
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--beside", action="store_true",
                            help="start each task only when a core is idle, to run beside other jobs")
    run_parser.add_argument("--keep", action="store_true",
                            help="keep the copies of killed and survived rows and of passed baselines")
    run_parser.add_argument("--baselines-only", action="store_true",
                            help="run only the tests of the selected rows without a mutant, and report them")
    run_parser.add_argument("--table", default=str(TABLE), help="mutant table to run")
    commands.add_parser("check", help="confirm each row's old text is still in place")
    pytest_parser = commands.add_parser("pytest", help="run one test inside a copy (used by run)")
    pytest_parser.add_argument("tree")
    pytest_parser.add_argument("test")
    pytest_parser.add_argument("marker", help="file written when a simulator build fails")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check, "pytest": pytest_in_tree}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
