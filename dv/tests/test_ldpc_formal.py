"""Decoder proof: convergence is claimed only on a zero syndrome."""

import os
import shutil
import subprocess

import pytest

import simrun

FOLDER = simrun.ROOT / "formal" / "ldpc_dec"


@pytest.mark.parametrize("task", ["prove", "cover"])
def test_decoder_convergence_proof(task):
    assert shutil.which("sby"), "sby is not installed"
    work = simrun.BUILD / "formal" / f"ldpc_dec_{task}"
    work.parent.mkdir(parents=True, exist_ok=True)
    environment = dict(os.environ, TMPDIR="/tmp")
    print(f"[formal] ldpc_dec {task}: sby in {work}", flush=True)
    result = subprocess.run(
        ["sby", "-f", "ldpc_dec.sby", "-d", str(work), task],
        cwd=FOLDER, capture_output=True, text=True, timeout=900, env=environment)
    output = result.stdout + result.stderr
    print(output[-2000:], flush=True)
    assert result.returncode == 0, f"sby {task} returned {result.returncode}"
    assert "DONE (PASS" in output, f"sby {task} did not pass"
    if task == "prove":
        assert "successful proof by k-induction" in output, "the induction did not close"


def test_decoder_convergence_assertions():
    """The same properties as concurrent SVA, on random passes in Verilator."""
    sources = [str(simrun.ROOT / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_code_main_pkg.sv", "jh_code_proof_pkg.sv", "jh_ldpc_table_pkg.sv",
        "jh_ram_sp.sv", "jh_ram_1r1w.sv", "jh_ldpc_rotate.sv", "jh_ldpc_cnu.sv", "jh_ldpc_msg.sv",
        "jh_ldpc_form.sv", "jh_ldpc_layer.sv", "jh_ldpc_check.sv", "jh_ldpc_finish.sv", "jh_ldpc_synd.sv", "jh_ldpc_stall.sv", "jh_ldpc_erase.sv", "jh_ldpc_pass.sv", "jh_ldpc_entry.sv", "jh_ldpc_result.sv", "jh_ldpc_core.sv")]
    sources += [str(FOLDER / "jh_ldpc_dec_proof.sv"),
                str(simrun.ROOT / "dv" / "tb" / "ldpc" / "tb_ldpc_proof.sv")]
    binary = simrun.build("ldpc_proof", "tb_ldpc_proof", sources)
    simrun.run(binary, timeout=300)
