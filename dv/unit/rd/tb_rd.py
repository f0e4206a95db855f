"""Read engine unit tests."""

import cocotb
from cocotb.clock import Clock
import os

from cocotb.triggers import FallingEdge, ReadOnly, Timer

from rd_model import (
    CPL_CA,
    CPL_UR,
    ERR_CPL_MALFORMED,
    ERR_CPL_STATUS,
    ERR_CPL_TIMEOUT,
    LINE,
    MALFORMED_KINDS,
    RD_BUCKET,
    RD_LINE0,
    RD_OBJECT,
    RD_VERSION,
    RS_CPL_ERROR,
    RS_MALFORMED,
    RS_OK,
    RS_REFUSED,
    RS_TIMEOUT,
    TLP_CPLD,
    TLP_MRD,
    BufferModel,
    Command,
    HostMemory,
    QuarantineModel,
    Request,
    beat,
    cpl_malformed,
    new_rng,
    random_object,
)

TIMEOUT_DEFAULT = 200000
QUARANTINE_MAX_RESET = 32
TABLES = 8
CTX_W = 7
PUT_EN = int(os.environ.get("RD_PUT_EN", "1"))

# Quarantine count width and tag slot states, as read inside the read engine
COUNT_W = 9
SLOT_FREE, SLOT_PENDING, SLOT_QUARANTINE, SLOT_MALFORMED = 0, 1, 2, 3


