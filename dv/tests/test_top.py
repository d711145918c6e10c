"""Top-level testbench runs: writes, reads against the closed-loop read model, resets."""

import os
import subprocess

import pytest

import jh_model
import jh_trace
import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
ALL_SCENARIOS = ["base", "noisy", "fullrate", "backpressure", "recovery", "overload", "latency",
                 "read_abort", "write_abort", "secondary", "bursty", "slot_fill", "asperity",
                 "split", "combine"]
# make test runs the base scenario, and make test-top-long every scenario
SCENARIOS = [name for name in os.environ.get("JH_TOP_SCENARIOS", "base").split(",")
             if name in ALL_SCENARIOS]
RUN_TIMEOUT = 3600
ERROR_LIMIT = "+verilator+error+limit+1000"
ASSERTION_FAILED = "Assertion failed"

_binaries = {}
_runs = {}


def rtl_sources():
    """The design's file list with every package ahead of the modules that import it."""
    listed = simrun.read_filelist("rtl/jh_rdc.f")
    packages = [f for f in listed if f.endswith("_pkg.sv")]
    packages += [str(f) for f in sorted((simrun.ROOT / "rtl").glob("jh_*_pkg.sv"))
                 if str(f) not in listed]
    return packages + [f for f in listed if not f.endswith("_pkg.sv")]


def binary(build):
    """Build the top-level testbench once per build."""
    if build not in _binaries:
        build_id, _ = BUILDS[build]
        sources = rtl_sources() + [str(simrun.ROOT / "dv" / "tb" / "top" / "tb_top.sv")]
        _binaries[build] = simrun.build(f"tb_top_{build}", "tb_top", sources,
                                        parameters={"BUILD_ID": build_id})
    return _binaries[build]


def run(build, scenario):
    """Write the scenario and its model results, run the testbench once, compare its trace."""
    key = (build, scenario)
    if key not in _runs:
        _, lanes = BUILDS[build]
        folder = simrun.BUILD / "top" / build / scenario
        print(f"[top] writing the {build} {scenario} scenario to {folder}", flush=True)
        case = jh_model.build_case(folder, lanes, scenario, seed=1)
        for index, read in enumerate(case["reads"]):
            status = read["result"]["status"]
            notes = read["result"]["sector"]["notes"]
            print(f"[top] read {index}: tag {status['tag']} code {status['code']} exit "
                  f"{status['exit_reason']} iterations {status['iterations']} unsatisfied "
                  f"{status['unsatisfied']} rs_errors {status['rs_errors']}"
                  + (f", timing notes {notes}" if notes else ""), flush=True)
        result = {"case": case, "folder": folder, "error": None, "findings": None}
        # Keep running past a failed design assertion so that the trace covers every read
        try:
            output = simrun.run(binary(build), [f"+case={folder}", ERROR_LIMIT], timeout=RUN_TIMEOUT)
            result["output"] = output
            if ASSERTION_FAILED in output:
                raise AssertionError(f"{output.count(ASSERTION_FAILED)} design assertions failed")
        except (AssertionError, subprocess.TimeoutExpired) as error:
            result["error"] = error
        if (folder / "dut_trace.txt").exists():
            result["findings"] = jh_trace.compare(folder, case)
            print(result["findings"].report(), flush=True)
            if result["findings"].items:
                print(jh_trace.replay(folder, case).report(), flush=True)
        _runs[key] = result
    return _runs[key]


def timing_notes(case):
    return [note for read in case["reads"] for note in read["result"]["sector"]["notes"]]


@pytest.mark.parametrize("build", list(BUILDS))
def test_adc_model(build):
    result = run(build, "base")
    checked, mismatches = jh_model.check_adc_log(result["folder"], result["case"]["wave"],
                                                 result["case"]["lanes"])
    print(f"[top] ADC log: {checked} clocks, {mismatches} differ from the model")
    assert checked > 1000
    assert mismatches == 0


FIRST_CYCLE = ("a write descriptor offered in the first cycle after reset is taken a cycle late, and "
               "nrz_enable_o falls two cycles after a soft reset pulse")
RS_FAILED_DATA = ("a sector whose RS decode fails leaves with one or two data beats changed instead "
                  "of its data as read")
FULL_RATE = ("at full rate the next read's rd_start clears jh_vit before the last decisions of a sector "
             "leave, so the sector ends SC_ABORTED; front-end updates in flight at rd_start are dropped")
ASPERITY = ("the buffer ties the decoder's asperity flags to 0, so the erasure map of a sector that fails "
            "under an asperity leaves out the flagged symbols")
SPLIT = ("the read path treats a second fragment as a new window, and the testbench drives no second "
         "fragment and no split descriptor")
COMBINE = ("re-read combining is not built (no held slot or merge), and the testbench sets no combine bit "
           "and expects held = 0")


def cases(reasons):
    """Every build and scenario, with an expected failure where reasons names one.

    A key of reasons is a scenario, or a (build, scenario) pair for one build alone.
    """
    params = []
    for build in BUILDS:
        for scenario in SCENARIOS:
            reason = reasons.get((build, scenario), reasons.get(scenario))
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            params.append(pytest.param(build, scenario, marks=marks, id=f"{build}-{scenario}"))
    return params


@pytest.mark.parametrize("build,scenario", cases({"base": FIRST_CYCLE, "fullrate": FULL_RATE,
                                                  ("small", "recovery"): RS_FAILED_DATA,
                                                  "overload": RS_FAILED_DATA,
                                                  "write_abort": FIRST_CYCLE, "bursty": FULL_RATE,
                                                  "slot_fill": FULL_RATE, "asperity": ASPERITY,
                                                  "split": SPLIT, "combine": COMBINE}))
def test_top(build, scenario):
    """Every testbench check: data, status fields, formatter results, decisions, latency."""
    result = run(build, scenario)
    assert not timing_notes(result["case"]), "the model's iteration counts depend on timing here"
    if result["error"] is not None:
        raise result["error"]


@pytest.mark.parametrize("build,scenario", cases({"fullrate": FULL_RATE, "bursty": FULL_RATE,
                                                  "slot_fill": FULL_RATE, "asperity": ASPERITY,
                                                  "split": SPLIT, "combine": COMBINE}))
def test_top_trace(build, scenario):
    """Probe trace against the model: PI codes, samples, sync, decisions, passes, releases."""
    result = run(build, scenario)
    findings = result["findings"]
    assert findings is not None, "the run left no trace"
    assert not findings.items, findings.report()
