"""Top-level testbench runs: writes, reads against the closed-loop read model, resets."""

import hashlib
import json
import os
import shutil
import subprocess
import time

import numpy as np
import pytest

import jh_adc
import jh_frontend
import jh_model
import jh_read
import jh_scenarios
import jh_scoreboard
import jh_trace
import jh_write
import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
ALL_SCENARIOS = ["base", "noisy", "fullrate", "backpressure", "recovery", "overload", "latency",
                 "short_gate", "mark_edges",
                 "read_abort", "write_abort", "secondary", "bursty", "slot_fill", "asperity",
                 "split", "combine", "zones", "overrun", "pad_parity", "late_gate", "lock_loss"]
ALL_SCENARIOS += [name for name in jh_model.jh_scenarios.RECOVERY_NAMES if name not in ALL_SCENARIOS]
ALL_SCENARIOS += ["gate_gap", "gate_gap_wide", "gate_gap_mark"]
ALL_SCENARIOS += jh_model.jh_scenarios.LOCK_NAMES
# Open defects: read model scenarios, and directed checks that the testbench runs alone
ALL_SCENARIOS += jh_model.jh_scenarios.DEFECT_NAMES
DIRECTED_NAMES = jh_model.jh_scenarios.DIRECTED_NAMES
ALL_SCENARIOS += DIRECTED_NAMES
# Throughput chunks run under make throughput and are left out of "all"
STREAM_NAMES = [name for name in jh_model.jh_scenarios.NAMES
                if name.startswith(jh_model.jh_scenarios.STREAM_PREFIX)]
# make test runs the base scenario, and make test-top-long every scenario
SELECTED = os.environ.get("JH_TOP_SCENARIOS", "base")
RUN_TIMEOUT = 3600
ERROR_LIMIT = "+verilator+error+limit+1000"
# The saturation and SECDED runs make every check they are judged by in the read phase, and the
# base run already covers the reset phases, so those runs end after the reads
READS_ONLY = "+stop_after_reads"
ASSERTION_FAILED = "Assertion failed"
DESIGN_SCOPE = "tb_top.u_dut."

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
    """Build the top-level testbench once per build, and keep a failed build's error too."""
    if build not in _binaries:
        build_id, _ = BUILDS[build]
        bench = simrun.ROOT / "dv" / "tb" / "top"
        sources = rtl_sources() + simrun.bfm_sources(
            "tb_apb_master", "tb_axis_source", "tb_axis_sink", "tb_status_sink",
            "tb_formatter")
        sources += [str(simrun.ROOT / "dv" / "tb" / "wenc" / "tb_wenc_cut_check.sv"),
                    str(bench / "tb_adc_model.sv"), str(bench / "tb_top.sv")]
        try:
            _binaries[build] = simrun.build(f"tb_top_{build}", "tb_top", sources,
                                            parameters={"BUILD_ID": build_id})
        except Exception as error:
            _binaries[build] = error
    if isinstance(_binaries[build], Exception):
        raise _binaries[build]
    return _binaries[build]


def selected_cases(text):
    """The (build, scenario) pairs that JH_TOP_SCENARIOS names, build by build.

    An entry is a scenario for both builds, or a build and a scenario (large-fullrate) for one.
    """
    if text == "all":
        return [(build, scenario) for build in BUILDS for scenario in ALL_SCENARIOS]
    pairs = []
    for entry in filter(None, (part.strip() for part in text.split(","))):
        build, dash, scenario = entry.partition("-")
        builds = [build] if dash and build in BUILDS else list(BUILDS)
        if not (dash and build in BUILDS):
            scenario = entry
        if scenario not in ALL_SCENARIOS + STREAM_NAMES:
            raise ValueError(f"JH_TOP_SCENARIOS names no known scenario in {entry!r}")
        pairs += [(name, scenario) for name in builds if (name, scenario) not in pairs]
    return sorted(pairs, key=lambda pair: list(BUILDS).index(pair[0]))


SELECTED_CASES = selected_cases(SELECTED)


def run(build, scenario):
    """Write the scenario and its model results, run the testbench once, compare its trace.

    Every outcome is kept, a failed model, build, run or trace comparison too, so that each
    scenario is simulated once a build whichever of its tests fail.
    """
    key = (build, scenario)
    if key not in _runs:
        _runs[key] = simulate(build, scenario)
    result = _runs[key]
    if result["setup_error"] is not None:
        raise result["setup_error"]
    return result


def simulate(build, scenario):
    _, lanes = BUILDS[build]
    folder = simrun.BUILD / "top" / build / scenario
    result = {"case": None, "folder": folder, "error": None, "findings": None,
              "trace_error": None, "setup_error": None}

    # A directed check has no model case, and the testbench's own checks judge it
    if scenario in DIRECTED_NAMES:
        print(f"[top] writing the {build} {scenario} directed check to {folder}", flush=True)
        result["case"] = jh_model.jh_scenarios.directed_case(folder, lanes, scenario)
        try:
            result["output"] = bench_run(build, folder, [f"+directed={scenario}"])
        except (AssertionError, subprocess.TimeoutExpired) as error:
            result["error"] = error
        return result

    # Write the case and the model's results
    print(f"[top] writing the {build} {scenario} scenario to {folder}", flush=True)
    try:
        case = jh_model.build_case(folder, lanes, scenario, seed=1)
    except Exception as error:
        result["setup_error"] = error
        return result
    result["case"] = case
    for index, read in enumerate(case["reads"]):
        status = read["result"]["status"]
        notes = read["result"]["sector"]["notes"]
        print(f"[top] read {index}: tag {status['tag']} code {status['code']} exit "
              f"{status['exit_reason']} iterations {status['iterations']} unsatisfied "
              f"{status['unsatisfied']} rs_errors {status['rs_errors']}"
              + (f", timing notes {notes}" if notes else ""), flush=True)

    # Keep running past a failed design assertion so that the trace covers every read
    try:
        result["output"] = bench_run(build, folder)
    except (AssertionError, subprocess.TimeoutExpired) as error:
        result["error"] = error

    # Compare the trace, and replay each unit on the DUT's inputs where it differs
    if (folder / "dut_trace.txt").exists():
        try:
            result["findings"] = jh_trace.compare(folder, case)
        except Exception as error:
            print(f"[top] trace comparison of {build} {scenario} stopped: {error!r}", flush=True)
            result["trace_error"] = error
            return result
        print(result["findings"].report(), flush=True)

        # The replay only explains findings, which already fail the trace test
        if result["findings"].items:
            try:
                print(jh_trace.replay(folder, case).report(), flush=True)
            except Exception as error:
                print(f"[top] replay of {build} {scenario} stopped: {error!r}", flush=True)
    return result


def bench_run(build, folder, plusargs=()):
    """Run the testbench on a case, and fail on a failed check, design assertion or exit code.

    The run goes on past failed checks, so that its design assertions are counted as well.
    """
    command = [str(binary(build)), "+verilator+seed+1", "+verilator+rand+reset+2",
               f"+case={folder}", ERROR_LIMIT, *plusargs] + simrun.coverage_file(binary(build))
    print(f"[top] running the testbench in {folder}", flush=True)
    start = time.monotonic()
    process = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT,
                             cwd=str(simrun.ROOT))
    output = process.stdout + process.stderr
    print(f"[top] {time.monotonic() - start:.1f} s", flush=True)
    print(output[-3000:], flush=True)
    failures = [line for line in output.splitlines() if "[tb] FAIL" in line]
    counts = simrun.RESULT_LINE.findall(output)
    # The testbench's own $fatal reads as a failed assertion of tb_top, outside the design
    assertions = [line for line in output.splitlines()
                  if ASSERTION_FAILED in line and f"{ASSERTION_FAILED} in {DESIGN_SCOPE}" in line]
    if assertions:
        raise AssertionError(f"{len(assertions)} design assertions failed: {assertions[0]}")
    if not counts:
        raise AssertionError("the testbench printed no 'N passed, N failed' line")
    passed, failed = (int(value) for value in counts[-1])
    if failed or passed == 0:
        raise AssertionError(f"{failed} checks failed: " + "; ".join(failures[:5]))
    if process.returncode != 0:
        raise AssertionError(f"the testbench exited with {process.returncode}")
    return output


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


