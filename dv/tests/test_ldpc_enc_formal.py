"""Zero-syndrome property of the LDPC encoder core: SymbiYosys proof and Verilator runs."""

import os
import shutil
import subprocess

import pytest

import simrun

ROOT = simrun.ROOT
FORMAL = ROOT / "formal" / "ldpc_enc"
SOURCES = [str(ROOT / "rtl" / name) for name in
           ("jh_code_main_pkg.sv", "jh_code_proof_pkg.sv", "jh_ldpc_enc.sv")]
SOURCES += [str(FORMAL / "jh_ldpc_enc_proof.sv"), str(ROOT / "dv" / "tb" / "wenc" / "tb_ldpc_enc.sv")]


def run_sby(task):
    """Run one task of the proof and return its final status word."""
    assert shutil.which("sby"), "sby is not installed"
    work = simrun.BUILD / "formal" / "ldpc_enc"
    work.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    command = ["sby", "-f", "-d", str(work / task), str(FORMAL / "ldpc_enc.sby"), task]
    print(f"[formal] {' '.join(command)}", flush=True)
    result = subprocess.run(command, capture_output=True, text=True, timeout=900, env=env,
                            cwd=str(FORMAL))
    output = result.stdout + result.stderr
    print(output[-2000:], flush=True)
    status = (work / task / "status").read_text().split()[0] if (work / task / "status").exists() else "ERROR"
    return status


def test_zero_syndrome_proof():
    """Unbounded proof (abc pdr) that every word the encoder finishes has zero syndrome."""
    assert run_sby("prove") == "PASS"


def test_proof_sees_a_corrupted_parity_bit():
    """With a parity bit allowed to flip, the same property must fail."""
    assert run_sby("corrupt") == "FAIL"


@pytest.mark.parametrize("proof", [1, 0])
def test_zero_syndrome_simulation(proof):
    """The same property as concurrent SVA, on random words in Verilator."""
    binary = simrun.build(f"ldpc_enc_{proof}", "tb_ldpc_enc", SOURCES, parameters={"PROOF": proof})
    simrun.run(binary, timeout=300)
