"""Scheduler proofs: SymbiYosys on the proof build and the same properties in Verilator."""

import os
import subprocess

import simrun

FORMAL = simrun.ROOT / "formal" / "isched"


def test_properties_in_simulation():
    sources = [str(simrun.ROOT / "rtl" / name) for name in
               ("jh_pkg.sv", "jh_isched_pkg.sv", "jh_isched_loop.sv", "jh_isched_check.sv",
                "jh_isched.sv")]
    sources += [str(FORMAL / "jh_isched_formal.sv"),
                str(simrun.ROOT / "dv" / "tb" / "isched" / "tb_isched_formal.sv")]
    print("[formal] proof harness with random stimulus in Verilator", flush=True)
    binary = simrun.build("isched_formal", "tb_isched_formal", sources,
                          extra=["-I" + str(FORMAL)])
    simrun.run(binary, seed=5)


def run_sby(task, timeout):
    folder = simrun.BUILD / "formal" / task
    folder.parent.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ, TMPDIR="/tmp")
    print(f"[formal] sby task {task}", flush=True)
    result = subprocess.run(["sby", "-f", "-d", str(folder), "isched.sby", task],
                            cwd=str(FORMAL), capture_output=True, text=True, timeout=timeout,
                            env=environment)
    tail = (result.stdout + result.stderr)[-3000:]
    print(tail, flush=True)
    assert "DONE (PASS" in tail, f"sby task {task} did not pass"


def test_bounded_proof():
    run_sby("bmc", timeout=600)