class Bench:
    """Drives every port of the read engine once per cycle, on the falling edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = new_rng(seed)
        self.mem = HostMemory(self.rng)
        self.buffer = BufferModel()
        self.cycle = 0
        self.in_reset = False
        self.reset_cycles = 0
        self.after_reset = []
        self.cpl_timeout = TIMEOUT_DEFAULT
        self.quarantine_max = QUARANTINE_MAX_RESET
        # commands
        self.cmd_queue = []
        self.open = {}
        self.finished = []
        self.expected_requests = {}
        # link core
        self.requests = {}
        self.all_requests = []
        self.inject_queue = []
        self.current = []
        self.txreq_ready_prob = 1.0
        self.cpl_gap_prob = 0.0
        self.latency = (20, 120)
        self.split_prob = 0.5
        self.hold_new = None
        self.sent_delay = None
        self.sent_queue = []
        self.error_plan = {}
        self.max_pending = 0
        # buffer ports
        self.stage_queue = []
        self.stage_offer = None
        self.stage_busy_cycles = 0
        self.stage_accepted = 0
        self.stage_log = []
        self.copy_queue = []
        self.copy_offer = None
        self.copy_busy_cycles = 0
        self.copy_behind_completion = 0
        self.copy_log = []
        self.read_offer = {0: None, 1: None}
        self.read_queue = []
        self.read_pending = {0: [], 1: []}
        self.read_results = []
        self.read_contended = 0
        # events
        self.stats = {"timeout": 0, "error": 0, "stale": 0, "malformed": 0, "refused": 0}
        self.errors = []
        self.reset_faults = []
        self.messages = []
        self.request_log = []

    # Setup and waiting

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2604, unit="ps").start())
        self.idle_inputs()
        self.dut.rst_n.value = 0
        self.dut.cpl_timeout.value = self.cpl_timeout
        self.dut.quarantine_max.value = self.quarantine_max
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.check_first_cycle())
        cocotb.start_soon(self.loop())
        await self.cycles(4)

    def idle_inputs(self):
        d = self.dut
        for name in ("rdcmd_valid", "cpl_valid", "stage_valid", "copy_valid", "value_req_valid",
                     "image_req_valid", "sent_valid", "sent_tag"):
            getattr(d, name).value = 0
        d.txreq_ready.value = 0
        for name in ("rdcmd_ctx", "rdcmd_kind", "rdcmd_table", "rdcmd_addr", "rdcmd_lines", "rdcmd_meta",
                     "cpl_sop", "cpl_eop", "cpl_type", "cpl_tag", "cpl_status", "cpl_byte_count",
                     "cpl_lower_addr", "cpl_len", "cpl_data", "cpl_be", "stage_ctx", "stage_line",
                     "stage_data", "copy_ctx", "copy_line", "copy_data", "value_req_ctx", "value_req_line", "image_req_ctx", "image_req_line"):
            getattr(d, name).value = 0

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        if not condition():
            self.dump()
        assert condition(), f"timed out after {limit} cycles waiting for {what}"

    def dump(self):
        log = self.dut._log
        log.info("cycle %d: %d commands open, %d queued", self.cycle, len(self.open), len(self.cmd_queue))
        for cmd in list(self.open.values())[:8]:
            log.info("  open %s got_line %s requests %s", cmd.describe(), cmd.got_line,
                     [(hex(r.tag), r.delivered, len(r.completions), r.hold_after) for r in cmd.requests])

    def set_timeout(self, cycles):
        self.cpl_timeout = cycles
        self.dut.cpl_timeout.value = cycles

    def set_quarantine_max(self, slots):
        self.quarantine_max = slots
        self.dut.quarantine_max.value = slots

    # Commands

    def send(self, cmd):
        self.cmd_queue.append(cmd)
        return cmd

    def idle(self):
        return not self.cmd_queue and not self.open

    # Main loop

    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.reset_cycles > 0:
                self.reset_step()
                continue
            self.monitor()
            self.drive()
            # Copy readies depend on the copy inputs of the same cycle, and the staging and read
            # readies on the copy's grant, so every ready is sampled once the inputs settle
            await ReadOnly()
            self.sample_ports()

    def reset_step(self):
        d = self.dut
        self.reset_cycles -= 1
        self.reset_steps += 1
        self.idle_inputs()
        # The first step may share its edge with the call that started the reset
        if self.reset_steps >= 2:
            assert int(d.stage_ready.value) == 0, "staging ready in reset"
            assert int(d.copy_ready.value) == 0, "copy ready in reset"
            assert int(d.value_req_ready.value) == 0, "read ready in reset"
            assert int(d.image_req_ready.value) == 0, "read ready in reset"
        if self.reset_steps >= 3:
            assert int(d.txreq_valid.value) == 0, "request offered in reset"
            assert int(d.rdval_valid.value) == 0, "message sent in reset"
        if self.reset_cycles == 0:
            d.rst_n.value = 1
            self.in_reset = False
            self.cmd_queue = list(self.after_reset) + self.cmd_queue
            self.after_reset = []
            self.drive()
            cocotb.start_soon(self.check_first_cycle())

    async def reset(self, cycles, then=()):
        """Reset in mid-traffic; the link core forgets every request sent before it."""
        self.dut._log.info("cycle %d: reset for %d cycles with %d requests outstanding",
                           self.cycle, cycles, len(self.requests))
        self.reset_start = self.cycle
        self.reset_steps = 0
        self.reset_cycles = cycles + 1
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.idle_inputs()
        self.requests.clear()
        self.sent_queue = []
        self.current = []
        self.inject_queue = []
        self.open.clear()
        self.cmd_queue = []
        self.expected_requests.clear()
        self.read_pending = {0: [], 1: []}
        self.stage_queue = []
        self.stage_offer = None
        self.copy_queue = []
        self.copy_offer = None
        self.read_queue = []
        self.read_offer = {0: None, 1: None}
        self.after_reset = list(then)
        await self.wait_for(lambda: not self.in_reset, cycles + 4, "reset end")

    # Sampling outputs

    async def check_first_cycle(self):
        """Sample the ports once the release of reset has settled, before the next edge."""
        await Timer(1, unit="ps")
        for name in ("stage_ready", "copy_ready", "value_req_ready", "image_req_ready", "txreq_valid", "rdval_valid"):
            if int(getattr(self.dut, name).value):
                self.reset_faults.append((self.cycle, name))

    def monitor(self):
        d = self.dut
        self.check_txreq()
        if int(d.rdval_valid.value):
            self.check_message()
        if int(d.stat_timeout.value):
            self.stats["timeout"] += 1
        if int(d.stat_error.value):
            self.stats["error"] += 1
        if int(d.stat_stale.value):
            self.stats["stale"] += 1
        if int(d.stat_malformed.value):
            self.stats["malformed"] += 1
        if int(d.stat_refused.value):
            self.stats["refused"] += 1
        assert int(d.stat_other.value) == 0, "read engine touched another unit's counter"
        if int(d.err_valid.value):
            self.errors.append((self.cycle, int(d.err_code.value), int(d.err_addr.value),
                                int(d.err_info.value)))
        for port, prefix in ((0, "value"), (1, "image")):
            if int(getattr(d, prefix + "_rsp_valid").value):
                assert self.read_pending[port], f"{prefix} response without a request"
                ctx, line, expect = self.read_pending[port].pop(0)
                data = int(getattr(d, prefix + "_rsp_data").value).to_bytes(LINE, "little")
                self.read_results.append((ctx, line, data))
                if expect is not None:
                    assert data == expect, f"buffer ctx {ctx} line {line} differs from the model"

    def check_txreq(self):
        d = self.dut
        if not int(d.txreq_valid.value):
            return
        ready = int(self.rng.random() < self.txreq_ready_prob)
        d.txreq_ready.value = ready
        if not ready:
            return
        tag = int(d.txreq_tag.value)
        addr = int(d.txreq_addr.value)
        len_dw = int(d.txreq_len.value)
        assert int(d.txreq_type.value) == TLP_MRD
        assert int(d.txreq_sop.value) == 1 and int(d.txreq_eop.value) == 1
        assert int(d.txreq_be.value) == 0
        assert tag >> 8 in (1, 2), f"tag {tag:#x} has illegal bits 9:8"
        assert int(d.txreq_ro.value) == 0
        assert all(r.tag != tag for r in self.requests.values()), f"tag {tag:#x} reused while pending"
        assert addr in self.expected_requests, f"unexpected read at {addr:#x}"
        cmd, index, first_line = self.expected_requests.pop(addr)
        want_addr, want_len, _, _ = cmd.split()[index]
        assert len_dw == want_len, f"{cmd.describe()}: request {index} length {len_dw} DW, expected {want_len}"
        assert int(d.txreq_first_be.value) == 0xF
        assert int(d.txreq_last_be.value) == (0 if len_dw == 1 else 0xF)
        assert int(d.txreq_req_id.value) == 0x100 + cmd.table
        assert int(d.txreq_ido.value) == cmd.table & 1
        if index > 0:
            first = cmd.requests[0]
            assert first.first_cpl_cycle is not None and first.first_cpl_cycle < self.cycle, (
                f"{cmd.describe()}: request {index} issued before the first completion of request 0")
        request = Request(cmd, index, tag, addr, len_dw, first_line, self.cycle)
        low, high = self.latency
        request.latency = self.rng.randint(low, high)
        request.ready_cycle = None
        plan = self.error_plan.get((cmd.ctx, index))
        request.build(self.mem, self.rng.random() < self.split_prob if plan is None else plan[0],
                      error_at=None if plan is None else plan[1],
                      error_status=CPL_CA if plan is None else plan[2])
        if self.hold_new is not None:
            request.hold_after = self.hold_new(request)
        cmd.requests.append(request)
        self.requests[tag] = request
        self.all_requests.append(request)
        self.request_log.append((self.cycle, tag, addr, cmd.ctx, index))
        self.max_pending = max(self.max_pending, len(self.requests))
        delay = 0 if self.sent_delay is None else self.sent_delay(request)
        self.sent_queue.append((self.cycle + delay, request))
        self.sent_queue.sort(key=lambda item: item[0])

    def check_message(self):
        d = self.dut
        ctx = int(d.rdval_ctx.value)
        line_valid = int(d.rdval_line_valid.value)
        done = int(d.rdval_done.value)
        self.messages.append((self.cycle, ctx, line_valid, done))
        assert line_valid or done, "empty validator message"
        assert ctx in self.open, f"message for ctx {ctx} with no command open"
        cmd = self.open[ctx]
        assert int(d.rdval_kind.value) == cmd.kind, f"{cmd.describe()}: wrong kind"
        assert int(d.rdval_meta.value) == cmd.meta, f"{cmd.describe()}: wrong meta"
        if line_valid:
            assert cmd.expect_line is not False, f"{cmd.describe()}: unexpected line message"
            assert not cmd.got_line, f"{cmd.describe()}: second line message"
            data = int(d.rdval_data.value).to_bytes(LINE, "little")
            assert data == cmd.expected_line(self.mem), f"{cmd.describe()}: line data differs"
            cmd.got_line = True
        if done:
            status = int(d.rdval_status.value)
            assert status == cmd.expect_status, (
                f"{cmd.describe()}: status {status}, expected {cmd.expect_status}")
            if cmd.expect_line is True:
                assert cmd.got_line, f"{cmd.describe()}: done without its line message"
            cmd.done_cycle = self.cycle
            del self.open[ctx]
            # Requests of the command that were never issued will not come
            for addr in [a for a, (c, _, _) in self.expected_requests.items() if c is cmd]:
                del self.expected_requests[addr]
            self.finished.append(cmd)
            if cmd.kind == RD_OBJECT:
                for line in range(cmd.lines):
                    if status == RS_OK:
                        self.buffer.set(ctx, line, self.mem.line(cmd.addr // LINE + line))
                    else:
                        self.buffer.forget(ctx, line)

    # Driving inputs

    def drive(self):
        self.drive_sent()
        self.drive_command()
        self.drive_completion()
        self.drive_copy()
        self.drive_stage()
        self.drive_reads()

    def drive_sent(self):
        """Report one request per cycle as taken on the transmit stream, in the cycle it falls due."""
        d = self.dut
        d.sent_valid.value = 0
        if not self.sent_queue or self.sent_queue[0][0] > self.cycle:
            return
        _, request = self.sent_queue.pop(0)
        d.sent_valid.value = 1
        d.sent_tag.value = request.tag
        request.sent_cycle = self.cycle
        request.ready_cycle = self.cycle + request.latency

    def drive_command(self):
        d = self.dut
        d.rdcmd_valid.value = 0
        for i, cmd in enumerate(self.cmd_queue):
            if cmd.ctx in self.open:
                continue
            del self.cmd_queue[i]
            d.rdcmd_valid.value = 1
            d.rdcmd_ctx.value = cmd.ctx
            d.rdcmd_kind.value = cmd.kind
            d.rdcmd_table.value = cmd.table
            d.rdcmd_addr.value = cmd.addr
            d.rdcmd_lines.value = cmd.lines
            d.rdcmd_meta.value = cmd.meta
            self.open[cmd.ctx] = cmd
            cmd.push_cycle = self.cycle
            for index, (addr, _, first_line, _) in enumerate(cmd.split()):
                assert addr not in self.expected_requests, "test reuses an address in flight"
                self.expected_requests[addr] = (cmd, index, first_line)
            return

    def drive_completion(self):
        d = self.dut
        if not self.current:
            self.current = self.next_completion()
        if not self.current:
            d.cpl_valid.value = 0
            return
        b, request = self.current.pop(0)
        if request is not None and b["sop"] and request.first_cpl_cycle is None:
            request.first_cpl_cycle = self.cycle
        d.cpl_valid.value = 1
        d.cpl_sop.value = b["sop"]
        d.cpl_eop.value = b["eop"]
        d.cpl_type.value = b["ttype"]
        d.cpl_tag.value = b["tag"]
        d.cpl_status.value = b["status"]
        d.cpl_byte_count.value = b["byte_count"]
        d.cpl_lower_addr.value = b["lower_addr"]
        d.cpl_len.value = b["length"]
        d.cpl_data.value = b["data"]
        d.cpl_be.value = b["be"]

    def next_completion(self):
        if self.inject_queue:
            item = self.inject_queue.pop(0)
            beats, hook = item if isinstance(item, tuple) else (item, None)
            if hook is not None:
                hook(self.cycle)
            return [(b, None) for b in beats]
        if self.rng.random() < self.cpl_gap_prob:
            return []
        ready = [r for r in self.requests.values() if r.schedulable(self.cycle)]
        if not ready:
            return []
        request = self.rng.choice(ready)
        beats = request.completions[request.delivered]
        request.delivered += 1
        if request.delivered == len(request.completions):
            del self.requests[request.tag]
        return [(b, request) for b in beats]

    def release(self, request, after=None):
        request.hold_after = after

    def drive_stage(self):
        d = self.dut
        if self.stage_offer is None and self.stage_queue:
            self.stage_offer = self.stage_queue.pop(0)
        if self.stage_offer is None:
            d.stage_valid.value = 0
            return
        ctx, line, data = self.stage_offer
        d.stage_valid.value = 1
        d.stage_ctx.value = ctx
        d.stage_line.value = line
        d.stage_data.value = int.from_bytes(data, "little")

    def drive_copy(self):
        d = self.dut
        if self.copy_offer is None and self.copy_queue:
            self.copy_offer = self.copy_queue.pop(0)
        if self.copy_offer is None:
            d.copy_valid.value = 0
            return
        ctx, line, data = self.copy_offer
        d.copy_valid.value = 1
        d.copy_ctx.value = ctx
        d.copy_line.value = line
        d.copy_data.value = int.from_bytes(data, "little")

    def drive_reads(self):
        d = self.dut
        for port, prefix in ((0, "value"), (1, "image")):
            if self.read_offer[port] is None:
                for item in self.read_queue:
                    if item[0] == port:
                        self.read_queue.remove(item)
                        self.read_offer[port] = item
                        break
            item = self.read_offer[port]
            if item is None:
                getattr(d, prefix + "_req_valid").value = 0
                continue
            _, ctx, line = item
            getattr(d, prefix + "_req_valid").value = 1
            getattr(d, prefix + "_req_ctx").value = ctx
            getattr(d, prefix + "_req_line").value = line

    def sample_ports(self):
        """Take each offer whose ready is high; the write or read happens at the next edge."""
        d = self.dut
        if self.reset_cycles > 0:
            return
        if self.stage_offer is not None:
            if int(d.stage_ready.value):
                ctx, line, data = self.stage_offer
                self.buffer.set(ctx, line, data)
                self.stage_accepted += 1
                self.stage_log.append((self.cycle, ctx, line))
                self.stage_offer = None
            else:
                self.stage_busy_cycles += 1
        if self.copy_offer is not None:
            if int(d.copy_ready.value):
                ctx, line, data = self.copy_offer
                self.buffer.set(ctx, line, data)
                self.copy_log.append((self.cycle, ctx, line))
                self.copy_offer = None
            else:
                self.copy_busy_cycles += 1
                inner = self.dut.u_dut
                if int(inner.write_valid.value) and (int(inner.write_line.value) & 3) == (self.copy_offer[1] & 3):
                    self.copy_behind_completion += 1
        for port, prefix in ((0, "value"), (1, "image")):
            item = self.read_offer[port]
            if item is None:
                continue
            if int(getattr(d, prefix + "_req_ready").value):
                _, ctx, line = item
                self.read_pending[port].append((ctx, line, self.buffer.get(ctx, line)))
                self.read_offer[port] = None
            else:
                self.read_contended += 1

    # Helpers for tests

    def send_at(self, request, cycle):
        """Move the send notice of a request that is still held back to the given cycle."""
        entries = [item for item in self.sent_queue if item[1] is request]
        assert entries, "request has no send notice waiting"
        self.sent_queue.remove(entries[0])
        self.sent_queue.append((cycle, request))
        self.sent_queue.sort(key=lambda item: item[0])

    def slot_state(self, slot):
        return (int(self.dut.u_dut.u_tags.state.value) >> (2 * slot)) & 3

    def slot_restamp(self, slot):
        return (int(self.dut.u_dut.u_tags.restamp.value) >> slot) & 1

    def quarantine_count(self, table):
        return (int(self.dut.u_dut.u_bound.count.value) >> (COUNT_W * table)) & ((1 << COUNT_W) - 1)

    def quarantine_counts(self):
        return [self.quarantine_count(table) for table in range(TABLES)]

    def head_ctx(self):
        """Context of the command at the issue stage, the top bits of its request."""
        value = self.dut.u_dut.u_issue.new_req.value
        return int(value) >> (len(value) - CTX_W)

    def stage_line(self, ctx, line, data):
        self.stage_queue.append((ctx, line, data))

    def copy_line(self, ctx, line, data):
        self.copy_queue.append((ctx, line, data))

    def read_line(self, ctx, line, port=None):
        # The image reader exists only in a build with the PUT path
        if port is None:
            port = self.rng.randrange(2) if PUT_EN else 0
        self.read_queue.append((port, ctx, line))

    def writes_idle(self):
        return not (self.stage_queue or self.stage_offer or self.copy_queue or self.copy_offer)

    def reads_idle(self):
        return not (self.read_queue or self.read_offer[0] or self.read_offer[1])

    async def check_regions(self, ctxs, lines=range(8)):
        count = len(self.read_results)
        total = 0
        for ctx in ctxs:
            for line in lines:
                self.read_line(ctx, line)
                total += 1
        await self.wait_for(lambda: len(self.read_results) >= count + total, 20 * total + 100,
                            "buffer reads")
        return self.read_results[count:]


def object_cmd(ctx, base, lines, offset, table=0, meta=0):
    return Command(ctx=ctx, kind=RD_OBJECT, table=table, addr=base + offset * LINE, lines=lines, meta=meta)


def refused(cmd):
    cmd.expect_status = RS_REFUSED
    cmd.expect_line = False
    return cmd


async def quarantine_malformed(bench, model, ctx, table, addr, kind="no_data"):
    """End a bucket read of the table with a malformed completion and return its tag."""
    cmd = Command(ctx=ctx, kind=RD_BUCKET, table=table, addr=addr, meta=ctx, expect_status=RS_MALFORMED,
                  expect_line=False)
    held = bench.hold_new
    bench.hold_new = lambda request: 0 if request.cmd is cmd else (held(request) if held else None)
    bench.send(cmd)
    await bench.wait_for(lambda: cmd.requests, 200, "request to quarantine")
    bench.hold_new = held
    request = cmd.requests[0]
    del bench.requests[request.tag]
    bench.inject_queue.append(request.malformed_piece(0, kind, bench.rng))
    await bench.wait_for(lambda: cmd.done_cycle is not None, 200, "malformed read done")
    model.enter(request.tag & 0xFF, table)
    return request.tag


@cocotb.test()
async def test_reads(dut):
    """Bucket, version, line-0 and object reads with random splits and interleaving."""
    bench = Bench(dut, 11)
    await bench.start()
    bench.txreq_ready_prob = 0.7
    bench.split_prob = 0.5
    rng = bench.rng
    issued = 0
    last_object = {}
    total = 600
    next_base = 0x1000_0000
    while issued < total:
        ctx = rng.randrange(128)
        if ctx in bench.open or any(c.ctx == ctx for c in bench.cmd_queue):
            await bench.cycles(1)
            continue
        kind = rng.choice([RD_BUCKET, RD_OBJECT, RD_OBJECT, RD_VERSION, RD_LINE0])
        table = rng.randrange(8)
        meta = rng.getrandbits(23)
        base = next_base
        next_base += 0x1000
        if kind == RD_OBJECT:
            lines, offset = random_object(rng)
            cmd = Command(ctx=ctx, kind=kind, table=table, addr=base + offset * LINE, lines=lines, meta=meta)
            last_object[ctx] = cmd
        else:
            cmd = Command(ctx=ctx, kind=kind, table=table, addr=base, meta=meta)
        bench.send(cmd)
        issued += 1
        if issued % 100 == 0:
            dut._log.info("cycle %d: %d commands sent, %d finished", bench.cycle, issued, len(bench.finished))
        if rng.random() < 0.3:
            await bench.cycles(1)
    await bench.wait_for(bench.idle, 60000, "all commands done")
    assert len(bench.finished) == total
    kinds = {k: sum(1 for c in bench.finished if c.kind == k) for k in (RD_BUCKET, RD_OBJECT, RD_VERSION, RD_LINE0)}
    multi = sum(1 for c in bench.finished if len(c.requests) > 1)
    dut._log.info("finished %s, %d with follow-up requests, peak %d tags pending", kinds, multi, bench.max_pending)
    assert all(kinds.values()) and multi > 20
    ctxs = sorted(last_object)
    await bench.check_regions(ctxs)
    assert bench.stats == {"timeout": 0, "error": 0, "stale": 0, "malformed": 0, "refused": 0} and not bench.errors
    dut._log.info("buffer regions of %d contexts match", len(ctxs))


@cocotb.test()
async def test_follow_up_waits(dut):
    """The second request of a two-request object waits for the first completion of the first."""
    bench = Bench(dut, 12)
    await bench.start()
    bench.split_prob = 1.0
    bench.latency = (400, 400)
    cmds = [bench.send(object_cmd(ctx, 0x2000_0000 + ctx * 0x1000, 8, 0)) for ctx in range(4)]
    cmds.append(bench.send(object_cmd(4, 0x2000_8000, 6, 2)))
    await bench.wait_for(lambda: len(bench.request_log) >= 5, 200, "first requests")
    await bench.cycles(300)
    assert len(bench.request_log) == 5, "a follow-up request left before any completion"
    await bench.wait_for(bench.idle, 5000, "objects done")
    for cmd in cmds:
        first, *rest = cmd.requests
        assert rest, f"{cmd.describe()} used one request"
        for follow in rest:
            assert follow.issue_cycle > first.first_cpl_cycle
    dut._log.info("follow-ups left %s cycles after the first completion",
                  [c.requests[1].issue_cycle - c.requests[0].first_cpl_cycle for c in cmds])
    await bench.check_regions(range(5))


@cocotb.test()
async def test_all_tags_timeout(dut):
    """All 256 tags pending, one times out, its late completions are stale, its slot waits out quarantine."""
    bench = Bench(dut, 13)
    timeout = 3000
    bench.set_timeout(timeout)
    await bench.start()
    bench.split_prob = 1.0
    bench.latency = (5, 40)

    # Hold every request after its first completion
    bench.hold_new = lambda request: 1 if request.index == 0 else 0
    cmds = [bench.send(object_cmd(ctx, 0x3000_0000 + ctx * 0x1000, 8, 0)) for ctx in range(128)]
    await bench.wait_for(lambda: len(bench.requests) == 256, 3000, "256 pending tags")
    await bench.cycles(20)
    assert len(bench.requests) == 256 and bench.max_pending == 256
    assert len(bench.request_log) == 256
    dut._log.info("cycle %d: 256 tags pending", bench.cycle)
    victim = bench.requests[0x100]
    assert victim.cmd is cmds[0] and victim.index == 0
    victim.cmd.expect_status = RS_TIMEOUT
    for request in list(bench.requests.values()):
        if request is not victim:
            bench.release(request)
    bench.hold_new = None
    await bench.wait_for(lambda: len(bench.finished) == 127, 4000, "other commands")
    assert 0 in bench.open

    # Wait for the timeout
    await bench.wait_for(lambda: bench.errors, timeout + 1000, "timeout report")
    cycle, code, addr, info = bench.errors[0]
    age = cycle - victim.issue_cycle
    dut._log.info("timeout reported %d cycles after issue (limit %d)", age, timeout)
    assert code == ERR_CPL_TIMEOUT and addr == victim.addr and info == 0x100
    assert timeout < age <= timeout + 256 + 16
    await bench.wait_for(lambda: 0 not in bench.open, 50, "timed-out command done")
    assert bench.stats["timeout"] == 1 and victim.cmd.got_line
    before = await bench.check_regions([0], range(1, 4))

    # Late completion during quarantine
    late = victim.completions[1:]
    bench.inject_queue.append(late[0])
    await bench.cycles(30)
    assert bench.stats["stale"] == 1
    after = await bench.check_regions([0], range(1, 4))
    assert [r[2] for r in before] == [r[2] for r in after], "stale completion wrote the buffer"

    # Keep asking for tags until slot 0 comes back
    timeout_cycle = cycle
    reuse = None
    ctx = 1
    base = 0x3800_0000
    while reuse is None:
        cmd = bench.send(Command(ctx=ctx, kind=RD_BUCKET, table=1, addr=base))
        base += 0x1000
        ctx = ctx % 127 + 1
        await bench.wait_for(lambda c=cmd: c.requests, 200, "bucket request")
        if cmd.requests[0].tag & 0xFF == 0:
            reuse = cmd
        if bench.cycle > timeout_cycle + 3 * timeout:
            break
    assert reuse is not None, "slot 0 never came back"
    wait = reuse.requests[0].issue_cycle - timeout_cycle
    dut._log.info("slot 0 reused %d cycles after the timeout as tag %#x", wait, reuse.requests[0].tag)
    assert reuse.requests[0].tag == 0x200
    assert timeout - 256 - 16 <= wait <= 2 * timeout + 300

    # Late completion with the old generation while slot 0 is pending again
    await bench.wait_for(bench.idle, 1000, "quiet")
    held = bench.send(Command(ctx=5, kind=RD_LINE0, table=2, addr=0x3F00_0000))
    bench.hold_new = lambda request: 0
    await bench.wait_for(lambda: held.requests, 200, "held request")
    bench.hold_new = None
    assert held.requests[0].tag == 0x200
    bench.inject_queue.append(late[1])
    await bench.cycles(30)
    assert bench.stats["stale"] == 2 and 5 in bench.open
    bench.release(held.requests[0])
    await bench.wait_for(bench.idle, 500, "held request done")
    assert bench.stats == {"timeout": 1, "error": 0, "stale": 2, "malformed": 0, "refused": 0}
    assert len(bench.errors) == 1


@cocotb.test()
async def test_error_mid_object(dut):
    """Error status in the middle of object reads, reported once after the other tags end."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.latency = (10, 30)

    # Error in the second request after two good lines
    a = object_cmd(10, 0x4000_0000, 8, 0)
    a.expect_status = RS_CPL_ERROR
    bench.error_plan[(10, 1)] = (True, 2, CPL_CA)
    # Error in the first request after line 0, while the second is held
    b = object_cmd(11, 0x4001_0000, 8, 0)
    b.expect_status = RS_CPL_ERROR
    bench.error_plan[(11, 0)] = (True, 1, CPL_UR)
    # Error as the first completion: no line, no follow-up
    c = object_cmd(12, 0x4002_0000, 7, 1)
    c.expect_status = RS_CPL_ERROR
    c.expect_line = False
    bench.error_plan[(12, 0)] = (False, 0, CPL_CA)
    # Plain object alongside
    d = object_cmd(13, 0x4003_0000, 5, 0)
    bench.hold_new = lambda request: 0 if (request.cmd is b and request.index == 1) else None
    for cmd in (a, b, c, d):
        bench.send(cmd)
    await bench.wait_for(lambda: b.requests[1:] if b.requests else False, 500, "second request of b")
    await bench.wait_for(lambda: b.requests[0].delivered == len(b.requests[0].completions), 500, "error of b")
    bench.hold_new = None
    await bench.cycles(200)
    assert 11 in bench.open, "error reported before the other tag ended"
    bench.release(b.requests[1])
    await bench.wait_for(bench.idle, 2000, "commands done")
    assert len(c.requests) == 1, "follow-up issued after a failed first completion"
    reports = sorted(bench.errors, key=lambda e: e[3])
    expect = sorted([(ERR_CPL_STATUS, a.requests[1].addr, a.requests[1].tag),
                     (ERR_CPL_STATUS, b.requests[0].addr, b.requests[0].tag),
                     (ERR_CPL_STATUS, c.requests[0].addr, c.requests[0].tag)], key=lambda e: e[2])
    assert [(e[1], e[2], e[3]) for e in reports] == expect
    assert bench.stats == {"timeout": 0, "error": 3, "stale": 0, "malformed": 0, "refused": 0}
    dones = [m for m in bench.messages if m[3]]
    assert sorted(m[1] for m in dones) == [10, 11, 12, 13]
    await bench.check_regions([13], range(5))
    dut._log.info("three error reports, one done each")


