"""Decoder unit tests: bit-exact passes against the team decoder model."""

import os
from pathlib import Path

import numpy as np
import pytest

import jh_code
import jh_decoder
import jh_ldpc_code
import simrun

ROOT = simrun.ROOT
TB = ROOT / "dv" / "tb" / "ldpc" / "tb_ldpc.sv"
BUILDS = {"large": (0, 520), "small": (1, 1040)}
OFFSETS = [1, 2, 0, 3]
ENTRY_WORDS = 528
MAX_PASSES = 7


def rtl_sources():
    sources = [ROOT / "rtl" / name for name in (
        "jh_pkg.sv", "jh_code_main_pkg.sv", "jh_code_proof_pkg.sv", "jh_ldpc_table_pkg.sv",
        "jh_ram_sp.sv", "jh_ldpc_rotate.sv", "jh_ldpc_cnu.sv", "jh_ldpc_msg.sv",
        "jh_ldpc_post.sv", "jh_ldpc_form.sv", "jh_ldpc_layer.sv", "jh_ldpc_finish.sv", "jh_ldpc_synd.sv", "jh_ldpc_decision.sv", "jh_ldpc_core.sv",
        "jh_ldpc.sv")]
    return [str(path) for path in sources] + [str(TB)]


def load_code():
    path = ROOT / "rtl" / "jh_code_main_pkg.sv"
    return jh_ldpc_code.Code(jh_code.parse_package(path.read_text()))


class Scenario:
    """Commands, L_s images and the model's expected results."""

    def __init__(self, code):
        self.code = code
        self.images = []
        self.commands = []
        self.contexts = {}
        self.entry_words = []
        self.labels = []

    def image(self, values):
        self.images.append(np.asarray(values, dtype=np.int64))
        return len(self.images) - 1

    def run(self, label, context, image, pset, entry, first, final=False):
        code = self.code
        if first:
            self.contexts[context] = (jh_decoder.Context(code), np.zeros(code.n, dtype=np.int64))
        model, message_sum = self.contexts[context]
        result = jh_decoder.decode_pass(code, model, self.images[image], message_sum, first,
                                        OFFSETS[pset])
        self.contexts[context] = (model, result["message_sum"])
        assert np.array_equal(result["message_sum"], message_sums(code, model)), label
        writes_entry = bool(final or result["converged"])
        if writes_entry:
            bits = result["hard"][:code.k].reshape(ENTRY_WORDS, 64).astype(np.uint64)
            words = (bits << np.arange(64, dtype=np.uint64)).sum(axis=1, dtype=np.uint64)
            self.entry_words.extend(int(word) for word in words)
        self.commands.append({
            "word": context | (first << 1) | (final << 2) | (pset << 3) | (entry << 5)
                    | (image << 8),
            "expected": result["unsatisfied"] | (int(result["converged"]) << 11)
                        | (int(writes_entry) << 12),
            "sums": result["message_sum"],
        })
        self.labels.append(label)
        return result

    def flush(self, label, context, image, delay):
        self.contexts.pop(0, None)
        self.contexts.pop(1, None)
        self.commands.append({
            "word": context | (1 << 1) | (image << 8) | (1 << 16) | (delay << 17),
            "expected": 0,
            "sums": np.zeros(self.code.n, dtype=np.int64),
        })
        self.labels.append(label)

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)

        def lines(values, digits):
            mask = (1 << (4 * digits)) - 1
            return "\n".join(f"{int(value) & mask:0{digits}x}" for value in values) + "\n"

        (folder / "commands.hex").write_text(lines([c["word"] for c in self.commands], 8))
        (folder / "expected.hex").write_text(lines([c["expected"] for c in self.commands], 8))
        (folder / "images.hex").write_text(lines(np.concatenate(self.images), 2))
        (folder / "sums.hex").write_text(
            lines(np.concatenate([c["sums"] for c in self.commands]), 2))
        (folder / "entry.hex").write_text(lines(self.entry_words or [0], 16))
        return len(self.commands)


def message_sums(code, model):
    """Sum of each bit's stored check messages, which L_d must equal exactly."""
    sums = np.zeros((code.nb, code.z), dtype=np.int64)
    for layer in range(code.mb):
        for entry in range(code.dc):
            if code.layer_valid[layer, entry]:
                column = code.layer_col[layer, entry]
                shift = code.layer_shift[layer, entry]
                sums[column] += np.roll(model.messages[layer, entry], shift)
    return sums.reshape(-1)


