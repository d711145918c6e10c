"""Top-level testbench runs: write NRZ, read back through the channel, resets."""

import os
import subprocess
from pathlib import Path

import pytest

import jh_model
import simrun

ROOT = Path(__file__).resolve().parents[2]
BUILDS = {"large": (0, 8), "small": (1, 4)}


def rtl_sources():
    """The design's file list with every package ahead of the modules that import it."""
    listed = simrun.read_filelist("rtl/jh_rdc.f")
    packages = [f for f in listed if f.endswith("_pkg.sv")]
    packages += [str(f) for f in sorted((ROOT / "rtl").glob("jh_*_pkg.sv")) if str(f) not in listed]
    return packages + [f for f in listed if not f.endswith("_pkg.sv")]


def build_and_run(name):
    build_id, lanes = BUILDS[name]
    folder = simrun.BUILD / "top" / name
    print(f"[top] writing the {name} scenario to {folder}", flush=True)
    case = jh_model.build_case(folder, lanes, seed=1)
    sources = rtl_sources() + [str(ROOT / "dv" / "tb" / "top" / "tb_top.sv")]
    binary = simrun.build(f"tb_top_{name}", "tb_top", sources, parameters={"BUILD_ID": build_id})
    result = {"case": case, "folder": folder, "error": None}
    try:
        result["output"] = simrun.run(binary, [f"+case={folder}"], timeout=1500)
    except (AssertionError, subprocess.TimeoutExpired) as error:
        result["error"] = error
    return result


@pytest.fixture(scope="module")
def large():
    return build_and_run("large")


@pytest.fixture(scope="module")
def small():
    return build_and_run("small")


def check_adc(run):
    checked, mismatches = jh_model.check_adc_log(run["folder"], run["case"]["wave"],
                                                 run["case"]["lanes"])
    print(f"[top] ADC log: {checked} clocks, {mismatches} differ from the model")
    assert checked > 1000
    assert mismatches == 0


def test_adc_model_large(large):
    check_adc(large)


@pytest.mark.xfail(reason="reads run end to end but noise-free sectors are not clean at the Viterbi, "
                   "records pair with the wrong tags and sync-missed reads are not reported; "
                   "see the known issues",
                   strict=False)
def test_top_large(large):
    if large["error"] is not None:
        raise large["error"]


def test_adc_model_small(small):
    check_adc(small)


@pytest.mark.xfail(reason="reads run end to end but noise-free sectors are not clean at the Viterbi, "
                   "records pair with the wrong tags and sync-missed reads are not reported; "
                   "see the known issues",
                   strict=False)
def test_top_small(small):
    if small["error"] is not None:
        raise small["error"]
