"""Transaction model of the object cache."""

import random
from dataclasses import dataclass, field

ENTRIES = 128
INDEX_MASK = ENTRIES - 1
ENTRY_LINES = 4
TABLES = 8
FLUSH_GEN_MASK = (1 << 16) - 1
MASK32 = (1 << 32) - 1
FOREVER = 1 << 62

# The unit may show a change of its entries or of cfg one cycle early or late to a lookup, and
# commits a fill within COMMIT_SLACK cycles of its counter event
EDGE_SLACK = 1
COMMIT_SLACK = 2

# A copy that has not answered this many cycles after its request is taken as lost
COPY_LIMIT = 4000
FILL_EVENT_LIMIT = 24


def index_of(hash_value):
    return hash_value & INDEX_MASK


def quadrant(stamp):
    return (stamp >> 30) & 3


def fill_line_count(value_len):
    """Lines from line 0 to the value's last line, for a value after the 40-byte header."""
    return (40 + value_len - 1) // 64 + 1


@dataclass(frozen=True)
class Snapshot:
    """One committed fill of an entry."""

    serial: int
    table: int
    hash: int
    line_addr: int
    slot_lines: int
    stamp: int
    lines: tuple

    def matches(self, table, hash_value):
        return self.table == table and self.hash == hash_value

    def describe(self):
        return (f"fill #{self.serial} table {self.table} hash {self.hash:#010x} line_addr {self.line_addr:#x} "
                f"slot {self.slot_lines} lines {len(self.lines)} stamp {self.stamp:#010x}")


@dataclass
class Transition:
    """A change of an entry: a new set of states, or a clear of the states that match, or either."""

    early: int
    late: int
    states: tuple = None
    clear: object = None
    maybe: bool = False
    note: str = ""

    def apply(self, current):
        if self.clear is not None:
            return tuple(dict.fromkeys(None if state is not None and self.clear(state) else state
                                       for state in current))
        if self.maybe:
            return tuple(dict.fromkeys(current + (None,)))
        return self.states


class Timeline:
    """States of one entry over time, each change visible between its early and late cycle.

    Changes are kept in order of their early cycle. A commit learnt late is placed before the flushes
    and expiries that followed its last line, and those then clear it as they would have."""

    def __init__(self):
        self.changes = [Transition(-FOREVER, -FOREVER, (None,), note="start")]

    def add(self, early, late, states=None, note="", clear=None, maybe=False):
        change = Transition(early, max(early, late), None if states is None else tuple(dict.fromkeys(states)),
                            clear, maybe, note)
        position = len(self.changes)
        while position > 1 and self.changes[position - 1].early > early:
            position -= 1
        self.changes.insert(position, change)
        if len(self.changes) > 64:
            base = self.folded()[16]
            del self.changes[1:17]
            self.changes[0] = Transition(-FOREVER, -FOREVER, base, note="start")
        return change

    def folded(self):
        current = ()
        states = []
        for change in self.changes:
            current = change.apply(current)
            states.append(current)
        return states

    def latest(self):
        return self.folded()[-1]

    def possible(self, first, last):
        """Every state the entry may have held at some cycle of [first, last]."""
        found = []
        folded = self.folded()
        for position, change in enumerate(self.changes):
            following = self.changes[position + 1].late if position + 1 < len(self.changes) else FOREVER
            if change.early <= last and following > first:
                found.extend(folded[position])
        return list(dict.fromkeys(found))


class Setting:
    """A cfg field over time."""

    def __init__(self, value):
        self.changes = [(-FOREVER, value)]

    def set(self, cycle, value):
        if value != self.changes[-1][1]:
            self.changes.append((cycle, value))
            if len(self.changes) > 64:
                del self.changes[:16]

    def now(self):
        return self.changes[-1][1]

    def possible(self, first, last):
        values = []
        for position, (cycle, value) in enumerate(self.changes):
            following = self.changes[position + 1][0] if position + 1 < len(self.changes) else FOREVER
            if cycle <= last and following > first:
                values.append(value)
        return values

    def changed_within(self, first, last):
        return any(first <= cycle <= last for cycle, _ in self.changes[1:])


