"""Unit tests of the context table and sequencer."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ctx_model import (
    LE_BUSY, LE_ERROR, LE_EXPIRED, LE_GRANTED, LE_RELEASED, LK_ACQUIRE, LK_FINISH,
    LK_RELEASE, LK_RESTART, NUM_CTX, CONFLICT_MASK, RD_BUCKET, RD_LINE0, RD_NAMES,
    RD_OBJECT, RD_VERSION, SRC_ADMIT, SRC_DONE, SRC_EXPIRY, SRC_LOCK,
    SRC_NAMES, SRC_SHARE, SRC_VERDICT, SRC_WAKE, STAMP_MASK, ST_BAD_TABLE, ST_OK, ST_UNSUPPORTED,
    STAT_CONFLICT_WAIT, STAT_LIFETIME_EXPIRED, STAT_LOCKED_PATH, STAT_RESP, VD_BUSY,
    VD_CANDIDATE, VD_CHECK_FAIL, VD_CHECK_OK, VD_ERROR, VD_FALLBACK, VD_HIT, VD_NOT_FOUND,
    VD_OBJECT_OK, VD_RETRY, VD_TOO_LARGE, Lfsr, Request, SeqModel, backoff_delay,
    LE_CHANGED, ST_BUSY, ST_MISMATCH, ST_NOT_FOUND, VD_MISMATCH,
)

CHECKED_STATS = set(STAT_RESP.values()) | {STAT_LOCKED_PATH, STAT_CONFLICT_WAIT,
                                           STAT_LIFETIME_EXPIRED}
EXPIRY_LATENCY = 6
EXPIRY_SLACK = 600
RETRY_BUDGET = 4
LIFETIME_RESET = 7340032
KEY_REC_BITS = 264
VERDICT_DEFAULTS = dict(verdict=VD_ERROR, line_addr=0, lines=1, version=0, value_len=0, attempt=0,
                        slot=0, clean=False)
FILL_FIELDS = ("table", "hash", "line_addr", "slot_lines", "stamp", "flush_gen")


def sig(handle):
    return int(handle.value)


class Bench:
    """Plays the receive, read and validate, lock and response units."""

    def __init__(self, dut, seed, backoff_base=4, backoff_max=2, lifetime=LIFETIME_RESET,
                 stamp_start=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.bases = [((0x40000 * (t + 1)) + 0x1234) << 6 for t in range(8)]
        self.geoms = [8 + 2 * t for t in range(8)]
        self.backoff_base = backoff_base
        self.backoff_max = backoff_max
        self.lifetime = lifetime
        self.stamp_start = stamp_start
        self.flush_gens = [0] * 8
        self.geom_write = None
        self.geom_due = None
        self.model = SeqModel(self.bases, self.geoms, backoff_base, backoff_max)
        self.cycle = 0
        self.in_reset = False
        self.reset_cycles = 0
        self.release_cycle = 0
        self.clear()

        # Policies, replaced by the tests
        self.claim_policy = lambda: False
        self.read_policy = self.scripted_read
        self.lock_policy = self.scripted_lock
        self.done_policy = lambda ctx: 2
        self.replay_policy = lambda: True
        self.on_claim = None

        self.scripts = {}
        self.lock_scripts = {}
        self.arrival_order = True

    def clear(self):
        self.pending = {}
        self.payload = {}
        self.backoff_start = {}
        self.expect = None
        self.expect_inflight_inc = None
        self.verdict_q = []
        self.lock_q = []
        self.done_q = []
        self.admit_q = []
        self.key_q = []
        self.reply_q = []
        self.key_expect = None
        self.reply_expect = None
        self.held_reads = {}
        self.held_locks = {}
        self.held_resps = {}
        self.claimed = []
        self.active = {}
        self.key_store = {}
        self.reply_store = {}
        self.rd_log = []
        self.lock_log = []
        self.resp_log = []
        self.resp_fields = []
        self.trace_log = []
        self.free_log = []
        self.admitted_total = 0
        self.responded_total = 0
        self.old_snapshots = 0
        self.vattempt = {}
        self.joins = {}
        self.join_log = []
        self.err_log = []
        self.replay_due = {}
        self.replay_log = []

    # Configuration and reset
    def drive_config(self):
        dut = self.dut
        base = 0
        geom = 0
        for t in range(8):
            base |= self.bases[t] << (64 * t)
            geom |= self.geoms[t] << (5 * t)
        dut.table_base.value = base
        dut.table_geom.value = geom
        dut.table_flush_gen.value = sum(g << (16 * t) for t, g in enumerate(self.flush_gens))
        dut.backoff_base.value = self.backoff_base
        dut.backoff_max.value = self.backoff_max
        dut.error_budget.value = getattr(self, "error_budget", 0)
        dut.lifetime.value = self.lifetime
        dut.stamp_start.value = self.stamp_start

    def set_geometry(self, table, geom):
        """Write GEOMETRY of a table in the next cycle; admissions a cycle later take it."""
        self.geom_write = (table, geom)

    def set_lifetime(self, lifetime):
        """Change LIFETIME between requests; admissions two cycles on take it."""
        self.lifetime = lifetime
        self.dut.lifetime.value = lifetime

    def idle_inputs(self):
        dut = self.dut
        dut.claim.value = 0
        dut.admit_valid.value = 0
        dut.verdict_valid.value = 0
        dut.lock_evt_valid.value = 0
        dut.done_valid.value = 0
        dut.key_req_valid.value = 0
        dut.reply_req_valid.value = 0
        dut.replay_ready.value = 0
        dut.hint_valid.value = 0

    async def start(self):
        self.drive_config()
        self.idle_inputs()
        for name in ("admit_ctx", "admit_drop", "admit_is_put", "admit_table", "admit_hash",
                     "admit_new_lines", "admit_status",
                     "admit_key_rec", "admit_reply", "admit_is_delete", "admit_conditional",
                     "admit_expected", "admit_multi", "admit_last", "admit_index", "admit_group",
                     "admit_geom",
                     "key_req_ctx", "reply_req_ctx",
                     "verdict_ctx", "verdict_kind", "verdict_line_addr", "verdict_lines",
                     "verdict_version", "verdict_value_len", "verdict_attempt", "verdict_slot",
                     "verdict_clean", "hint_ctx",
                     "lock_evt_ctx", "lock_evt_kind", "lock_evt_version", "done_ctx"):
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.in_reset = True
        self.reset_cycles = 4
        cocotb.start_soon(self.run())
        await self.wait_cycles(8)

    async def reset(self, cycles=5):
        """Reset in mid-traffic: every other unit is reset with it."""
        self.in_reset = True
        self.reset_cycles = cycles
        await self.wait_until(lambda: not self.in_reset, 100)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_until(self, cond, limit, what="condition"):
        for _ in range(limit):
            if cond():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    # Scripted responders
    def scripted_read(self, ctx, rd):
        script = self.scripts.get(ctx)
        if script:
            return 2, script.pop(0)
        return None

    def scripted_lock(self, ctx, cmd):
        script = self.lock_scripts.get(ctx)
        if script:
            return 2, script.pop(0)
        return None

    def send_verdict(self, ctx, latency=1, **fields):
        verdict = dict(VERDICT_DEFAULTS)
        verdict.update(fields)
        self.held_reads.pop(ctx)
        self.verdict_q.append((self.cycle + latency, ctx, verdict))

    def send_lock_evt(self, ctx, evt, version=0, latency=1):
        self.held_locks.pop(ctx)
        self.lock_q.append((self.cycle + latency, ctx, dict(evt=evt, version=version)))

    def send_done(self, ctx, latency=1):
        self.held_resps.pop(ctx)
        self.done_q.append((self.cycle + latency, ctx))

    def admit(self, ctx, req, latency=1, drop=False):
        self.claimed.remove(ctx)
        self.admit_q.append((self.cycle + latency, ctx, req, drop))

    # Main loop, one pass per cycle at the falling edge
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.reset_step()
                continue
            self.check_outputs()
            self.trace()
            self.observe_commands()
            self.drive()

    def reset_step(self):
        dut = self.dut
        self.idle_inputs()
        if self.reset_cycles > 0:
            # Check the outputs once an edge has sampled the reset, not in the cycle that drives it
            sampled = not int(dut.rst_n.value)
            dut.rst_n.value = 0
            self.reset_cycles -= 1
            self.model.reset()
            self.clear()
            if sampled:
                self.quiet_check("in reset")
            return
        # This cycle ends with the first edge that samples the reset released
        self.quiet_check("in the first cycle after reset")
        dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle

    def quiet_check(self, when):
        dut = self.dut
        busy = [n for n in ("free_valid", "rd_valid", "lock_valid", "resp_valid", "copy_valid")
                if sig(getattr(dut, n))]
        if self.cycle > 2 and busy:
            raise AssertionError(f"cycle {self.cycle}: {busy} asserted {when}")

    def check_outputs(self):
        dut = self.dut
        out = self.expect
        self.expect = None
        rd_valid = sig(dut.rd_valid)
        lock_valid = sig(dut.lock_valid)
        resp_valid = sig(dut.resp_valid)
        stats = sig(dut.stat_inc)
        got_stats = {b for b in CHECKED_STATS if (stats >> b) & 1}
        want_stats = out.stats if out else set()
        if got_stats != want_stats:
            raise AssertionError(f"cycle {self.cycle}: statistics {got_stats}, model {want_stats}")
        want = out.err if out else None
        if bool(sig(dut.err_valid)) != (want is not None):
            raise AssertionError(f"cycle {self.cycle}: error report {sig(dut.err_valid)}, model {want}")
        if want:
            got = dict(code=sig(dut.err_code), addr=sig(dut.err_addr), info=sig(dut.err_info))
            if got != want:
                raise AssertionError(f"cycle {self.cycle}: error report {got}, model {want}")
            self.err_log.append((self.cycle, out.resp["ctx"], got))

        # Compare the read command
        want = out.rd if out else None
        if bool(rd_valid) != (want is not None):
            raise AssertionError(f"cycle {self.cycle}: read valid {rd_valid}, model {want}")
        if want:
            got = dict(ctx=sig(dut.rd_ctx), kind=sig(dut.rd_kind), table=sig(dut.rd_table),
                       addr=sig(dut.rd_addr), lines=sig(dut.rd_lines),
                       fresh=bool(sig(dut.rd_fresh)), locked=bool(sig(dut.rd_locked)),
                       is_put=bool(sig(dut.rd_is_put)), new_lines=sig(dut.rd_new_lines),
                       charge=bool(sig(dut.rd_charge)), cached=bool(sig(dut.rd_cached)))
            if got != want:
                raise AssertionError(f"cycle {self.cycle}: read {got}, model {want}")

        # Compare the lock command
        want = out.lock if out else None
        if bool(lock_valid) != (want is not None):
            raise AssertionError(f"cycle {self.cycle}: lock valid {lock_valid}, model {want}")
        if want:
            got = dict(ctx=sig(dut.lock_ctx), op=sig(dut.lock_op), is_put=bool(sig(dut.lock_is_put)),
                       table=sig(dut.lock_table), line_addr=sig(dut.lock_line_addr),
                       lines=sig(dut.lock_lines), version=sig(dut.lock_version),
                       deadline=sig(dut.lock_deadline),
                       conditional=bool(sig(dut.lock_conditional)),
                       delete_writes=bool(sig(dut.lock_delete_writes)))
            if got["delete_writes"]:
                got.update(bucket_line=sig(dut.lock_bucket_line), slot=sig(dut.lock_slot))
            if want["op"] == LK_FINISH:
                got = {k: got[k] for k in ("ctx", "op")}
                want = {k: want[k] for k in ("ctx", "op")}
            else:
                want = dict(want, is_put=bool(want["is_put"]))
            if got != want:
                raise AssertionError(f"cycle {self.cycle}: lock {got}, model {want}")

        # Compare the response
        want = out.resp if out else None
        if bool(resp_valid) != (want is not None):
            raise AssertionError(f"cycle {self.cycle}: response valid {resp_valid}, model {want}")
        if want:
            got = dict(ctx=sig(dut.resp_ctx), status=sig(dut.resp_status),
                       value_len=sig(dut.resp_value_len), version=sig(dut.resp_version))
            if got != want:
                raise AssertionError(f"cycle {self.cycle}: response {got}, model {want}")

        # Compare the fill request of a response, whose fields are zero without it
        if resp_valid:
            fill_valid = bool(sig(dut.resp_fill_valid))
            got = {k: sig(getattr(dut, f"resp_fill_{k}")) for k in FILL_FIELDS}
            want = out.fill
            if fill_valid != (want is not None):
                raise AssertionError(f"cycle {self.cycle}: fill valid {fill_valid}, model {want}")
            if got != (want or {k: 0 for k in FILL_FIELDS}):
                raise AssertionError(f"cycle {self.cycle}: fill {got}, model {want}")
        elif out and out.fill:
            raise AssertionError(f"cycle {self.cycle}: model fills without a response")

        # Compare the cache copy request
        want = out.copy if out else None
        if bool(sig(dut.copy_valid)) != (want is not None):
            raise AssertionError(f"cycle {self.cycle}: copy valid {sig(dut.copy_valid)}, model {want}")
        if want:
            got = dict(ctx=sig(dut.copy_ctx), table=sig(dut.copy_table), hash=sig(dut.copy_hash))
            if got != want:
                raise AssertionError(f"cycle {self.cycle}: copy {got}, model {want}")

        # Check the in-flight counts, which drop with the response
        answered = bool(out and out.resp)
        if bool(sig(dut.inflight_dec)) != answered:
            raise AssertionError(f"cycle {self.cycle}: inflight_dec {sig(dut.inflight_dec)}, model {answered}")
        if answered and sig(dut.inflight_dec_table) != self.answered_table:
            raise AssertionError(f"cycle {self.cycle}: inflight_dec_table mismatch")
        inc = self.expect_inflight_inc
        self.expect_inflight_inc = None
        if bool(sig(dut.inflight_inc)) != (inc is not None):
            raise AssertionError(f"cycle {self.cycle}: inflight_inc {sig(dut.inflight_inc)}, model {inc}")
        if inc is not None and sig(dut.inflight_inc_table) != inc:
            raise AssertionError(f"cycle {self.cycle}: inflight_inc_table mismatch")

        # Check record reads
        if self.key_expect is not None:
            ctx, data = self.key_expect
            if not sig(dut.key_rsp_valid) or sig(dut.key_rsp_data) != data:
                raise AssertionError(f"cycle {self.cycle}: key record of ctx {ctx} wrong")
        elif sig(dut.key_rsp_valid):
            raise AssertionError(f"cycle {self.cycle}: key response without request")
        if self.reply_expect is not None:
            ctx, data = self.reply_expect
            if not sig(dut.reply_rsp_valid) or sig(dut.reply_rsp_data) != data:
                raise AssertionError(f"cycle {self.cycle}: reply record of ctx {ctx} wrong")
        elif sig(dut.reply_rsp_valid):
            raise AssertionError(f"cycle {self.cycle}: reply response without request")
        self.key_expect = None
        self.reply_expect = None

    def trace(self):
        dut = self.dut
        if not sig(dut.trace_valid):
            return
        ctx = sig(dut.trace_ctx)
        source = sig(dut.trace_source)
        expected = self.pending.pop(ctx, None)
        if expected != source:
            raise AssertionError(
                f"cycle {self.cycle}: pipeline decided {SRC_NAMES[source]} for ctx {ctx}, "
                f"pending event is {SRC_NAMES[expected] if expected is not None else None}")
        self.check_join_order(ctx, source)
        if source == SRC_EXPIRY:
            start, delay = self.backoff_start.pop(ctx)
            earliest = start + delay + EXPIRY_LATENCY
            if not earliest <= self.cycle <= earliest + EXPIRY_SLACK:
                raise AssertionError(
                    f"cycle {self.cycle}: ctx {ctx} expired, backoff of {delay} from cycle "
                    f"{start} expects cycle {earliest}")
        if self.model.ctx[ctx].req is not None:
            self.answered_table = self.model.ctx[ctx].req.table

        # The unit compared the deadline in S1, one cycle before this decision
        self.model.now = (sig(dut.stamp) - 1) & STAMP_MASK
        out = self.model.process(source, ctx, self.payload.pop(ctx, None))
        self.trace_log.append((self.cycle, ctx, source))
        if out.wake is not None:
            if out.wake in self.pending:
                raise AssertionError(f"cycle {self.cycle}: wake of ctx {out.wake} with an event pending")
            self.pending[out.wake] = SRC_WAKE
        for other in out.share:
            if other in self.pending:
                raise AssertionError(f"cycle {self.cycle}: share event of ctx {other} with an event pending")
            self.pending[other] = SRC_SHARE
        for follower, leader in out.replays:
            self.replay_due[follower] = leader
        if out.backoff is not None:
            self.pending[ctx] = SRC_EXPIRY
            self.backoff_start[ctx] = (self.cycle, out.backoff)
        if out.free:
            self.active.pop(ctx)
        self.expect = out

    def note_join(self, ctx, hash_value, writer):
        """Record when a request arrived that may queue on its conflict entry."""
        self.joins[ctx] = dict(cycle=self.cycle, entry=hash_value & CONFLICT_MASK, hash=hash_value,
                               writer=writer)

    def check_join_order(self, ctx, source):
        """Conflicting requests on one entry must be decided in the order they arrived.

        The model follows the order in which the unit decides events, so it would accept a chain that
        the unit builds in another order than the arrival order. A writer must not overtake an earlier
        writer on its entry, and a GET must not overtake an earlier writer of its full hash.
        """
        join = self.joins.get(ctx)
        if join is None or source not in (SRC_ADMIT, SRC_VERDICT):
            return
        if source == SRC_VERDICT and self.payload.get(ctx, {}).get("verdict") != VD_FALLBACK:
            return
        del self.joins[ctx]
        self.join_log.append((self.cycle, ctx, join))
        if not self.arrival_order:
            return
        for other, earlier in self.joins.items():
            if earlier["entry"] != join["entry"] or earlier["cycle"] >= join["cycle"]:
                continue
            if earlier["writer"] and (join["writer"] or earlier["hash"] == join["hash"]):
                raise AssertionError(
                    f"cycle {self.cycle}: ctx {ctx} (arrived at {join['cycle']}) decided before ctx {other} "
                    f"(arrived at {earlier['cycle']}) on conflict entry {join['entry']:#x}, "
                    f"pending {self.pending.get(other)}, trace {[e for e in self.trace_log if e[1] == other][-3:]}, "
                    f"join {earlier}, this {join}")

    def observe_commands(self):
        dut = self.dut
        if sig(dut.rd_valid):
            ctx = sig(dut.rd_ctx)
            rd = dict(kind=sig(dut.rd_kind), locked=bool(sig(dut.rd_locked)),
                      fresh=bool(sig(dut.rd_fresh)), is_put=bool(sig(dut.rd_is_put)),
                      charge=bool(sig(dut.rd_charge)), cached=bool(sig(dut.rd_cached)),
                      addr=sig(dut.rd_addr))
            self.rd_log.append((self.cycle, ctx, rd))
            self.key_q.append(ctx)
            decision = self.read_policy(ctx, rd)
            if decision is None:
                self.held_reads[ctx] = rd
            else:
                latency, verdict = decision
                base = dict(VERDICT_DEFAULTS)
                base.update(verdict)
                self.verdict_q.append((self.cycle + latency, ctx, base))
        if sig(dut.lock_valid):
            ctx = sig(dut.lock_ctx)
            cmd = dict(op=sig(dut.lock_op), version=sig(dut.lock_version), lines=sig(dut.lock_lines),
                       is_put=bool(sig(dut.lock_is_put)), conditional=bool(sig(dut.lock_conditional)),
                       delete_writes=bool(sig(dut.lock_delete_writes)))
            self.lock_log.append((self.cycle, ctx, cmd))
            if cmd["op"] != LK_FINISH:
                decision = self.lock_policy(ctx, cmd)
                if decision is None:
                    self.held_locks[ctx] = cmd
                else:
                    latency, evt = decision
                    self.lock_q.append((self.cycle + latency, ctx, evt))
        if sig(dut.resp_valid):
            ctx = sig(dut.resp_ctx)
            info = self.active.get(ctx)
            if info is None or info["responses"]:
                raise AssertionError(f"cycle {self.cycle}: second response for ctx {ctx}")
            info["responses"] += 1
            self.responded_total += 1
            status = sig(dut.resp_status)
            self.resp_log.append((self.cycle, ctx, status))
            self.resp_fields.append((self.cycle, ctx, dict(status=status, version=sig(dut.resp_version),
                                                           value_len=sig(dut.resp_value_len))))
            self.reply_q.append(ctx)
            latency = self.done_policy(ctx)
            if latency is None:
                self.held_resps[ctx] = status
            else:
                self.done_q.append((self.cycle + latency, ctx))

    @staticmethod
    def pop_due(queue, cycle):
        for index, item in enumerate(queue):
            if item[0] <= cycle:
                return queue.pop(index)
        return None

    def drive(self):
        dut = self.dut
        self.idle_inputs()

        # Drive a GEOMETRY write, which the model sees from the next cycle on, as the unit's
        # registered copy does
        if self.geom_due is not None:
            table, geom = self.geom_due
            self.geoms[table] = geom
            self.geom_due = None
        if self.geom_write is not None:
            table, geom = self.geom_write
            live = list(self.geoms)
            live[table] = geom
            dut.table_geom.value = sum(g << (5 * t) for t, g in enumerate(live))
            self.geom_due = self.geom_write
            self.geom_write = None

        # Claim the offered context
        if sig(dut.free_valid) and self.claim_policy():
            ctx = sig(dut.free_ctx)
            dut.claim.value = 1
            self.claimed.append(ctx)
            self.free_log.append((self.cycle, ctx))
            if self.on_claim:
                self.on_claim(ctx)

        # Admit one request
        item = self.pop_due(self.admit_q, self.cycle)
        if item:
            _, ctx, req, drop = item
            key_rec = self.rng.getrandbits(264)
            reply = self.rng.getrandbits(139)
            dut.admit_valid.value = 1
            dut.admit_ctx.value = ctx
            dut.admit_drop.value = int(drop)
            dut.admit_is_put.value = int(req.is_put)
            dut.admit_table.value = req.table
            dut.admit_hash.value = req.hash
            dut.admit_new_lines.value = req.new_lines
            dut.admit_status.value = req.status
            dut.admit_key_rec.value = key_rec
            dut.admit_reply.value = reply
            dut.admit_is_delete.value = int(req.is_delete)
            dut.admit_conditional.value = int(req.conditional)
            dut.admit_expected.value = req.expected
            batch = req.batch
            multi = bool(batch and batch.multi)
            snapshot = req.geom if req.geom is not None else self.geoms[req.table]
            dut.admit_multi.value = int(multi)
            dut.admit_last.value = int(bool(batch and batch.last))
            dut.admit_index.value = batch.index if batch else 0
            dut.admit_group.value = batch.group if batch else 0
            dut.admit_geom.value = snapshot if multi else 0
            cond = (int(req.is_delete) << 33) | (int(req.conditional) << 32) | req.expected
            if not drop:
                if req.status == ST_OK:
                    self.note_join(ctx, req.hash, req.writes)
                self.model.admit(ctx, req, sig(dut.stamp) + self.lifetime)
                self.pending[ctx] = SRC_ADMIT
                self.active[ctx] = dict(req=req, responses=0, cycle=self.cycle)
                self.key_store[ctx] = (cond << KEY_REC_BITS) | key_rec
                self.reply_store[ctx] = reply
                self.admitted_total += 1
                if multi and snapshot != self.geoms[req.table]:
                    self.old_snapshots += 1
                # The receive unit counts the keys of a batch
                if not multi:
                    self.expect_inflight_inc = req.table

        # Deliver one verdict, lock event and response done
        item = self.pop_due(self.verdict_q, self.cycle)
        if item:
            _, ctx, verdict = item
            dut.verdict_valid.value = 1
            dut.verdict_ctx.value = ctx
            dut.verdict_kind.value = verdict["verdict"]
            dut.verdict_line_addr.value = verdict["line_addr"]
            dut.verdict_lines.value = verdict["lines"]
            dut.verdict_version.value = verdict["version"]
            dut.verdict_value_len.value = verdict["value_len"]
            dut.verdict_attempt.value = verdict["attempt"]
            dut.verdict_slot.value = verdict["slot"]
            dut.verdict_clean.value = int(verdict["clean"])
            self.pending[ctx] = SRC_VERDICT
            self.payload[ctx] = verdict
            if verdict["verdict"] == VD_FALLBACK:
                self.note_join(ctx, self.model.ctx[ctx].req.hash, True)
        item = self.pop_due(self.lock_q, self.cycle)
        if item:
            _, ctx, evt = item
            dut.lock_evt_valid.value = 1
            dut.lock_evt_ctx.value = ctx
            dut.lock_evt_kind.value = evt["evt"]
            dut.lock_evt_version.value = evt["version"]
            self.pending[ctx] = SRC_LOCK
            self.payload[ctx] = evt
        item = self.pop_due(self.done_q, self.cycle)
        if item:
            _, ctx = item
            info = self.active.get(ctx)
            if info is None or info["responses"] != 1:
                raise AssertionError(f"cycle {self.cycle}: done for ctx {ctx} without one response")
            dut.done_valid.value = 1
            dut.done_ctx.value = ctx
            self.pending[ctx] = SRC_DONE

        # Take a replay as the validator would, when the follower waits for one
        ready = self.replay_policy()
        dut.replay_ready.value = int(ready)
        if ready and sig(dut.replay_valid):
            self.take_replay()

        # Read the records as the validator and the response unit would
        if self.key_q:
            ctx = self.key_q.pop(0)
            if ctx in self.key_store:
                dut.key_req_valid.value = 1
                dut.key_req_ctx.value = ctx
                self.key_expect = (ctx, self.key_store[ctx])
        if self.reply_q:
            ctx = self.reply_q.pop(0)
            if ctx in self.reply_store:
                dut.reply_req_valid.value = 1
                dut.reply_req_ctx.value = ctx
                self.reply_expect = (ctx, self.reply_store[ctx])

    def take_replay(self):
        dut = self.dut
        follower = sig(dut.replay_follower)
        leader = sig(dut.replay_leader)
        if self.replay_due.get(follower) != leader:
            raise AssertionError(f"cycle {self.cycle}: replay of ctx {follower} from leader {leader}, "
                                 f"model expects {self.replay_due}")
        del self.replay_due[follower]
        meta = dict(fresh=bool(sig(dut.replay_fresh)), locked=bool(sig(dut.replay_locked)),
                    is_put=bool(sig(dut.replay_is_put)), charge=bool(sig(dut.replay_charge)),
                    sig=sig(dut.replay_sig))
        want = dict(fresh=True, locked=False, is_put=False, charge=False,
                    sig=(self.model.ctx[follower].req.hash >> 16) & 0xFFFF)
        if meta != want:
            raise AssertionError(f"cycle {self.cycle}: replay of ctx {follower} with {meta}, model {want}")
        self.replay_log.append((self.cycle, follower, leader))
        rd = dict(kind=RD_BUCKET, locked=False, fresh=True, is_put=False, charge=False, replay=True,
                  leader=leader)
        decision = self.read_policy(follower, rd)
        if decision is None:
            self.held_reads[follower] = rd
        else:
            latency, verdict = decision
            base = dict(VERDICT_DEFAULTS)
            base.update(verdict)
            # The verdict returns at the earliest in the cycle after the handshake
            self.verdict_q.append((self.cycle + max(latency, 1), follower, base))

    # Checks at the end of a test
    def busy(self):
        return bool(self.active or self.admit_q or self.verdict_q or self.lock_q or self.done_q
                    or self.pending or self.replay_due)

    async def drain(self, limit=20000):
        try:
            await self.wait_until(lambda: not self.busy(), limit, "all requests to finish")
        except AssertionError:
            self.log.error("still busy: active %s, pending %s, held reads %s, locks %s, responses %s",
                           sorted(self.active), self.pending, self.held_reads, self.held_locks, self.held_resps)
            raise
        if self.held_reads or self.held_locks or self.held_resps:
            raise AssertionError("commands still held at the end of the test")

    async def check_free_list_full(self):
        """Every context must come back: claim all 128 in a row."""
        self.claim_policy = lambda: True
        self.on_claim = None
        start = len(self.free_log)
        try:
            await self.wait_until(lambda: len(self.free_log) - start >= NUM_CTX, 400, "128 offers")
        except AssertionError:
            offered = sorted(ctx for _, ctx in self.free_log[start:])
            missing = sorted(set(range(NUM_CTX)) - set(offered))
            raise AssertionError(f"free list offered {len(offered)} contexts, missing {missing}")
        offered = [ctx for _, ctx in self.free_log[start:]]
        cycles = [cycle for cycle, _ in self.free_log[start:]]
        self.claim_policy = lambda: False
        if sorted(offered) != list(range(NUM_CTX)):
            raise AssertionError(f"free list after drain offers {sorted(offered)}")
        if cycles[-1] - cycles[0] != NUM_CTX - 1:
            raise AssertionError("free list did not offer one context per cycle")
        await self.wait_cycles(3)
        if sig(self.dut.free_valid):
            raise AssertionError("free list offers a context beyond 128")
        self.log.info("free list holds all %d contexts", NUM_CTX)


# Request and response generators for the random traffic
class RandomTraffic:
    """Plays every neighbour at random, with the validator's attempt count."""

    def __init__(self, bench, put_share=0.3, keys=None):
        self.bench = bench
        self.rng = bench.rng
        self.put_share = put_share
        self.keys = keys or self.make_keys()
        self.admitting = True
        self.attempts = {}

    def make_keys(self):
        keys = []
        for index in range(6):
            low = self.rng.getrandbits(8)
            keys.append(self.rng.getrandbits(24) << 8 | low)
            keys.append(self.rng.getrandbits(24) << 8 | low)
        keys.extend(self.rng.getrandbits(32) for _ in range(20))
        return keys

    def install(self):
        bench = self.bench
        bench.claim_policy = lambda: self.admitting and self.rng.random() < 0.6
        bench.on_claim = self.on_claim
        bench.read_policy = self.read
        bench.lock_policy = self.lock
        bench.done_policy = lambda ctx: self.rng.randint(1, 20)

    def on_claim(self, ctx):
        rng = self.rng
        is_put = rng.random() < self.put_share
        status = ST_OK
        if rng.random() < 0.04:
            status = rng.choice([ST_UNSUPPORTED, ST_BAD_TABLE, 4])
        req = Request(is_put=is_put, table=rng.randrange(8), hash=rng.choice(self.keys),
                      new_lines=rng.randint(1, 8) if is_put else 0, status=status)
        self.bench.admit(ctx, req, latency=rng.randint(1, 12), drop=rng.random() < 0.05)

    def pick(self, weights):
        total = sum(w for _, w in weights)
        point = self.rng.random() * total
        for item, weight in weights:
            point -= weight
            if point <= 0:
                return item
        return weights[-1][0]

    def fail(self, ctx):
        attempt = self.attempts.get(ctx, 0) + 1
        self.attempts[ctx] = attempt
        if attempt < RETRY_BUDGET:
            return dict(verdict=VD_RETRY, attempt=attempt)
        return dict(verdict=VD_FALLBACK, line_addr=self.rng.getrandbits(44),
                    lines=self.rng.randint(1, 8), version=self.rng.getrandbits(31) * 2,
                    attempt=attempt)

    def read(self, ctx, rd):
        rng = self.rng
        latency = rng.randint(1, 30)
        if rd["kind"] == RD_BUCKET and rd["fresh"]:
            self.attempts[ctx] = 0
        candidate = dict(verdict=VD_CANDIDATE, line_addr=rng.getrandbits(44), lines=rng.randint(1, 8))
        even = rng.getrandbits(31) * 2
        if rd["locked"]:
            choice = self.pick([("ok", 70), ("fail", 25), ("err", 5)])
            verdict = {"ok": dict(verdict=VD_CHECK_OK, value_len=rng.randint(0, 472)),
                       "fail": dict(verdict=VD_CHECK_FAIL),
                       "err": dict(verdict=VD_ERROR)}[choice]
        elif rd["kind"] == RD_BUCKET:
            choice = self.pick([("cand", 80), ("none", 15), ("err", 5)])
            verdict = {"cand": candidate, "none": dict(verdict=VD_NOT_FOUND),
                       "err": dict(verdict=VD_ERROR)}[choice]
        elif rd["kind"] == RD_OBJECT:
            choice = self.pick([("cand", 10), ("none", 5), ("ok", 55), ("fail", 25), ("err", 5)])
            if choice == "fail":
                verdict = self.fail(ctx)
            else:
                verdict = {"cand": candidate, "none": dict(verdict=VD_NOT_FOUND),
                           "ok": dict(verdict=VD_OBJECT_OK, version=even, value_len=rng.randint(0, 472)),
                           "err": dict(verdict=VD_ERROR)}[choice]
        elif rd["kind"] == RD_VERSION:
            choice = self.pick([("hit", 60), ("fail", 35), ("err", 5)])
            if choice == "fail":
                verdict = self.fail(ctx)
            else:
                verdict = {"hit": dict(verdict=VD_HIT, version=even, value_len=rng.randint(0, 472)),
                           "err": dict(verdict=VD_ERROR)}[choice]
        else:
            weights = [("cand", 10), ("none", 10), ("ok", 65), ("err", 5)]
            if rd["is_put"]:
                weights.append(("big", 10))
            choice = self.pick(weights)
            verdict = {"cand": candidate, "none": dict(verdict=VD_NOT_FOUND),
                       "ok": dict(verdict=VD_OBJECT_OK, version=even),
                       "big": dict(verdict=VD_TOO_LARGE), "err": dict(verdict=VD_ERROR)}[choice]
        return latency, verdict

    def lock(self, ctx, cmd):
        rng = self.rng
        latency = rng.randint(1, 40)
        if cmd["op"] == LK_ACQUIRE:
            choice = self.pick([("granted", 80), ("busy", 15), ("err", 5)])
            version = cmd["version"] if rng.random() < 0.7 else rng.getrandbits(31) * 2
            evt = {"granted": LE_GRANTED, "busy": LE_BUSY, "err": LE_ERROR}[choice]
            return latency, dict(evt=evt, version=version)
        if cmd["op"] == LK_RESTART:
            evt = LE_RELEASED if rng.random() < 0.85 else LE_BUSY
            return latency, dict(evt=evt, version=0)
        return latency, dict(evt=LE_RELEASED, version=0)