# Scenarios that fail every check of their run, not only the testbench's own
OPEN_CASES = {}
# Open defects, by test and then by scenario or (build, scenario), each a strict expected failure
# whose reason names the rule that the design breaks
SPLIT_TINY = ("every read sector leaves exactly once and clean, also a split with 4 bits in its "
              "first fragment, its second gate 32 clocks after its first, behind a whole sector "
              "at full rate")
DEFECT_XFAIL = {
    "test_top": {"split_tiny": SPLIT_TINY},
    "test_top_trace": {"split_tiny": SPLIT_TINY},
    "test_top_statistics": {"split_tiny": SPLIT_TINY},
}
# Expected failures of the recovery scenarios, by scenario or (build, scenario)
RECOVERY_XFAIL = {}
RECOVERY_TRACE_XFAIL = {}


def cases(reasons, test=None):
    """Every build and scenario, with an expected failure where reasons names one.

    A key of reasons is a scenario, or a (build, scenario) pair for one build alone. The open
    defects of the named test are strict expected failures. Directed checks run in test_top
    alone, because they have no model case.
    """
    params = []
    reasons = {**OPEN_CASES, **reasons}
    defects = DEFECT_XFAIL.get(test, {})
    for build, scenario in SELECTED_CASES:
        if scenario in DIRECTED_NAMES and test != "test_top":
            continue
        reason = reasons.get((build, scenario), reasons.get(scenario))
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        defect = defects.get((build, scenario), defects.get(scenario))
        if defect:
            marks.append(pytest.mark.xfail(reason=defect, strict=True))
        # Keep every test of one case folder on one worker under make test-top-long
        marks.append(pytest.mark.xdist_group(f"{build}-{scenario}"))
        params.append(pytest.param(build, scenario, marks=marks, id=f"{build}-{scenario}"))
    return params


@pytest.mark.parametrize("build,scenario", cases(RECOVERY_XFAIL, "test_top"))
def test_top(build, scenario):
    """Every testbench check: data, status fields, formatter results, decisions, latency."""
    result = run(build, scenario)
    if scenario in DIRECTED_NAMES:
        if result["error"] is not None:
            raise result["error"]
        return
    assert not timing_notes(result["case"]), "the model's iteration counts depend on timing here"
    if result["error"] is not None:
        raise result["error"]


@pytest.mark.parametrize("build,scenario", cases(RECOVERY_TRACE_XFAIL, "test_top_trace"))
def test_top_trace(build, scenario):
    """Probe trace against the model: PI codes, samples, sync, decisions, passes, releases."""
    result = run(build, scenario)
    if result["trace_error"] is not None:
        raise result["trace_error"]
    findings = result["findings"]
    assert findings is not None, "the run left no trace"
    assert not findings.items, findings.report()


# Rules that the model's own results may break too, checked on the DUT's outputs alone

def scenario_cases(name, test):
    """The selected cases of one scenario, with the open defects of the named test."""
    return [param for param in cases({}, test) if param.values[1] == name]


def delivered(folder, case):
    """Status record and delivered data of every read, by read index, from the trace and dumps."""
    trace = folder / "dut_trace.txt"
    lines = trace.read_text().splitlines() if trace.exists() else []
    records = {}
    for line in lines:
        if line.startswith("T "):
            status = jh_read.unpack_status(int(line.split()[2], 16))
            records.setdefault(status["tag"], status)
    out = []
    for index, read in enumerate(case["reads"]):
        beats = folder / f"r{index}_dut_beats.hex"
        data = read_beats_file(beats) if beats.exists() else None
        out.append((records.get(read["tag"]), data))
    return out


def signed_code(code):
    return ((int(code) + 64) % 128) - 64


# An offset read must end at least this far from code 0, or its pair tests less than it claims
OFFSET_END_CODE = 32


@pytest.mark.parametrize("build,scenario", scenario_cases("offset_gap", "test_top_offset_gap"))
def test_top_offset_gap(build, scenario):
    """Every read at 0 ppm after a read at -300 ppm decodes and keeps its lock, for every gap."""
    result = run(build, scenario)
    folder, case = result["folder"], result["case"]
    codes = jh_model.logged_codes(folder)
    outputs = delivered(folder, case)
    problems = []
    for number, gap in enumerate(jh_scenarios.OFFSET_GAP_CLOCKS):
        offset, clean = 2 * number, 2 * number + 1
        first = case["reads"][offset]
        last_clock = first["rise"] + first["gate"] - 1
        end = signed_code(codes[last_clock]) if last_clock < len(codes) else None
        status, data = outputs[clean]
        written = case["reads"][clean]["written"]
        seen = "no status record" if status is None else (
            f"code {status['code']} cause {status['cause']} timing_lost {status['timing_lost']} "
            f"exit_reason {status['exit_reason']} budget_hit {status['budget_hit']} "
            f"iterations {status['iterations']}")
        print(f"[top] {build} gap {gap}: offset read {offset} ended at code {end}, read {clean} "
              f"{seen}, data {'as written' if data == written else 'differs'}", flush=True)
        if end is None or abs(end) < OFFSET_END_CODE:
            problems.append(f"offset read {offset} ended at code {end}, nearer 0 than "
                            f"{OFFSET_END_CODE}")
        if status is None or status["code"] != jh_read.SC_OK or status["timing_lost"]:
            problems.append(f"gap {gap}: read {clean} {seen}, expected SC_OK with timing_lost 0")
        if data != written:
            problems.append(f"gap {gap}: read {clean} delivered other data than was written")
    assert not problems, "; ".join(problems)


@pytest.mark.parametrize("build,scenario",
                         scenario_cases("offset_gap_window", "test_top_offset_gap_window"))
