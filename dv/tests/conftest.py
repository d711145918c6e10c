"""Shared pytest set-up."""

import resource
import sys
from collections import defaultdict
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

# Slowest files first, so that no worker starts a long file last. pytest-xdist queues a second
# file behind the first on every worker, so the third file here waits for the top-level runs
# and must be short.
FIRST = [
    "test_top.py",
    "test_sbuf.py",
    "test_model_pset.py",
    "test_rsdec.py",
    "test_ldpc.py",
    "test_wenc.py",
    "test_vit.py",
    "test_siso.py",
    "test_isched.py",
    "test_ldpc_formal.py",
    "test_isched_formal.py",
    "test_regs.py",
    "test_tr.py",
    "test_fe.py",
    "test_ldpc_enc_formal.py",
    "test_recov.py",
    "test_model_rs.py",
    "test_model_write.py",
]

# These reuse the testbenches built for test_fe, test_tr and test_siso, so they go last to find
# them built rather than wait on the build lock
LAST = [
    "test_fe_model_xcheck.py",
    "test_siso_model_xcheck.py",
]


def pytest_collection_modifyitems(session, config, items):
    """Sort the files by FIRST and LAST, keeping the order of tests inside each file."""
    # Deselect top-level tests that JH_TOP_SCENARIOS leaves without a case. pytest would
    # otherwise collect each as one skipped test with an empty parameter set.
    unselected = [item for item in items if item.path.name == "test_top.py"
                  and empty_parameter_set(item)]
    if unselected:
        config.hook.pytest_deselected(items=unselected)
        items[:] = [item for item in items if item not in unselected]

    rank = {name: index for index, name in enumerate(FIRST)}
    rank.update({name: len(FIRST) + 1 + index for index, name in enumerate(LAST)})
    items.sort(key=lambda item: rank.get(item.path.name, len(FIRST)))


def empty_parameter_set(item):
    return any(mark.name == "skip" and "got empty parameter set" in str(mark.kwargs.get("reason", ""))
               for mark in item.iter_markers())


# Processor time of each test phase, its builds and simulations included

def processor_seconds():
    total = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        total += usage.ru_utime + usage.ru_stime
    return total


def timed_phase(item):
    item.stash[PHASE_START] = processor_seconds()
    yield


PHASE_START = pytest.StashKey[float]()
pytest_runtest_setup = pytest.hookimpl(hookwrapper=True)(timed_phase)
pytest_runtest_call = pytest.hookimpl(hookwrapper=True)(timed_phase)
pytest_runtest_teardown = pytest.hookimpl(hookwrapper=True)(timed_phase)


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    start = item.stash.get(PHASE_START, None)
    if start is not None:
        outcome.get_result().user_properties.append(("cpu", processor_seconds() - start))


PROCESSOR_BY_FILE = defaultdict(float)


def pytest_runtest_logreport(report):
    for name, value in report.user_properties:
        if name == "cpu":
            PROCESSOR_BY_FILE[report.nodeid.split("::")[0]] += value


def pytest_terminal_summary(terminalreporter):
    """Print the processor time of each file, which sets the run time on few cores."""
    if not PROCESSOR_BY_FILE:
        return
    total = sum(PROCESSOR_BY_FILE.values())
    terminalreporter.write_line(f"[cpu] {total:.0f} s of processor time in the tests, by file:")
    for name, value in sorted(PROCESSOR_BY_FILE.items(), key=lambda pair: -pair[1]):
        terminalreporter.write_line(f"[cpu] {value:8.1f} s  {name}")
