"""Build and run Verilator testbenches for the pytest suite."""

import os
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("JH_BUILD", ROOT / "build"))
RESULT_LINE = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed", re.MULTILINE)


def read_filelist(name):
    """Return the sources named by an rtl/ or dv/ .f file, relative to the root."""
    path = ROOT / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            sources.append(str(ROOT / line))
    return sources


def build(name, top, sources, parameters=None, defines=None, extra=None):
    """Compile one testbench with Verilator and return the binary path."""
    folder = BUILD / "sim" / name
    folder.mkdir(parents=True, exist_ok=True)
    command = [
        "verilator", "--binary", "--timing", "--assert", "-j", "2",
        "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-I" + str(ROOT / "rtl"), "-I" + str(ROOT / "dv" / "tb"),
        "--top-module", top, "--Mdir", str(folder / "obj"), "-o", "sim",
    ]
    for key, value in (parameters or {}).items():
        command.append(f"-G{key}={value}")
    for key, value in (defines or {}).items():
        command.append(f"+define+{key}={value}")
    command += list(extra or [])
    command += sources
    print(f"[build] {name}: verilator top {top}", flush=True)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise AssertionError(f"build of {name} failed:\n{result.stdout[-4000:]}\n{result.stderr[-4000:]}")
    return folder / "obj" / "sim"


def run(binary, plusargs=None, timeout=600, seed=1):
    """Run a testbench binary and check its closing result line."""
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    command += list(plusargs or [])
    print(f"[run] {' '.join(command[1:])}", flush=True)
    result = subprocess.run(command, capture_output=True, text=True, timeout=timeout,
                            cwd=str(ROOT))
    output = result.stdout + result.stderr
    print(output[-3000:], flush=True)
    matches = RESULT_LINE.findall(output)
    assert matches, "testbench printed no 'N passed, N failed' line"
    passed, failed = (int(value) for value in matches[-1])
    assert result.returncode == 0, f"testbench exited with {result.returncode}"
    assert failed == 0, f"{failed} checks failed"
    assert passed > 0, "testbench passed no checks"
    return output