def noisy_llrs(rng, codeword, flips, low, high):
    """Correct signs with random magnitudes, and a few weak wrong ones."""
    values = np.where(codeword == 0, 1, -1) * rng.integers(low, high, codeword.size)
    chosen = rng.choice(codeword.size, flips, replace=False)
    values[chosen] = -np.sign(values[chosen]) * rng.integers(1, 8, flips)
    return values


def build_scenario(code, alone=False):
    """Interleave sectors on both contexts the way the scheduler does."""
    rng = np.random.default_rng(20261220)
    scenario = Scenario(code)
    weak_word = code.encode(rng.integers(0, 2, code.k))
    strong_word = code.encode(rng.integers(0, 2, code.k))
    assert code.check(weak_word) and code.check(strong_word)

    weak = noisy_llrs(rng, weak_word, 350, 10, 28)
    strong = np.where(strong_word == 0, 31, -32)
    noise = rng.integers(-20, 21, code.n)
    weak_image = scenario.image(weak)
    strong_image = scenario.image(strong)
    noise_image = scenario.image(noise)
    weak_context = 1 if alone else 0
    noise_passes = 0

    def noise_pass():
        nonlocal noise_passes
        if not alone and noise_passes < 3:
            noise_passes += 1
            result = scenario.run(f"noise {noise_passes}", 1, noise_image, 3, 4,
                                  noise_passes == 1, noise_passes == 3)
            assert not result["converged"]

    # Weak sector and a strong one that converges at once
    scenario.run("weak 1", weak_context, weak_image, 0, 2, True)
    if not alone:
        result = scenario.run("strong 1", 1, strong_image, 0, 3, True)
        assert result["converged"]
        assert np.array_equal(result["hard"], strong_word)
    result = scenario.run("weak 2", weak_context, weak_image, 0, 2, False)
    noise_pass()

    # Swing L_s against message sums past the SISO range
    swung = weak.copy()
    targets = np.flatnonzero(result["message_sum"] >= 32)[:40]
    assert targets.size > 0, "no message sum past the SISO range"
    swung[targets] = -20
    swing_image = scenario.image(swung)

    weak_done = False
    for number in range(3, MAX_PASSES + 1):
        final = number == MAX_PASSES
        result = scenario.run(f"weak {number}", weak_context, swing_image, 0, 2, False, final)
        if result["converged"]:
            assert np.array_equal(result["hard"], weak_word)
            assert code.check(result["hard"])
            weak_done = True
        noise_pass()
        if weak_done:
            break
    assert weak_done, "the weak sector did not converge in the model"

    if not alone:
        # Abandon a pass, then start over on both contexts
        scenario.flush("flushed", 0, strong_image, 150)
        result = scenario.run("strong again", 0, strong_image, 2, 5, True)
        assert result["converged"]
        result = scenario.run("noise again", 1, noise_image, 3, 6, True, True)
        assert not result["converged"]
    return scenario


def run_build(name, scenario, label):
    select, budget = BUILDS[name]
    folder = simrun.BUILD / "ldpc_cases" / f"{label}_{name}"
    count = scenario.write(folder)
    print(f"[ldpc] {label} scenario: {count} commands in {folder}", flush=True)
    binary = simrun.build(f"ldpc_{name}", "tb_ldpc", rtl_sources(),
                          parameters={"BUILD_SEL": select, "PASS_BUDGET": budget})
    observed = folder / "observed.txt"
    simrun.run(binary, [f"+cases={folder}", f"+commands={count}", f"+out={observed}"],
               timeout=600)
    return dict(zip(scenario.labels, observed.read_text().splitlines()))


def strip_timing(line):
    """The observed line without the command number and clock counts."""
    words = line.split()
    return " ".join(words[2:words.index("clocks")])


@pytest.fixture(scope="module")
def code():
    return load_code()


@pytest.mark.parametrize("name", ["large", "small"])
def test_decoder_passes(code, name):
    print(f"[ldpc] {name} build: interleaved contexts, first pass, resume, flush", flush=True)
    together = run_build(name, build_scenario(code), "interleaved")
    print(f"[ldpc] {name} build: weak sector alone on the other context", flush=True)
    alone = run_build(name, build_scenario(code, alone=True), "alone")
    for label, line in alone.items():
        assert strip_timing(line) == strip_timing(together[label]), label
        print(f"[ldpc] {label}: alone matches interleaved", flush=True)
