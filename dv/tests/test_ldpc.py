"""Decoder unit tests: bit-exact passes, stalls and erasure maps against the decoder model."""

import os
from pathlib import Path

import numpy as np
import pytest

import jh_code
import jh_decoder
import jh_ldpc_code
import jh_pset
import simrun

ROOT = simrun.ROOT
TB = ROOT / "dv" / "tb" / "ldpc" / "tb_ldpc.sv"
# Build select and DEC_CLOCKS of the specification, the padded pass with its entry write
BUILDS = {"large": (0, 660), "small": (1, 1320)}
MAX_PASSES = 7
MAP_GROUPS = 11
ASPERITY_FLAG = 0x80
# Mean channel LLR of the noisy pad sectors, and the pass budget they get (MAX_ITER)
PAD_SECTOR_MEAN = 14
PAD_SECTOR_PASSES = 12
# Passes of a stuck sector, one more than it takes its unchanged count to reach 15
STUCK_PASSES = 17

# Clocks into a first pass at which a flush meets its first-touch reads
FLUSH_DELAYS = range(20, 112, 4)

# Offset, stall_iterations, rs_parity, erase_policy and erase_cap of each parameter set
PSETS = [
    (1, 3, 40, 3, 38),
    (2, 2, 17, 1, 60),
    (0, 0, 100, 2, 70),
    (3, 1, 0, 3, 5),
]


