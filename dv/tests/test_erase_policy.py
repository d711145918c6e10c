"""Every erasure policy and cap of a parameter set reaches the erasure map in the decision entry."""

import numpy as np
import pytest

import jh_decoder
import test_ldpc

# Offset, stall_iterations, rs_parity, erase_policy and erase_cap, one set for each policy
POLICY_SETS = [
    (1, 3, 64, 0, 62),
    (1, 3, 64, 1, 62),
    (1, 3, 64, 2, 40),
    (1, 3, 64, 3, 62),
]
POLICY_NAMES = ["off", "checks", "asperity", "both"]


def policy_scenario(code):
    """A weak sector with asperity bursts, given a first pass on every set in turn."""
    rng = np.random.default_rng(20261221)
    scenario = test_ldpc.Scenario(code)
    # Give the pad bits their known values, because the decoder pins them at full confidence
    word = test_ldpc.padded_word(rng, code, 0)
    weak = test_ldpc.noisy_llrs(rng, word, 120, 10, 28)
    flags = np.zeros(code.n, dtype=bool)
    for first, length in ((3000, 400), (30001, 1000), (34000, 500)):
        flags[first:first + length] = True
    image = scenario.image(weak, flags)
    counts = []
    for pset in range(4):
        label = f"policy {POLICY_NAMES[pset]}"
        result = scenario.run(label, pset % 2, image, pset, pset, True, True)
        assert not result["converged"]
        counts.append(result["flags"])
        three, two, one, cap = scenario.levels[label]
        print(f"[erase] set {pset} ({POLICY_NAMES[pset]}): levels {three}/{two}/{one}, cap {cap}, "
              f"{result['flags']} erasures", flush=True)
    return scenario, counts


@pytest.mark.parametrize("name", ["large", "small"])
def test_every_policy_reaches_the_map(monkeypatch, name):
    monkeypatch.setattr(test_ldpc, "PSETS", POLICY_SETS)
    code = test_ldpc.load_code()
    scenario, counts = policy_scenario(code)

    # The model must give a different map for each policy, or the run proves nothing
    assert counts[0] == 0, "policy off gave erasures in the model"
    assert all(count > 0 for count in counts[1:]), f"a policy gave no erasures: {counts}"
    assert len(set(counts)) == 4, f"two policies gave the same count: {counts}"
    assert counts[2] == jh_decoder.erasure_cap(test_ldpc.pset_fields(2)), "asperity cap not reached"
    print(f"[erase] {name} build: erasures by pass {counts}", flush=True)

    observed = test_ldpc.run_build(name, scenario, "policy")
    assert len(observed) == len(scenario.labels)
    for label in scenario.labels:
        print(f"[erase] {label}: {observed[label]}", flush=True)