def test_top_offset_gap_window(build, scenario):
    """A clean read 1 or 2 clocks after a read at +/-200 ppm follows the model PI code and decodes.

    The search window opens at block 0, so the clean read adapts from its first early decisions.
    Its PI code is compared with the model in every clock of its gate.
    """
    _, lanes = BUILDS[build]
    result = run(build, scenario)
    folder, case = result["folder"], result["case"]
    codes = jh_model.logged_codes(folder)
    model_codes = case["codes"]
    outputs = delivered(folder, case)
    problems = []
    for number, (ppm, gap) in enumerate(jh_scenarios.WINDOW_GAP_PAIRS):
        offset, clean = 2 * number, 2 * number + 1
        first, read = case["reads"][offset], case["reads"][clean]
        label = f"{build} {ppm:+.0f} ppm gap {gap}"

        # Check that the pair sets up the situation it is named for
        pset = read["pset"]
        window_block = max(int(pset["preamble_bits"]) - int(pset["search_window"]) // 2, 0) // lanes
        low = read["rise"] - (first["rise"] + first["gate"])
        if first["ppm"] != ppm or read["ppm"] != 0.0 or low != gap or window_block != 0:
            problems.append(f"{label}: offset {first['ppm']} ppm, clean {read['ppm']} ppm, gate "
                            f"low {low} clocks, window at block {window_block}")

        # Compare the clean read's PI code in every clock of its gate
        span = range(read["rise"], read["rise"] + read["gate"])
        if span.stop > min(len(codes), len(model_codes)):
            problems.append(f"{label}: the ADC log ends in clock {len(codes)}, before read {clean} "
                            f"ends in clock {span.stop}")
        else:
            differ = [clock for clock in span if codes[clock] != model_codes[clock]]
            end = signed_code(codes[first["rise"] + first["gate"] - 1])
            where = ""
            if differ:
                clock = differ[0]
                where = (f", first {clock - read['rise']} clocks after its rise (DUT "
                         f"{codes[clock]}, model {model_codes[clock]})")
                problems.append(f"{label}: read {clean} PI code differs from the model in "
                                f"{len(differ)} of {len(span)} clocks{where}")
            print(f"[top] {label}: offset read {offset} ended at code {end}, read {clean} PI code "
                  f"compared in {len(span)} clocks, {len(differ)} differ{where}", flush=True)

        # Check that the clean read decodes
        status, data = outputs[clean]
        seen = "no status record" if status is None else (
            f"code {status['code']} timing_lost {status['timing_lost']} "
            f"iterations {status['iterations']}")
        print(f"[top] {label}: read {clean} {seen}, data "
              f"{'as written' if data == read['written'] else 'differs'}", flush=True)
        if status is None or status["code"] != jh_read.SC_OK or status["timing_lost"]:
            problems.append(f"{label}: read {clean} {seen}, expected SC_OK with timing_lost 0")
        if data != read["written"]:
            problems.append(f"{label}: read {clean} delivered other data than was written")
    assert not problems, "; ".join(problems)


def format_result(value):
    """Fields of a jh_fmt_status_t as the trace gives it."""
    return {"timing_lost": value >> 14 & 1, "tag": value >> 6 & 0xFF, "op": value >> 5 & 1,
            "code": value >> 1 & 0xF, "held": value & 1}


def owner_of(clock, starts):
    """Index of the read whose start is the last one at or before a clock, None before the first."""
    earlier = [index for index, start in enumerate(starts) if start <= clock]
    return earlier[-1] if earlier else None


@pytest.mark.parametrize("build,scenario", scenario_cases("lock_range", "test_top_lock_range"))
def test_top_lock_range(build, scenario):
    """Each read past the frequency range that fails loses lock and is not held.

    The rule is judged on the DUT's records, formatter results, STAT_TIMING_LOST (the count of
    EV_TIMING_LOST) and held slot (the scheduler's held_valid_o, logged in every clock), and on
    the model's results. A retry that iterates holds the slot from its loop exit until its RS
    success, so only the offset reads must never hold it.
    """
    _, lanes = BUILDS[build]
    result = run(build, scenario)
    folder, case = result["folder"], result["case"]
    reads = case["reads"]
    trace_path = folder / "dut_trace.txt"
    assert trace_path.exists(), "the run left no trace"
    trace = jh_trace.parse(trace_path)
    problems = []

    # Gather the DUT's read starts, formatter results, lock flags and holds
    starts = [clock for clock, in trace["R"]]
    if len(starts) != len(reads):
        problems.append(f"{len(starts)} read starts in the trace for {len(reads)} reads")
    results = {}
    for clock, value in trace["M"]:
        fields = format_result(value)
        if fields["op"] == 0:
            results.setdefault(fields["tag"], (clock, fields))
    judged = [clock for clock, in trace["J"]]
    holds = []
    for clock, value in trace["O"]:
        if value:
            holds.append([clock, None])
        elif holds:
            holds[-1][1] = clock

    # Judge each read's outcome, and check that its result came before the next start
    outcomes = []
    for index, ((status, data), read) in enumerate(zip(delivered(folder, case), reads)):
        formatter = results.get(read["tag"])
        if status is None or formatter is None:
            outcomes.append(None)
            continue
        clock, fields = formatter
        if index + 1 < len(starts) and clock >= starts[index + 1]:
            problems.append(f"read {index}: formatter result in clock {clock}, not before the next "
                            f"start in clock {starts[index + 1]}")
        if fields["code"] != status["code"]:
            problems.append(f"read {index}: formatter code {fields['code']}, record code "
                            f"{status['code']}")
        outcomes.append({"code": status["code"], "data_ok": data == read["written"],
                         "timing_lost": status["timing_lost"], "result_lost": fields["timing_lost"],
                         "held": fields["held"], "reads": status["reads"]})
    problems += jh_scenarios.range_problems(outcomes, lanes)

    # Report every read beside the model
    for index, (read, outcome) in enumerate(zip(reads, outcomes)):
        rise = starts[index] if index < len(starts) else None
        flags = [clock - rise for clock in judged
                 if rise is not None and owner_of(clock, starts) == index]
        seen = "no result" if outcome is None else (
            f"code {outcome['code']} timing_lost {outcome['timing_lost']} held {outcome['held']} "
            f"reads {outcome['reads']}, data {'as written' if outcome['data_ok'] else 'differs'}")
        model = read["result"]
        status = model["status"]
        lost_clock = model["sector"]["lost_clock"]
        print(f"[top] {build} read {index}, {read['ppm']:+.0f} ppm, LBA 0x{read['lba']:x}: DUT "
              f"{seen}, judged {flags or 'never'} clocks after its start; model code "
              f"{status['code']} timing_lost {status['timing_lost']} held {model['held']} reads "
              f"{status['reads']}, judged "
              f"{'never' if lost_clock is None else lost_clock - read['rise']}", flush=True)

    # An offset read never holds the slot, and a retry holds it only until its RS success
    offsets = len(jh_scenarios.RANGE_PPM[lanes])
    for rise, fall in holds:
        owner = owner_of(rise, starts)
        print(f"[top] {build}: slot held from clock {rise} to {fall}, after the start of read "
              f"{owner}", flush=True)
        if owner is None or owner < offsets:
            problems.append(f"offset read {owner} holds the slot from clock {rise}")
            continue
        result_clock = results.get(reads[owner]["tag"], (None,))[0]
        if fall is None or result_clock is None or fall > result_clock:
            problems.append(f"retry {owner} holds the slot from clock {rise} to {fall}, past its "
                            f"formatter result in clock {result_clock}")

    # STAT_TIMING_LOST counts every record with timing_lost
    lost = sum(outcome["timing_lost"] for outcome in outcomes if outcome is not None)
    counted = jh_scoreboard.Board(folder).values.get("reads.STAT_TIMING_LOST")
    print(f"[top] {build}: {lost} records with timing_lost, STAT_TIMING_LOST {counted}", flush=True)
    if counted is None:
        problems.append("STAT_TIMING_LOST was not read after the reads")
    elif counted != lost:
        problems.append(f"STAT_TIMING_LOST {counted} for {lost} records with timing_lost")

    # The model must keep the rule too
    problems += [f"model: {line}" for line in
                 jh_scenarios.range_problems(jh_scenarios.range_model_outcomes(case), lanes)]
    if case["scheduler"].held is not None:
        problems.append("model: a slot is still held after the reads")
    assert not problems, "; ".join(problems)


# Tracking bound against the written phase, and the written phase in PI code
PHASE_WORST = 20
PHASE_RMS = 8
WRITTEN_CODE = round(128 * (jh_model.CHANNEL_PHASE + 0.5)) % 128


def split_phase_cases():
    params = []
    for param in cases({}):
        build, scenario = param.values
        if scenario != "split_phase":
            continue
        for fragment in ("first", "second"):
            marks = [pytest.mark.xdist_group(f"{build}-{scenario}")]
            params.append(pytest.param(build, fragment, marks=marks, id=f"{build}-{fragment}"))
    return params


def gate_position(pset, bit, first_bit, preamble, holds_secondary):
    """Gate position of a written codeword bit in a fragment that starts at first_bit."""
    mark_len = int(pset["mark_len"])
    extra = mark_len if holds_secondary and bit >= int(pset["secondary_offset"]) else 0
    return preamble + mark_len + bit - first_bit + extra


@pytest.mark.parametrize("build,fragment", split_phase_cases())
def test_top_split_phase(build, fragment):
    """Each fragment of a clean split read tracks the written phase, and the sector decodes.

    The effective code of a clock (pi_code_o PI_LATENCY clocks earlier) is the phase that samples
    that clock's block. It is compared with the written phase from the fragment's first tracking
    block to its gate fall.
    """
    _, lanes = BUILDS[build]
    result = run(build, "split_phase")
    folder, case = result["folder"], result["case"]
    codes = jh_model.logged_codes(folder)
    effective = np.concatenate([np.zeros(jh_adc.PI_LATENCY, dtype=np.int64),
                                np.asarray(codes, dtype=np.int64)])[:len(codes)]
    outputs = delivered(folder, case)
    whole = case["reads"][-1]
    pset = whole["pset"]

    # The first tracking block b_J + plant_delay + 4 comes from the timing model, which follows
    # doc/front_end.rst, so a change of b_J moves the check with it
    tracking = jh_frontend.TimingRecovery(pset, lanes).acq_first

    # The whole read, printed for comparison
    error = (effective[whole["rise"] + tracking:whole["rise"] + whole["gate"]] - WRITTEN_CODE
             + 64) % 128 - 64
    print(f"[top] {build} whole read of the first sector: {int(np.abs(error).max())} PI steps "
          f"worst and {float(np.sqrt(np.mean(error.astype(float) ** 2))):.1f} rms from the "
          f"written phase", flush=True)
    problems = []
    for index, read in enumerate(case["reads"][:-1]):
        split_bit = read["split"]
        if fragment == "first":
            rise, gate, first_bit = read["rise"], read["gate"], 0
            preamble = int(pset["preamble_bits"])
            bits = range(0, split_bit)
            holds_secondary = int(pset["secondary_offset"]) < split_bit
        else:
            rise, gate, first_bit = read["rise2"], read["gate2"], split_bit
            preamble = int(pset["split_preamble_bits"])
            bits = range(split_bit, jh_write.CW_BITS)
            holds_secondary = int(pset["secondary_offset"]) >= split_bit
        if rise + gate > len(effective):
            problems.append(f"read {index}: the ADC log ends before its {fragment} fragment")
            continue
        error = (effective[rise + tracking:rise + gate] - WRITTEN_CODE + 64) % 128 - 64
        worst = int(np.abs(error).max())
        rms = float(np.sqrt(np.mean(error.astype(float) ** 2)))

        # The same written bits in the whole read of the first sector, for comparison only
        versus = ""
        if index == 0:
            apart = []
            for bit in bits[::lanes]:
                here = rise + gate_position(pset, bit, first_bit, preamble,
                                            holds_secondary) // lanes
                there = whole["rise"] + gate_position(pset, bit, 0, int(pset["preamble_bits"]),
                                                      True) // lanes
                if rise + tracking <= here < rise + gate:
                    apart.append(signed_code(effective[here] - effective[there]))
            apart = np.array(apart)
            versus = (f", {int(np.abs(apart).max())} worst and "
                      f"{float(np.sqrt(np.mean(apart.astype(float) ** 2))):.1f} rms from the "
                      f"whole read of the same sector")
        status, data = outputs[index]
        code = None if status is None else status["code"]
        print(f"[top] {build} read {index}, split at {split_bit}: {fragment} fragment from block "
              f"{tracking} to its gate fall, {worst} PI steps worst and {rms:.1f} rms from the "
              f"written phase (code {WRITTEN_CODE}){versus}; status code {code}", flush=True)
        if worst > PHASE_WORST or rms > PHASE_RMS:
            problems.append(f"read {index}: {fragment} fragment {worst} worst and {rms:.1f} rms, "
                            f"bound {PHASE_WORST} and {PHASE_RMS}")
        if code != jh_read.SC_OK or data != read["written"]:
            problems.append(f"read {index}: status code {code}, data "
                            f"{'as written' if data == read['written'] else 'differs'}")
    assert not problems, "; ".join(problems)


# Register scoreboard: statistics, interrupts, parameter-set commits and SECDED errors

SECDED_TIMEOUT = 3600


def scoreboard(build, scenario):
    """The run's scoreboard file, with its checks grouped."""
    result = run(build, scenario)
    board = jh_scoreboard.Board(result["folder"])
    print(f"[top] scoreboard of {build} {scenario}: {board.path}", flush=True)
    return result, board


@pytest.mark.parametrize("build,scenario", cases({}, "test_top_statistics"))
def test_top_statistics(build, scenario):
    """Every counter against the records seen and the model, clear on write, clear beside an increment."""
    result, board = scoreboard(build, scenario)
    print(board.report("statistics"))
    expected, _ = jh_scoreboard.predict_case(result["case"])
    differences = jh_scoreboard.compare_counters(board, "reads", expected)
    for line in differences:
        print(f"[top] {line}")
    assert board.count("statistics") > 0, "the testbench checked no counter"
    assert not board.failures("statistics"), board.report("statistics")
    assert not differences, "; ".join(differences)
    if scenario == "overrun":
        assert expected["STAT_OVERRUNS"] > 0, "the model predicts no overrun"


@pytest.mark.parametrize("build,scenario", cases({}, "test_top_interrupts"))
def test_top_interrupts(build, scenario):
    """IRQ_STATUS from every source, masking by IRQ_ENABLE, W1C, and an event beside its clear."""
    result, board = scoreboard(build, scenario)
    print(board.report("interrupts"))
    # Each race clears its record's events, whichever record raised them
    events = jh_scoreboard.predict_raced(result["case"], jh_scoreboard.raced_reads(board))
    raced = board.values.get("races.record_bits")
    seen = board.values.get("reads.IRQ_STATUS")
    assert board.count("interrupts") > 0, "the testbench checked no interrupt"
    assert seen is not None, "IRQ_STATUS was not read after the reads"
    print(f"[top] IRQ_STATUS after the reads 0x{seen:04x}, record events from the model 0x{events:04x}")
    sources = jh_scoreboard.pending_sources(board)
    print(f"[top] events seen pending in {scenario}: {', '.join(sources)}")
    print(f"[top] events of the last record cleared one clock after its transfer: "
          f"0x{raced or 0:04x}")
    assert not board.failures("interrupts"), board.report("interrupts")
    assert seen & jh_scoreboard.RECORD_EVENTS == events
    if scenario == "overrun":
        assert "EV_OVERRUN" in sources, "EV_OVERRUN was never seen pending"


@pytest.mark.parametrize("build,scenario", cases({}, "test_top_races"))
def test_top_races(build, scenario):
    """A W1C beside the event it clears: the last record's events and EV_COMMIT_DONE."""
    _, board = scoreboard(build, scenario)
    print(board.report("races"))
    assert board.count("races") > 0, "the testbench ran no race"
    assert not board.failures("races"), board.report("races")


@pytest.mark.parametrize("build,scenario", cases({}, "test_top_commit"))
def test_top_commit(build, scenario):
    """Commits wait for every sector that holds their set and copy the shadow words exactly."""
    result, board = scoreboard(build, scenario)
    print(board.report("commit"))
    assert board.count("commit") > 0, "the testbench checked no commit"
    assert not board.failures("commit"), board.report("commit")

    # Zone commits under traffic, each checked against the model's timeline
    if scenario == "zones":
        rows, problems = jh_scenarios.zone_timeline(result["case"])
        for row in rows:
            waited = board.values.get(f"zones.{row['commit']}.wait")
            print(f"[top] zone commit {row['commit']} of set {row['set']}: model request "
                  f"{row['request']}, copy {row['copy']}, held by reads {row['held']}, first "
                  f"read of the new values {row['next']}; testbench waited {waited} clocks")
        print(board.report("zones"))
        assert not problems, "; ".join(problems)
        assert board.count("zones") > len(rows), "the testbench checked no zone commit"
        assert not board.failures("zones"), board.report("zones")


ZONE_LANES = {"large": 8, "small": 4}


def zone_cases():
    return [param for param in cases({}) if param.values[1] == "zones"]


# About six minutes a build, so it runs with the zones scenario only
@pytest.mark.parametrize("build,scenario", zone_cases())
def test_zone_fields_matter(build, scenario):
    """Every field a zone commit changes gives its first read another result in the model."""
    lanes = ZONE_LANES[build]
    per_read, _ = jh_scenarios.zone_values()
    seen = {}
    unchanged = []
    for commit, field, read in jh_scenarios.zone_variants():
        values = per_read[read]
        if read not in seen:
            seen[read] = jh_scenarios.zone_read_alone(lanes, read, values, values)
        older = dict(values)
        older[field] = jh_scenarios.zone_before(commit)[field]
        other = jh_scenarios.zone_read_alone(lanes, read, older, values)
        differences = jh_scenarios.zone_differences(seen[read], other)
        print(f"[zones] commit {commit} {field}: read {read} with the old value differs in "
              f"{', '.join(differences) or 'nothing'}", flush=True)
        if not differences:
            unchanged.append(field)
    assert not unchanged, f"fields whose old value gives the same result: {unchanged}"


# Saturation: every counter preloaded just below all-ones after the first record

SATURATION_SCENARIOS = ["base", "recovery", "overload"]


def saturation_cases():
    return [param for param in cases({}) if param.values[1] in SATURATION_SCENARIOS]


@pytest.mark.parametrize("build,scenario", saturation_cases())
def test_top_saturation(build, scenario):
    """Counters count up to all-ones, hold there, read and clear as specified."""
    result = run(build, scenario)
    folder = simrun.BUILD / "top" / build / f"{scenario}_saturation"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(result["folder"], folder)
    plusargs = ["+saturate"] + (["+secded"] if scenario == "base" else [])
    command = [str(binary(build)), "+verilator+seed+1", "+verilator+rand+reset+2",
               f"+case={folder}", ERROR_LIMIT, READS_ONLY] + plusargs
    command += simrun.coverage_file(binary(build))
    print(f"[top] saturation run in {folder} with {' '.join(plusargs)}", flush=True)
    output = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT,
                            cwd=str(simrun.ROOT))
    text = output.stdout + output.stderr
    print("\n".join(line for line in text.splitlines() if "[score]" in line or "FAIL" in line))
    board = jh_scoreboard.Board(folder)
    print(board.report("saturation"))
    print(board.report("statistics"))
    held = []
    for name in jh_scoreboard.COUNTERS:
        value = board.values.get(f"saturation.{name}")
        steps = board.values.get(f"saturation.{name}.steps")
        print(f"[top] {name}: 0x{value or 0:08x} after {steps} counts from the preload")
        if steps is not None and steps >= 2:
            held.append(name)
    print(f"[top] counters held at all-ones past the top: {', '.join(held) or 'none'}")
    assert board.count("saturation") >= len(jh_scoreboard.COUNTERS), "the saturation run checked nothing"
    assert not board.failures("saturation"), board.report("saturation")
    assert not board.failures("statistics"), board.report("statistics")
    assert "STAT_READS" in held, "no counter was stepped past all-ones"

    # Every other check of the run, the data and status of each read among them
    results = simrun.RESULT_LINE.findall(text)
    assert results, "the saturation run printed no 'N passed, N failed' line"
    passed, failed = (int(value) for value in results[-1])
    print(f"[top] saturation run: {passed} checks passed, {failed} failed")
    assert failed == 0 and output.returncode == 0, f"{failed} checks of the run failed"
    assert ASSERTION_FAILED not in text, f"{text.count(ASSERTION_FAILED)} design assertions failed"


