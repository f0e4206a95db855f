# Contention over seeds, run by make targets

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.top import test_top as runner  # noqa: E402

FEATURES = "dv.top.tb_features"
TARGETS = "dv.top.tb_targets"
BUILD = "sim_targets"

pytestmark = pytest.mark.skipif(not os.environ.get("UKV_TARGETS"), reason="long runs, started by make targets")

# Build a copy of the default build, so these runs can go beside the suite
runner.BUILDS.setdefault(BUILD, runner.FULL)


@pytest.mark.parametrize("name,seed", [(f"ContentionSeed{index}", 300 + index) for index in range(1, 6)])
def test_contention_seed(name, seed):
    runner.run_cocotb(name, seed=seed, build=BUILD, module=FEATURES)


def test_contention_intake():
    runner.run_cocotb("ContentionIntake", seed=63, build=BUILD, module=FEATURES)


def test_batch_latency():
    runner.run_cocotb("TargetBatchLatency", seed=1217, build=BUILD, module=TARGETS)