# Directed helpers
def get_req(hash_value, table=0):
    return Request(is_put=False, table=table, hash=hash_value, new_lines=0, status=ST_OK)


def put_req(hash_value, new_lines=2, table=0, expected=None):
    """A PUT, conditional on the expected version when one is given."""
    return Request(is_put=True, table=table, hash=hash_value, new_lines=new_lines, status=ST_OK,
                   conditional=expected is not None, expected=expected or 0)


def delete_req(hash_value, table=0, expected=None):
    """A DELETE, conditional on the expected version when one is given."""
    return Request(is_put=False, table=table, hash=hash_value, new_lines=0, status=ST_OK,
                   is_delete=True, conditional=expected is not None, expected=expected or 0)


async def claim_contexts(bench, count):
    """Claim count contexts, one per cycle, and return them."""
    bench.claim_policy = lambda: len(bench.claimed) < want[0]
    want = [len(bench.claimed) + count]
    await bench.wait_until(lambda: len(bench.claimed) >= want[0], 300, "claims")
    bench.claim_policy = lambda: False
    return bench.claimed[-count:]


def rd_cycles(bench, ctx, kind=None, since=0):
    return [c for c, x, rd in bench.rd_log if x == ctx and c >= since and (kind is None or rd["kind"] == kind)]