# Mixed places single and double errors in a sample slot, an LLR context and two decision
# entries. Every other placement puts one single error in one word kind of a read that iterates.
SECDED_PLACEMENTS = ["mixed", "slot", "hard", "context", "entry"]
SECDED_XFAIL = {}
# These words are read only by a sector that iterates
LOOP_PLACEMENTS = ["slot", "hard", "context"]


def secded_cases():
    params = []
    for build in BUILDS:
        for placement in SECDED_PLACEMENTS:
            marks = [pytest.mark.xdist_group(f"{build}-base")]
            reason = SECDED_XFAIL.get((build, placement), SECDED_XFAIL.get(placement))
            if reason:
                marks.append(pytest.mark.xfail(reason=reason, strict=False))
            params.append(pytest.param(build, placement, marks=marks, id=f"{build}-{placement}"))
    return params


def iterating_reads(case):
    """Reads that the model decodes after at least one iteration, as the testbench picks them."""
    return [index for index, read in enumerate(case["reads"])
            if read["result"]["status"]["iterations"] != 0
            and read["result"]["status"]["code"] == jh_read.SC_OK]


@pytest.mark.parametrize("build,placement", secded_cases())
def test_top_secded(build, placement):
    """SECDED errors placed in the buffer RAMs: flags, codes, counters and interrupts."""
    result = run(build, "base")
    loop_reads = iterating_reads(result["case"])
    print(f"[top] {build} base reads that iterate: {loop_reads or 'none'}", flush=True)
    if placement in LOOP_PLACEMENTS:
        assert loop_reads, f"no read of the {build} base scenario iterates for the {placement} word"
    folder = simrun.BUILD / "top" / build / f"base_secded_{placement}"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(result["folder"], folder)
    command = [str(binary(build)), "+verilator+seed+1", "+verilator+rand+reset+2",
               f"+case={folder}", "+secded", f"+secded_place={placement}",
               ERROR_LIMIT, READS_ONLY] + simrun.coverage_file(binary(build))
    print(f"[top] SECDED run with the {placement} placement in {folder}", flush=True)
    output = subprocess.run(command, capture_output=True, text=True, timeout=SECDED_TIMEOUT,
                            cwd=str(simrun.ROOT))
    text = output.stdout + output.stderr
    print("\n".join(line for line in text.splitlines() if "[secded]" in line or "FAIL" in line))
    board = jh_scoreboard.Board(folder)
    print(board.report("secded"))
    print(board.report("statistics"))
    print(board.report("interrupts"))

    # The same run without placed errors gives the counts that the errors must raise
    plain = jh_scoreboard.Board(result["folder"])
    extra = {}
    for kind, counter in (("single", "STAT_SECDED_SINGLE"), ("double", "STAT_SECDED_DOUBLE")):
        extra[kind] = board.values.get(f"secded.{kind}", 0) - plain.values.get(f"reads.{counter}", 0)
        print(f"[top] {counter}: {extra[kind]} more clocks than the run without placed errors")
    assert board.count("secded") > 0, "the testbench checked no SECDED outcome"
    assert not board.failures("secded"), board.report("secded")
    assert not board.failures("statistics"), board.report("statistics")
    assert not board.failures("interrupts"), board.report("interrupts")
    if placement == "mixed":
        sites = board.values.get("secded.sites", 3)
        assert extra["single"] >= sites and extra["double"] >= sites, extra
    else:
        assert extra["single"] >= 1 and extra["double"] == 0, extra

    # Every other check of the run, the reads without placed errors among them
    results = simrun.RESULT_LINE.findall(text)
    assert results, "the SECDED run printed no 'N passed, N failed' line"
    passed, failed = (int(value) for value in results[-1])
    print(f"[top] SECDED run: {passed} checks passed, {failed} failed")
    assert failed == 0 and output.returncode == 0, f"{failed} checks of the run failed"
    assert ASSERTION_FAILED not in text, f"{text.count(ASSERTION_FAILED)} design assertions failed"


