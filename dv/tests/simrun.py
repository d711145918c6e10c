"""Build and run Verilator testbenches for the pytest suite."""

import fcntl
import functools
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import time
import uuid
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("JH_BUILD", ROOT / "build"))
CACHE = BUILD / "sim" / "cache"
BUILD_TIMEOUT = 2400
RESULT_LINE = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed", re.MULTILINE)

# With JH_COVERAGE set, every testbench is built with line and branch coverage and every run
# writes its counts under the build folder for scripts/coverage.py
COVERAGE = os.environ.get("JH_COVERAGE", "") not in ("", "0")
COVERAGE_DATA = BUILD / "coverage"

# Caches that are searched but never written, separated like PATH (a mutant reads the main build's)
SHARED_CACHES = [Path(p) / "sim" / "cache"
                 for p in os.environ.get("JH_SHARED_BUILD", "").split(os.pathsep) if p]

VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-j", "2",
    "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
]

# C++ optimisation by testbench, chosen by measured build plus run time. Short runs build
# fastest unoptimised, and -O1 repays its compile time on the long ones. Verilator's default
# -Os ("full") costs more than it saves for every testbench here. JH_SIM_CXX sets one level
# for every new build.
CXX_LEVELS = {
    "quick": ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
    "medium": ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
    "full": [],
}
TOP_LEVELS = {
    "tb_top": "medium",
    "tb_wenc": "medium",
    "tb_isched": "medium",
    "tb_rsdec": "medium",
    "tb_ldpc_enc": "medium",
}


# Bus-functional models that several testbenches share, one module a file
BFM = ROOT / "dv" / "tb" / "bfm"


def bfm_sources(*names):
    """Return the files of the named bus-functional models, for a testbench's source list."""
    return [str(BFM / f"{name}.sv") for name in names]


def read_filelist(name):
    """Return the sources named by an rtl/ or dv/ .f file, relative to the root."""
    path = ROOT / name
    sources = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            sources.append(str(ROOT / line))
    return sources


def digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()


@functools.cache
def verilator_version():
    result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    if result.returncode != 0:
        raise AssertionError(f"verilator --version failed:\n{result.stderr}")
    return result.stdout.strip()


def dependencies(obj):
    """Files that Verilator read for a build, from its dependency file."""
    files = []
    for depend in obj.glob("*__ver.d"):
        text = depend.read_text().replace("\\\n", " ")
        for line in text.splitlines():
            if ":" in line:
                files += line.split(":", 1)[1].split()
    return sorted({f for f in files if Path(f).suffix in (".sv", ".svh", ".v", ".vh")})


def relative(path):
    return str(path).replace(str(ROOT), "<root>")


def cached(folder):
    """Return the binary of a cache entry whose recorded inputs are unchanged, else None."""
    manifest = folder / "manifest.json"
    binary = folder / "obj" / "sim"
    if not manifest.is_file() or not binary.is_file():
        return None
    recorded = json.loads(manifest.read_text())
    for name, value in recorded["inputs"].items():
        path = Path(name.replace("<root>", str(ROOT)))
        if not path.is_file() or digest(path) != value:
            return None
    return binary