def first_rd(bench, ctx, since=0):
    cycles = rd_cycles(bench, ctx, since=since)
    return cycles[0] if cycles else None


async def new_bench(dut, seed=1, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    return bench


async def answer_all_not_found(bench):
    """Finish every held request with NOT_FOUND and release every response."""
    bench.read_policy = lambda ctx, rd: (1, dict(verdict=VD_NOT_FOUND)) if not rd["locked"] \
        else (1, dict(verdict=VD_CHECK_OK, value_len=1))
    bench.lock_policy = lambda ctx, cmd: (1, dict(evt=LE_BUSY if cmd["op"] == LK_ACQUIRE else LE_RELEASED,
                                                 version=0))
    bench.done_policy = lambda ctx: 1
    for ctx in list(bench.held_reads):
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    for ctx, cmd in list(bench.held_locks.items()):
        bench.send_lock_evt(ctx, LE_BUSY if cmd["op"] == LK_ACQUIRE else LE_RELEASED)
    for ctx in list(bench.held_resps):
        bench.send_done(ctx)


async def fill_all(bench):
    """Claim every context at full rate and admit each one cycle after its claim."""
    bench.claim_policy = lambda: True
    bench.on_claim = lambda ctx: bench.admit(ctx, get_req(0x1000_0000 + ctx * 0x10001))
    bench.read_policy = lambda ctx, rd: None
    await bench.wait_until(lambda: len(bench.free_log) >= NUM_CTX, 400, "128 claims")
    bench.on_claim = None
    bench.claim_policy = lambda: False
    cycles = [c for c, _ in bench.free_log[:NUM_CTX]]
    if cycles[-1] - cycles[0] != NUM_CTX - 1:
        raise AssertionError(f"claims took {cycles[-1] - cycles[0] + 1} cycles for {NUM_CTX} contexts")
    await bench.wait_until(lambda: len(bench.rd_log) >= NUM_CTX, 100, "128 bucket reads")
    reads = [c for c, _, _ in bench.rd_log[:NUM_CTX]]
    bench.log.info("128 admits in %d cycles, bucket reads in %d cycles",
                   cycles[-1] - cycles[0] + 1, reads[-1] - reads[0] + 1)
    if reads[-1] - reads[0] != NUM_CTX - 1:
        raise AssertionError("bucket reads did not leave at one per cycle")


@cocotb.test()
async def test_admit_full_rate(dut):
    """One admission per cycle while contexts are free."""
    bench = await new_bench(dut)
    await fill_all(bench)
    await answer_all_not_found(bench)
    await bench.drain()
    await bench.check_free_list_full()


@cocotb.test()
async def test_free_list_exhaustion(dut):
    """All 128 in use: the offer drops and resumes after a response is done."""
    bench = await new_bench(dut, seed=2)
    await fill_all(bench)
    bench.claim_policy = lambda: True
    await bench.wait_cycles(40)
    if sig(dut.free_valid) or len(bench.free_log) != NUM_CTX:
        raise AssertionError("offer still valid with every context in use")
    bench.log.info("offer low with 128 contexts in use")

    # Free contexts one at a time, each comes back and is admitted again
    bench.done_policy = lambda ctx: None
    for victim in (5, 77, 127, 0):
        before = len(bench.free_log)
        bench.send_verdict(victim, verdict=VD_NOT_FOUND)
        await bench.wait_until(lambda: victim in bench.held_resps, 50, "response")
        await bench.wait_cycles(20)
        if len(bench.free_log) != before:
            raise AssertionError("context offered before its response was done")
        bench.send_done(victim)
        await bench.wait_until(lambda: len(bench.free_log) > before, 20, "offer after done")
        cycle, ctx = bench.free_log[-1]
        if ctx != victim:
            raise AssertionError(f"offer of ctx {ctx}, expected freed ctx {victim}")
        bench.admit(ctx, get_req(0x2222_0000 + victim))
        await bench.wait_until(lambda: victim in bench.held_reads, 30, "bucket read of reused ctx")
        bench.log.info("ctx %d freed, offered again and admitted", victim)
    bench.claim_policy = lambda: False
    await answer_all_not_found(bench)
    await bench.drain()
    await bench.check_free_list_full()


@cocotb.test()
async def test_same_key_race(dut):
    """Back-to-back same-key admits racing the wake-ups of a chain."""
    bench = await new_bench(dut, seed=3)
    bench.done_policy = lambda ctx: 1
    key = 0x5A5A_5A37
    for offset in range(-3, 10):
        owner, first, second = await claim_contexts(bench, 3)
        late = await claim_contexts(bench, 4)
        bench.admit(owner, put_req(key))
        await bench.wait_until(lambda: owner in bench.held_reads, 40, "owner bucket read")
        bench.admit(first, get_req(key))
        await bench.wait_cycles(1)
        bench.admit(second, get_req(key))
        await bench.wait_cycles(12)
        if first in bench.held_reads or second in bench.held_reads:
            raise AssertionError("waiter started while the owner holds the entry")

        # End the owner and admit more GETs of the key around the wake-ups
        since = bench.cycle
        for index, ctx in enumerate(late):
            bench.admit(ctx, get_req(key), latency=max(1, 1 + offset + index))
        bench.send_verdict(owner, latency=max(1, 1 - offset) if offset < 0 else 1, verdict=VD_NOT_FOUND)
        everyone = [first, second] + list(late)
        await bench.wait_until(lambda: all(c in bench.held_reads for c in everyone), 80,
                               "every GET of the key to start")
        order = sorted(everyone, key=lambda c: first_rd(bench, c, since))
        if order.index(first) > order.index(second):
            raise AssertionError("chain served out of arrival order")
        bench.log.info("offset %d: bucket reads in order %s", offset, order)
        for ctx in everyone:
            bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
        await bench.drain()
    await bench.check_free_list_full()


EXITS = ["not_found", "too_large", "busy", "error", "lock_error", "release", "restart"]


async def run_owner_exit(bench, kind, key):
    """An owner leaves by one exit with a chain of waiters behind it."""
    start = bench.cycle
    owner, get1, get2, writer, get3 = await claim_contexts(bench, 5)
    candidate = dict(verdict=VD_CANDIDATE, line_addr=0x1_2345_6789, lines=3)
    line0_ok = dict(verdict=VD_OBJECT_OK, version=0x100)

    # Make the owner: a PUT, or a GET that falls back to the lock
    if kind == "restart":
        bench.admit(owner, get_req(key))
        await bench.wait_until(lambda: owner in bench.held_reads, 40, "owner read")
        bench.send_verdict(owner, **candidate)
        await bench.wait_until(lambda: owner in bench.held_reads, 40, "object read")
        bench.send_verdict(owner, verdict=VD_FALLBACK, line_addr=0x1_2345_6789, lines=3,
                           version=0x200, attempt=4)
        await bench.wait_until(lambda: owner in bench.held_locks, 40, "acquire")
    else:
        bench.admit(owner, put_req(key, new_lines=2))
        await bench.wait_until(lambda: owner in bench.held_reads, 40, "owner bucket read")

    # Chain GET, GET, PUT, GET behind the owner
    for ctx, req in ((get1, get_req(key)), (get2, get_req(key)), (writer, put_req(key, 1)),
                     (get3, get_req(key))):
        bench.admit(ctx, req)
        await bench.wait_cycles(6)
    waiters = [get1, get2, writer, get3]
    if any(c in bench.held_reads or c in bench.held_locks for c in waiters):
        raise AssertionError("waiter started while the owner holds the entry")

    async def step_read(ctx, **verdict):
        await bench.wait_until(lambda: ctx in bench.held_reads, 60, f"read of ctx {ctx}")
        bench.send_verdict(ctx, **verdict)

    async def step_lock(ctx, evt, version=0):
        await bench.wait_until(lambda: ctx in bench.held_locks, 60, f"lock command of ctx {ctx}")
        bench.send_lock_evt(ctx, evt, version)

    async def to_acquire():
        await step_read(owner, **candidate)
        await step_read(owner, **line0_ok)
        await bench.wait_until(lambda: owner in bench.held_locks, 60, "acquire")

    async def no_waiter_started(cycles):
        for _ in range(cycles):
            if any(c in bench.held_reads or c in bench.held_locks for c in waiters):
                raise AssertionError(f"{kind}: waiter woken before the owner's final exit")
            await bench.wait_cycles(1)

    status = None
    if kind == "not_found":
        await step_read(owner, verdict=VD_NOT_FOUND)
    elif kind == "too_large":
        await step_read(owner, **candidate)
        await step_read(owner, verdict=VD_TOO_LARGE)
    elif kind == "busy":
        await to_acquire()
        await step_lock(owner, LE_BUSY)
    elif kind == "error":
        await step_read(owner, verdict=VD_ERROR)
    elif kind == "lock_error":
        await to_acquire()
        await step_lock(owner, LE_ERROR)
    elif kind == "release":
        await to_acquire()
        await step_lock(owner, LE_GRANTED, 0x100)
        await step_read(owner, verdict=VD_CHECK_OK, value_len=0)
        await bench.wait_until(lambda: owner in bench.held_locks, 60, "release")
        await no_waiter_started(20)
        await step_lock(owner, LE_RELEASED)
        status = (ST_OK, 0x102)
    else:
        # Restart release keeps the entry, then the final release ends it
        await step_lock(owner, LE_GRANTED, 0x200)
        await step_read(owner, verdict=VD_CHECK_FAIL)
        await step_lock(owner, LE_RELEASED)
        await no_waiter_started(20)
        await step_read(owner, **candidate)
        await bench.wait_until(lambda: owner in bench.held_reads, 60, "restart line 0 read")
        if bench.held_reads[owner]["kind"] != RD_LINE0:
            raise AssertionError("restart does not read line 0")
        bench.send_verdict(owner, **dict(line0_ok, version=0x202))
        await step_lock(owner, LE_GRANTED, 0x202)
        await step_read(owner, verdict=VD_CHECK_OK, value_len=7)
        await no_waiter_started(20)
        await step_lock(owner, LE_RELEASED)
        status = (ST_OK, 0x202)

    # GET, GET start, the PUT takes over, the last GET still waits
    since = bench.cycle - 80
    await bench.wait_until(lambda: all(c in bench.held_reads for c in (get1, get2, writer)), 60,
                           "wake-ups")
    starts = [first_rd(bench, c, since) for c in (get1, get2, writer)]
    if starts != sorted(starts):
        raise AssertionError(f"{kind}: waiters started out of order {starts}")
    await bench.wait_cycles(20)
    if get3 in bench.held_reads:
        raise AssertionError(f"{kind}: GET behind the new writer started early")
    if status:
        got = [s for c, x, s in bench.resp_log if x == owner and c >= start]
        if got != [status[0]]:
            raise AssertionError(f"{kind}: owner answered {got}")

    # The new owner leaves with NOT_FOUND and the last GET starts
    bench.send_verdict(writer, verdict=VD_NOT_FOUND)
    await bench.wait_until(lambda: get3 in bench.held_reads, 60, "last waiter")
    for ctx in (get1, get2, get3):
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    bench.log.info("owner exit %s: waiters served in order", kind)


@cocotb.test()
async def test_owner_exits(dut):
    """Every owner exit wakes its chain, a restart release does not."""
    bench = await new_bench(dut, seed=4)
    bench.done_policy = lambda ctx: 2
    for index, kind in enumerate(EXITS):
        await run_owner_exit(bench, kind, 0x0BAD_0000 + (index << 12) + 0x42)
    await bench.check_free_list_full()


@cocotb.test()
async def test_backoff_same_slot(dut):
    """Several backoffs expire in one wheel slot and drain one per cycle."""
    bench = await new_bench(dut, seed=5, backoff_base=64, backoff_max=3)
    bench.done_policy = lambda ctx: 1
    contexts = await claim_contexts(bench, 4)
    for index, ctx in enumerate(contexts):
        bench.admit(ctx, get_req(0x7700_0011 + index * 0x101))
        await bench.wait_until(lambda: ctx in bench.held_reads, 40, "bucket read")
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x99 + index, lines=1)
        await bench.wait_until(lambda: ctx in bench.held_reads, 40, "object read")

    # Predict the delays the unit will draw, longest first
    attempts = [4, 3, 2, 1]
    lfsr = Lfsr()
    lfsr.value = bench.model.lfsr.value
    delays = []
    for attempt in attempts:
        delays.append(backoff_delay(attempt, 64, 3, lfsr.value))
        lfsr.step()
    bench.log.info("backoff delays %s", delays)
    if delays != sorted(delays, reverse=True) or len(set(delays)) != 4:
        raise AssertionError("delays not strictly decreasing, choose other attempts")

    # Send the retries so that every expiry lands in one slot
    target = bench.cycle + delays[0] + 10
    for ctx, attempt, delay in zip(contexts, attempts, delays):
        send = target - delay - 4
        await bench.wait_until(lambda: bench.cycle >= send - 1, 2000, "send cycle")
        bench.send_verdict(ctx, verdict=VD_RETRY, attempt=attempt)
    await bench.wait_until(lambda: all(c in bench.held_reads for c in contexts), 3000, "expiries")
    retries = {x: c for c, x, s in bench.trace_log if s == SRC_VERDICT and x in contexts}
    expiries = [(c, x) for c, x, s in bench.trace_log if s == SRC_EXPIRY]
    bench.log.info("retries decided at %s, expiries at %s", retries, expiries)
    slots = {retries[x] + d for x, d in zip(contexts, delays)}
    if len(slots) != 1:
        raise AssertionError(f"retries not aligned on one slot: {slots}")
    cycles = [c for c, _ in expiries]
    if [x for _, x in expiries] != contexts:
        raise AssertionError("expiries of one slot not in insertion order")
    if cycles != list(range(cycles[0], cycles[0] + 4)):
        raise AssertionError(f"expiries of one slot not drained one per cycle: {cycles}")
    if cycles[0] != slots.pop() + EXPIRY_LATENCY:
        raise AssertionError("first expiry of the slot late")
    for ctx in contexts:
        bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    await bench.check_free_list_full()