# Throughput: chunks at full rate at the edge of the load condition, each its own scenario,
# totalled over one head

THROUGHPUT_CHUNKS = int(os.environ.get("JH_THROUGHPUT_CHUNKS", "0"))
THROUGHPUT_FIRST = int(os.environ.get("JH_THROUGHPUT_FIRST", "0"))
THROUGHPUT_SECTORS = 200
EXIT_STOPPED = 3


def head():
    """The commit under test, marked when the worktree differs from it."""
    def git(*args):
        return subprocess.run(["git", *args], capture_output=True, text=True, check=True,
                              cwd=str(simrun.ROOT)).stdout.strip()
    commit = git("rev-parse", "HEAD")
    dirty = git("status", "--porcelain", "--untracked-files=no", "--", "rtl", "dv")
    return commit + ("-dirty" if dirty else "")


def model_stamp(name, lanes):
    digest = hashlib.sha256(f"{name} {lanes} 1".encode())
    for path in sorted((simrun.ROOT / "dv" / "model").glob("*.py")):
        digest.update(path.read_bytes())
    return digest.hexdigest()


def kept_case(build, name, run_name, summarize):
    """The chunk's case folder and the summary its checks read, rewritten when the model changes.

    The model takes longer than the testbench on a chunk, so its case is kept while the model
    sources are unchanged. summarize turns the written case into the kept summary.
    """
    _, lanes = BUILDS[build]
    folder = simrun.BUILD / "top" / build / name
    stamp = model_stamp(name, lanes)
    summary = folder / "model.json"
    if (folder / "model_stamp.txt").exists() and (folder / "model_stamp.txt").read_text() == stamp:
        print(f"[{run_name}] {build} {name}: model case kept in {folder}", flush=True)
        return folder, json.loads(summary.read_text())

    # Write the case and keep what the checks need
    (folder / "model_stamp.txt").unlink(missing_ok=True)
    print(f"[{run_name}] {build} {name}: writing the model case to {folder}", flush=True)
    model = summarize(jh_model.build_case(folder, lanes, name, seed=1))
    summary.write_text(json.dumps(model))
    (folder / "model_stamp.txt").write_text(stamp)
    return folder, model


