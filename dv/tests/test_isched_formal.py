"""Scheduler proofs: SymbiYosys on the proof build and the same properties in Verilator."""

import os
import signal
import subprocess
import time

import simrun

FORMAL = simrun.ROOT / "formal" / "isched"


def test_properties_in_simulation():
    sources = [str(simrun.ROOT / "rtl" / name) for name in
               ("jh_pkg.sv", "jh_isched_pkg.sv", "jh_isched_loop.sv", "jh_isched_check.sv",
                "jh_isched_pool.sv", "jh_isched_held.sv", "jh_isched_arrive.sv", "jh_isched.sv")]
    sources += [str(FORMAL / "jh_isched_formal.sv"),
                str(simrun.ROOT / "dv" / "tb" / "isched" / "tb_isched_formal.sv")]
    print("[formal] proof harness with random stimulus in Verilator", flush=True)
    binary = simrun.build("isched_formal", "tb_isched_formal", sources,
                          extra=["-I" + str(FORMAL)])
    simrun.run(binary, seed=5)


def run_sby(task, timeout):
    """Run one task of isched.sby and return its log. A time-out kills the solvers as well."""
    folder = simrun.BUILD / "formal" / task
    folder.parent.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ, TMPDIR="/tmp")
    print(f"[formal] sby task {task}, limit {timeout} s", flush=True)
    start = time.monotonic()
    process = subprocess.Popen(["sby", "-f", "-d", str(folder), "isched.sby", task],
                               cwd=str(FORMAL), stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=environment, start_new_session=True)
    try:
        log, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise AssertionError(f"sby task {task} undecided after {timeout} s") from None
    print(f"[formal] sby task {task} finished in {time.monotonic() - start:.0f} s", flush=True)
    lines = [line for line in log.splitlines()
             if "summary" in line or "Status returned" in line or "DONE" in line]
    print("\n".join(lines[-12:]), flush=True)
    return log


def test_unbounded_proof():
    log = run_sby("prove", timeout=600)
    assert "Status returned by engine for basecase: pass" in log, "base case not passed"
    assert "Status returned by engine for induction: pass" in log, "induction not closed"
    assert "successful proof by k-induction" in log, "no k-induction proof"
    assert "DONE (PASS, rc=0)" in log, "sby prove did not pass"

    # Check that the release bound and its invariants were in the proven model
    model = (simrun.BUILD / "formal" / "prove" / "model" / "design_smt2.smt2").read_text()
    for name in ("progress_bound", "invariant_phase", "invariant_bound", "release_order",
                 "ownership_exact"):
        print(f"[formal] {name} in the model: {name in model}", flush=True)
        assert name in model, f"{name} missing from the proven model"