@cocotb.test()
async def test_stale_tags(dut):
    """Completions for tags never issued, of the wrong kind, or of the wrong generation are dropped."""
    bench = Bench(dut, 15)
    await bench.start()
    bench.split_prob = 0.0

    # Fill ctx 20's region with a finished object read
    first = bench.send(object_cmd(20, 0x5000_0000, 8, 0))
    await bench.wait_for(bench.idle, 2000, "object")
    old_tags = [r.tag for r in first.requests]

    # Hold a bucket read and throw stale completions around it
    bench.hold_new = lambda request: 0
    pending = bench.send(Command(ctx=21, kind=RD_BUCKET, table=3, addr=0x5100_0000))
    await bench.wait_for(lambda: pending.requests, 200, "bucket request")
    bench.hold_new = None
    tag = pending.requests[0].tag
    garbage = bench.rng.randbytes(LINE)
    stale_tags = [
        0x100 | 0x77,
        tag & 0xFF,
        0x300 | (tag & 0xFF),
        tag ^ 0x300,
    ] + [old for old in old_tags if old != tag]
    assert len(stale_tags) == 5
    quiet_from = len(bench.messages)
    for stale in stale_tags:
        bench.inject_queue.append([
            beat(sop=1, eop=1, ttype=TLP_CPLD, tag=stale, status=0, byte_count=64, lower_addr=0,
                 length=16, data=int.from_bytes(garbage, "little"), be=(1 << 64) - 1)])
    await bench.cycles(40)
    assert bench.stats["stale"] == len(stale_tags)
    assert 21 in bench.open and len(bench.messages) == quiet_from, "stale completion made a message"
    bench.release(pending.requests[0])
    await bench.wait_for(bench.idle, 500, "bucket done")
    await bench.check_regions([20])
    assert bench.stats == {"timeout": 0, "error": 0, "stale": len(stale_tags), "malformed": 0, "refused": 0}
    assert not bench.errors
    dut._log.info("%d stale completions dropped", len(stale_tags))


