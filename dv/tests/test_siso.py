"""SISO detector unit tests against a plain reference of the detector specification."""

import time
from pathlib import Path

import numpy as np
import pytest

import jh_code
import simrun

ROOT = Path(__file__).resolve().parents[2]
BUILDS = {"large": (0, 32, 1150), "small": (1, 16, 2300)}
CW_BITS = 35328
INFO_BITS = 33792
RS_K = 2747
GROUP_BITS = 256
TAIL_BITS = 4
SHIFT = 6
LLR_MAX = 127
LS_MAX = 31
READS_MAX = 4
PREAMBLE = [1, 1, 0, 0]
PASS_SETUP = 28

# Event sign patterns, the long bank from index 4
EVENTS = [
    [1], [1, -1], [1, -1, 1], [1, 0, 1],
    [1, -1, 1, -1], [1, -1, 1, -1, 1], [1, -1, 1, -1, 1, -1], [1, -1, 0, 1, -1],
]
SHORT_EVENTS = 4

PSET = {
    "target": [16, 32, 16, 0, 0],
    "event_enable": 0xFF,
    "event_bias": [0] * 8,
    "long_filter_off": 8,
    "mark_primary": 0xA3C5E1,
    "mark_secondary": 0x5A93C6,
    "mark_len": 24,
    "secondary_offset": 17664,
    "rs_parity": 32,
}

_binaries = {}
_placement = None