def stream_summary(case):
    reads = []
    for read in case["reads"]:
        status = read["result"]["status"]
        reads.append({"tag": status["tag"], "code": status["code"],
                      "iterations": status["iterations"], "exit_reason": status["exit_reason"],
                      "need": jh_model.jh_scenarios.needed_iterations(read["result"])})
    settings = case["settings"]
    return {"reads": reads, "heavy": settings["heavy"], "targets": settings["targets"],
            "triple": settings["triple"]}


def stream_case(build, name):
    """A throughput chunk's case folder and the model's needs and statuses."""
    return kept_case(build, name, "throughput", stream_summary)


def stream_cases():
    chunks = range(THROUGHPUT_FIRST, THROUGHPUT_FIRST + THROUGHPUT_CHUNKS)
    return [pytest.param(build, f"{jh_model.jh_scenarios.STREAM_PREFIX}{chunk}",
                         id=f"{build}-{jh_model.jh_scenarios.STREAM_PREFIX}{chunk}")
            for build in BUILDS for chunk in chunks]


@pytest.mark.parametrize("build,name", stream_cases())
def test_throughput(build, name):
    """A chunk at the edge of the load condition: no overrun, each sector once and in order."""
    start = time.monotonic()
    folder, model = stream_case(build, name)
    reads = model["reads"]
    needs = [read["need"] for read in reads]
    mean, largest, heavy = jh_scenarios.window_loads(needs)
    print(f"[throughput] {build} {name}: triple {model['triple']}, needs {needs}, heavy sector "
          f"{model['heavy']}, window load mean {mean:.2f} and largest {largest:.2f} away from "
          f"the heavy sector, {heavy:.2f} beside it", flush=True)
    (folder / "result.json").unlink(missing_ok=True)

    # The chunk must meet the load condition at its edge, or it tests less than it claims
    assert jh_scenarios.load_condition(needs), f"needs {needs} break the load condition"
    assert needs == model["targets"], f"needs {needs} in the stream, {model['targets']} alone"
    assert mean >= jh_scenarios.STREAM_MEAN_LOAD, f"mean window load {mean:.2f} is under the edge"
    for index, read in enumerate(reads):
        assert read["code"] == jh_model.jh_read.SC_OK, f"model read {index} ends with code {read['code']}"
        assert read["iterations"] == read["need"], f"model read {index} stops short of its need"
        assert read["exit_reason"] != EXIT_STOPPED, f"model read {index} is stopped"

    # Run the testbench, whose checks compare every packet, status record and decision
    commit = head()
    output = simrun.run(binary(build), [f"+case={folder}", ERROR_LIMIT], timeout=RUN_TIMEOUT)
    assert ASSERTION_FAILED not in output, f"{output.count(ASSERTION_FAILED)} design assertions failed"
    passed, failed = (int(value) for value in simrun.RESULT_LINE.findall(output)[-1])

    # Check the order on the read stream from the trace, apart from the testbench
    tusers = [int(line.split()[2]) for line in (folder / "dut_trace.txt").read_text().splitlines()
              if line.startswith("B ")]
    tags = [read["tag"] for read in reads]
    print(f"[throughput] {build} {name}: read stream TUSER {tusers}", flush=True)
    assert tusers == tags, f"read stream tags {tusers}, expected {tags}"

    # Overruns as the block counts them
    board = jh_scoreboard.Board(folder)
    overruns = board.values.get("reads.STAT_OVERRUNS")
    assert overruns is not None, "the testbench did not read STAT_OVERRUNS after the reads"
    assert overruns == 0, f"{overruns} sectors overran"
    seconds = round(time.monotonic() - start)
    result = {"head": commit, "build": build, "name": name, "sectors": len(reads),
              "overruns": overruns, "in_order": len(tusers), "checks": passed, "failed": failed,
              "needs": needs, "mean_load": mean, "largest_load": largest, "seconds": seconds}
    (folder / "result.json").write_text(json.dumps(result))
    print(f"[throughput] {build} {name}: {len(reads)} sectors, {overruns} overruns, "
          f"{len(tusers)} in order, {passed} checks passed on {commit}, window load mean "
          f"{mean:.2f} and largest {largest:.2f}, {seconds} s", flush=True)


def total_cases():
    return [pytest.param(build, id=build) for build in BUILDS] if THROUGHPUT_CHUNKS else []


@pytest.mark.parametrize("build", total_cases())
def test_throughput_total(build):
    """Chunks of the present head together reach the throughput run's sector count."""
    commit = head()
    chunks = []
    for path in sorted((simrun.BUILD / "top" / build).glob("throughput_*/result.json")):
        result = json.loads(path.read_text())
        if result["head"] == commit:
            chunks.append(result)
            print(f"[throughput] {build} {result['name']}: {result['sectors']} sectors, "
                  f"{result['overruns']} overruns, {result['in_order']} in order, window load "
                  f"mean {result['mean_load']:.2f} and largest {result['largest_load']:.2f}",
                  flush=True)
    sectors = sum(chunk["sectors"] for chunk in chunks)
    overruns = sum(chunk["overruns"] for chunk in chunks)
    in_order = sum(chunk["in_order"] for chunk in chunks)
    print(f"[throughput] {build} on {commit}: {len(chunks)} chunks, {sectors} sectors, "
          f"{overruns} overruns, {in_order} in order", flush=True)
    assert overruns == 0
    assert in_order == sectors
    assert sectors >= THROUGHPUT_SECTORS, f"only {sectors} sectors ran on {commit}"