@cocotb.test()
async def test_backoff_whole_lap(dut):
    """A delay of exactly one lap joins the slot being taken that cycle."""
    bench = await new_bench(dut, seed=7, backoff_base=1, backoff_max=0)
    bench.done_policy = lambda ctx: 1
    (ctx,) = await claim_contexts(bench, 1)
    bench.admit(ctx, get_req(0x6543_2100))
    await bench.wait_until(lambda: ctx in bench.held_reads, 40, "bucket read")

    # Step the jitter source with one-cycle backoffs until its low byte is zero.
    # A request fails at most RETRY_BUDGET attempts, which the checker asserts,
    # so a new request takes over before that.
    steps = 0
    retries = 0
    while True:
        bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x77, lines=1)
        await bench.wait_until(lambda: ctx in bench.held_reads, 40, "object read")
        if bench.model.lfsr.value & 0xFF == 0:
            break
        if retries == RETRY_BUDGET - 1:
            bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
            await bench.drain()
            (ctx,) = await claim_contexts(bench, 1)
            bench.admit(ctx, get_req(0x6543_2100))
            await bench.wait_until(lambda: ctx in bench.held_reads, 40, "bucket read")
            retries = 0
            continue
        bench.send_verdict(ctx, verdict=VD_RETRY, attempt=1)
        await bench.wait_until(lambda: ctx in bench.held_reads, 80, "bucket read after backoff")
        retries += 1
        steps += 1
    bench.log.info("jitter low byte zero after %d backoffs", steps)

    # Backoff of 256 + (r AND 255) = 256 cycles, one whole lap
    bench.backoff_base = 256
    bench.model.backoff_base = 256
    dut.backoff_base.value = 256
    await bench.wait_cycles(2)
    bench.send_verdict(ctx, verdict=VD_RETRY, attempt=1)
    await bench.wait_until(lambda: ctx in bench.held_reads, 600, "expiry after one lap")
    retry = [c for c, x, s in bench.trace_log if x == ctx and s == SRC_VERDICT][-1]
    expiry = [c for c, x, s in bench.trace_log if x == ctx and s == SRC_EXPIRY][-1]
    bench.log.info("whole-lap backoff decided at %d, expired at %d", retry, expiry)
    if expiry != retry + 256 + EXPIRY_LATENCY:
        raise AssertionError(f"whole-lap backoff expired after {expiry - retry} cycles")
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    await bench.check_free_list_full()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under random traffic, then an admission at the first chance."""
    bench = await new_bench(dut, seed=6)
    bench.arrival_order = False
    traffic = RandomTraffic(bench)
    traffic.install()
    await bench.wait_cycles(1500)
    busy_before = len(bench.active)
    await bench.reset(5)
    bench.log.info("reset with %d requests in flight", busy_before)

    # The first offer comes in the third cycle after reset, because the unit resets from a
    # registered copy of rst_n
    traffic.admitting = False
    bench.claim_policy = lambda: True
    bench.on_claim = None
    bench.read_policy = bench.scripted_read
    bench.lock_policy = bench.scripted_lock
    await bench.wait_until(lambda: bench.free_log, 5, "first offer")
    cycle, ctx = bench.free_log[0]
    if cycle != bench.release_cycle + 2:
        raise AssertionError(f"first offer {cycle - bench.release_cycle} cycles after reset")
    bench.claim_policy = lambda: False
    bench.admit(ctx, get_req(0x3131_3131), latency=0)
    await bench.wait_until(lambda: ctx in bench.held_reads, 20, "bucket read after reset")
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()

    # Random traffic again, then everything comes back
    traffic.admitting = True
    traffic.install()
    await bench.wait_cycles(2000)
    traffic.admitting = False
    await bench.drain()
    bench.log.info("after reset: %d admitted, %d answered", bench.admitted_total, bench.responded_total)
    await bench.check_free_list_full()


async def random_run(dut, seed, cycles=6000, arrival_order=False, traffic_class=None):
    bench = await new_bench(dut, seed=seed, backoff_base=4, backoff_max=2)
    bench.arrival_order = arrival_order
    traffic = (traffic_class or RandomTraffic)(bench)
    traffic.install()
    for block in range(cycles // 1000):
        await bench.wait_cycles(1000)
        bench.log.info("cycle %d: %d admitted, %d answered, %d in flight",
                       bench.cycle, bench.admitted_total, bench.responded_total, len(bench.active))
    traffic.admitting = False
    await bench.drain()
    if bench.admitted_total != bench.responded_total:
        raise AssertionError("admitted and answered counts differ")
    kinds = {s for _, _, s in bench.trace_log}
    if kinds != set(range(6)):
        raise AssertionError(f"random run missed event sources {set(range(6)) - kinds}")
    await bench.check_free_list_full()
    ops = [cmd["op"] for _, _, cmd in bench.lock_log]
    wakes = sum(1 for _, _, s in bench.trace_log if s == SRC_WAKE)
    bench.log.info("seed %d: %d requests, one response each, %d wake-ups, %d acquires, "
                   "%d restarts, %d finishes", seed, bench.admitted_total, wakes,
                   ops.count(LK_ACQUIRE), ops.count(LK_RESTART), ops.count(LK_FINISH))
    if not (wakes and ops.count(LK_RESTART) and ops.count(LK_FINISH)):
        raise AssertionError("random run missed wake-ups, restarts or finishes")
    return bench


@cocotb.test()
async def test_random_seed1(dut):
    """Random traffic against the model, seed 1."""
    await random_run(dut, 1)


@cocotb.test()
async def test_random_seed2(dut):
    """Random traffic against the model, seed 2."""
    await random_run(dut, 2)


@cocotb.test()
async def test_random_seed3(dut):
    """Random traffic against the model, seed 3."""
    await random_run(dut, 3)


@cocotb.test()
async def test_random_arrival_order(dut):
    """Random traffic with conflicting requests decided in arrival order, seed 1."""
    await random_run(dut, 1, arrival_order=True)


# Counterexamples of the pipeline model, replayed on the unit
H0 = 0x3C3C_5A00
H1 = 0x7E7E_A500


async def put_to_release(bench, ctx):
    """Take a PUT owner through its lock to the held release command."""
    await bench.wait_until(lambda: ctx in bench.held_reads, 60, f"bucket read of ctx {ctx}")
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x2_0000_0040, lines=2)
    await bench.wait_until(lambda: ctx in bench.held_reads, 60, f"line 0 read of ctx {ctx}")
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x40)
    await bench.wait_until(lambda: ctx in bench.held_locks, 60, f"acquire of ctx {ctx}")
    bench.send_lock_evt(ctx, LE_GRANTED, 0x40)
    await bench.wait_until(lambda: ctx in bench.held_reads, 60, f"check read of ctx {ctx}")
    bench.send_verdict(ctx, verdict=VD_CHECK_OK, value_len=0)
    await bench.wait_until(lambda: ctx in bench.held_locks, 60, f"release of ctx {ctx}")


def lock_ops(bench, ctx, since):
    return [cmd["op"] for cycle, x, cmd in bench.lock_log if x == ctx and cycle >= since]


def wakes_of(bench, ctx, since):
    return sum(1 for cycle, x, source in bench.trace_log if x == ctx and source == SRC_WAKE and cycle >= since)


async def no_start(bench, contexts, cycles, what):
    for _ in range(cycles):
        started = [ctx for ctx in contexts if ctx in bench.held_reads or ctx in bench.held_locks]
        if started:
            raise AssertionError(f"{what}: ctx {started} started while the entry is owned")
        await bench.wait_cycles(1)


async def entry_is_free(bench, hash_value, what):
    """A PUT admitted now must own the entry at once."""
    (probe,) = await claim_contexts(bench, 1)
    bench.admit(probe, put_req(hash_value))
    await bench.wait_until(lambda: probe in bench.held_reads, 20, f"{what}: bucket read of a PUT on a free entry")
    bench.send_verdict(probe, verdict=VD_NOT_FOUND)


@cocotb.test()
async def test_case_pipe_two_owners(dut):
    """model_pipe_two_owners: two PUTs on one entry one cycle apart, with different full hashes."""
    bench = await new_bench(dut, seed=41)
    bench.done_policy = lambda ctx: 1
    first, second = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(first, put_req(H1), latency=1)
    bench.admit(second, put_req(H0), latency=2)

    # Check that the first owns and the second waits until the final lock event
    await put_to_release(bench, first)
    await no_start(bench, [second], 30, "two owners")
    bench.send_lock_evt(first, LE_RELEASED)
    await bench.wait_until(lambda: second in bench.held_reads, 60, "hand-over to the second PUT")
    if wakes_of(bench, second, since) != 1:
        raise AssertionError(f"second PUT woken {wakes_of(bench, second, since)} times")
    released = max(cycle for cycle, x, source in bench.trace_log if x == first and source == SRC_LOCK)
    if first_rd(bench, second, since) <= released:
        raise AssertionError("second PUT read its bucket before the first released its entry")

    # Take the second through its lock as the new owner
    await put_to_release(bench, second)
    bench.send_lock_evt(second, LE_RELEASED)
    await bench.drain()
    if lock_ops(bench, second, since) != [LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"second PUT lock commands {lock_ops(bench, second, since)}")
    await entry_is_free(bench, H0, "two owners")
    await bench.drain()
    bench.log.info("two PUTs on entry %#x owned it one after the other", H0 & CONFLICT_MASK)
    await bench.check_free_list_full()


async def wake_race(bench, offset, chained, late_op):
    """Owner PUT on H0, optional waiters, final release, then a late admit at a cycle offset."""
    owner, late, *waiters = await claim_contexts(bench, 2 + len(chained))
    since = bench.cycle
    bench.admit(owner, put_req(H0))
    await bench.wait_until(lambda: owner in bench.held_reads, 40, "owner bucket read")
    for ctx, op in zip(waiters, chained):
        bench.admit(ctx, put_req(H0) if op == "put" else get_req(H0))
        await bench.wait_cycles(2)
    await put_to_release(bench, owner)
    await no_start(bench, waiters, 10, "waiters")

    # Send the final lock event and the late admit at the offset
    late_req = put_req(H0) if late_op == "put" else get_req(H0)
    bench.send_lock_evt(owner, LE_RELEASED, latency=max(1, 1 - offset))
    bench.admit(late, late_req, latency=max(1, 1 + offset))
    return owner, late, waiters, since


async def finish_all(bench, contexts, limit=300):
    """Answer every request of the case in turn, PUTs through their locks."""
    since = bench.cycle
    left = list(contexts)
    for _ in range(limit):
        for ctx in list(left):
            if ctx in bench.held_reads:
                rd = bench.held_reads[ctx]
                if rd["is_put"] and rd["kind"] == RD_BUCKET:
                    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=0x2_0000_0040, lines=2)
                elif rd["is_put"] and rd["kind"] == RD_LINE0 and not rd["locked"]:
                    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x40)
                elif rd["locked"]:
                    bench.send_verdict(ctx, verdict=VD_CHECK_OK, value_len=0)
                else:
                    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
            elif ctx in bench.held_locks:
                op = bench.held_locks[ctx]["op"]
                bench.send_lock_evt(ctx, LE_GRANTED if op == LK_ACQUIRE else LE_RELEASED, 0x40)
        answered = {ctx for cycle, ctx, _ in bench.resp_log if cycle >= since}
        left = [ctx for ctx in left if ctx not in answered]
        if not left:
            return
        await bench.wait_cycles(1)
    raise AssertionError(f"ctx {left} never answered")


@cocotb.test()
async def test_case_pipe_wake_lost(dut):
    """model_pipe_wake_lost: a GET admitted around the owner's final release on an empty chain."""
    bench = await new_bench(dut, seed=42)
    bench.done_policy = lambda ctx: 1
    for offset in range(-2, 9):
        owner, late, _, since = await wake_race(bench, offset, [], "get")
        await finish_all(bench, [owner, late])
        await bench.drain(2000)
        if len(rd_cycles(bench, late, RD_BUCKET, since)) != 1:
            raise AssertionError(f"offset {offset}: late GET read its bucket {rd_cycles(bench, late, RD_BUCKET, since)}")
        if wakes_of(bench, late, since) > 1:
            raise AssertionError(f"offset {offset}: late GET woken twice")
        await entry_is_free(bench, H0, f"offset {offset}")
        await bench.drain()
        bench.log.info("offset %d: late GET served once, entry free afterwards", offset)
    await bench.check_free_list_full()