def rtl_sources():
    sources = [ROOT / "rtl" / name for name in (
        "jh_pkg.sv", "jh_code_main_pkg.sv", "jh_code_proof_pkg.sv", "jh_ldpc_table_pkg.sv",
        "jh_ram_sp.sv", "jh_ram_1r1w.sv", "jh_ldpc_rotate.sv", "jh_ldpc_cnu.sv", "jh_ldpc_msg.sv",
        "jh_ldpc_form.sv", "jh_ldpc_layer.sv", "jh_ldpc_check.sv", "jh_ldpc_finish.sv", "jh_ldpc_synd.sv", "jh_ldpc_stall.sv", "jh_ldpc_erase.sv", "jh_ldpc_pass.sv", "jh_ldpc_entry.sv", "jh_ldpc_result.sv", "jh_ldpc_core.sv",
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
        self.asperity = []
        self.commands = []
        self.contexts = {}
        self.stall = {}
        self.entry_groups = []
        self.labels = []
        self.levels = {}
        self.overrides = []

    def image(self, values, asperity=None):
        self.images.append(np.asarray(values, dtype=np.int64))
        flags = np.zeros(self.code.n, dtype=bool) if asperity is None else asperity
        self.asperity.append(np.asarray(flags, dtype=bool))
        return len(self.images) - 1

    def override(self, context, indices, values):
        """Force L_d of some bits in the buffer before the next command."""
        command = len(self.commands)
        if context in self.contexts:
            model, message_sum = self.contexts[context]
            message_sum = np.array(message_sum)
            message_sum[indices] = values
            self.contexts[context] = (model, message_sum)
        for index, value in zip(indices, values):
            self.overrides.append((command << 24) | ((int(value) & 0xFF) << 16) | int(index))

    def run(self, label, context, image, pset, entry, first, final=False):
        code = self.code
        if first:
            self.contexts[context] = (jh_decoder.Context(code), np.zeros(code.n, dtype=np.int64))
        model, message_sum = self.contexts[context]
        parity = PSETS[pset][2]
        result = jh_decoder.decode_pass(code, model, self.images[image], message_sum, first,
                                        PSETS[pset][0], parity=parity)
        self.contexts[context] = (model, result["message_sum"])

        # Known bits hold their value, every other L_d is the sum of its messages
        known, _ = jh_decoder.known_bits(code, parity)
        known = known.reshape(-1)
        pad = np.flatnonzero(known)
        assert np.array_equal(result["hard"][pad], pad % 2), label
        assert np.array_equal(result["message_sum"][~known],
                              message_sums(code, model)[~known]), label

        # Stall count of the context and the erasure map of the pass
        syndrome = code.syndrome_blocks(result["hard"])
        assert min(int(syndrome.sum()), 2047) == result["unsatisfied"], label
        count, stored = self.stall.get(context, (0, None))
        count = jh_decoder.stall_update(count, stored, syndrome, first)
        self.stall[context] = (count, syndrome)
        stalled = jh_decoder.stall(count, result["converged"], PSETS[pset][1])
        fields = pset_fields(pset)
        asperity = self.asperity[image][:code.k]
        flags = jh_decoder.erasure_map(code, syndrome, fields, asperity)
        levels = jh_decoder.symbol_levels(code, syndrome, fields, asperity)
        self.levels[label] = [int((levels == value).sum()) for value in (3, 2, 1)]
        self.levels[label].append(jh_decoder.erasure_cap(fields))
        self.entry_groups.extend(entry_groups(code, result["hard"], flags))
        self.commands.append({
            "word": context | (first << 1) | (final << 2) | (pset << 3) | (entry << 5)
                    | (image << 8),
            "expected": result["unsatisfied"] | (int(result["converged"]) << 11)
                        | (1 << 12) | (int(stalled) << 13),
            "sums": result["message_sum"],
        })
        self.labels.append(label)
        result["stalled"] = stalled
        result["flags"] = int(flags.sum())
        return result

    def flush(self, label, context, image, delay):
        self.contexts.pop(0, None)
        self.contexts.pop(1, None)
        self.stall.clear()
        self.commands.append({
            "word": context | (1 << 1) | (image << 8) | (1 << 16) | (delay << 17),
            "expected": 0,
            "sums": np.zeros(self.code.n, dtype=np.int64),
        })
        self.entry_groups.extend([0] * (self.code.kb + MAP_GROUPS))
        self.labels.append(label)

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)

        def lines(values, digits):
            mask = (1 << (4 * digits)) - 1
            return "\n".join(f"{int(value) & mask:0{digits}x}" for value in values) + "\n"

        images = [np.where(flags, ASPERITY_FLAG, 0) | (values & 0x3F)
                  for values, flags in zip(self.images, self.asperity)]
        # Give the decoder rs_parity as a commit hands it on
        psets = [offset | (stall << 3) | (jh_pset.legal_parity(parity) << 7) | (policy << 14)
                 | (cap << 16) for offset, stall, parity, policy, cap in PSETS]
        (folder / "commands.hex").write_text(lines([c["word"] for c in self.commands], 8))
        (folder / "expected.hex").write_text(lines([c["expected"] for c in self.commands], 8))
        (folder / "images.hex").write_text(lines(np.concatenate(images), 2))
        (folder / "sums.hex").write_text(
            lines(np.concatenate([c["sums"] for c in self.commands]), 2))
        (folder / "entry.hex").write_text(lines(self.entry_groups, 64))
        (folder / "psets.hex").write_text(lines(psets, 8))
        (folder / "overrides.hex").write_text(lines(self.overrides, 8))
        return len(self.commands)


def pset_fields(pset):
    """The erasure fields of one parameter set, as the model takes them."""
    _, _, rs_parity, policy, erase_cap = PSETS[pset]
    return {"rs_parity": rs_parity, "erase_policy": policy, "erase_cap": erase_cap}


def entry_groups(code, hard, flags):
    """Info columns, then the map in groups of 256 symbols, as 256-bit integers."""
    groups = []
    info = np.asarray(hard[:code.k], dtype=np.uint8).reshape(code.kb, code.z)
    for column in range(code.kb):
        groups.append(int("".join(str(bit) for bit in info[column][::-1]), 2))
    padded = np.zeros(MAP_GROUPS * 256, dtype=np.uint8)
    padded[:len(flags)] = flags
    for group in range(MAP_GROUPS):
        bits = padded[group * 256:(group + 1) * 256]
        groups.append(int("".join(str(bit) for bit in bits[::-1]), 2))
    return groups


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


def pad_bits(code, pset):
    """Codeword bits of the info field's pad under one parameter set."""
    parity = min(PSETS[pset][2] & ~1, jh_decoder.RS_PARITY_MAX)
    return np.arange(jh_decoder.SYMBOL_BITS * (jh_decoder.RS_K + parity), code.k)


def padded_word(rng, code, pset):
    """A codeword whose pad bits hold their known values, which is also right for every
    parameter set with more parity."""
    info = rng.integers(0, 2, code.k)
    pad = pad_bits(code, pset)
    info[pad] = pad % 2
    word = code.encode(info)
    assert code.check(word)
    return word


def channel_llrs(rng, word, mean):
    """Consistent Gaussian LLRs of the codeword in the L_s range."""
    sign = np.where(word == 0, 1, -1)
    values = sign * mean + rng.normal(0, np.sqrt(2 * mean), word.size)
    return np.clip(np.rint(values), jh_decoder.LS_MIN, jh_decoder.LS_MAX).astype(np.int64)


def build_known_scenario(code):
    """Pad bits pushed hard the wrong way under every parameter set, a noisy sector, and a
    stuck one."""
    rng = np.random.default_rng(20261221)
    scenario = Scenario(code)

    # Give each pad bit the wrong sign at full scale in both L_s and L_d
    for pset in range(len(PSETS)):
        pad = pad_bits(code, pset)
        word = padded_word(rng, code, pset)
        values = noisy_llrs(rng, word, 300, 4, 20)
        values[pad] = np.where(pad % 2 == 0, jh_decoder.LS_MIN, jh_decoder.LS_MAX)
        image = scenario.image(values)
        context = pset % 2
        for number in range(1, 4):
            scenario.override(context, pad, np.where(pad % 2 == 0, jh_decoder.LD_READ_MIN,
                                                     jh_decoder.LD_READ_MAX))
            scenario.run(f"pad {pset} pass {number}", context, image, pset, pset, number == 1)

    # A noisy sector with rs_parity 17 whose pad reads L_s = 0, as the SISO writes it
    pset = 1
    word = padded_word(rng, code, pset)
    values = channel_llrs(rng, word, PAD_SECTOR_MEAN)
    values[pad_bits(code, pset)] = 0
    image = scenario.image(values)
    passes = 0
    for number in range(1, PAD_SECTOR_PASSES + 1):
        result = scenario.run(f"noisy pad pass {number}", 0, image, pset, 4, number == 1,
                              number == PAD_SECTOR_PASSES)
        passes = number
        if result["converged"]:
            assert np.array_equal(result["hard"], word)
            break
    assert result["converged"], "the noisy pad sector did not converge in the model"
    unknown, _ = jh_decoder.decode(code, values, PSETS[pset][0], passes)
    assert not unknown["converged"], "the noisy pad sector converges without known bits"
    print(f"[ldpc] noisy rs_parity 17 sector: converges in {passes} passes with known bits, "
          f"{unknown['unsatisfied']} checks unsatisfied after {passes} without", flush=True)

    # Hold a stuck sector past the point where its count saturates at 15
    word = padded_word(rng, code, pset)
    stuck = np.where(word == 0, 31, -31)
    wrong = rng.choice(code.n, 1000, replace=False)
    stuck[wrong] = -stuck[wrong]
    image = scenario.image(stuck)
    stalls = []
    for number in range(1, STUCK_PASSES + 1):
        result = scenario.run(f"stuck {number}", 1, image, pset, 5, number == 1)
        stalls.append(result["stalled"])
    assert stalls == [False, False] + [True] * (STUCK_PASSES - 2), f"stuck sector stalls {stalls}"
    return scenario


def build_scenario(code, alone=False):
    """Interleave sectors on both contexts the way the scheduler does."""
    rng = np.random.default_rng(20261220)
    scenario = Scenario(code)
    weak_word = padded_word(rng, code, 0)
    strong_word = padded_word(rng, code, 0)

    weak = noisy_llrs(rng, weak_word, 350, 10, 28)
    strong = np.where(strong_word == 0, 31, -32)
    noise = rng.integers(-20, 21, code.n)

    # Asperity bursts, one of them over parity columns that the map ignores
    def burst(*spans):
        flags = np.zeros(code.n, dtype=bool)
        for first, length in spans:
            flags[first:first + length] = True
        return flags

    weak_flags = burst((1000, 100), (20005, 40))
    weak_image = scenario.image(weak, weak_flags)
    strong_image = scenario.image(strong, burst((5000, 300)))
    noise_image = scenario.image(noise, burst((30001, 1000), (34000, 500)))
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
    swing_image = scenario.image(swung, weak_flags)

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

    # A sector whose strong wrong bits pin the unsatisfied set, so it stalls
    stuck_word = padded_word(rng, code, 1)
    stuck = np.where(stuck_word == 0, 31, -31)
    wrong = rng.choice(code.n, 1000, replace=False)
    stuck[wrong] = -stuck[wrong]
    stuck_image = scenario.image(stuck)
    stalls = []
    for number in range(1, 5):
        result = scenario.run(f"stuck {number}", weak_context, stuck_image, 1, 7, number == 1)
        stalls.append(result["stalled"])
    assert stalls == [False, False, True, True], f"stuck sector stalls {stalls}"

    if not alone:
        # Abandon a pass, then start over on both contexts
        scenario.flush("flushed", 0, strong_image, 150)
        result = scenario.run("strong again", 0, strong_image, 2, 5, True)
        assert result["converged"]
        result = scenario.run("noise again", 1, noise_image, 2, 6, True, True)
        assert not result["converged"]

        # The cap must fall at each level in some pass, and above every level in another
        falls = set()
        for three, two, one, cap in filter(None, scenario.levels.values()):
            if cap and three >= cap:
                falls.add(3)
            elif cap and three + two >= cap:
                falls.add(2)
            elif cap and three + two + one >= cap:
                falls.add(1)
            elif cap and three + two + one:
                falls.add(0)
        assert falls == {0, 1, 2, 3}, f"the cap falls only at levels {sorted(falls)}"
    return scenario


def build_flush_scenario(code):
    """Flushes that meet first-touch reads in flight, each followed by a clean pass."""
    rng = np.random.default_rng(20261223)
    scenario = Scenario(code)
    noise_image = scenario.image(rng.integers(-20, 21, code.n))
    strong_word = padded_word(rng, code, 0)
    strong_image = scenario.image(np.where(strong_word == 0, 31, -32))
    for delay in FLUSH_DELAYS:
        scenario.flush(f"flush at {delay}", 0, noise_image, delay)
        result = scenario.run(f"strong after {delay}", 0, strong_image, 0, 1, True, True)
        assert result["converged"]
    return scenario


def run_build(name, scenario, label):
    select, budget = BUILDS[name]
    folder = simrun.BUILD / "ldpc_cases" / f"{label}_{name}"
    count = scenario.write(folder)
    print(f"[ldpc] {label} scenario: {count} commands in {folder}", flush=True)
    binary = simrun.build(f"ldpc_{name}", "tb_ldpc", rtl_sources(),
                          parameters={"BUILD_SEL": select, "PASS_BUDGET": budget})
    observed = folder / "observed.txt"
    simrun.run(binary, [f"+cases={folder}", f"+commands={count}", f"+out={observed}",
                        f"+overrides={len(scenario.overrides)}"])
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
    print(f"[ldpc] {name} build: interleaved contexts, first pass, resume, flush, stall, map",
          flush=True)
    together = run_build(name, build_scenario(code), "interleaved")
    print(f"[ldpc] {name} build: weak and stuck sectors alone on the other context", flush=True)
    alone = run_build(name, build_scenario(code, alone=True), "alone")
    for label, line in alone.items():
        assert strip_timing(line) == strip_timing(together[label]), label
        print(f"[ldpc] {label}: alone matches interleaved", flush=True)

    # Pass length up to the result, and with the entry write up to done
    lengths = [line.split() for line in together.values() if "clocks" in line]
    result = sorted(int(words[words.index("clocks") + 1]) for words in lengths)
    done = sorted(int(words[words.index("clocks") + 2]) for words in lengths)
    limit = BUILDS[name][1]
    print(f"[ldpc] {name} build: pass without the entry write {result[0]} to {result[-1]} "
          f"clocks, with the info bits and the map {done[0]} to {done[-1]} clocks "
          f"(DEC_CLOCKS {limit})", flush=True)
    assert done[-1] < limit

    # The generated schedule keeps both posterior and L_s reads clear of each other
    stalls = [int(words[words.index("stalls") + 1])
              for words in lengths + [line.split() for line in alone.values() if "clocks" in line]]
    print(f"[ldpc] {name} build: {sum(stalls)} stall clocks over {len(stalls)} passes", flush=True)
    assert not any(stalls), f"stall clocks by pass: {stalls}"


@pytest.mark.parametrize("name", ["large", "small"])
def test_flush_drops_reads_in_flight(code, name):
    print(f"[ldpc] {name} build: a flush at {len(FLUSH_DELAYS)} points of a first pass, "
          f"each followed by a clean pass", flush=True)
    observed = run_build(name, build_flush_scenario(code), "flush")
    for delay in FLUSH_DELAYS:
        line = observed[f"strong after {delay}"]
        print(f"[ldpc] pass after the flush at {delay}: {strip_timing(line)}", flush=True)
        assert "converged 1" in line


@pytest.mark.parametrize("name", ["large", "small"])
def test_known_bits(code, name):
    print(f"[ldpc] {name} build: pad bits against wrong L_s and L_d, a noisy and a stuck sector",
          flush=True)
    observed = run_build(name, build_known_scenario(code), "known")
    for label, line in observed.items():
        print(f"[ldpc] {label}: {strip_timing(line)}", flush=True)
    noisy = [line for label, line in observed.items() if label.startswith("noisy pad")]
    assert "converged 1" in noisy[-1], "the noisy pad sector did not converge"


def test_pad_convergence(code):
    """A seeded set of noisy rs_parity 16 sectors, decoded with and without known bits."""
    sectors = 10
    parity = 16
    rng = np.random.default_rng(16)
    pad = np.arange(jh_decoder.SYMBOL_BITS * (jh_decoder.RS_K + parity), code.k)
    counts = {"without": [0, 0], "with": [0, 0]}
    for sector in range(sectors):
        info = rng.integers(0, 2, code.k)
        info[pad] = pad % 2
        word = code.encode(info)
        values = channel_llrs(rng, word, PAD_SECTOR_MEAN)
        values[pad] = 0
        for key, known in (("without", None), ("with", parity)):
            context = jh_decoder.Context(code)
            message_sum = np.zeros(code.n, dtype=np.int64)
            count, stored, stalled = 0, None, False
            for number in range(PAD_SECTOR_PASSES):
                result = jh_decoder.decode_pass(code, context, values, message_sum, number == 0,
                                                PSETS[1][0], parity=known)
                message_sum = result["message_sum"]
                syndrome = code.syndrome_blocks(result["hard"])
                count = jh_decoder.stall_update(count, stored, syndrome, number == 0)
                stored = syndrome
                if result["converged"]:
                    break
                if jh_decoder.stall(count, False, PSETS[1][1]):
                    stalled = True
                    break
            converged = bool(result["converged"]) and np.array_equal(result["hard"], word)
            counts[key][0] += converged
            counts[key][1] += stalled
            print(f"[ldpc] sector {sector} {key} known bits: "
                  f"{'converged' if converged else 'stalled' if stalled else 'out of passes'} "
                  f"after {number + 1} passes, {result['unsatisfied']} unsatisfied", flush=True)
    for key, (converged, stalled) in counts.items():
        print(f"[ldpc] {key} known bits: {converged} of {sectors} converge, {stalled} stall",
              flush=True)
    assert counts["with"][0] == sectors
    assert counts["without"][0] == 0


def test_message_store_posted_write():
    """A record write that meets a record read waits a clock and still lands."""
    sources = [str(ROOT / "rtl" / name) for name in (
        "jh_pkg.sv", "jh_ram_sp.sv", "jh_ldpc_msg.sv")]
    sources.append(str(ROOT / "dv" / "tb" / "ldpc" / "tb_ldpc_msg.sv"))
    print("[ldpc] message store: reads with colliding and queued record writes", flush=True)
    binary = simrun.build("ldpc_msg", "tb_ldpc_msg", sources)
    output = simrun.run(binary, timeout=300)
    assert "[tb_msg] " in output


def test_ldpc_slice_gate_sequence_on_rtl():
    """The directed layers of the slice's gate-level test on the RTL, so that a netlist failure
    of make gate can be told apart from a wrong expected value."""
    sources = [str(ROOT / name) for name in (
        "rtl/jh_pkg.sv", "rtl/jh_ldpc_rotate.sv", "rtl/jh_ldpc_cnu.sv",
        "syn/leaf/jh_ldpc_slice.sv", "dv/tb/gate/tb_ldpc_slice_gate.sv")]
    print("[ldpc] check-node slice: gate-level layers on the RTL", flush=True)
    output = simrun.run(simrun.build("ldpc_slice_gate_rtl", "tb_ldpc_slice_gate", sources))
    assert "[gate] PASS" in output
