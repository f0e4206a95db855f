"""Pytest runner for the transmit queue unit tests."""

import os
import pathlib

import pytest
from cocotb_tools.runner import get_runner

ROOT = pathlib.Path(__file__).resolve().parents[3]
TESTS = ("random_mix", "posted_credit_zero", "credit_accounting", "full_partitions", "reset_mid_traffic",
         "class_boundaries", "lock_discard", "discard_mix")


def sources():
    files = [ROOT / "rtl" / "ukv_pkg.sv"]
    files += sorted((ROOT / "rtl" / "if").glob("*.sv"))
    files += [ROOT / "rtl" / "ram" / "ukv_ram_1p.sv", ROOT / "rtl" / "ram" / "ukv_ram_1r1w.sv"]
    files += sorted((ROOT / "rtl" / "ram" / "models").glob("*.sv"))
    for listing in ("txq.f", "txq_chk.f"):
        for line in (ROOT / "rtl" / "txq" / listing).read_text().split():
            files.append(ROOT / line)
    files.append(ROOT / "dv" / "unit" / "txq" / "ukv_txq_tb.sv")
    return files


def build(ido_en):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "txq" / ("sim" if ido_en else "sim_noido")
    runner.build(
        sources=sources(),
        hdl_toplevel="ukv_txq_tb",
        build_dir=build_dir,
        parameters={"IDO_EN": int(ido_en)},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        always=True,
    )
    return runner, build_dir


pytestmark = pytest.mark.model("txq sim", lambda: build(True))
without_ido = pytest.mark.model("txq sim_noido", lambda: build(False))


@pytest.fixture(scope="module")
def built():
    return build(True)


@pytest.mark.parametrize("testcase", TESTS)
def test_txq(built, testcase):
    runner, build_dir = built
    runner.test(
        hdl_toplevel="ukv_txq_tb",
        test_module="tb_txq",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "txq",
        seed=1,
        extra_env={"TXQ_IDO_EN": "1"},
        results_xml=str(build_dir / f"{testcase}.result.xml"),
    )


@pytest.fixture(scope="module")
def built_without_ido():
    return build(False)


@without_ido
def test_txq_without_ido(built_without_ido):
    runner, build_dir = built_without_ido
    runner.test(
        hdl_toplevel="ukv_txq_tb",
        test_module="tb_txq",
        testcase="random_mix",
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "txq",
        seed=2,
        results_xml=str(build_dir / "random_mix.result.xml"),
        extra_env={"TXQ_IDO_EN": "0", "TXQ_COUNT": os.environ.get("TXQ_COUNT_NOIDO", "2000"), "TXQ_SEED": "2"},
    )


@without_ido
def test_txq_boundaries_without_ido(built_without_ido):
    runner, build_dir = built_without_ido
    runner.test(
        hdl_toplevel="ukv_txq_tb",
        test_module="tb_txq",
        testcase="class_boundaries",
        build_dir=build_dir,
        test_dir=ROOT / "dv" / "unit" / "txq",
        seed=2,
        results_xml=str(build_dir / "class_boundaries.result.xml"),
        extra_env={"TXQ_IDO_EN": "0"},
    )