@cocotb.test()
async def test_case_pipe_wake_owner(dut):
    """model_pipe_wake_owner: a GET admitted as the WAKE hands the entry to a waiting PUT."""
    bench = await new_bench(dut, seed=43)
    bench.done_policy = lambda ctx: 1
    for offset in range(-2, 11):
        owner, late, (writer,), since = await wake_race(bench, offset, ["put"], "get")
        await bench.wait_until(lambda: writer in bench.held_reads, 60, "hand-over to the waiting PUT")

        # Hold the late GET back until the new owner releases
        await put_to_release(bench, writer)
        await no_start(bench, [late], 20, f"offset {offset}")
        if wakes_of(bench, late, since):
            raise AssertionError(f"offset {offset}: late GET woken while the new owner holds the entry")
        bench.send_lock_evt(writer, LE_RELEASED)
        await finish_all(bench, [late])
        await bench.drain()
        if lock_ops(bench, writer, since) != [LK_ACQUIRE, LK_RELEASE]:
            raise AssertionError(f"offset {offset}: new owner lock commands {lock_ops(bench, writer, since)}")
        release = max(cycle for cycle, x, cmd in bench.lock_log if x == writer)
        if first_rd(bench, late, since) <= release:
            raise AssertionError(f"offset {offset}: late GET read before the new owner released")
        await entry_is_free(bench, H0, f"offset {offset}")
        await bench.drain()
        bench.log.info("offset %d: waiting PUT owned the entry, late GET served after it", offset)
    await bench.check_free_list_full()