@cocotb.test()
async def test_bank_contention(dut):
    """Completion writes, staging writes and both read ports on the same banks at once."""
    bench = Bench(dut, 16)
    await bench.start()
    bench.split_prob = 0.0
    bench.latency = (2, 6)
    rng = bench.rng

    # Preload regions 40..47 by staging
    for ctx in range(40, 48):
        for line in range(8):
            bench.stage_line(ctx, line, rng.randbytes(LINE))
    await bench.wait_for(bench.writes_idle, 500, "preload")
    await bench.cycles(4)

    # Object reads into 0..31, staging into 48..63, reads of 40..47, all at once
    base = 0x6000_0000
    for round_number in range(4):
        for ctx in range(32):
            bench.send(object_cmd(ctx, base, 8, 0))
            base += 0x1000
        # Stage two lines per bank in turn, so that the staging writes meet the completion
        # writes on a bank whatever the phase between the two
        for ctx in range(48, 64):
            for line in (0, 4, 1, 5, 2, 6, 3, 7):
                bench.stage_line(ctx, line, rng.randbytes(LINE))
        for _ in range(128):
            bench.read_line(rng.randrange(40, 48), rng.randrange(8))
        await bench.wait_for(lambda: bench.idle() and bench.writes_idle() and bench.reads_idle(),
                             5000, "round done")
        await bench.cycles(10)
    dut._log.info("staging waited %d cycles, reads waited %d cycles",
                  bench.stage_busy_cycles, bench.read_contended)
    assert bench.stage_busy_cycles > 0 and bench.read_contended > 0
    await bench.check_regions(range(0, 64))