def binary(build):
    """Build the testbench once per build."""
    if build not in _binaries:
        index = BUILDS[build][0]
        sources = simrun.read_filelist("dv/tb/siso/tb_siso.f")
        _binaries[build] = simrun.build(f"siso_{build}", "tb_siso", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def placement():
    """Info index of every written codeword bit, or -1 at a parity position."""
    global _placement
    if _placement is None:
        params = jh_code.parse_package((ROOT / "rtl" / "jh_code_main_pkg.sv").read_text())
        offsets = params["PAIR_OFFSET"]
        full = params["GROUPS_FULL"]
        info = []
        k = 0
        for w in range(CW_BITS):
            group, offset = divmod(w, GROUP_BITS)
            pairs = offsets if group < full else offsets[:-1]
            if any(offset in (p, p + 1) for p in pairs):
                info.append(-1)
            else:
                info.append(k)
                k += 1
        assert k == INFO_BITS
        _placement = info
    return _placement


def frame_layout(pset, lanes):
    """Class and known value of every frame position of one pass."""
    ml = pset["mark_len"]
    so = pset["secondary_offset"]
    blocks = -(-(2 * ml + CW_BITS + TAIL_BITS) // lanes)
    info = placement()
    first_pad = 12 * (RS_K + pset["rs_parity"])
    kind = []
    value = []
    for q in range(blocks * lanes):
        if q < ml:
            kind.append("known")
            value.append((pset["mark_primary"] >> (ml - 1 - q)) & 1)
        elif q < ml + so:
            k = info[q - ml]
            kind.append("known" if k >= first_pad else "codeword")
            value.append(k % 2 if k >= first_pad else 0)
        elif q < 2 * ml + so:
            kind.append("known")
            value.append((pset["mark_secondary"] >> (2 * ml + so - 1 - q)) & 1)
        elif q < 2 * ml + CW_BITS:
            k = info[q - 2 * ml]
            kind.append("known" if k >= first_pad else "codeword")
            value.append(k % 2 if k >= first_pad else 0)
        else:
            kind.append("tail")
            value.append(0)
    return blocks, kind, value


def reference(pset, iteration, lanes, sample, count, asperity, hard, prior):
    """Walk the specification position by position and event by event."""
    blocks, kind, known = frame_layout(pset, lanes)
    size = blocks * lanes
    g = pset["target"]
    prior_used = [prior[q] if iteration > 0 else 0 for q in range(size)]
    bit = [known[q] if kind[q] == "known" else hard[q] for q in range(size)]
    state = []
    for q in range(size):
        if kind[q] in ("known", "tail"):
            state.append(kind[q])
        elif asperity[q] or count[q] == 0:
            state.append("erased")
        else:
            state.append("free")

    def x(q):
        return 2 * bit[q] - 1 if 0 <= q < size else -1

    residual = []
    for q in range(size):
        if asperity[q] or count[q] == 0:
            residual.append(0)
        else:
            expected = sum(g[i] * x(q - i) for i in range(5))
            residual.append(sample[q] - count[q] * expected)

    def n(p):
        return residual[p] if 0 <= p < size else 0

    matched = [sum(g[i] * n(p + i) for i in range(5)) for p in range(size)]

    def m(p):
        return matched[p] if 0 <= p < size else 0

    energy = []
    for e in EVENTS:
        total = 0
        for t in range(len(e) + 4):
            conv = sum(e[k] * g[t - k] for k in range(len(e)) if 0 <= t - k <= 4)
            total += conv * conv
        energy.append(total)

    enabled = [bool((pset["event_enable"] >> i) & 1) and (i < SHORT_EVENTS or iteration < pset["long_filter_off"])
               for i in range(len(EVENTS))]

    cost = [[None] * size for _ in EVENTS]
    for i, e in enumerate(EVENTS):
        if not enabled[i]:
            continue
        flipped = [k for k in range(len(e)) if e[k] != 0]
        for j in range(size):
            if j + len(e) > size:
                break
            if any(state[j + k] != "free" for k in flipped):
                continue
            if any(x(j + k) != x(j) * e[k] for k in flipped):
                continue
            filter_out = sum(e[k] * m(j + k) for k in flipped)
            weight = min(count[j + k] for k in flipped)
            before = 0
            after = 0
            new = {j + k for k in flipped}
            for p in range(j, j + len(e) + 1):
                old_a, old_b = x(p - 1), x(p)
                new_a = -old_a if (p - 1) in new else old_a
                new_b = -old_b if p in new else old_b
                before += old_a != old_b
                after += new_a != new_b
            change = after - before
            bias = pset["event_bias"][i] * weight
            bias_term = -bias if change > 0 else (bias if change < 0 else 0)
            prior_cost = -sum(x(j + k) * prior_used[j + k] for k in flipped)
            channel = (weight * energy[i] + x(j) * filter_out) // (1 << SHIFT)
            cost[i][j] = channel + prior_cost + bias_term

    out_hard = []
    out_extrinsic = []
    for q in range(size):
        if state[q] in ("known", "tail"):
            out_hard.append(bit[q])
            out_extrinsic.append(0)
            continue
        if state[q] == "erased":
            if prior_used[q] < 0:
                out_hard.append(1)
            elif prior_used[q] > 0:
                out_hard.append(0)
            else:
                out_hard.append(bit[q])
            out_extrinsic.append(0)
            continue
        flip_best = None
        retain_best = 0
        for i, e in enumerate(EVENTS):
            for j in range(q - 6, q + 6):
                if j < 0 or j >= size or cost[i][j] is None:
                    continue
                c = cost[i][j]
                if j <= q <= j + len(e) - 1 and e[q - j] != 0:
                    flip_best = c if flip_best is None else min(flip_best, c)
                else:
                    retain_best = min(retain_best, c)
        if flip_best is None:
            lam = LLR_MAX
        else:
            lam = max(-LLR_MAX, min(LLR_MAX, flip_best - retain_best))
        llr = lam if bit[q] == 0 else -lam
        out_hard.append(bit[q] ^ (1 if lam < 0 else 0))
        out_extrinsic.append(max(-LS_MAX, min(LS_MAX, llr - prior_used[q])))
    return blocks, state, out_hard, out_extrinsic


def channel(pset, true_bits, count, sigma, rng):
    """Sums of count noisy reads of the true frame bits through the target."""
    g = pset["target"]
    lead = [PREAMBLE[i % 4] for i in range(8)]
    bits = lead + list(true_bits)
    samples = []
    for q in range(len(true_bits)):
        ideal = sum(g[i] * (2 * bits[q + 8 - i] - 1) for i in range(5))
        total = 0
        for _ in range(count[q]):
            total += int(np.clip(np.rint(ideal + rng.normal(0.0, sigma)), -128, 127))
        samples.append(total)
    return samples


def true_frame(pset, lanes, rng):
    """Random codeword bits with marks, pad values and a 2T tail."""
    blocks, kind, known = frame_layout(pset, lanes)
    bits = []
    for q in range(blocks * lanes):
        if kind[q] == "known":
            bits.append(known[q])
        elif kind[q] == "tail":
            bits.append(PREAMBLE[(q - kind.index("tail")) % 4])
        else:
            bits.append(int(rng.integers(0, 2)))
    return blocks, kind, bits


def prior_for(bit, rng):
    """A decoder prior that mostly agrees with the true bit."""
    magnitude = int(rng.integers(0, 9))
    if rng.random() < 0.1:
        magnitude = -int(rng.integers(0, 4))
    return magnitude if bit == 0 else -magnitude


def shape_event(bits, start, pattern):
    """Set the bits under an event to its pattern, with the sign of the first bit."""
    for k, sign in enumerate(pattern):
        if sign != 0:
            bits[start + k] = bits[start] if sign > 0 else 1 - bits[start]


def flip_event(hard, start, pattern):
    """Flip the hard path by an event whose sign follows the path at its start."""
    for k, sign in enumerate(pattern):
        if sign != 0:
            hard[start + k] ^= 1


def write_case(folder, pset, iteration, lanes, pset_index, slot, context, flush_at,
               sample, count, asperity, hard, prior, blocks, out_hard, out_extrinsic):
    """Write the testbench files of one pass."""
    folder.mkdir(parents=True, exist_ok=True)
    size = blocks * lanes
    config = [iteration, pset_index, slot, context, flush_at, size, blocks]
    config += list(pset["target"]) + [pset["event_enable"]] + list(pset["event_bias"])
    config += [pset["long_filter_off"], pset["mark_primary"], pset["mark_secondary"],
               pset["mark_len"], pset["secondary_offset"], pset["rs_parity"]]
    (folder / "config.txt").write_text(" ".join(str(v) for v in config) + "\n")
    (folder / "input.txt").write_text("".join(
        f"{sample[q]} {count[q]} {asperity[q]} {hard[q]} {prior[q]}\n" for q in range(size)))
    (folder / "expect.txt").write_text("".join(
        f"{out_hard[q]} {out_extrinsic[q]}\n" for q in range(size)))


def event_starts(kind, lanes, count_wanted, rng, span, avoid=()):
    """Event starts spread over the sector, each one near a clock boundary."""
    starts = []
    shifts = (-3, -1, 0, 1, -span + 1, 2)
    position = 1000
    while len(starts) < count_wanted:
        position += int(rng.integers(600, 1200))
        assert position < CW_BITS, "sector too short for the events"
        start = (position // lanes) * lanes + shifts[len(starts) % len(shifts)]
        window = range(start - 12, start + span + 12)
        if any(kind[q] != "codeword" for q in window):
            continue
        if any(q in region for region in avoid for q in (window.start, window.stop)):
            continue
        starts.append(start)
    return starts


def run_cases(tmp_path, build, cases):
    """Run a list of prepared cases in one simulation."""
    listing = tmp_path / "cases.txt"
    listing.write_text("".join(f"{path}\n" for path in cases))
    output = simrun.run(binary(build), [f"+list={listing}"], timeout=300)
    clocks = [line for line in output.splitlines() if "pass took" in line]
    for line in clocks:
        print(f"[siso] {build}: {line.strip()}", flush=True)
    assert len(clocks) == len(cases), "a pass length is missing"
    for path, line in zip(cases, clocks):
        blocks = int((Path(path) / "config.txt").read_text().split()[6])
        measured = int(line.split("pass took")[1].split()[0])
        assert measured == PASS_SETUP + blocks, f"{path}: {measured} clocks for {blocks} blocks"
        assert measured <= BUILDS[build][2] - 1, f"{path}: {measured} clocks is past the pass length"


@pytest.mark.parametrize("build", ["large", "small"])
def test_clean_sector(tmp_path, build):
    """No noise and a correct hard path: nothing flips and every LLR is large."""
    _, lanes, _ = BUILDS[build]
    rng = np.random.default_rng(11)
    pset = dict(PSET)
    blocks, kind, truth = true_frame(pset, lanes, rng)
    size = blocks * lanes
    count = [1] * size
    sample = channel(pset, truth, count, 0.0, rng)
    asperity = [0] * size
    prior = [0] * size
    started = time.time()
    print(f"[siso] {build}: reference over {size} positions", flush=True)
    _, state, out_hard, out_extrinsic = reference(pset, 0, lanes, sample, count, asperity,
                                                  truth, prior)
    print(f"[siso] {build}: reference took {time.time() - started:.1f} s", flush=True)
    free = [q for q in range(size) if state[q] == "free"]
    assert out_hard == truth
    assert min(abs(out_extrinsic[q]) for q in free) >= 8
    folder = tmp_path / "clean"
    write_case(folder, pset, 0, lanes, 1, 3, 0, -1, sample, count, asperity, truth, prior,
               blocks, out_hard, out_extrinsic)
    run_cases(tmp_path, build, [folder])


def mixed_sector(build, rng):
    """One noisy sector with every special case in its own region."""
    _, lanes, _ = BUILDS[build]
    pset = dict(PSET)
    pset["event_bias"] = [1, 2, 1, 0, 1, 0, 2, 1]
    blocks, kind, truth = true_frame(pset, lanes, rng)
    size = blocks * lanes
    count = [1] * size
    asperity = [0] * size
    regions = {}

    # Shape the truth under each injected event so that the event can undo it
    special = [range(5900, 9100), range(9400, 9640), range(11900, 12400), range(19900, 21700)]
    starts = event_starts(kind, lanes, 24, rng, 6, special)
    regions["events"] = starts
    for index, start in enumerate(starts):
        shape_event(truth, start, EVENTS[index % len(EVENTS)])

    # Combine two and three reads over one stretch and drop reads over another
    regions["combined"] = range(6000, 9000)
    for q in regions["combined"]:
        count[q] = 2 + (q // 37) % 2
    regions["missing"] = range(9500, 9540)
    for q in regions["missing"]:
        count[q] = 0
    sample = channel(pset, truth, count, 6.0, rng)

    # Flag an asperity burst and spoil its samples
    regions["asperity"] = range(12000, 12300)
    for q in regions["asperity"]:
        asperity[q] = 1
        sample[q] = int(rng.integers(-400, 400))

    # Start from the truth with prior noise, then inject errors
    hard = list(truth)
    prior = [prior_for(bit, rng) for bit in truth]
    for index, start in enumerate(starts):
        flip_event(hard, start, EVENTS[index % len(EVENTS)])
    combined_starts = [6100 + 97 * i for i in range(8)]
    for start in combined_starts:
        if kind[start] == "codeword":
            hard[start] ^= 1
    regions["combined_starts"] = [s for s in combined_starts if kind[s] == "codeword"]

    # Wrong hard bits on both marks and on pad bits
    pads = [q for q in range(size) if kind[q] == "known"]
    for q in pads[::5]:
        hard[q] ^= 1
    regions["known"] = pads

    # A prior that opposes the channel on correct bits
    regions["opposed"] = [20000 + 41 * i for i in range(40) if kind[20000 + 41 * i] == "codeword"]
    for q in regions["opposed"]:
        prior[q] = -30 if truth[q] == 0 else 30
    return pset, blocks, kind, truth, sample, count, asperity, hard, prior, regions


@pytest.mark.parametrize("build", ["large", "small"])
def test_mixed_sector(tmp_path, build):
    """Errors across lane and clock boundaries, marks, pads, asperities, combined reads, DR-04."""
    _, lanes, _ = BUILDS[build]
    rng = np.random.default_rng(23)
    pset, blocks, kind, truth, sample, count, asperity, hard, prior, regions = mixed_sector(build, rng)
    size = blocks * lanes
    print(f"[siso] {build}: mixed sector, {len(regions['events'])} injected events", flush=True)
    _, state, out_hard, out_extrinsic = reference(pset, 3, lanes, sample, count, asperity, hard,
                                                  prior)

    # Check the reference itself on the directed regions
    for start in regions["events"]:
        assert out_hard[start:start + 6] == truth[start:start + 6], f"event at {start} left"
    for q in regions["combined_starts"]:
        assert out_hard[q] == truth[q], f"combined error at {q} left"
    for q in regions["known"]:
        assert out_hard[q] == truth[q] and out_extrinsic[q] == 0
    for q in regions["asperity"]:
        if state[q] == "erased":
            assert out_extrinsic[q] == 0
            assert out_hard[q] == (1 if prior[q] < 0 else 0 if prior[q] > 0 else hard[q])
    opposed_flips = 0
    for q in regions["opposed"]:
        channel_sign = 1 if truth[q] == 0 else -1
        assert out_extrinsic[q] * channel_sign > 0, f"extrinsic at {q} lost the channel"
        opposed_flips += out_hard[q] != truth[q]
    assert opposed_flips > 0, "no prior strong enough to override the channel"
    errors = sum(out_hard[q] != truth[q] for q in range(size) if state[q] == "free")
    print(f"[siso] {build}: reference leaves {errors} wrong free bits, "
          f"{opposed_flips} of them from opposing priors", flush=True)

    folder = tmp_path / "mixed"
    write_case(folder, pset, 3, lanes, 2, 5, 1, 300, sample, count, asperity, hard, prior,
               blocks, out_hard, out_extrinsic)
    run_cases(tmp_path, build, [folder])


@pytest.mark.parametrize("build", ["large", "small"])
def test_long_filters_off(tmp_path, build):
    """From long_filter_off on the long bank drops out, and the outputs change with it."""
    _, lanes, _ = BUILDS[build]
    rng = np.random.default_rng(37)
    pset = dict(PSET)
    pset["event_bias"] = [0, 1, 0, 1, 2, 1, 0, 3]
    pset["long_filter_off"] = 5
    pset["mark_len"] = 16
    pset["rs_parity"] = 64
    blocks, kind, truth = true_frame(pset, lanes, rng)
    size = blocks * lanes
    count = [1] * size
    starts = event_starts(kind, lanes, 16, rng, 6)
    for index, start in enumerate(starts):
        shape_event(truth, start, EVENTS[4 + index % 4])
    sample = channel(pset, truth, count, 7.0, rng)
    asperity = [0] * size
    hard = list(truth)
    for index, start in enumerate(starts):
        flip_event(hard, start, EVENTS[4 + index % 4])
    prior = [int(rng.integers(-10, 11)) for _ in range(size)]
    cases = []
    results = {}
    for iteration in (4, 5):
        _, _, out_hard, out_extrinsic = reference(pset, iteration, lanes, sample, count,
                                                  asperity, hard, prior)
        results[iteration] = (out_hard, out_extrinsic)
        folder = tmp_path / f"iteration{iteration}"
        write_case(folder, pset, iteration, lanes, 0, 1, iteration % 2, -1, sample, count,
                   asperity, hard, prior, blocks, out_hard, out_extrinsic)
        cases.append(folder)
    changed = sum(a != b for a, b in zip(results[4][1], results[5][1]))
    print(f"[siso] {build}: {changed} extrinsics change when the long bank drops", flush=True)
    assert changed > 0
    run_cases(tmp_path, build, cases)


@pytest.mark.parametrize("build", ["large", "small"])
def test_random_extremes(tmp_path, build):
    """Random parameter sets and inputs over the full range of every port field."""
    _, lanes, _ = BUILDS[build]
    rng = np.random.default_rng(53 + lanes)
    cases = []
    for index in range(3):
        pset = {
            "target": [int(v) for v in rng.integers(-64, 64, 5)],
            "event_enable": int(rng.integers(0, 256)),
            "event_bias": [int(v) for v in rng.integers(0, 16, 8)],
            "long_filter_off": int(rng.integers(0, 16)),
            "mark_primary": int(rng.integers(0, 1 << 24)),
            "mark_secondary": int(rng.integers(0, 1 << 24)),
            "mark_len": int(rng.integers(8, 25)),
            "secondary_offset": int(rng.integers(1, CW_BITS)),
            "rs_parity": 2 * int(rng.integers(0, 33)),
        }
        iteration = int(rng.integers(0, 16))
        blocks, _, _ = frame_layout(pset, lanes)
        size = blocks * lanes
        count = [int(v) for v in rng.integers(0, READS_MAX + 1, size)]
        sample = [int(v) for v in rng.integers(-512, 512, size)]
        asperity = [int(v) for v in (rng.random(size) < 0.02)]
        hard = [int(v) for v in rng.integers(0, 2, size)]
        prior = [int(v) for v in rng.integers(-32, 32, size)]
        print(f"[siso] {build}: random case {index}, target {pset['target']}, iteration {iteration}, "
              f"mark_len {pset['mark_len']}", flush=True)
        _, _, out_hard, out_extrinsic = reference(pset, iteration, lanes, sample, count, asperity,
                                                  hard, prior)
        folder = tmp_path / f"random{index}"
        write_case(folder, pset, iteration, lanes, index, index, index % 2, -1, sample, count,
                   asperity, hard, prior, blocks, out_hard, out_extrinsic)
        cases.append(folder)
    run_cases(tmp_path, build, cases)