@cocotb.test()
async def test_case_pipe_wake_twice(dut):
    """model_pipe_wake_twice: a GET admitted as the WAKE removes the GET waiting ahead of it."""
    bench = await new_bench(dut, seed=44)
    bench.done_policy = lambda ctx: 1
    for offset in range(-2, 11):
        owner, late, (waiter,), since = await wake_race(bench, offset, ["get"], "get")
        await finish_all(bench, [owner, late, waiter])
        await bench.drain()
        for ctx, name in ((waiter, "waiting GET"), (late, "late GET")):
            reads = rd_cycles(bench, ctx, RD_BUCKET, since)
            if len(reads) != 1:
                raise AssertionError(f"offset {offset}: {name} read its bucket at {reads}")
            if wakes_of(bench, ctx, since) > 1:
                raise AssertionError(f"offset {offset}: {name} woken twice")
        if wakes_of(bench, waiter, since) != 1:
            raise AssertionError(f"offset {offset}: waiting GET woken {wakes_of(bench, waiter, since)} times")
        await entry_is_free(bench, H0, f"offset {offset}")
        await bench.drain()
        bench.log.info("offset %d: each GET woken at most once, entry free afterwards", offset)
    await bench.check_free_list_full()


# DELETE and conditional requests
H_DEL = 0x4D4D_12A5
H_DEL_OTHER = 0x1B1B_77A5
LINE_A = 0x3_0000_0080
LINE_B = 0x3_0000_00C0


async def expect_read(bench, ctx, kind, locked=False, limit=2000):
    """Wait for the next read of ctx and check its kind and lock mark."""
    await bench.wait_until(lambda: ctx in bench.held_reads, limit, f"read of ctx {ctx}")
    rd = bench.held_reads[ctx]
    if rd["kind"] != kind or rd["locked"] != locked:
        raise AssertionError(f"ctx {ctx}: read {rd}, expected {RD_NAMES[kind]} locked {locked}")
    return rd


async def expect_lock(bench, ctx, op, limit=200):
    """Wait for the next lock command of ctx and check its operation."""
    await bench.wait_until(lambda: ctx in bench.held_locks, limit, f"lock command of ctx {ctx}")
    cmd = bench.held_locks[ctx]
    if cmd["op"] != op:
        raise AssertionError(f"ctx {ctx}: lock command {cmd}, expected op {op}")
    return cmd


def answer_of(bench, ctx, since):
    got = [fields for cycle, x, fields in bench.resp_fields if x == ctx and cycle >= since]
    if len(got) != 1:
        raise AssertionError(f"ctx {ctx} answered {got}")
    return got[0]


def check_answer(bench, ctx, since, status, version, what):
    got = answer_of(bench, ctx, since)
    if (got["status"], got["version"]) != (status, version):
        raise AssertionError(f"{what}: ctx {ctx} answered {got}, expected status {status} "
                             f"version {version:#x}")
    bench.log.info("%s: status %d, version %#x", what, status, version)


async def writer_to_acquire(bench, ctx, line_addr, version, attempt=0):
    """Take a PUT or DELETE from its bucket read to its acquire."""
    rd = await expect_read(bench, ctx, RD_BUCKET)
    if not rd["is_put"]:
        raise AssertionError(f"ctx {ctx}: writer's bucket read without the PUT mark")
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=line_addr, lines=2)
    await expect_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=version, attempt=attempt)
    return await expect_lock(bench, ctx, LK_ACQUIRE)


