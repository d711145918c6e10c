"""SISO unit testbench against the SISO detector model."""

import numpy as np
import pytest

import jh_siso
import simrun

BUILDS = {"large": (0, 32), "small": (1, 16)}
TWO_T = [1, 1, 0, 0]
NO_FLUSH = -1

_binaries = {}


def binary(build):
    """Build the unit testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/siso/tb_siso.f")
        _binaries[build] = simrun.build(f"siso_xcheck_{build}", "tb_siso", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def write_case(folder, pset, iteration, lanes, pset_index, slot, context, frame, hard, ls):
    """Write config, input and expected files in the testbench format."""
    folder.mkdir(parents=True, exist_ok=True)
    size = len(frame["sample"])
    config = [iteration, pset_index, slot, context, NO_FLUSH, size, size // lanes]
    config += list(pset["target"]) + [pset["event_enable"]] + list(pset["event_bias"])
    config += [pset["long_filter_off"], pset["mark_primary"], pset["mark_secondary"],
               pset["mark_len"], pset["secondary_offset"], pset["rs_parity"]]
    (folder / "config.txt").write_text(" ".join(str(int(v)) for v in config) + "\n")
    (folder / "input.txt").write_text("".join(
        f"{frame['sample'][q]} {frame['count'][q]} {frame['asperity'][q]} {frame['hard'][q]} "
        f"{frame['prior'][q]}\n" for q in range(size)))
    (folder / "expect.txt").write_text("".join(f"{hard[q]} {ls[q]}\n" for q in range(size)))


def noisy_case(pset, lanes, rng):
    """Noisy sector with combined and missing reads, an asperity, injected events and priors."""
    size = jh_siso.blocks(pset, lanes) * lanes
    known, value, tail = jh_siso.layout(pset, size)
    truth = rng.integers(0, 2, size)
    truth[known] = value[known]
    tail_positions = np.nonzero(tail)[0]
    truth[tail_positions] = [TWO_T[i % 4] for i in range(len(tail_positions))]

    # Combined reads over one stretch, dropped reads over another
    count = np.ones(size, dtype=np.int64)
    count[7000:9000] = 2 + (np.arange(2000) // 29) % 2
    count[9500:9530] = 0
    symbols = np.concatenate([-np.ones(4), 2 * truth - 1])
    ideal = np.convolve(symbols, pset["target"])[4:4 + size]
    sample = np.zeros(size, dtype=np.int64)
    for read in range(3):
        one = np.clip(np.rint(ideal + rng.normal(0.0, 7.0, size)), -128, 127).astype(np.int64)
        sample += np.where(count > read, one, 0)

    # Asperity burst with spoiled samples
    asperity = np.zeros(size, dtype=np.int64)
    asperity[15000:15150] = 1
    sample[15000:15150] = rng.integers(-512, 512, 150)

    # Hard path with event errors at block edges and wrong known bits
    hard = truth.copy()
    for index, position in enumerate(range(2000, 34000, 700)):
        start = (position // lanes) * lanes - 1 - index % 4
        event = jh_siso.EVENTS[index % len(jh_siso.EVENTS)]
        if any(known[start - 2:start + 8]):
            continue
        for k, e in enumerate(event):
            if e != 0:
                hard[start + k] ^= 1
    hard[np.nonzero(known)[0][::3]] ^= 1
    hard = np.where(rng.random(size) < 0.003, 1 - hard, hard)

    # Prior mostly agreeing, sometimes opposing
    magnitude = rng.integers(0, 12, size)
    prior = magnitude * (1 - 2 * truth)
    opposed = rng.random(size) < 0.05
    prior[opposed] = -rng.integers(0, 32, np.count_nonzero(opposed)) * (1 - 2 * truth[opposed])
    frame = {"sample": sample.tolist(), "count": count.tolist(), "asperity": asperity.tolist(),
             "hard": hard.tolist(), "prior": prior.tolist()}
    return frame, truth


def random_case(lanes, rng):
    """Every input field drawn over its full range."""
    pset = {
        "target": [int(v) for v in rng.integers(-64, 64, 5)],
        "event_enable": int(rng.integers(0, 256)),
        "event_bias": [int(v) for v in rng.integers(0, 16, 8)],
        "long_filter_off": int(rng.integers(0, 16)),
        "mark_primary": int(rng.integers(0, 1 << 24)),
        "mark_secondary": int(rng.integers(0, 1 << 24)),
        "mark_len": int(rng.integers(8, 25)),
        "secondary_offset": int(rng.integers(1, 35328)),
        "rs_parity": 2 * int(rng.integers(0, 33)),
    }
    size = jh_siso.blocks(pset, lanes) * lanes
    frame = {"sample": rng.integers(-512, 512, size).tolist(),
             "count": rng.integers(0, jh_siso.READS_MAX + 1, size).tolist(),
             "asperity": (rng.random(size) < 0.02).astype(int).tolist(),
             "hard": rng.integers(0, 2, size).tolist(),
             "prior": rng.integers(-32, 32, size).tolist()}
    return pset, frame


def run_cases(build, folder, cases):
    listing = folder / "cases.txt"
    listing.write_text("".join(f"{path}\n" for path in cases))
    simrun.run(binary(build), [f"+list={listing}"], timeout=300)


@pytest.mark.parametrize("build", ["large", "small"])
def test_siso_noisy_sector(build):
    """Noisy sector at iterations 0, 3 and past long_filter_off."""
    _, lanes = BUILDS[build]
    rng = np.random.default_rng(211)
    pset = {"target": [16, 32, 16, 0, 0], "event_enable": 0xFF,
            "event_bias": [2, 1, 0, 3, 1, 2, 0, 1], "long_filter_off": 4,
            "mark_primary": 0xC3A5E1, "mark_secondary": 0x5A93C6, "mark_len": 24,
            "secondary_offset": 17664, "rs_parity": 40}
    frame, truth = noisy_case(pset, lanes, rng)
    root = simrun.BUILD / "sim" / f"siso_xcheck_{build}" / "noisy"
    cases = []
    for iteration in (0, 3, 4):
        hard, ls = jh_siso.siso_pass(frame, pset, iteration)
        wrong_in = sum(a != b for a, b in zip(frame["hard"], truth))
        wrong_out = int(np.count_nonzero(hard != truth))
        print(f"[siso-xcheck] {build} iteration {iteration}: {wrong_in} wrong bits in, "
              f"{wrong_out} out", flush=True)
        # Opposing priors may flip correct bits from iteration 1 on
        if iteration == 0:
            assert wrong_out < wrong_in
        folder = root / f"iteration{iteration}"
        write_case(folder, pset, iteration, lanes, iteration % 4, 2, iteration % 2, frame, hard, ls)
        cases.append(folder)
    run_cases(build, root, cases)


@pytest.mark.parametrize("build", ["large", "small"])
def test_siso_random_fields(build):
    """Random parameter sets and inputs over the full range of every field."""
    _, lanes = BUILDS[build]
    rng = np.random.default_rng(307 + lanes)
    root = simrun.BUILD / "sim" / f"siso_xcheck_{build}" / "random"
    cases = []
    for index in range(3):
        pset, frame = random_case(lanes, rng)
        iteration = int(rng.integers(0, 16))
        print(f"[siso-xcheck] {build} random case {index}: target {pset['target']}, "
              f"iteration {iteration}, mark_len {pset['mark_len']}", flush=True)
        hard, ls = jh_siso.siso_pass(frame, pset, iteration)
        folder = root / f"case{index}"
        write_case(folder, pset, iteration, lanes, index, index + 1, index % 2, frame, hard, ls)
        cases.append(folder)
    run_cases(build, root, cases)