@cocotb.test()
async def test_validator_only_reads(dut):
    """Bucket, version and line-0 reads leave a staged image untouched."""
    bench = Bench(dut, 17)
    await bench.start()
    rng = bench.rng
    for line in range(8):
        bench.stage_line(9, line, rng.randbytes(LINE))
    await bench.wait_for(bench.writes_idle, 100, "staging")
    kinds = [RD_LINE0, RD_BUCKET, RD_VERSION, RD_LINE0]
    for number, kind in enumerate(kinds):
        bench.send(Command(ctx=9, kind=kind, table=4, addr=0x7000_0000 + number * 0x1000, meta=0x5A_3C45))
        bench.send(object_cmd(30 + number, 0x7100_0000 + number * 0x1000, 8, 0))
        await bench.wait_for(bench.idle, 2000, "reads")
    results = await bench.check_regions([9] + [30 + n for n in range(len(kinds))])
    dut._log.info("image in ctx 9 unchanged after %d validator-only reads", len(kinds))
    assert len(results) == 8 * (1 + len(kinds))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with reads outstanding, then a command in the first cycle after reset."""
    bench = Bench(dut, 18)
    await bench.start()
    bench.latency = (50, 300)
    rng = bench.rng
    base = 0x8000_0000
    for ctx in range(100):
        lines, offset = random_object(rng)
        bench.send(object_cmd(ctx, base, lines, offset))
        base += 0x1000
    await bench.wait_for(lambda: len(bench.requests) >= 60 and len(bench.finished) > 5, 2000, "traffic")
    dut._log.info("cycle %d: %d requests outstanding, %d commands done", bench.cycle, len(bench.requests),
                  len(bench.finished))
    before = len(bench.request_log)
    first = Command(ctx=3, kind=RD_BUCKET, table=5, addr=0x8F00_0000, meta=0x41_0012)
    await bench.reset(3, then=[first])
    await bench.wait_for(lambda: first.done_cycle is not None, 500, "first command after reset")
    assert bench.request_log[before][1] == 0x100, "first request after reset did not get slot 0"
    assert bench.request_log[before][0] <= bench.reset_start + 3 + 10
    # Ordinary traffic afterwards
    for ctx in range(64):
        lines, offset = random_object(rng)
        bench.send(object_cmd(ctx, base, lines, offset))
        base += 0x1000
    await bench.wait_for(bench.idle, 5000, "traffic after reset")
    await bench.check_regions(range(64))
    assert bench.stats == {"timeout": 0, "error": 0, "stale": 0, "malformed": 0, "refused": 0} and not bench.errors
    assert not bench.reset_faults, f"ports open in reset or the cycle after it: {bench.reset_faults[:4]}"
    dut._log.info("first request after reset left %d cycles after reset",
                  bench.request_log[before][0] - bench.reset_start - 3)


@cocotb.test()
async def test_sent_late(dut):
    """Reads that leave long after their tags were allocated do not time out."""
    bench = Bench(dut, 19)
    timeout = 1500
    bench.set_timeout(timeout)
    await bench.start()
    bench.latency = (10, 40)

    # Hold the transmit ready, so the tag waits in the engine
    bench.txreq_ready_prob = 0.0
    held = bench.send(Command(ctx=1, kind=RD_BUCKET, table=2, addr=0x9000_0000, meta=0x12_3456))
    await bench.cycles(3 * timeout)
    assert not held.requests and 1 in bench.open
    dut._log.info("cycle %d: bucket read held in the engine for %d cycles", bench.cycle, 3 * timeout)
    bench.txreq_ready_prob = 1.0
    await bench.wait_for(lambda: held.done_cycle is not None, 500, "held bucket read")

    # Take the requests at once but report them sent much later, as a full transmit queue would
    late = object_cmd(2, 0x9001_0000, 8, 0, table=3)
    bench.sent_delay = lambda request: 3 * timeout if request.cmd is late else 0
    bench.send(late)
    await bench.wait_for(lambda: late.done_cycle is not None, 8 * timeout, "late object read")
    first = late.requests[0]
    dut._log.info("object request taken at %d, sent at %d, first completion at %d",
                  first.issue_cycle, first.sent_cycle, first.first_cpl_cycle)
    assert len(late.requests) == 2
    assert all(r.sent_cycle - r.issue_cycle == 3 * timeout for r in late.requests)
    assert late.done_cycle - first.issue_cycle > 3 * timeout
    assert bench.stats == {"timeout": 0, "error": 0, "stale": 0, "malformed": 0, "refused": 0} and not bench.errors
    await bench.check_regions([2])


@cocotb.test()
async def test_sent_then_timeout(dut):
    """A read held before it is sent times out one timeout period after the send, not the allocation."""
    bench = Bench(dut, 20)
    timeout = 1500
    delay = 2 * timeout
    bench.set_timeout(timeout)
    await bench.start()
    bench.sent_delay = lambda request: delay
    bench.hold_new = lambda request: 0
    victim = bench.send(Command(ctx=7, kind=RD_LINE0, table=1, addr=0x9100_0000, meta=0x7_0707))
    victim.expect_status = RS_TIMEOUT
    victim.expect_line = False
    await bench.wait_for(lambda: victim.requests, 200, "line-0 request")
    request = victim.requests[0]
    await bench.wait_for(lambda: request.sent_cycle is not None, delay + 10, "send notice")
    assert not bench.errors, "timed out before the request was sent"
    dut._log.info("request taken at %d, sent at %d", request.issue_cycle, request.sent_cycle)

    # Wait for the timeout, counted from the send
    await bench.wait_for(lambda: bench.errors, timeout + 400, "timeout report")
    cycle, code, addr, info = bench.errors[0]
    age = cycle - request.sent_cycle
    dut._log.info("timeout reported %d cycles after the send (limit %d)", age, timeout)
    assert code == ERR_CPL_TIMEOUT and addr == request.addr and info == request.tag
    assert timeout < age <= timeout + 256 + 16
    await bench.wait_for(lambda: victim.done_cycle is not None, 50, "timed-out command done")

    # The completion that arrives after the timeout is stale
    del bench.requests[request.tag]
    bench.inject_queue.append(request.completions[0])
    await bench.cycles(30)
    assert bench.stats == {"timeout": 1, "error": 0, "stale": 1, "malformed": 0, "refused": 0}
    assert len(bench.errors) == 1


@cocotb.test()
async def test_malformed(dut):
    """One malformed completion of each kind ends its read, is logged and counted, and its read's late pieces are stale."""
    bench = Bench(dut, 21)
    await bench.start()
    bench.split_prob = 1.0
    bench.latency = (5, 20)
    rng = bench.rng
    version = Command(ctx=46, kind=RD_VERSION, table=6, addr=0x9600_0048, meta=0x46)
    # (command, request index, good pieces before the bad one, defect)
    cases = [
        (object_cmd(40, 0x9000_0000, 4, 0, table=1, meta=0x40), 0, 1, "lower_addr"),
        (object_cmd(41, 0x9100_0000, 8, 0, table=2, meta=0x41), 1, 0, "byte_count"),
        (Command(ctx=42, kind=RD_BUCKET, table=3, addr=0x9200_0000, meta=0x42), 0, 0, "no_data"),
        (object_cmd(43, 0x9300_0000, 2, 0, table=4, meta=0x43), 0, 1, "too_long"),
        (object_cmd(44, 0x9400_0000, 8, 0, table=5, meta=0x44), 0, 0, "short_unaligned"),
        (version, 0, 0, "lower_addr"),
    ]
    assert sorted({kind for *_, kind in cases}) == sorted(MALFORMED_KINDS)

    # A good version read at the same offset first
    bench.send(Command(ctx=45, kind=RD_VERSION, table=6, addr=0x9500_0048, meta=0x45))
    await bench.wait_for(bench.idle, 500, "good version read")

    for number, (cmd, index, good, kind) in enumerate(cases):
        staged = [rng.randbytes(LINE) for _ in range(8)]
        for line, data in enumerate(staged):
            bench.stage_line(cmd.ctx, line, data)
        await bench.wait_for(bench.writes_idle, 100, "staging")
        bench.hold_new = lambda request, c=cmd, i=index, g=good: g if (request.cmd is c and request.index == i) else None
        cmd.expect_status = RS_MALFORMED
        cmd.expect_line = index > 0 or good > 0
        bench.send(cmd)
        await bench.wait_for(lambda: len(cmd.requests) > index, 500, "request")
        request = cmd.requests[index]
        await bench.wait_for(lambda: request.delivered == good, 500, "good pieces")
        await bench.cycles(10)

        # Build the bad piece and check it against the model
        next_addr, left = request.expected_next(good)
        bad = request.malformed_piece(good, kind, rng)
        assert not cpl_malformed(request.completions[good][0], next_addr, left)
        assert cpl_malformed(bad[0], next_addr, left), f"model does not see a {kind} defect"
        before = dict(bench.stats)
        bench.inject_queue.append(bad)
        await bench.wait_for(lambda: cmd.done_cycle is not None, 500, f"{kind} read done")
        assert bench.errors[-1][1:] == (ERR_CPL_MALFORMED, request.addr, request.tag)
        assert bench.stats["malformed"] == before["malformed"] + 1

        # A late good piece of the same read is stale
        del bench.requests[request.tag]
        bench.inject_queue.append(request.completions[good])
        await bench.cycles(30)
        assert bench.stats["stale"] == before["stale"] + 1
        assert bench.stats["error"] == 0 and bench.stats["timeout"] == 0

        # Only the pieces before the bad one reach the buffer
        if cmd.kind == RD_OBJECT:
            expect = list(staged)
            if index == 0 and good == 0:
                assert len(cmd.requests) == 1, "follow-up issued after a malformed first piece"
            for earlier in cmd.requests[:index + 1]:
                pieces = good if earlier is request else len(earlier.completions)
                for line in range(earlier.first_line, earlier.first_line + pieces):
                    expect[line] = bench.mem.line(cmd.addr // LINE + line)
        else:
            expect = staged
        results = await bench.check_regions([cmd.ctx])
        wrong = sorted(line for _, line, data in results if data != expect[line])
        assert not wrong, f"{kind}: buffer lines {wrong} differ from the model"
        dut._log.info("%s defect: ctx %d answered RS_MALFORMED, %d lines written, late piece stale",
                      kind, cmd.ctx, sum(1 for new, old in zip(expect, staged) if new != old))
        bench.hold_new = None
    assert bench.stats == {"timeout": 0, "error": 0, "stale": len(cases), "malformed": len(cases), "refused": 0}
    assert len(bench.errors) == len(cases)


@cocotb.test()
async def test_refused_at_head(dut):
    """A read of a table at its bound is refused at the queue head with no tag, and the commands behind it go on."""
    bench = Bench(dut, 22)
    await bench.start()
    bench.set_quarantine_max(2)
    bench.latency = (5, 20)
    model = QuarantineModel(TABLES)

    # Bring table 3 to its bound
    for number in range(2):
        await quarantine_malformed(bench, model, 10 + number, 3, 0xA000_0000 + number * 0x1000)
    assert bench.quarantine_counts() == model.counts() == [0, 0, 0, 2, 0, 0, 0, 0]
    errors = len(bench.errors)

    # Hold two requests in the engine, so that no request can issue, and queue a command of
    # table 3 with one of table 1 and another of table 3 behind it
    bench.txreq_ready_prob = 0.0
    for number in range(2):
        bench.send(Command(ctx=20 + number, kind=RD_BUCKET, table=0, addr=0xA100_0000 + number * 0x1000))
    await bench.wait_for(lambda: int(dut.u_dut.u_issue.out_count.value) == 2, 50, "two held requests")
    head = bench.send(refused(object_cmd(30, 0xA200_0000, 3, 1, table=3, meta=0x30)))
    behind = bench.send(Command(ctx=31, kind=RD_LINE0, table=1, addr=0xA300_0000, meta=0x31))
    last = bench.send(refused(Command(ctx=32, kind=RD_VERSION, table=3, addr=0xA400_0008, meta=0x32)))
    await bench.wait_for(lambda: head.done_cycle is not None, 30, "refusal at the head")
    dut._log.info("command of table 3 refused %d cycles after it arrived, with the request queue full",
                  head.done_cycle - head.push_cycle)
    await bench.wait_for(lambda: int(dut.u_dut.u_issue.new_valid.value) == 1, 20, "next command at the head")
    assert bench.head_ctx() == 31, "the command behind the refused one did not move up"
    assert bench.stats["refused"] == 1 and not head.requests

    # Let the requests go
    bench.txreq_ready_prob = 1.0
    await bench.wait_for(bench.idle, 500, "commands done")
    assert behind.requests and not last.requests and bench.stats["refused"] == 2
    assert behind.requests[0].issue_cycle < last.done_cycle

    # Mix refused commands into flowing traffic
    rng = bench.rng
    mix = []
    for number in range(40):
        table = rng.choice([3, rng.randrange(8)])
        kind = rng.choice([RD_BUCKET, RD_VERSION, RD_LINE0, RD_OBJECT])
        addr = 0xA500_0000 + number * 0x1000
        if kind == RD_OBJECT:
            cmd = object_cmd(40 + number, addr, rng.randint(1, 8), rng.randrange(4), table=table, meta=number)
        else:
            cmd = Command(ctx=40 + number, kind=kind, table=table, addr=addr, meta=number)
        if model.refuses(table, 2):
            refused(cmd)
        mix.append(bench.send(cmd))
    await bench.wait_for(bench.idle, 3000, "mixed commands done")
    refusals = [cmd for cmd in mix if cmd.expect_status == RS_REFUSED]
    assert all(not cmd.requests for cmd in refusals)
    assert all(cmd.requests for cmd in mix if cmd.expect_status == RS_OK)
    waits = [cmd.done_cycle - cmd.push_cycle for cmd in refusals]
    dut._log.info("%d of %d mixed commands refused, each within %d cycles of its arrival",
                  len(refusals), len(mix), max(waits))
    assert refusals and max(waits) <= 30
    assert bench.stats["refused"] == 2 + len(refusals)

    # Raise the limit, and table 3 reads again
    bench.set_quarantine_max(3)
    await bench.cycles(2)
    again = bench.send(Command(ctx=100, kind=RD_BUCKET, table=3, addr=0xA600_0000))
    await bench.wait_for(bench.idle, 500, "read below the new limit")
    assert again.requests and bench.stats["refused"] == 2 + len(refusals)
    assert len(bench.errors) == errors, "a refusal was logged"
    assert bench.quarantine_counts() == model.counts()
    assert bench.stats["malformed"] == 2 and bench.stats["error"] == 0 and bench.stats["timeout"] == 0


@cocotb.test()
async def test_refused_follow_up(dut):
    """A follow-up refused after its first request left ends the command once that request is back."""
    bench = Bench(dut, 23)
    await bench.start()
    bench.set_quarantine_max(2)
    bench.split_prob = 1.0
    bench.latency = (5, 20)
    model = QuarantineModel(TABLES)

    # Object of table 5 whose first request delivers line 0 and line 1, then ends in an error
    first = object_cmd(30, 0xB000_0000, 8, 0, table=5, meta=0x30)
    first.expect_status = RS_REFUSED
    bench.error_plan[(30, 0)] = (True, 2, CPL_CA)
    # Object of table 6 whose first request is a single line
    single = refused(object_cmd(31, 0xB100_0000, 5, 3, table=6, meta=0x31))
    single.expect_line = True
    bench.hold_new = lambda request: 0 if request.cmd is first or request.cmd is single else None
    bench.send(first)
    bench.send(single)
    await bench.wait_for(lambda: first.requests and single.requests, 100, "first requests")
    bench.hold_new = None

    # Bring both tables to their bound while the first requests are out
    for number, table in enumerate((5, 5, 6, 6)):
        await quarantine_malformed(bench, model, 40 + number, table, 0xB200_0000 + number * 0x1000)
    assert bench.quarantine_counts() == model.counts() == [0, 0, 0, 0, 0, 2, 2, 0]
    refusals = bench.stats["refused"]
    errors = len(bench.errors)

    # Line 0 arms the follow-up of the first object, which is refused, and the command waits
    # for the rest of its first request
    bench.release(first.requests[0], after=1)
    await bench.wait_for(lambda: bench.stats["refused"] == refusals + 1, 100, "refused follow-up")
    await bench.cycles(50)
    assert first.got_line and first.done_cycle is None and len(first.requests) == 1
    bench.release(first.requests[0])
    await bench.wait_for(lambda: first.done_cycle is not None, 200, "first object done")
    assert bench.errors[-1][1:] == (ERR_CPL_STATUS, first.requests[0].addr, first.requests[0].tag)
    assert len(bench.errors) == errors + 1 and bench.stats["error"] == 1

    # The single-line request ends with line 0, and the refusal of its follow-up ends the command
    bench.release(single.requests[0])
    await bench.wait_for(lambda: single.done_cycle is not None, 200, "single-line object done")
    wait = single.done_cycle - single.requests[0].first_cpl_cycle
    dut._log.info("command ended %d cycles after its only request returned", wait)
    assert len(single.requests) == 1 and single.got_line and wait <= 20
    assert bench.stats["refused"] == refusals + 2 and len(bench.errors) == errors + 1
    dones = [m for m in bench.messages if m[1] in (30, 31) and m[3]]
    assert len(dones) == 2, "a command sent more than one done"

    # Only the lines of the first requests reach the buffer
    results = await bench.check_regions([30], range(2))
    assert [data for _, _, data in results] == [bench.mem.line(first.addr // LINE + line) for line in range(2)]
    results = await bench.check_regions([31], range(1))
    assert results[0][2] == bench.mem.line(single.addr // LINE)


@cocotb.test()
async def test_quarantine_count(dut):
    """Each table's quarantine count follows its slots, and only a table at its bound is refused."""
    bench = Bench(dut, 24)
    timeout = 4000
    bench.set_timeout(timeout)
    await bench.start()
    bench.set_quarantine_max(2)
    bench.latency = (5, 20)
    model = QuarantineModel(TABLES)

    # Malformed completions in tables 1, 2, 2 and 4
    tags = {}
    for number, table in enumerate((1, 2, 2, 4)):
        tag = await quarantine_malformed(bench, model, 10 + number, table, 0xC000_0000 + number * 0x1000,
                                         MALFORMED_KINDS[number])
        tags[tag & 0xFF] = table
        assert bench.quarantine_counts() == model.counts()
    assert model.counts() == [0, 1, 2, 0, 1, 0, 0, 0]

    # Only table 2 is at its bound
    probes = []
    for number, table in enumerate((2, 1, 4, 0, 2)):
        cmd = Command(ctx=20 + number, kind=RD_LINE0, table=table, addr=0xC100_0000 + number * 0x1000)
        if model.refuses(table, 2):
            refused(cmd)
        probes.append(bench.send(cmd))
    await bench.wait_for(bench.idle, 500, "probes")
    assert [bool(cmd.requests) for cmd in probes] == [False, True, True, True, False]
    assert bench.stats["refused"] == 2

    # Reads that time out in tables 3 and 7, sent after the malformed slots
    bench.hold_new = lambda request: 0
    victims = [Command(ctx=30 + number, kind=RD_BUCKET, table=table, addr=0xC200_0000 + number * 0x1000,
                       expect_status=RS_TIMEOUT, expect_line=False) for number, table in enumerate((3, 7))]
    for cmd in victims:
        bench.send(cmd)
    await bench.wait_for(lambda: all(cmd.requests for cmd in victims), 100, "victim requests")
    bench.hold_new = None

    # Follow every slot until all have left quarantine
    watched = dict(tags)
    watched.update({cmd.requests[0].tag & 0xFF: cmd.table for cmd in victims})
    states = {slot: bench.slot_state(slot) for slot in watched}
    changes = 0
    limit = bench.cycle + 3 * timeout
    while (model.slots or any(cmd.done_cycle is None for cmd in victims)) and bench.cycle < limit:
        await bench.cycles(1)
        for slot, table in watched.items():
            state = bench.slot_state(slot)
            if state == states[slot]:
                continue
            if state == SLOT_QUARANTINE:
                model.enter(slot, table)
            elif state == SLOT_FREE:
                model.leave(slot)
            states[slot] = state
            changes += 1
        assert bench.quarantine_counts() == model.counts(), f"cycle {bench.cycle}: counts differ"
    assert not model.slots and changes == 4 + 2 * len(victims)
    assert bench.quarantine_counts() == [0] * TABLES
    assert bench.stats["timeout"] == 2 and bench.stats["malformed"] == 4

    # Table 2 reads again
    again = bench.send(Command(ctx=40, kind=RD_BUCKET, table=2, addr=0xC300_0000))
    await bench.wait_for(bench.idle, 500, "read after release")
    assert again.requests and bench.stats["refused"] == 2
    dut._log.info("counts followed %d quarantine changes", changes)


@cocotb.test()
async def test_quarantine_release(dut):
    """Malformed slots are freed one timeout after the completion or late stamp, timed-out ones two after the send."""
    bench = Bench(dut, 25)
    timeout = 3000
    bench.set_timeout(timeout)
    await bench.start()
    bench.set_quarantine_max(1)
    bench.latency = (5, 20)
    held_back = []
    bench.sent_delay = lambda request: 10 ** 6 if any(request.cmd is cmd for cmd in held_back) else 0

    # A line-0 read that will be malformed, one that will time out, one that will be malformed
    # in the cycle a send notice takes the stamp port, and the read whose notice that is
    bench.hold_new = lambda request: 0
    late = Command(ctx=40, kind=RD_LINE0, table=6, addr=0xD000_0000, expect_status=RS_MALFORMED,
                   expect_line=False)
    lost = Command(ctx=41, kind=RD_LINE0, table=7, addr=0xD100_0000, expect_status=RS_TIMEOUT,
                   expect_line=False)
    clash = Command(ctx=42, kind=RD_LINE0, table=5, addr=0xD200_0000, expect_status=RS_MALFORMED,
                    expect_line=False)
    notice = Command(ctx=43, kind=RD_BUCKET, table=0, addr=0xD300_0000)
    held_back.append(notice)
    for cmd in (late, lost, clash, notice):
        bench.send(cmd)
    await bench.wait_for(lambda: all(c.requests for c in (late, lost, clash, notice)), 100, "requests")
    bench.hold_new = None
    await bench.wait_for(lambda: all(c.requests[0].sent_cycle is not None for c in (late, lost, clash)), 20,
                         "send notices")
    slots = {cmd.ctx: cmd.requests[0].tag & 0xFF for cmd in (late, lost, clash)}

    # Malformed completions, the first 2000 cycles after its send
    marks = {}

    def mark(cmd, then=None):
        def hook(cycle):
            marks[cmd.ctx] = cycle
            if then is not None:
                then(cycle)
        request = cmd.requests[0]
        del bench.requests[request.tag]
        return (request.malformed_piece(0, "lower_addr", bench.rng), hook)

    sent = late.requests[0].sent_cycle
    await bench.wait_for(lambda: bench.cycle >= sent + 2000, 2100, "malformed completion time")
    bench.inject_queue.append(mark(late))
    bench.inject_queue.append(mark(clash, lambda cycle: bench.send_at(notice.requests[0], cycle + 1)))
    await bench.wait_for(lambda: clash.done_cycle is not None, 50, "malformed reads done")
    assert bench.slot_state(slots[40]) == SLOT_MALFORMED and not bench.slot_restamp(slots[40])
    assert bench.slot_restamp(slots[42]), "the send notice did not take the stamp port"
    assert notice.requests[0].sent_cycle == marks[42] + 1
    held_back.clear()
    bench.release(notice.requests[0])

    # A read of a quarantined table is refused
    probe = bench.send(refused(Command(ctx=50, kind=RD_BUCKET, table=6, addr=0xD400_0000)))
    await bench.wait_for(lambda: probe.done_cycle is not None, 30, "refused probe")

    # Wait for every slot to be freed
    freed = {}
    restamped = None
    while len(freed) < 3 and bench.cycle < sent + 4 * timeout:
        await bench.cycles(1)
        if restamped is None and not bench.slot_restamp(slots[42]):
            restamped = bench.cycle
        for ctx, slot in slots.items():
            if ctx not in freed and bench.slot_state(slot) == SLOT_FREE:
                freed[ctx] = bench.cycle
    assert len(freed) == 3, f"slots not freed: {sorted(set(slots) - set(freed))}"
    after_mark = freed[40] - marks[40]
    after_send = freed[41] - lost.requests[0].sent_cycle
    after_restamp = freed[42] - restamped
    dut._log.info("malformed slot freed %d cycles after its completion (%d after its send), timed-out slot %d "
                  "after its send, late-stamped slot %d after its stamp (%d after its completion)", after_mark,
                  freed[40] - sent, after_send, after_restamp, freed[42] - marks[42])
    assert timeout < after_mark <= timeout + 256 + 8
    assert freed[40] - sent < 2 * timeout
    assert 2 * timeout < after_send <= 2 * timeout + 256 + 8
    assert restamped - marks[42] <= 256 + 8
    assert timeout < after_restamp <= timeout + 256 + 8

    # The table reads again once its slot is free
    again = bench.send(Command(ctx=51, kind=RD_BUCKET, table=6, addr=0xD500_0000))
    await bench.wait_for(bench.idle, 500, "read after release")
    assert again.requests and bench.stats["refused"] == 1
    assert bench.stats["malformed"] == 2 and bench.stats["timeout"] == 1


@cocotb.test()
async def test_follow_up_carry(dut):
    """Follow-ups whose line number carries into the upper address bits, through one half of them or both."""
    bench = Bench(dut, 26)
    await bench.start()
    bench.latency = (5, 20)
    cases = [
        object_cmd(1, 0x0000_000F_FFFF_FF00, 5, 3, table=1),
        object_cmd(2, 0x0000_001F_FFFF_FE00, 8, 1, table=2),
        object_cmd(3, 0x7FFF_FFFF_FFFF_FF00, 5, 3, table=3),
        object_cmd(4, 0x0000_0000_0001_FF00, 6, 2, table=4),
    ]
    for cmd in cases:
        bench.send(cmd)
    await bench.wait_for(bench.idle, 1000, "objects done")
    for cmd in cases:
        addresses = [request.addr for request in cmd.requests]
        dut._log.info("object at %#x read as %s", cmd.addr, " ".join(f"{addr:#x}" for addr in addresses))
        assert addresses == [addr for addr, *_ in cmd.split()]
    await bench.check_regions([cmd.ctx for cmd in cases])


@cocotb.test()
async def test_malformed_slot_reused(dut):
    """A slot freed after a malformed completion comes back with the other generation, so a late piece of the old read is stale."""
    bench = Bench(dut, 27)
    timeout = 400
    bench.set_timeout(timeout)
    await bench.start()
    bench.split_prob = 0.0
    bench.latency = (5, 20)

    # End a bucket read with a malformed completion and keep its good piece
    old = bench.send(Command(ctx=30, kind=RD_BUCKET, table=2, addr=0xE000_0000, expect_status=RS_MALFORMED,
                             expect_line=False))
    bench.hold_new = lambda request: 0
    await bench.wait_for(lambda: old.requests and old.requests[0].sent_cycle is not None, 200, "first request")
    bench.hold_new = None
    first = old.requests[0]
    slot = first.tag & 0xFF
    del bench.requests[first.tag]
    bench.inject_queue.append(first.malformed_piece(0, "no_data", bench.rng))
    await bench.wait_for(lambda: old.done_cycle is not None, 200, "malformed read done")
    assert bench.slot_state(slot) == SLOT_MALFORMED
    await bench.wait_for(lambda: bench.slot_state(slot) == SLOT_FREE, 2 * timeout + 300, "slot release")
    dut._log.info("slot %d freed after a malformed completion of tag %#x", slot, first.tag)

    # Read until the slot is taken again, holding the completion of that read
    reused = None
    for number in range(8):
        cmd = Command(ctx=31 + number, kind=RD_BUCKET, table=2, addr=0xE100_0000 + number * 0x1000)
        bench.hold_new = lambda request: 0 if request.tag & 0xFF == slot else None
        bench.send(cmd)
        await bench.wait_for(lambda: cmd.requests and cmd.requests[0].sent_cycle is not None, 200, "request")
        if cmd.requests[0].tag & 0xFF == slot:
            reused = cmd
            break
        await bench.wait_for(lambda: cmd.done_cycle is not None, 300, "read on another slot")
    bench.hold_new = None
    assert reused is not None, f"slot {slot} was not taken again in 8 reads"
    second = reused.requests[0]
    dut._log.info("slot %d taken again with tag %#x", slot, second.tag)
    assert second.tag != first.tag and second.tag >> 8 in (1, 2), (
        f"slot {slot} reused tag {second.tag:#x} without a change of generation")

    # A late good piece of the old read is dropped as stale and leaves the new read open
    before = dict(bench.stats)
    quiet_from = len(bench.messages)
    bench.inject_queue.append(first.completions[0])
    await bench.cycles(30)
    assert bench.stats["stale"] == before["stale"] + 1, f"late piece of tag {first.tag:#x} not stale: {bench.stats}"
    assert reused.ctx in bench.open and len(bench.messages) == quiet_from, "late piece answered the new read"

    # The new read completes with its own data
    bench.release(second)
    await bench.wait_for(bench.idle, 500, "reused slot read done")
    assert reused.done_cycle is not None and len(bench.errors) == 1, f"errors {bench.errors}"
    assert bench.stats["malformed"] == 1 and bench.stats["timeout"] == 0 and bench.stats["error"] == 0


@cocotb.test()
async def test_copy_writes(dut):
    """Cache copy writes beside completion writes, staging writes and reads on every bank."""
    bench = Bench(dut, 31)
    await bench.start()
    bench.split_prob = 0.0
    bench.latency = (2, 6)
    rng = bench.rng

    # Preload contexts 56..63 for the readers
    for ctx in range(56, 64):
        for line in range(8):
            bench.stage_line(ctx, line, rng.randbytes(LINE)) if PUT_EN else bench.copy_line(
                ctx, line, rng.randbytes(LINE))
    await bench.wait_for(bench.writes_idle, 500, "preload")
    await bench.cycles(4)

    # Object reads into 0..23, copies into 24..39, staging into 40..55, reads of 56..63
    base = 0x6800_0000
    for round_number in range(3):
        for ctx in range(24):
            bench.send(object_cmd(ctx, base, 8, 0))
            base += 0x1000
        for ctx in range(24, 40):
            for line in range(8):
                bench.copy_line(ctx, line, rng.randbytes(LINE))
        if PUT_EN:
            for ctx in range(40, 56):
                for line in (0, 4, 1, 5, 2, 6, 3, 7):
                    bench.stage_line(ctx, line, rng.randbytes(LINE))
        for _ in range(96):
            bench.read_line(rng.randrange(56, 64), rng.randrange(8))
        await bench.wait_for(lambda: bench.idle() and bench.writes_idle() and bench.reads_idle(),
                             5000, "round done")
        await bench.cycles(10)
    dut._log.info("copies waited %d cycles, %d of them behind a completion on their bank; "
                  "staging waited %d, reads waited %d", bench.copy_busy_cycles,
                  bench.copy_behind_completion, bench.stage_busy_cycles, bench.read_contended)
    assert bench.copy_behind_completion > 0, "no copy met a completion on its bank"
    assert len([entry for entry in bench.copy_log if 24 <= entry[1] < 40]) == 3 * 16 * 8
    await bench.check_regions(range(0, 64) if PUT_EN else range(0, 40))


@cocotb.test()
async def test_copy_alternation(dut):
    """Staging and copy writes that want one bank in every cycle take it in turn."""
    bench = Bench(dut, 32)
    await bench.start()
    rng = bench.rng
    for ctx in range(8):
        for line in (0, 4):
            bench.stage_line(40 + ctx, line, rng.randbytes(LINE))
            bench.copy_line(50 + ctx, line, rng.randbytes(LINE))
    await bench.wait_for(bench.writes_idle, 200, "writes")
    copies = [cycle for cycle, _, _ in bench.copy_log]
    stages = [cycle for cycle, _, _ in bench.stage_log]
    dut._log.info("copy writes taken at %s", copies)
    dut._log.info("staging writes taken at %s", stages)
    assert len(copies) == 16 and len(stages) == 16
    # Staging holds one write, so both compete from the second copy on, one grant each per two
    # cycles
    gaps = [b - a for a, b in zip(copies, copies[1:])]
    assert all(gap == 2 for gap in gaps), f"copy grants do not alternate with staging: gaps {gaps}"
    assert abs(copies[-1] - stages[-1]) <= 2, "one writer finished well ahead of the other"
    await bench.check_regions([40 + ctx for ctx in range(8)] + [50 + ctx for ctx in range(8)], lines=(0, 4))