@cocotb.test()
async def test_delete_flow(dut):
    """DELETE: first line before the lock, bucket read under it, restart without its slot, writes at the slot found."""
    bench = await new_bench(dut, seed=51)
    bench.done_policy = lambda ctx: 1
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, delete_req(H_DEL))
    await bench.wait_until(lambda: owner in bench.held_reads, 40, "bucket read of the DELETE")
    bench.admit(waiter, get_req(H_DEL))
    await no_start(bench, [waiter], 12, "GET behind a DELETE")

    # First lock: the slot is gone under the lock, so release and restart
    cmd = await writer_to_acquire(bench, owner, LINE_A, 0x60)
    if not cmd["is_put"] or cmd["conditional"]:
        raise AssertionError(f"DELETE acquire {cmd}")
    bench.send_lock_evt(owner, LE_GRANTED, 0x60)
    await expect_read(bench, owner, RD_BUCKET, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_FAIL)
    await expect_lock(bench, owner, LK_RESTART)
    bench.send_lock_evt(owner, LE_RELEASED, 0x62)
    rd = await expect_read(bench, owner, RD_BUCKET)
    if rd["fresh"]:
        raise AssertionError("bucket read after a restart marked fresh")

    # Second lock: the slot is found and the release carries the writes
    await no_start(bench, [waiter], 10, "GET behind a restarting DELETE")
    bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=1)
    await expect_read(bench, owner, RD_LINE0)
    bench.send_verdict(owner, verdict=VD_OBJECT_OK, version=0x80)
    await expect_lock(bench, owner, LK_ACQUIRE)
    bench.send_lock_evt(owner, LE_GRANTED, 0x80)
    await expect_read(bench, owner, RD_BUCKET, locked=True)
    bench.send_verdict(owner, verdict=VD_CHECK_OK, slot=5)
    cmd = await expect_lock(bench, owner, LK_RELEASE)
    if not cmd["delete_writes"] or cmd["lines"]:
        raise AssertionError(f"DELETE release {cmd}")
    await no_start(bench, [waiter], 10, "GET behind a releasing DELETE")
    bench.send_lock_evt(owner, LE_RELEASED, 0x82)

    # The waiter reads its bucket once the DELETE has answered
    await expect_read(bench, waiter, RD_BUCKET)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    ops = lock_ops(bench, owner, since)
    if ops != [LK_ACQUIRE, LK_RESTART, LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"DELETE lock commands {ops}")
    check_answer(bench, owner, since, ST_OK, 0x82, "DELETE")
    check_answer(bench, waiter, since, ST_NOT_FOUND, 0, "GET behind the DELETE")
    await bench.check_free_list_full()


@cocotb.test()
async def test_mismatch(dut):
    """VERSION_MISMATCH from the first line, after an LE_CHANGED restart and at admission."""
    bench = await new_bench(dut, seed=52)
    bench.done_policy = lambda ctx: 1

    # Conditional PUT: mismatch at the first line, no lock taken, the waiter starts
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, put_req(H_DEL, expected=0x40))
    await bench.wait_until(lambda: owner in bench.held_reads, 40, "bucket read")
    bench.admit(waiter, put_req(H_DEL))
    await expect_read(bench, owner, RD_BUCKET)
    bench.send_verdict(owner, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=2)
    await expect_read(bench, owner, RD_LINE0)
    await no_start(bench, [waiter], 8, "PUT behind a conditional PUT")
    bench.send_verdict(owner, verdict=VD_MISMATCH, version=0x44)
    await expect_read(bench, waiter, RD_BUCKET)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if lock_ops(bench, owner, since):
        raise AssertionError(f"mismatch sent lock commands {lock_ops(bench, owner, since)}")
    check_answer(bench, owner, since, ST_MISMATCH, 0x44, "conditional PUT mismatch")

    # Conditional DELETE: the CAS finds another even version, the next first line mismatches
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, delete_req(H_DEL, expected=0x10))
    cmd = await writer_to_acquire(bench, ctx, LINE_A, 0x10)
    if not cmd["conditional"] or cmd["version"] != 0x10:
        raise AssertionError(f"conditional acquire {cmd}")
    bench.send_lock_evt(ctx, LE_CHANGED, 0x14)
    rd = await expect_read(bench, ctx, RD_BUCKET)
    if not rd["charge"] or rd["fresh"]:
        raise AssertionError(f"bucket read after LE_CHANGED {rd}")
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=2)
    await expect_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_MISMATCH, version=0x14, attempt=1)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    check_answer(bench, ctx, since, ST_MISMATCH, 0x14, "conditional DELETE mismatch after LE_CHANGED")

    # Odd expected version: answered at admission with version zero
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    req = delete_req(H_DEL, expected=0x15)
    req.status = ST_MISMATCH
    bench.admit(ctx, req)
    await bench.drain()
    if [rd for c, x, rd in bench.rd_log if x == ctx and c >= since]:
        raise AssertionError("early mismatch read its bucket")
    check_answer(bench, ctx, since, ST_MISMATCH, 0, "early mismatch")
    await bench.check_free_list_full()


@cocotb.test()
async def test_changed_restart(dut):
    """LE_CHANGED: backoff of the next failed attempt, a charged bucket read, then the lock."""
    bench = await new_bench(dut, seed=53, backoff_base=64, backoff_max=3)
    bench.done_policy = lambda ctx: 1
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, put_req(H_DEL, new_lines=3, expected=0x20))
    await writer_to_acquire(bench, ctx, LINE_A, 0x20, attempt=1)
    delay = backoff_delay(2, 64, 3, bench.model.lfsr.value)
    bench.send_lock_evt(ctx, LE_CHANGED, 0x24)
    rd = await expect_read(bench, ctx, RD_BUCKET)
    changed = [c for c, x, source in bench.trace_log if x == ctx and source == SRC_LOCK][-1]
    expiry = [c for c, x, source in bench.trace_log if x == ctx and source == SRC_EXPIRY][-1]
    if expiry != changed + delay + EXPIRY_LATENCY:
        raise AssertionError(f"LE_CHANGED backoff of {expiry - changed} cycles, expected {delay} + "
                             f"{EXPIRY_LATENCY} for failed attempt 2")
    if not rd["charge"] or rd["fresh"] or not rd["is_put"]:
        raise AssertionError(f"bucket read after LE_CHANGED {rd}")

    # The next attempt takes the lock and answers with the release version
    bench.send_verdict(ctx, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=2)
    await expect_read(bench, ctx, RD_LINE0)
    bench.send_verdict(ctx, verdict=VD_OBJECT_OK, version=0x20, attempt=2)
    await expect_lock(bench, ctx, LK_ACQUIRE)
    bench.send_lock_evt(ctx, LE_GRANTED, 0x20)
    await expect_read(bench, ctx, RD_LINE0, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK)
    cmd = await expect_lock(bench, ctx, LK_RELEASE)
    if cmd["lines"] != 3 or cmd["delete_writes"]:
        raise AssertionError(f"PUT release {cmd}")
    bench.send_lock_evt(ctx, LE_RELEASED, 0x22)
    await bench.drain()
    charged = [rd for c, x, rd in bench.rd_log if x == ctx and c >= since and rd["charge"]]
    if len(charged) != 1:
        raise AssertionError(f"{len(charged)} charged reads")
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    check_answer(bench, ctx, since, ST_OK, 0x22, "conditional PUT after LE_CHANGED")
    await bench.check_free_list_full()


@cocotb.test()
async def test_changed_budget(dut):
    """LE_CHANGED on the last attempt of the budget answers BUSY and ends the slot."""
    bench = await new_bench(dut, seed=54)
    bench.done_policy = lambda ctx: 1
    owner, waiter = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, delete_req(H_DEL, expected=0x30))
    await bench.wait_until(lambda: owner in bench.held_reads, 40, "bucket read")
    bench.admit(waiter, delete_req(H_DEL))
    await writer_to_acquire(bench, owner, LINE_A, 0x30, attempt=RETRY_BUDGET - 1)
    await no_start(bench, [waiter], 8, "DELETE behind a conditional DELETE")
    bench.send_lock_evt(owner, LE_CHANGED, 0x36)

    # The waiting DELETE takes the entry and finds nothing
    await expect_read(bench, waiter, RD_BUCKET)
    bench.send_verdict(waiter, verdict=VD_NOT_FOUND)
    await bench.drain()
    if lock_ops(bench, owner, since) != [LK_ACQUIRE, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, owner, since)}")
    if any(x == owner and c >= since and rd["charge"] for c, x, rd in bench.rd_log):
        raise AssertionError("charged read after the budget was spent")
    check_answer(bench, owner, since, ST_BUSY, 0, "LE_CHANGED at the budget")
    check_answer(bench, waiter, since, ST_NOT_FOUND, 0, "DELETE behind it")

    # One attempt short of the budget restarts instead
    (ctx,) = await claim_contexts(bench, 1)
    since = bench.cycle
    bench.admit(ctx, put_req(H_DEL, expected=0x30))
    await writer_to_acquire(bench, ctx, LINE_A, 0x30, attempt=RETRY_BUDGET - 2)
    bench.send_lock_evt(ctx, LE_CHANGED, 0x36)
    rd = await expect_read(bench, ctx, RD_BUCKET)
    if not rd["charge"]:
        raise AssertionError("bucket read after LE_CHANGED without the charge")
    bench.send_verdict(ctx, verdict=VD_NOT_FOUND)
    await bench.drain()
    if lock_ops(bench, ctx, since) != [LK_ACQUIRE, LK_FINISH]:
        raise AssertionError(f"lock commands {lock_ops(bench, ctx, since)}")
    check_answer(bench, ctx, since, ST_NOT_FOUND, 0, "key gone after LE_CHANGED")
    await bench.check_free_list_full()


async def delete_to_release(bench, ctx, version):
    """Take a DELETE owner through its lock to the held release with its writes."""
    await writer_to_acquire(bench, ctx, LINE_A, version)
    bench.send_lock_evt(ctx, LE_GRANTED, version)
    await expect_read(bench, ctx, RD_BUCKET, locked=True)
    bench.send_verdict(ctx, verdict=VD_CHECK_OK, slot=2)
    cmd = await expect_lock(bench, ctx, LK_RELEASE)
    if not cmd["delete_writes"]:
        raise AssertionError(f"DELETE release {cmd}")


@cocotb.test()
async def test_locked_get_behind_delete(dut):
    """Locked GETs woken by a DELETE read the bucket first, directly or through a plain GET."""
    bench = await new_bench(dut, seed=55)
    bench.done_policy = lambda ctx: 1
    for found in (True, False):
        owner, plain, locked = await claim_contexts(bench, 3)
        since = bench.cycle
        bench.admit(owner, delete_req(H_DEL))
        await bench.wait_until(lambda: owner in bench.held_reads, 40, "bucket read of the DELETE")

        # A plain GET of the key waits; a GET of another key on the entry falls back and waits
        bench.admit(plain, get_req(H_DEL))
        bench.admit(locked, get_req(H_DEL_OTHER), latency=3)
        await expect_read(bench, locked, RD_BUCKET)
        bench.send_verdict(locked, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=2)
        await expect_read(bench, locked, RD_OBJECT)
        bench.send_verdict(locked, verdict=VD_FALLBACK, line_addr=LINE_B, lines=2, version=0x70,
                           attempt=RETRY_BUDGET)
        await no_start(bench, [plain, locked], 10, "GETs behind a DELETE")

        # The DELETE releases; the plain GET passes the mark to the locked GET
        await delete_to_release(bench, owner, 0x90)
        bench.send_lock_evt(owner, LE_RELEASED, 0x92)
        await expect_read(bench, plain, RD_BUCKET)
        rd = await expect_read(bench, locked, RD_BUCKET)
        woken = max(c for c, x, source in bench.trace_log if x == locked and source == SRC_WAKE)
        if any(x == locked and c >= woken for c, x, _ in bench.lock_log):
            raise AssertionError("locked GET sent a lock command before its bucket read")
        if rd["fresh"]:
            raise AssertionError("woken locked GET's bucket read marked fresh")
        bench.send_verdict(plain, verdict=VD_NOT_FOUND)
        if found:
            # It finds its key again on the locked path and answers v + 2 of its release
            bench.send_verdict(locked, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=2)
            await expect_read(bench, locked, RD_LINE0)
            bench.send_verdict(locked, verdict=VD_OBJECT_OK, version=0x74)
            cmd = await expect_lock(bench, locked, LK_ACQUIRE)
            if cmd["version"] != 0x74 or cmd["is_put"]:
                raise AssertionError(f"locked GET acquire {cmd}")
            bench.send_lock_evt(locked, LE_GRANTED, 0x74)
            await expect_read(bench, locked, RD_OBJECT, locked=True)
            bench.send_verdict(locked, verdict=VD_CHECK_OK, value_len=9)
            await expect_lock(bench, locked, LK_RELEASE)
            bench.send_lock_evt(locked, LE_RELEASED, 0x76)
        else:
            bench.send_verdict(locked, verdict=VD_NOT_FOUND)
        await bench.drain()
        check_answer(bench, owner, since, ST_OK, 0x92, "DELETE")
        check_answer(bench, plain, since, ST_NOT_FOUND, 0, "plain GET behind the DELETE")
        if found:
            check_answer(bench, locked, since, ST_OK, 0x76, "locked GET behind the DELETE")
            if answer_of(bench, locked, since)["value_len"] != 9:
                raise AssertionError("locked GET answered without its value length")
            if lock_ops(bench, locked, since) != [LK_ACQUIRE, LK_RELEASE]:
                raise AssertionError(f"locked GET lock commands {lock_ops(bench, locked, since)}")
        else:
            check_answer(bench, locked, since, ST_NOT_FOUND, 0, "locked GET behind the DELETE")
            if lock_ops(bench, locked, since):
                raise AssertionError(f"locked GET lock commands {lock_ops(bench, locked, since)}")
    await bench.check_free_list_full()