def run_group(command, timeout):
    """Run a command in its own process group, which is killed whole on a time-out."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                               text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def runtime_objects(obj):
    """The Verilator run-time library objects that a build links, from its class list."""
    names = []
    for classes in obj.glob("V*_classes.mk"):
        text = classes.read_text().replace("\\\n", " ")
        for line in text.splitlines():
            if line.startswith(("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW")) and "=" in line:
                names += line.split("=", 1)[1].split()
    return [name + ".o" for name in names]


def runtime_folder(obj, make):
    """Cache folder for the run-time objects, keyed on their exact compile commands."""
    objects = runtime_objects(obj)
    result = subprocess.run(make + ["-n"] + objects, capture_output=True, text=True)
    if result.returncode != 0 or not objects:
        raise AssertionError(f"make -n of the run-time objects failed:\n{result.stderr}")
    compiler = subprocess.run(["c++", "--version"], capture_output=True, text=True).stdout
    key = hashlib.sha256((verilator_version() + compiler + result.stdout).encode())
    return CACHE / f"runtime-{key.hexdigest()[:16]}"


def fetch_runtime(folder, obj):
    """Copy cached run-time objects into a build, newer than its makefile; False if none."""
    objects = runtime_objects(obj)
    for cache in [folder] + [shared / folder.name for shared in SHARED_CACHES]:
        if all((cache / name).is_file() for name in objects):
            for name in objects:
                shutil.copyfile(cache / name, obj / name)
                os.utime(obj / name)
            return True
    return False


def store_runtime(folder, obj):
    """Keep the run-time objects of a finished build for the builds that follow."""
    staging = folder.with_name(f"{folder.name}.{os.getpid()}")
    shutil.rmtree(staging, ignore_errors=True)
    staging.mkdir(parents=True)
    for name in runtime_objects(obj):
        shutil.copyfile(obj / name, staging / name)
    try:
        staging.rename(folder)
    except OSError:
        shutil.rmtree(staging, ignore_errors=True)


def build(name, top, sources, parameters=None, defines=None, extra=None):
    """Compile one testbench with Verilator and return the binary path.

    A build is kept under a key of its top, options and source contents, so every test that
    asks for the same testbench and parameters shares one binary.
    """
    (BUILD / "sim" / name).mkdir(parents=True, exist_ok=True)
    level = os.environ.get("JH_SIM_CXX") or TOP_LEVELS.get(top, "quick")
    options = list(VERILATOR_FLAGS)
    options += ["-I" + str(ROOT / "rtl"), "-I" + str(ROOT / "dv" / "tb"), "--top-module", top]
    for key, value in (parameters or {}).items():
        options.append(f"-G{key}={value}")
    for key, value in (defines or {}).items():
        options.append(f"+define+{key}={value}")
    options += list(extra or [])
    if COVERAGE:
        options += ["--coverage-line", "--coverage-user"]

    # Key on the options and the sources with paths made relative, so a copy of the tree matches.
    # The C++ level changes only the speed, so a binary built at any level serves.
    key = hashlib.sha256()
    key.update(verilator_version().encode())
    for option in options:
        key.update(relative(option).encode() + b"\0")
    for source in sources:
        key.update(relative(source).encode() + b"\0")
        key.update(digest(source).encode())
    label = f"{top}-{key.hexdigest()[:16]}"

    for shared in SHARED_CACHES:
        binary = cached(shared / label)
        if binary is not None:
            print(f"[build] {name}: shared {binary.parent.parent}", flush=True)
            return binary

    folder = CACHE / label
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        binary = cached(folder)
        if binary is not None:
            print(f"[build] {name}: cached {folder}", flush=True)
            return binary

        # Build from clean, so a failed or stopped build never leaves a usable entry
        shutil.rmtree(folder / "obj", ignore_errors=True)
        (folder / "manifest.json").unlink(missing_ok=True)
        obj = folder / "obj"
        command = ["verilator"] + options + ["--Mdir", str(obj), "-o", "sim"]
        command += [str(source) for source in sources]
        print(f"[build] {name}: verilator top {top} in {folder}", flush=True)
        start = time.monotonic()
        result = run_group(command, BUILD_TIMEOUT)
        if result is None:
            raise AssertionError(f"build of {name} failed: no result in {BUILD_TIMEOUT} s")
        if result.returncode != 0:
            raise AssertionError(
                f"build of {name} failed:\n{result.stdout[-4000:]}\n{result.stderr[-4000:]}")
        verilated = time.monotonic()

        # Compile, taking the run-time library objects from an earlier build where one matches
        makefile = f"V{top}.mk"
        make = ["make", "--no-print-directory", "-C", str(obj), "-f", makefile] + CXX_LEVELS[level]
        runtime = runtime_folder(obj, make)
        reused = fetch_runtime(runtime, obj)
        result = run_group(make + ["-j", "2"], BUILD_TIMEOUT)
        if result is None:
            raise AssertionError(f"build of {name} failed: no result in {BUILD_TIMEOUT} s")
        if result.returncode != 0:
            raise AssertionError(
                f"build of {name} failed:\n{result.stdout[-4000:]}\n{result.stderr[-4000:]}")
        binary = obj / "sim"
        if not binary.is_file():
            raise AssertionError(f"build of {name} failed: no binary at {binary}")
        if not reused:
            store_runtime(runtime, obj)

        # Record every file Verilator read, includes too
        inputs = set(dependencies(folder / "obj")) | {str(source) for source in sources}
        manifest = {"top": top,
                    "inputs": {relative(path): digest(path) for path in sorted(inputs)}}
        (folder / "manifest.json").write_text(json.dumps(manifest, indent=1) + "\n")
        print(f"[build] {name}: verilated in {verilated - start:.1f} s, compiled at {level} in "
              f"{time.monotonic() - verilated:.1f} s", flush=True)
        return binary


def coverage_file(binary):
    """The plusarg that writes a run's coverage counts to a file of its own, none without coverage."""
    if not COVERAGE:
        return []
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    data = COVERAGE_DATA / f"{Path(binary).parent.parent.name}-{uuid.uuid4().hex[:12]}.dat"
    return [f"+verilator+coverage+file+{data}"]


def run(binary, plusargs=None, timeout=1800, seed=1):
    """Run a testbench binary and check its closing result line."""
    binary = Path(binary)
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    command += list(plusargs or [])
    command += coverage_file(binary)
    print(f"[run] {' '.join(command[1:])}", flush=True)
    start = time.monotonic()
    result = subprocess.run(command, capture_output=True, text=True, timeout=timeout,
                            cwd=str(ROOT))
    output = result.stdout + result.stderr
    print(f"[run] {time.monotonic() - start:.1f} s", flush=True)
    print(output[-3000:], flush=True)
    matches = RESULT_LINE.findall(output)
    assert matches, "testbench printed no 'N passed, N failed' line"
    passed, failed = (int(value) for value in matches[-1])
    assert result.returncode == 0, f"testbench exited with {result.returncode}"
    assert failed == 0, f"{failed} checks failed"
    assert passed > 0, "testbench passed no checks"
    return output
