"""Coverage exclusions anchored on statement text"""

import re
from dataclasses import dataclass
from pathlib import Path

from mutants import same_text, strip_comments

FIELDS = ("file", "within", "at", "reason")
OPENERS = {"begin", "case", "casez", "casex", "function", "task", "fork", "generate"}
CLOSERS = {"end", "endcase", "endfunction", "endtask", "join", "join_any", "join_none", "endgenerate"}
BLOCK_WORD = re.compile(r"\b(" + "|".join(sorted(OPENERS | CLOSERS)) + r")\b")
END_LABEL = re.compile(r"^\s*:\s*\w+")


class ExclusionError(Exception):
    pass


@dataclass(frozen=True)
class Exclusion:
    number: int
    file: str
    within: tuple
    at: tuple
    reason: str
    first: int = 0
    last: int = 0

    def place(self):
        return f"{self.file}:{self.first}-{self.last}" if self.first else self.file

    def anchor(self):
        return " / ".join(self.within + self.at)


def parse(text, name="exclusions"):
    """Read the entries, each a 'file:' line followed by its 'within:', 'at:' and 'reason:' lines."""
    entries = []
    fields = None
    last_key = None

    def finish():
        if fields is None:
            return
        where = f"{name}:{fields['number']}"
        if not fields["at"]:
            raise ExclusionError(f"{where}: entry has no 'at:' line")
        if not fields["reason"]:
            raise ExclusionError(f"{where}: entry has no reason")
        entries.append(Exclusion(fields["number"], fields["file"], tuple(fields["within"]), tuple(fields["at"]),
                                 " ".join(fields["reason"])))

    for number, line in enumerate(text.splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            last_key = None if not line.strip() else last_key
            continue

        # Continue a long reason on indented lines
        if line[0].isspace():
            if last_key != "reason":
                raise ExclusionError(f"{name}:{number}: indented line outside a reason")
            fields["reason"].append(line.strip())
            continue

        key, colon, value = line.partition(":")
        value = value.strip()
        if not colon or key not in FIELDS or not value:
            raise ExclusionError(f"{name}:{number}: expected 'file:', 'within:', 'at:' or 'reason:' with text")
        if key == "file":
            finish()
            fields = {"number": number, "file": value, "within": [], "at": [], "reason": []}
        elif fields is None:
            raise ExclusionError(f"{name}:{number}: '{key}:' before the entry's 'file:' line")
        elif key == "within" and fields["at"]:
            raise ExclusionError(f"{name}:{number}: 'within:' after 'at:'")
        elif key == "reason" and fields["reason"]:
            raise ExclusionError(f"{name}:{number}: second reason in one entry")
        elif key == "at" and fields["reason"]:
            raise ExclusionError(f"{name}:{number}: 'at:' after the reason")
        if key != "file":
            fields[key].append(value)
        last_key = key
    finish()
    return entries


def find(code, anchor, first, last):
    """Return every line in first..last (1-based) where the anchor's lines start, blank lines skipped."""
    lines = [index for index in range(first - 1, last) if code[index].strip()]
    starts = []
    for position in range(len(lines) - len(anchor) + 1):
        if all(same_text(code[lines[position + step]], text) for step, text in enumerate(anchor)):
            starts.append(lines[position] + 1)
    return starts


def extent(code, start, limit):
    """Return the last line of the statement that starts at line start, ending no later than limit.

    A statement with a block ends where its block closes; one without ends at its first semicolon.
    When code follows the closing word on its line (an 'end else' line), that line is left out,
    because its points belong to the next branch.
    """
    depth = 0
    opened = False
    for index in range(start - 1, limit):
        line = code[index]
        for match in BLOCK_WORD.finditer(line):
            if match.group(1) in OPENERS:
                depth += 1
                opened = True
                continue
            depth -= 1
            if depth < 0:
                raise ExclusionError(f"line {index + 1} closes a block that the statement did not open")
            if opened and depth == 0:
                rest = END_LABEL.sub("", line[match.end():], count=1)
                return index if rest.strip() and index + 1 > start else index + 1
        if not opened and ";" in line:
            return index + 1
    raise ExclusionError(f"the statement at line {start} does not end by line {limit}")


def resolve(entry, sources):
    """Place an entry on the lines of its statement in the sources, or raise ExclusionError."""
    path = Path(sources) / entry.file
    if not path.is_file():
        raise ExclusionError(f"{entry.file} does not exist")
    code = strip_comments(path.read_text().splitlines())
    first, last = 1, len(code)

    # Narrow the search to each enclosing statement in turn
    for text in entry.within + (None,):
        anchor = (text,) if text is not None else entry.at
        starts = find(code, anchor, first, last)
        shown = " / ".join(anchor)
        if not starts:
            raise ExclusionError(f"'{shown}' matches no line of {entry.file}:{first}-{last}")
        if len(starts) > 1:
            places = ", ".join(str(start) for start in starts)
            raise ExclusionError(f"'{shown}' matches {len(starts)} places of {entry.file} (lines {places}), "
                                 f"where it must be unique")
        first, last = starts[0], extent(code, starts[0], last)
    return Exclusion(entry.number, entry.file, entry.within, entry.at, entry.reason, first, last)


def resolve_all(entries, sources, name="exclusions"):
    """Return the placed entries and one message per entry that could not be placed."""
    placed = []
    errors = []
    for entry in entries:
        try:
            placed.append(resolve(entry, sources))
        except ExclusionError as error:
            errors.append(f"{name}:{entry.number}: {error}")
    return placed, errors


def load(path, sources):
    """Read and place every entry of an exclusion file; a missing file is an error."""
    path = Path(path)
    if not path.is_file():
        raise ExclusionError(f"{path.name} is missing")
    return resolve_all(parse(path.read_text(), path.name), sources, path.name)