@cocotb.test()
async def test_locked_get_not_live(dut):
    """A locked GET whose first line finds its object not live restarts at the bucket read: with its slot through
    LK_RESTART, which answers BUSY once the lease is over, and without a slot after a DELETE's wake at once."""
    bench = await new_bench(dut, seed=56)
    bench.done_policy = lambda ctx: 1

    # A locked GET with its slot, restarted once under the lock
    for lease_left in (True, False):
        (getter,) = await claim_contexts(bench, 1)
        since = bench.cycle
        bench.admit(getter, get_req(H_DEL_OTHER))
        await expect_read(bench, getter, RD_BUCKET)
        bench.send_verdict(getter, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=2)
        await expect_read(bench, getter, RD_OBJECT)
        bench.send_verdict(getter, verdict=VD_FALLBACK, line_addr=LINE_A, lines=2, version=0x40,
                           attempt=RETRY_BUDGET)
        await expect_lock(bench, getter, LK_ACQUIRE)
        bench.send_lock_evt(getter, LE_GRANTED, 0x40)
        await expect_read(bench, getter, RD_OBJECT, locked=True)
        bench.send_verdict(getter, verdict=VD_CHECK_FAIL)
        await expect_lock(bench, getter, LK_RESTART)
        bench.send_lock_evt(getter, LE_RELEASED, 0x42)
        await expect_read(bench, getter, RD_BUCKET)

        # The restart's candidate was moved away: a restart without a write, then the next object
        bench.send_verdict(getter, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=1)
        await expect_read(bench, getter, RD_LINE0)
        bench.send_verdict(getter, verdict=VD_CHECK_FAIL)
        await expect_lock(bench, getter, LK_RESTART)
        if not lease_left:
            bench.send_lock_evt(getter, LE_BUSY)
            await bench.drain()
            check_answer(bench, getter, since, ST_BUSY, 0, "locked GET out of lease at a not-live first line")
            continue
        bench.send_lock_evt(getter, LE_RELEASED, 0)
        rd = await expect_read(bench, getter, RD_BUCKET)
        if rd["fresh"]:
            raise AssertionError("bucket read after a not-live first line marked fresh")
        bench.send_verdict(getter, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=2)
        await expect_read(bench, getter, RD_LINE0)
        bench.send_verdict(getter, verdict=VD_OBJECT_OK, version=0x50)
        cmd = await expect_lock(bench, getter, LK_ACQUIRE)
        if cmd["version"] != 0x50 or cmd["lines"] != 2:
            raise AssertionError(f"locked GET acquire after the restart {cmd}")
        bench.send_lock_evt(getter, LE_GRANTED, 0x50)
        await expect_read(bench, getter, RD_OBJECT, locked=True)
        bench.send_verdict(getter, verdict=VD_CHECK_OK, value_len=5)
        await expect_lock(bench, getter, LK_RELEASE)
        bench.send_lock_evt(getter, LE_RELEASED, 0x52)
        await bench.drain()
        check_answer(bench, getter, since, ST_OK, 0x52, "locked GET after a not-live first line")
        ops = lock_ops(bench, getter, since)
        if ops != [LK_ACQUIRE, LK_RESTART, LK_RESTART, LK_ACQUIRE, LK_RELEASE]:
            raise AssertionError(f"locked GET lock commands {ops}")

    # A locked GET woken by a DELETE's release holds no slot, so it reads the bucket again at once
    owner, locked = await claim_contexts(bench, 2)
    since = bench.cycle
    bench.admit(owner, delete_req(H_DEL))
    await bench.wait_until(lambda: owner in bench.held_reads, 40, "bucket read of the DELETE")
    bench.admit(locked, get_req(H_DEL_OTHER), latency=3)
    await expect_read(bench, locked, RD_BUCKET)
    bench.send_verdict(locked, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=2)
    await expect_read(bench, locked, RD_OBJECT)
    bench.send_verdict(locked, verdict=VD_FALLBACK, line_addr=LINE_B, lines=2, version=0x70, attempt=RETRY_BUDGET)
    await delete_to_release(bench, owner, 0x90)
    bench.send_lock_evt(owner, LE_RELEASED, 0x92)
    await expect_read(bench, locked, RD_BUCKET)
    bench.send_verdict(locked, verdict=VD_CANDIDATE, line_addr=LINE_A, lines=1)
    await expect_read(bench, locked, RD_LINE0)
    bench.send_verdict(locked, verdict=VD_CHECK_FAIL)
    rd = await expect_read(bench, locked, RD_BUCKET)
    if rd["fresh"] or lock_ops(bench, locked, since):
        raise AssertionError(f"woken GET's bucket read {rd}, lock commands {lock_ops(bench, locked, since)}")
    bench.send_verdict(locked, verdict=VD_CANDIDATE, line_addr=LINE_B, lines=2)
    await expect_read(bench, locked, RD_LINE0)
    bench.send_verdict(locked, verdict=VD_OBJECT_OK, version=0x74)
    await expect_lock(bench, locked, LK_ACQUIRE)
    bench.send_lock_evt(locked, LE_GRANTED, 0x74)
    await expect_read(bench, locked, RD_OBJECT, locked=True)
    bench.send_verdict(locked, verdict=VD_CHECK_OK, value_len=9)
    await expect_lock(bench, locked, LK_RELEASE)
    bench.send_lock_evt(locked, LE_RELEASED, 0x76)
    await bench.drain()
    check_answer(bench, owner, since, ST_OK, 0x92, "DELETE")
    check_answer(bench, locked, since, ST_OK, 0x76, "woken GET after a not-live first line")
    if lock_ops(bench, locked, since) != [LK_ACQUIRE, LK_RELEASE]:
        raise AssertionError(f"woken GET lock commands {lock_ops(bench, locked, since)}")
    await bench.check_free_list_full()


class Release11Traffic(RandomTraffic):
    """Random traffic with DELETEs, conditional requests, mismatches and LE_CHANGED."""

    def __init__(self, bench):
        super().__init__(bench)
        self.requests = {}

    def on_claim(self, ctx):
        rng = self.rng
        kind = self.pick([("get", 45), ("put", 25), ("delete", 30)])
        writes = kind != "get"
        conditional = writes and rng.random() < 0.6
        status = ST_OK
        if rng.random() < 0.04:
            status = rng.choice([ST_UNSUPPORTED, ST_BAD_TABLE, ST_MISMATCH])
        req = Request(is_put=kind == "put", table=rng.randrange(8), hash=rng.choice(self.keys),
                      new_lines=rng.randint(1, 8) if kind == "put" else 0, status=status,
                      is_delete=kind == "delete", conditional=conditional,
                      expected=rng.getrandbits(31) * 2 if conditional else 0)
        self.requests[ctx] = req
        self.bench.admit(ctx, req, latency=rng.randint(1, 12), drop=rng.random() < 0.05)

    def read(self, ctx, rd):
        rng = self.rng
        req = self.requests[ctx]
        if rd["kind"] == RD_BUCKET and rd["charge"]:
            self.attempts[ctx] = self.attempts.get(ctx, 0) + 1
        if rd["locked"] and rd["kind"] == RD_BUCKET:
            choice = self.pick([("ok", 65), ("fail", 30), ("err", 5)])
            verdict = {"ok": dict(verdict=VD_CHECK_OK, slot=rng.randrange(8)),
                       "fail": dict(verdict=VD_CHECK_FAIL), "err": dict(verdict=VD_ERROR)}[choice]
            return rng.randint(1, 30), verdict
        if rd["kind"] == RD_LINE0 and not rd["locked"] and req.conditional:
            choice = self.pick([("cand", 10), ("none", 10), ("ok", 55), ("mismatch", 20), ("err", 5)])
            if choice == "mismatch":
                return rng.randint(1, 30), dict(verdict=VD_MISMATCH, version=rng.getrandbits(31) * 2)
            if choice == "ok":
                return rng.randint(1, 30), dict(verdict=VD_OBJECT_OK, version=req.expected,
                                                attempt=self.attempts.get(ctx, 0))
            if choice == "cand":
                return rng.randint(1, 30), dict(verdict=VD_CANDIDATE, line_addr=rng.getrandbits(44),
                                                lines=rng.randint(1, 8))
            return rng.randint(1, 30), dict(verdict=VD_NOT_FOUND if choice == "none" else VD_ERROR)
        latency, verdict = super().read(ctx, rd)
        if req.is_delete and verdict["verdict"] == VD_TOO_LARGE:
            verdict = dict(verdict=VD_NOT_FOUND)
        if verdict["verdict"] == VD_OBJECT_OK:
            verdict["attempt"] = self.attempts.get(ctx, 0)
        return latency, verdict

    def lock(self, ctx, cmd):
        rng = self.rng
        if cmd["op"] == LK_ACQUIRE and cmd["conditional"] and rng.random() < 0.3:
            return rng.randint(1, 40), dict(evt=LE_CHANGED, version=rng.getrandbits(31) * 2)
        latency, evt = super().lock(ctx, cmd)
        if cmd["op"] == LK_RELEASE and evt["evt"] == LE_RELEASED:
            evt["version"] = (cmd["version"] + 2) & STAMP_MASK
        return latency, evt


@cocotb.test()
async def test_random_delete_conditional(dut):
    """Random traffic with DELETEs and conditional requests against the model, seed 5."""
    bench = await random_run(dut, 5, traffic_class=Release11Traffic)
    evts = [source for _, _, source in bench.trace_log]
    statuses = [status for _, _, status in bench.resp_log]
    writes = sum(1 for _, _, cmd in bench.lock_log if cmd.get("delete_writes"))
    changed = sum(1 for _, _, rd in bench.rd_log if rd["charge"])
    bench.log.info("%d decisions, %d mismatches, %d DELETE releases, %d charged reads",
                   len(evts), statuses.count(ST_MISMATCH), writes, changed)
    if not (statuses.count(ST_MISMATCH) and writes and changed):
        raise AssertionError("random run missed mismatches, DELETE writes or LE_CHANGED restarts")
