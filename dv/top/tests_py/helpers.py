# Fakes for testbench unit tests

import random
from types import SimpleNamespace

from dv.common.fabric import Fabric, FabricConfig
from dv.common.hostmem import HostMemory, TableImage
from dv.common.tlp import MWR
from dv.model.kvs import EngineConfig, KvsModel, TableConfig

BASE = 0x1000_0000


class Clock:
    def __init__(self):
        self.now = 0

    def __call__(self):
        return self.now


class FakeHost:
    """Applies posted writes with byte enables, like the root complex does."""

    def __init__(self, clock, size=1 << 20):
        self.mem = HostMemory(BASE, size, clock=clock)
        self.writes = []
        self.completions = []
        self.cas = []

    def posted_write(self, tlp, time):
        self.writes.append((time, tlp))
        enables = tlp.byte_enables()
        start = tlp.addr & ~3
        for index, byte in enumerate(tlp.payload):
            if enables[index]:
                self.mem.store(start + index, bytes([byte]), source="pcie")

    def engine_completion(self, tlp, time):
        self.completions.append((time, tlp))

    def cas_done(self, tlp, old, time):
        self.cas.append((time, tlp, old))


def make_fabric(seed=1, **overrides):
    clock = Clock()
    host = FakeHost(clock)
    cfg = FabricConfig(**overrides)
    return Fabric(host, cfg, random.Random(seed)), host, clock


def run_until(fabric, clock, end, credits=None, deliver=True):
    """Step the fabric, taking every receive-stream TLP as soon as it is allowed."""
    credits = credits if credits is not None else {"ph": 8, "pd": 8, "nph": 8, "npd": 8}
    delivered = []
    while clock.now < end:
        clock.now += 1
        fabric.tick(clock.now)
        while deliver:
            picked = fabric.next_for_engine(credits)
            if picked is None:
                break
            tlp, read = picked
            fabric.delivered(tlp, read, clock.now)
            delivered.append((clock.now, tlp))
    return delivered


def make_model(seed=1, geom=4):
    clock = Clock()
    mem = HostMemory(BASE, 1 << 20, clock=clock)
    image = TableImage(mem, 0, BASE, geom, BASE + 0x10000, 64, random.Random(seed))
    cfg = EngineConfig(tables={0: TableConfig(BASE, geom, 0x200, True, True, False)})
    model = KvsModel(cfg, mem, {0: image})
    return model, image, mem, clock


def fake_tb(seed=1):
    model, image, mem, clock = make_model(seed)
    host = SimpleNamespace(mem=mem, cas_hooks=[], landing_hooks=[])
    tb = SimpleNamespace(tables={0: image}, cfg=SimpleNamespace(engine=model.cfg), host=host, model=model,
                         completer=SimpleNamespace(value=0x0100), msi_address=None)
    return tb, image, mem, clock


__all__ = ["Clock", "FakeHost", "make_fabric", "run_until", "make_model", "fake_tb", "MWR", "BASE"]