# Overload: noisy chunks beyond the load condition, each sector's delivered data checked against
# the data that was written

OVERLOAD_CHUNKS = int(os.environ.get("JH_OVERLOAD_CHUNKS", "0"))
OVERLOAD_FIRST = int(os.environ.get("JH_OVERLOAD_FIRST", "0"))
OVERLOAD_SECTORS = 5000
# A sector that needs more than the budget of 12 shows as None
OVERLOAD_NEED_LIMIT = 12
LOAD_WINDOW = 10.5


def wrong_bytes(delivered, written):
    return sum(1 for seen, want in zip(delivered, written) if seen != want) + abs(
        len(delivered) - len(written))


def overload_summary(case):
    """The model's results with the written data of every read, so that the delivered data are
    compared against what was written and not against the model's decode."""
    reads = []
    for read in case["reads"]:
        status = read["result"]["status"]
        reads.append({"tag": status["tag"], "lba": read["lba"], "code": status["code"],
                      "iterations": status["iterations"], "exit_reason": status["exit_reason"],
                      "budget_hit": status["budget_hit"],
                      "need": jh_scenarios.needed_iterations(read["result"], OVERLOAD_NEED_LIMIT),
                      "notes": len(read["result"]["sector"]["notes"]),
                      "written": read["written"].hex(), "data": bytes(read["result"]["data"]).hex()})
    return {"reads": reads, "snr_db": case["settings"]["snr_db"]}


def overload_case(build, name):
    """An overload chunk's case folder and what its checks need."""
    return kept_case(build, name, "overload", overload_summary)


def read_beats_file(path):
    """Bytes of a beat file, one little-endian 64-bit word a line."""
    words = [int(line, 16) for line in path.read_text().split()]
    return b"".join(word.to_bytes(8, "little") for word in words)


def windows_over(needs):
    """Windows of three whose needs exceed the load condition, a need over the limit counted 12."""
    bounded = [12 if need is None else need for need in needs]
    return sum(1 for k in range(len(bounded) - 2) if sum(bounded[k:k + 3]) > LOAD_WINDOW)


def delivered_check(folder, reads, chunk):
    """Status records of the delivered packets, the good ones with wrong data, and the model differences.

    Packets come in delivery order from the testbench's packet files, their tags from the trace's
    B lines and their status records from its T lines. A packet with SC_OK is compared with the
    data written for its tag, and every packet with the model's code and data for it.
    """
    trace = folder / "dut_trace.txt"
    lines = trace.read_text().splitlines() if trace.exists() else []
    tusers = [int(line.split()[2]) for line in lines if line.startswith("B ")]
    statuses = [jh_read.unpack_status(int(line.split()[2], 16)) for line in lines
                if line.startswith("T ")]
    by_tag = {read["tag"]: index for index, read in enumerate(reads)}
    rtl_wrong = []
    disagreements = []
    seen = set()
    if len(statuses) != len(tusers):
        disagreements.append(f"{len(tusers)} packets and {len(statuses)} status records")
    for position, tuser in enumerate(tusers):
        index = by_tag.get(tuser)
        status = statuses[position] if position < len(statuses) else None
        beats = folder / f"r{position}_dut_beats.hex"
        if index is None or status is None or not beats.exists():
            disagreements.append(f"packet {position} (TUSER {tuser}) has no read, status or data")
            continue
        seen.add(index)
        read = reads[index]
        delivered = read_beats_file(beats)
        written = bytes.fromhex(read["written"])
        model_data = bytes.fromhex(read["data"])
        if status["tag"] != tuser:
            disagreements.append(f"packet {position}: TUSER {tuser}, status tag {status['tag']}")
        if status["code"] != read["code"]:
            disagreements.append(f"read {index}: RTL code {status['code']}, model {read['code']}")
        if delivered != model_data:
            disagreements.append(f"read {index}: {wrong_bytes(delivered, model_data)} bytes differ "
                                 f"from the model's data")
        if status["code"] == jh_read.SC_OK and delivered != written:
            rtl_wrong.append({"lba": read["lba"], "chunk": chunk, "read": index,
                              "wrong_bytes": wrong_bytes(delivered, written)})
    missing = [index for index in range(len(reads)) if index not in seen]
    if missing:
        disagreements.append(f"reads {missing} delivered no packet")
    return statuses, rtl_wrong, disagreements


def test_overload_check_finds_wrong_data(tmp_path):
    """The overload check flags a good status on wrong data, and ignores it on a failed sector."""
    rng = np.random.default_rng(5)
    written = [rng.integers(0, 256, 4096, dtype=np.uint8).tobytes() for _ in range(4)]
    wrong = bytearray(written[1])
    wrong[100] ^= 0x10
    wrong[2000] ^= 0x01
    failed = bytearray(written[2])
    failed[7] ^= 0xFF
    delivered = [written[0], bytes(wrong), bytes(failed), written[3]]
    codes = [jh_read.SC_OK, jh_read.SC_OK, jh_read.SC_FAILED, jh_read.SC_OK]
    model_codes = [jh_read.SC_OK, jh_read.SC_OK, jh_read.SC_FAILED, jh_read.SC_FAILED]

    # Write the trace and packet files as the testbench writes them
    reads = []
    lines = []
    for index, (data, code) in enumerate(zip(delivered, codes)):
        status = {name: 0 for name, _ in jh_read.STATUS_FIELDS}
        status.update(tag=index, lba=0xC000 + index, code=code)
        lines += [f"B {100 * index} {index}", f"T {100 * index + 1} {jh_read.pack_status(status):x}"]
        words = np.frombuffer(data, dtype="<u8")
        (tmp_path / f"r{index}_dut_beats.hex").write_text("".join(f"{int(w):016x}\n" for w in words))
        reads.append({"tag": index, "lba": 0xC000 + index, "code": model_codes[index],
                      "written": written[index].hex(), "data": data.hex()})
    (tmp_path / "dut_trace.txt").write_text("\n".join(lines) + "\n")

    statuses, rtl_wrong, disagreements = delivered_check(tmp_path, reads, 7)
    print(f"[overload] check on made-up packets: {rtl_wrong}, {disagreements}")
    assert len(statuses) == 4
    assert rtl_wrong == [{"lba": 0xC001, "chunk": 7, "read": 1, "wrong_bytes": 2}]
    assert disagreements == ["read 3: RTL code 0, model 1"]

    # A packet that is missing is a difference from the model
    (tmp_path / "r3_dut_beats.hex").unlink()
    _, _, disagreements = delivered_check(tmp_path, reads, 7)
    assert any("no read, status or data" in line for line in disagreements), disagreements


def overload_cases():
    chunks = range(OVERLOAD_FIRST, OVERLOAD_FIRST + OVERLOAD_CHUNKS)
    prefix = jh_scenarios.OVERLOAD_PREFIX
    return [pytest.param(build, f"{prefix}{chunk}", id=f"{build}-{prefix}{chunk}")
            for build in BUILDS for chunk in chunks]