@dataclass
class Copy:
    ctx: int
    table: int
    hash: int
    cycle: int
    lines: dict = field(default_factory=dict)
    first_region: int = None
    last_region: int = None
    outcome: str = "open"


@dataclass
class Fill:
    serial: int
    table: int
    hash: int
    line_addr: int
    slot_lines: int
    stamp: int
    flush_gen: int
    lines: list = field(default_factory=list)
    first: int = None
    last: int = None
    pin_possible: bool = False
    unstarted_possible: bool = False
    clearing: Transition = None
    outcome: str = "open"


class ModelError(AssertionError):
    pass


class CacheModel:
    """Checks every output of ukv_cache, cycle by cycle, against the entries it should hold."""

    def __init__(self, log=None):
        self.log = log
        self.timelines = [Timeline() for _ in range(ENTRIES)]
        self.enable = [Setting(0) for _ in range(TABLES)]
        self.flush_gen = [Setting(0) for _ in range(TABLES)]
        self.lifetime = Setting(MASK32)
        self.flushes = [[] for _ in range(TABLES)]
        self.stamps = []
        self.cycle = None
        self.last_quadrant = None
        self.copies = {}
        self.recent_copies = []
        self.finished = {}
        self.fill = None
        self.fills = []
        self.fill_serial = 0
        self.hint_due = None
        self.region_held = None
        self.val_held = None
        self.val_first = None
        self.in_reset = True
        self.reset_end = None
        self.counts = {"hints": 0, "misses": 0, "copies": 0, "copied": 0, "refused": 0, "region_writes": 0,
                       "fills": 0, "fill_drops": 0, "fills_started": 0}
        self.fill_results = []

    # Errors

    def fail(self, text):
        raise ModelError(f"cycle {self.cycle}: {text}")

    def check(self, condition, text):
        if not condition:
            self.fail(text)

    # Stamp

    def stamp_at(self, cycle):
        for start, value in reversed(self.stamps):
            if start <= cycle:
                return (value + cycle - start) & MASK32
        return self.stamps[0][1] if self.stamps else 0

    def note_stamp(self, cycle, value):
        if not self.stamps or self.stamp_at(cycle) != value:
            self.stamps.append((cycle, value))
            if len(self.stamps) > 64:
                del self.stamps[:16]

    # Reset

    def reset(self, cycle):
        """rst_n low in this cycle: every entry, pin, queued copy and fill goes."""
        for timeline in self.timelines:
            if timeline.latest() != (None,):
                timeline.add(cycle, cycle + 1, (None,), "reset")
        self.fills = []
        self.copies = {}
        self.recent_copies = []
        self.fill = None
        self.fills = []
        self.hint_due = None
        self.region_held = None
        self.val_held = None
        self.val_first = None
        self.in_reset = True

    # One cycle of observation

    def step(self, cycle, obs):
        """obs holds this cycle's inputs as driven and outputs as sampled."""
        self.cycle = cycle
        if not obs["rst_n"]:
            # The reset is synchronous, so outputs fall from the second cycle of reset
            if self.in_reset:
                for name in ("hint_valid", "region_valid", "val_valid", "stat_fills", "stat_fill_drops"):
                    self.check(not obs[name], f"{name} set during reset")
            self.reset(cycle)
            return
        if self.in_reset:
            self.in_reset = False
            self.reset_end = cycle
            for name in ("hint_valid", "region_valid", "val_valid"):
                self.check(not obs[name], f"{name} set in the first cycle after reset")
        self.check(not obs["stat_other"], "the cache raised an event other than its two fill counters")

        self.note_stamp(cycle, obs["stamp"])
        self.track_settings(cycle, obs)
        self.track_expiry(cycle, obs["stamp"])
        self.check_hint(cycle, obs)
        if obs["admit_valid"] and not obs["admit_drop"]:
            self.hint_due = (cycle, obs["admit_ctx"], obs["admit_table"], obs["admit_hash"])
        self.take_copy(cycle, obs)
        self.take_region(cycle, obs)
        self.take_val(cycle, obs)
        self.take_fill(cycle, obs)
        self.take_events(cycle, obs)
        self.check_limits(cycle)

    # Settings and flushes

    def track_settings(self, cycle, obs):
        for table in range(TABLES):
            self.enable[table].set(cycle, (obs["cache_enable"] >> table) & 1)
            self.flush_gen[table].set(cycle, obs["flush_gen"][table])
        self.lifetime.set(cycle, obs["lifetime"])
        for table in range(TABLES):
            if (obs["cache_flush"] >> table) & 1:
                self.flush_table(cycle, table)

    def pending(self):
        return {index_of(fill.hash) for fill in self.fills if fill.outcome == "open"}

    def flush_table(self, cycle, table):
        pending = self.pending()
        for index, timeline in enumerate(self.timelines):
            if index in pending or any(state is not None and state.table == table for state in timeline.latest()):
                timeline.add(cycle, cycle + 1, note=f"flush of table {table}",
                             clear=lambda state, table=table: state.table == table)

    def track_expiry(self, cycle, stamp):
        now = quadrant(stamp)
        if now == self.last_quadrant:
            return
        self.last_quadrant = now
        pending = self.pending()

        def expired(state):
            return (quadrant(state.stamp) + 2) % 4 == now
        for index, timeline in enumerate(self.timelines):
            if index in pending or any(state is not None and expired(state) for state in timeline.latest()):
                timeline.add(cycle, cycle + 1, note="expiry", clear=expired)

    def enable_possible(self, table, first, last):
        return self.enable[table].possible(first - EDGE_SLACK, last + EDGE_SLACK)

    # Hints

    def check_hint(self, cycle, obs):
        due = self.hint_due
        self.hint_due = None
        if due is None:
            if obs["hint_valid"]:
                self.fail(f"hint for ctx {obs['hint_ctx']} without an admission the cycle before")
            return
        admitted, ctx, table, hash_value = due
        states = self.timelines[index_of(hash_value)].possible(admitted - EDGE_SLACK, admitted + EDGE_SLACK)
        matching = [state is not None and state.matches(table, hash_value) for state in states]
        enables = self.enable_possible(table, admitted, admitted)
        must = all(matching) and enables == [1]
        may = any(matching) and 1 in enables
        got = bool(obs["hint_valid"])
        if got:
            self.check(obs["hint_ctx"] == ctx, f"hint names ctx {obs['hint_ctx']}, admitted ctx {ctx}")
            self.counts["hints"] += 1
        else:
            self.counts["misses"] += 1
        if got and not may:
            self.fail(f"hint for ctx {ctx} table {table} hash {hash_value:#010x} admitted in cycle {admitted}, "
                      f"but the entry holds {self.describe(states)} and cache_enable was {enables}; "
                      f"{self.history(hash_value)}")
        if must and not got:
            self.fail(f"no hint for ctx {ctx} table {table} hash {hash_value:#010x} admitted in cycle "
                      f"{admitted}, though the entry holds {self.describe(states)}")

    def history(self, hash_value):
        timeline = self.timelines[index_of(hash_value)]
        changes = list(zip(timeline.changes, timeline.folded()))[-6:]
        return "latest changes: " + "; ".join(f"{change.early}..{change.late} {change.note}: "
                                               f"{self.describe(states)}" for change, states in changes)

    @staticmethod
    def describe(states):
        return " or ".join("invalid" if state is None else state.describe() for state in states)

    # Copies

    def take_copy(self, cycle, obs):
        if not obs["copy_valid"]:
            return
        ctx = obs["copy_ctx"]
        self.check(ctx not in self.copies, f"bench sent a second copy for ctx {ctx}")
        copy = Copy(ctx, obs["copy_table"], obs["copy_hash"], cycle)
        self.copies[ctx] = copy
        self.recent_copies.append(copy)
        del self.recent_copies[:-256]
        self.counts["copies"] += 1

    def take_region(self, cycle, obs):
        if self.region_held is not None:
            self.check(obs["region_valid"], "region write withdrawn before it was taken")
            held = (obs["region_ctx"], obs["region_line"], obs["region_data"])
            self.check(held == self.region_held, "region write changed before it was taken")
        self.region_held = None
        if not obs["region_valid"]:
            return
        ctx = obs["region_ctx"]
        copy = self.copies.get(ctx)
        self.check(copy is not None, f"region write for ctx {ctx}, which has no copy open")
        if copy.first_region is None:
            copy.first_region = cycle
        if not obs["region_ready"]:
            self.region_held = (ctx, obs["region_line"], obs["region_data"])
            return
        line = obs["region_line"]
        self.check(line < ENTRY_LINES, f"region write of line {line} for ctx {ctx}")
        self.check(line not in copy.lines, f"region line {line} of ctx {ctx} written twice")
        copy.lines[line] = obs["region_data"]
        copy.last_region = cycle
        self.counts["region_writes"] += 1

    def take_val(self, cycle, obs):
        if self.val_held is not None:
            self.check(obs["val_valid"], "validator message withdrawn before it was taken")
            self.check(self.val_fields(obs) == self.val_held, "validator message changed before it was taken")
        if not obs["val_valid"]:
            self.val_held = None
            self.val_first = None
            return
        fields = self.val_fields(obs)
        if self.val_first is None:
            self.val_first = cycle
        if not obs["val_ready"]:
            self.val_held = fields
            return
        first = self.val_first
        self.val_held = None
        self.val_first = None
        ctx = fields[0]
        copy = self.copies.pop(ctx, None)
        self.check(copy is not None, f"validator message for ctx {ctx}, which has no copy open")
        if fields[1]:
            self.judge_copied(copy, fields, first, cycle)
        else:
            self.judge_refused(copy, cycle)

    @staticmethod
    def val_fields(obs):
        copied = obs["val_copied"]
        if not copied:
            return (obs["val_ctx"], 0)
        return (obs["val_ctx"], 1, obs["val_line_addr"], obs["val_slot_lines"], obs["val_copy_lines"],
                obs["val_stamp"], obs["val_data"])

    def recheck_window(self, copy, cycle):
        last = copy.first_region if copy.first_region is not None else cycle
        return copy.cycle, last

    def judge_refused(self, copy, cycle):
        copy.outcome = "refused"
        self.counts["refused"] += 1
        self.check(not copy.lines, f"ctx {copy.ctx}: copied clear after {len(copy.lines)} region writes")
        first, last = copy.cycle, cycle
        states = self.timelines[index_of(copy.hash)].possible(first - EDGE_SLACK, last + EDGE_SLACK)
        reasons = []
        for state in states:
            if state is None or not state.matches(copy.table, copy.hash):
                reasons.append("entry invalid or of another key")
            elif self.age_may_fail(state, first, last):
                reasons.append("LIFETIME")
        if 0 in self.enable_possible(copy.table, first, last):
            reasons.append("cache bit clear")
        if not reasons:
            self.fail(f"ctx {copy.ctx}: copy of table {copy.table} hash {copy.hash:#010x} (asked in cycle "
                      f"{copy.cycle}) refused, though the entry held {self.describe(states)}")
        copy.reasons = reasons
        self.finished[copy.ctx] = copy

    def ages(self, state, first, last):
        return [(self.stamp_at(cycle) - state.stamp) & MASK32 for cycle in (first, last)]

    def age_may_fail(self, state, first, last):
        return max(self.ages(state, first, last)) >= min(self.lifetime.possible(first, last))

    def age_may_pass(self, state, first, last):
        return min(self.ages(state, first, last)) < max(self.lifetime.possible(first, last))

    def judge_copied(self, copy, fields, first_valid, cycle):
        copy.outcome = "copied"
        self.counts["copied"] += 1
        _, _, line_addr, slot_lines, copy_lines, stamp, data = fields
        lines = [copy.lines.get(line) for line in range(ENTRY_LINES)]
        self.check(sorted(copy.lines) == list(range(copy_lines)),
                   f"ctx {copy.ctx}: region lines {sorted(copy.lines)} written for copy_lines {copy_lines}")
        self.check(copy.last_region is not None and copy.last_region < first_valid,
                   f"ctx {copy.ctx}: validator message offered in cycle {first_valid}, last region write taken "
                   f"in cycle {copy.last_region}")
        first, last = self.recheck_window(copy, cycle)
        states = self.timelines[index_of(copy.hash)].possible(first - EDGE_SLACK, last + EDGE_SLACK)
        for state in states:
            if state is None or not state.matches(copy.table, copy.hash):
                continue
            if (state.line_addr, state.slot_lines, len(state.lines), state.stamp, state.lines[0]) != \
                    (line_addr, slot_lines, copy_lines, stamp, data):
                continue
            if tuple(lines[:copy_lines]) != state.lines:
                continue
            self.check(1 in self.enable_possible(copy.table, first, last),
                       f"ctx {copy.ctx}: copied while table {copy.table}'s cache bit was clear")
            if not self.age_may_pass(state, first, last):
                self.fail(f"ctx {copy.ctx}: copied {state.describe()} at age {self.ages(state, first, last)}, "
                          f"LIFETIME {self.lifetime.possible(first, last)}")
            copy.state = state
            self.finished[copy.ctx] = copy
            return
        bad = [line for line in range(copy_lines) if all(
            state is None or len(state.lines) <= line or state.lines[line] != lines[line] for state in states)]
        self.fail(f"ctx {copy.ctx}: copy of table {copy.table} hash {copy.hash:#010x} (asked in cycle {copy.cycle}) "
                  f"sent line_addr {line_addr:#x} slot {slot_lines} copy_lines {copy_lines} stamp {stamp:#010x}, "
                  f"lines {bad} match no fill, line 0 {'equal' if data == lines[0] else 'differs from'} "
                  f"region line 0; the entry held {self.describe(states)}")

    def copy_reading(self, first, last):
        """A copy may have held the data port in some cycle of [first, last]."""
        for copy in self.recent_copies:
            if copy.outcome == "refused" or copy.cycle > last:
                continue
            if copy.outcome == "open" or (copy.last_region is not None and copy.last_region >= first):
                return True
        return False

    # Fills

    def take_fill(self, cycle, obs):
        if not obs["fill_valid"]:
            self.check(self.fill is None, "bench left a gap inside a fill")
            return
        if obs["fill_first"]:
            self.fill_serial += 1
            fill = Fill(self.fill_serial, obs["fill_table"], obs["fill_hash"], obs["fill_line_addr"],
                        obs["fill_slot_lines"], obs["fill_stamp"], obs["fill_flush_gen"], first=cycle)
            self.fill = fill
            self.fills.append(fill)
            self.counts["fills_started"] += 1
            self.start_fill(fill, cycle)
        fill = self.fill
        self.check(fill is not None and obs["fill_line"] == len(fill.lines), "bench drove a fill out of order")
        fill.lines.append(obs["fill_data"])
        if obs["fill_last"]:
            fill.last = cycle
            self.fill = None

    def start_fill(self, fill, cycle):
        index = index_of(fill.hash)
        timeline = self.timelines[index]
        fill.pin_possible = False
        for copy in self.copies.values():
            if index_of(copy.hash) != index or copy.outcome != "open":
                continue
            states = timeline.possible(copy.cycle - EDGE_SLACK, cycle + EDGE_SLACK)
            if any(state is not None and state.matches(copy.table, copy.hash) for state in states):
                fill.pin_possible = True
        # A table whose cache bit is clear at the first line starts no fill
        fill.unstarted_possible = 0 in self.enable_possible(fill.table, cycle, cycle)
        if fill.pin_possible or fill.unstarted_possible:
            fill.clearing = timeline.add(cycle, cycle + 1, note=f"fill #{fill.serial} or its pin drop", maybe=True)
        else:
            fill.clearing = timeline.add(cycle, cycle + 1, (None,), f"fill #{fill.serial} starts")

    def fill_outcomes(self, fill):
        """The counter events the fill may raise."""
        last = fill.last
        enables = self.enable_possible(fill.table, last, last)
        gens = self.flush_gen[fill.table].possible(last - EDGE_SLACK, last + EDGE_SLACK)
        can_commit = 1 in enables and fill.flush_gen in gens
        must_drop_cfg = enables == [0] or fill.flush_gen not in gens
        may_drop = (fill.pin_possible or self.copy_reading(fill.first, last) or 0 in enables
                    or any(gen != fill.flush_gen for gen in gens))
        outcomes = set()
        if can_commit and not must_drop_cfg:
            outcomes.add("commit")
        if may_drop or must_drop_cfg:
            outcomes.add("drop")
        return outcomes

    def take_events(self, cycle, obs):
        pulses = [kind for kind, name in (("commit", "stat_fills"), ("drop", "stat_fill_drops")) if obs[name]]
        taken = set()
        for kind in pulses:
            chosen = None
            for fill in self.fills:
                if fill.outcome != "open" or id(fill) in taken:
                    continue
                if fill.last is None:
                    # Only a pin or a busy data port drops a fill before its last line
                    if kind == "drop" and (fill.pin_possible or self.copy_reading(fill.first, cycle)):
                        chosen = fill
                        break
                    continue
                if kind in self.fill_outcomes(fill):
                    chosen = fill
                    break
            if chosen is None:
                self.fail(f"CACHE_{'FILLS' if kind == 'commit' else 'FILL_DROPS'} counted, but no fill may end "
                          f"that way: open fills {[self.fill_state(fill) for fill in self.fills]}")
            taken.add(id(chosen))
            self.resolve(chosen, kind, cycle)
        self.fills = [fill for fill in self.fills if fill.outcome == "open"]
        self.counts["fills_unstarted"] = sum(1 for _, kind, _ in self.fill_results if kind == "unstarted")

    def fill_state(self, fill):
        text = f"#{fill.serial} table {fill.table} hash {fill.hash:#010x} lines {fill.first}..{fill.last}"
        if fill.last is not None:
            text += f" may {sorted(self.fill_outcomes(fill))}"
        return text

    def resolve(self, fill, kind, cycle):
        fill.outcome = kind
        index = index_of(fill.hash)
        timeline = self.timelines[index]
        self.fill_results.append((fill, kind, cycle))
        if kind == "drop":
            self.counts["fill_drops"] += 1
            return
        self.counts["fills"] += 1
        # A commit shows the fill was not pinned, so its first line cleared the entry
        fill.clearing.maybe = False
        fill.clearing.states = (None,)
        snapshot = Snapshot(fill.serial, fill.table, fill.hash, fill.line_addr, fill.slot_lines, fill.stamp,
                            tuple(fill.lines))
        states = (snapshot,)
        if (quadrant(snapshot.stamp) + 2) % 4 == quadrant(self.stamp_at(cycle)):
            states = (None,)
        timeline.add(fill.last, cycle + COMMIT_SLACK, states, f"fill #{fill.serial} commits")

    def check_limits(self, cycle):
        if cycle % 256 == 0:
            for copy in self.copies.values():
                if cycle - copy.cycle > COPY_LIMIT:
                    self.fail(f"ctx {copy.ctx}: copy asked in cycle {copy.cycle} not answered")
        for fill in self.fills:
            if fill.last is not None and cycle - fill.last > FILL_EVENT_LIMIT:
                if fill.unstarted_possible:
                    fill.outcome = "unstarted"
                    self.fill_results.append((fill, "unstarted", cycle))
                    continue
                self.fail(f"fill {self.fill_state(fill)} raised no counter event in {FILL_EVENT_LIMIT} cycles")

    def open_copies(self):
        return sorted(self.copies)

    def idle(self):
        return not self.copies and not self.fills and self.fill is None

    # Expectations for directed tests

    def entry(self, hash_value):
        """The one state the entry holds now, or a tuple when it is not decided."""
        states = self.timelines[index_of(hash_value)].latest()
        return states[0] if len(states) == 1 else states


def random_line(rng):
    return rng.getrandbits(512)


def new_rng(seed):
    return random.Random(seed)