@pytest.mark.parametrize("build,name", overload_cases())
def test_overload(build, name):
    """An overloaded noisy chunk: the testbench agrees with the model, no good status on wrong data."""
    folder, model = overload_case(build, name)
    chunk = int(name[len(jh_scenarios.OVERLOAD_PREFIX):])
    reads = model["reads"]
    needs = [read["need"] for read in reads]
    over = windows_over(needs)
    print(f"[overload] {build} {name}: {model['snr_db']} dB, needs {needs}, {over} of "
          f"{len(needs) - 2} windows over the load condition", flush=True)
    (folder / "result.json").unlink(missing_ok=True)

    # Clear the outputs of an earlier run, so that a run that stops early leaves none behind
    for stale in ["dut_trace.txt", "scoreboard.txt"] + [p.name for p in folder.glob("r*_dut_beats.hex")]:
        (folder / stale).unlink(missing_ok=True)

    # Run the testbench and keep its result whether or not its checks pass
    commit = head()
    command = [str(binary(build)), "+verilator+seed+1", "+verilator+rand+reset+2",
               f"+case={folder}", ERROR_LIMIT]
    print(f"[overload] {build} {name}: running the testbench", flush=True)
    try:
        output = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT,
                                cwd=str(simrun.ROOT))
        text = output.stdout + output.stderr
        returncode = output.returncode
    except subprocess.TimeoutExpired:
        text, returncode = "", None
    counts = simrun.RESULT_LINE.findall(text)
    passed, failed = (int(value) for value in counts[-1]) if counts else (0, None)
    assertions = text.count(ASSERTION_FAILED)
    failures = [line for line in text.splitlines() if "FAIL" in line]
    for line in failures[:20]:
        print(f"[overload] {line}", flush=True)

    statuses, rtl_wrong, disagreements = delivered_check(folder, reads, chunk)

    # The model's decisions for the same sectors, counted the same way
    model_wrong = []
    for index, read in enumerate(reads):
        written = bytes.fromhex(read["written"])
        data = bytes.fromhex(read["data"])
        if read["code"] == jh_read.SC_OK and data != written:
            model_wrong.append({"lba": read["lba"], "chunk": chunk, "read": index,
                                "wrong_bytes": wrong_bytes(data, written)})

    # Overruns and stops as the block counts them
    overruns = None
    if (folder / "scoreboard.txt").exists():
        overruns = jh_scoreboard.Board(folder).values.get("reads.STAT_OVERRUNS")
    result = {
        "head": commit, "build": build, "name": name, "chunk": chunk, "snr_db": model["snr_db"],
        "checks": passed, "failed": failed, "assertions": assertions, "returncode": returncode,
        "model_sectors": len(reads), "rtl_sectors": len(statuses),
        "model_ok": sum(1 for read in reads if read["code"] == jh_read.SC_OK),
        "rtl_ok": sum(1 for status in statuses if status["code"] == jh_read.SC_OK),
        "model_wrong": model_wrong, "rtl_wrong": rtl_wrong, "disagreements": disagreements,
        "model_overruns": sum(1 for read in reads if read["code"] == jh_read.SC_OVERRUN),
        "rtl_overruns": sum(1 for status in statuses if status["code"] == jh_read.SC_OVERRUN),
        "stat_overruns": overruns,
        "model_budget": sum(read["budget_hit"] for read in reads),
        "rtl_budget": sum(status["budget_hit"] for status in statuses),
        "model_forced": sum(1 for read in reads
                            if read["exit_reason"] == EXIT_STOPPED and not read["budget_hit"]),
        "rtl_forced": sum(1 for status in statuses
                          if status["exit_reason"] == EXIT_STOPPED and not status["budget_hit"]),
        "timing_notes": sum(read["notes"] for read in reads),
        "needs": needs, "windows_over": over,
    }
    (folder / "result.json").write_text(json.dumps(result))
    print(f"[overload] {build} {name} on {commit}: RTL {result['rtl_sectors']} sectors, "
          f"{result['rtl_ok']} SC_OK, {len(rtl_wrong)} good with wrong data; model "
          f"{result['model_sectors']} sectors, {result['model_ok']} SC_OK, {len(model_wrong)} good "
          f"with wrong data; overruns {result['rtl_overruns']} (STAT_OVERRUNS {overruns}), "
          f"budget stops {result['rtl_budget']}, forced stops {result['rtl_forced']}, "
          f"{passed} checks passed, {failed} failed", flush=True)
    for entry in rtl_wrong:
        print(f"[overload] RTL good with wrong data: {entry}", flush=True)
    for entry in model_wrong:
        print(f"[overload] model good with wrong data: {entry}", flush=True)
    for line in disagreements:
        print(f"[overload] RTL and model differ: {line}", flush=True)

    assert returncode is not None, f"the testbench gave no result in {RUN_TIMEOUT} s"
    assert counts, "the testbench printed no 'N passed, N failed' line"
    assert assertions == 0, f"{assertions} design assertions failed"
    assert failed == 0 and passed > 0 and returncode == 0, f"{failed} testbench checks failed"
    assert overruns is not None, "the testbench did not read STAT_OVERRUNS after the reads"
    assert not disagreements, "; ".join(disagreements)
    assert not rtl_wrong, f"{len(rtl_wrong)} sectors reported good with wrong data"
    assert over > 0, "no window of the chunk breaks the load condition"


def overload_totals():
    return [pytest.param(build, id=build) for build in BUILDS] if OVERLOAD_CHUNKS else []


@pytest.mark.parametrize("build", overload_totals())
def test_overload_total(build):
    """Chunks of the present head reach 5,000 sectors, none good with wrong data, RTL equal to the model."""
    commit = head()
    chunks = []
    for path in sorted((simrun.BUILD / "top" / build).glob(
            f"{jh_scenarios.OVERLOAD_PREFIX}*/result.json")):
        result = json.loads(path.read_text())
        if result["head"] == commit:
            chunks.append(result)
    chunks.sort(key=lambda result: result["chunk"])

    def total(key):
        return sum(chunk[key] for chunk in chunks)

    rtl_wrong = [entry for chunk in chunks for entry in chunk["rtl_wrong"]]
    model_wrong = [entry for chunk in chunks for entry in chunk["model_wrong"]]
    differing = [chunk["name"] for chunk in chunks if chunk["disagreements"]]
    failing = [chunk["name"] for chunk in chunks if chunk["failed"] != 0 or chunk["assertions"]
               or chunk["returncode"] != 0]
    sectors = total("rtl_sectors")
    print(f"[overload] {build} on {commit}: {len(chunks)} chunks "
          f"({', '.join(str(chunk['chunk']) for chunk in chunks)})", flush=True)
    print(f"[overload] {build} RTL: {sectors} sectors read, {total('rtl_ok')} SC_OK, "
          f"{len(rtl_wrong)} reported good with wrong data, {total('rtl_overruns')} overruns, "
          f"{total('rtl_budget')} budget stops, {total('rtl_forced')} forced stops", flush=True)
    print(f"[overload] {build} model: {total('model_sectors')} sectors read, {total('model_ok')} "
          f"SC_OK, {len(model_wrong)} reported good with wrong data, {total('model_overruns')} "
          f"overruns, {total('model_budget')} budget stops, {total('model_forced')} forced stops",
          flush=True)
    print(f"[overload] {build}: {total('windows_over')} windows of three over the load condition, "
          f"{total('timing_notes')} timing notes", flush=True)
    for entry in rtl_wrong:
        print(f"[overload] {build} RTL good with wrong data: LBA 0x{entry['lba']:x}, chunk "
              f"{entry['chunk']}, read {entry['read']}, {entry['wrong_bytes']} wrong bytes", flush=True)
    for entry in model_wrong:
        print(f"[overload] {build} model good with wrong data: LBA 0x{entry['lba']:x}, chunk "
              f"{entry['chunk']}, read {entry['read']}, {entry['wrong_bytes']} wrong bytes", flush=True)
    print(f"[overload] {build}: chunks where the RTL and the model differ: {differing or 'none'}, "
          f"chunks with failed testbench checks: {failing or 'none'}", flush=True)
    assert chunks, f"no overload chunk ran on {commit}"
    assert not rtl_wrong, f"{len(rtl_wrong)} sectors reported good with wrong data by the RTL"
    assert not differing and not failing, f"RTL and model differ in {differing + failing}"
    assert sectors >= OVERLOAD_SECTORS, (
        f"only {sectors} sectors ran on {commit}, under the {OVERLOAD_SECTORS} of the overload run")
