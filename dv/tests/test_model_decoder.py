"""Cross-checks of the layered min-sum decoder model."""

import numpy as np
import pytest

import jh_decoder
import jh_ldpc_code
import jh_write


@pytest.fixture(scope="module")
def main_code():
    return jh_ldpc_code.tables("main")


@pytest.fixture(scope="module")
def proof_code():
    return jh_ldpc_code.tables("proof")


def scalar_pass(code, messages, ls, ld, first, offset, first_pad=None):
    """Row-by-row reading of the pass arithmetic with Python integers."""
    z = code.z
    if first:
        for key in messages:
            messages[key] = 0
        ld = [0] * len(ld)
    post = {}
    out_ld = list(ld)
    firsts = {}
    lasts = {}
    for layer in range(code.mb):
        for j in range(code.dc):
            if code.layer_valid[layer][j]:
                col = int(code.layer_col[layer][j])
                firsts.setdefault(col, (layer, j))
                lasts[col] = (layer, j)
    for layer in range(code.mb):
        entries = [(j, int(code.layer_col[layer][j]), int(code.layer_shift[layer][j]))
                   for j in range(code.dc) if code.layer_valid[layer][j]]
        for j, col, _ in entries:
            if firsts[col] == (layer, j):
                for bit in range(z):
                    k = col * z + bit
                    if first_pad is not None and first_pad <= k < code.k:
                        post[k] = 255 if k % 2 == 0 else -255
                    else:
                        post[k] = ls[k] + ld[k]
        updates = {}
        for r in range(z):
            qs = []
            for j, col, sh in entries:
                x = post[col * z + (r + sh) % z]
                qs.append(max(-255, min(255, x - messages.get((layer, r, j), 0))))
            mags = [abs(q) for q in qs]
            m1 = min(mags)
            i = mags.index(m1)
            m2 = min(mags[:i] + mags[i + 1:])
            sign = 0
            for q in qs:
                sign ^= int(q < 0)
            big1 = min(max(m1 - offset, 0), 31)
            big2 = min(max(m2 - offset, 0), 31)
            for k, (j, col, sh) in enumerate(entries):
                mag = big2 if k == i else big1
                new = -mag if (int(qs[k] < 0) != sign) else mag
                messages[(layer, r, j)] = new
                updates[col * z + (r + sh) % z] = max(-255, min(255, qs[k] + new))
        post.update(updates)
        for j, col, _ in entries:
            if lasts[col] == (layer, j):
                for bit in range(z):
                    index = col * z + bit
                    out_ld[index] = max(-127, min(127, post[index] - ls[index]))
    hard = [int(post[index] < 0) for index in range(code.n)]
    return out_ld, hard


@pytest.mark.parametrize("offset", [0, 1, 3])
def test_pass_matches_scalar_reading_proof_code(proof_code, offset):
    code = proof_code
    rng = np.random.default_rng(offset)
    context = jh_decoder.Context(code)
    messages = {}
    ld = np.zeros(code.n, dtype=np.int64)
    scalar_ld = [0] * code.n
    for count in range(6):
        ls = rng.integers(-32, 32, code.n)
        result = jh_decoder.decode_pass(code, context, ls, ld, count == 0, offset)
        scalar_ld, hard = scalar_pass(code, messages, ls.tolist(), scalar_ld, count == 0, offset)
        assert result["message_sum"].tolist() == scalar_ld
        assert result["hard"].tolist() == hard
        ld = result["message_sum"]
    print(f"proof code offset {offset}: 6 passes agree")


def test_pass_matches_scalar_reading_main_code(main_code):
    code = main_code
    rng = np.random.default_rng(5)
    ls = rng.integers(-32, 32, code.n)
    context = jh_decoder.Context(code)
    messages = {}
    first = jh_decoder.decode_pass(code, context, ls, np.zeros(code.n, dtype=np.int64), True, 1)
    scalar_ld, _ = scalar_pass(code, messages, ls.tolist(), [0] * code.n, True, 1)
    assert first["message_sum"].tolist() == scalar_ld
    ls2 = rng.integers(-32, 32, code.n)
    second = jh_decoder.decode_pass(code, context, ls2, first["message_sum"], False, 1)
    scalar_ld2, hard2 = scalar_pass(code, messages, ls2.tolist(), scalar_ld, False, 1)
    assert second["message_sum"].tolist() == scalar_ld2
    assert second["hard"].tolist() == hard2


def test_known_bits_match_scalar_reading(main_code):
    code = main_code
    rng = np.random.default_rng(12)
    context = jh_decoder.Context(code)
    messages = {}
    ld = np.zeros(code.n, dtype=np.int64)
    scalar_ld = [0] * code.n
    first_pad = 12 * (jh_decoder.RS_K + 16)
    for count in range(3):
        ls = rng.integers(-32, 32, code.n)
        result = jh_decoder.decode_pass(code, context, ls, ld, count == 0, 1, parity=17)
        scalar_ld, hard = scalar_pass(code, messages, ls.tolist(), scalar_ld, count == 0, 1,
                                      first_pad)
        assert result["message_sum"].tolist() == scalar_ld
        assert result["hard"].tolist() == hard
        ld = result["message_sum"]
    print("rs_parity 17 reads as 16: three passes agree with the scalar reading")


@pytest.mark.parametrize("parity", [0, 16, 40, 64, 127])
def test_pad_bits_hold_against_adversarial_inputs(main_code, parity):
    code = main_code
    rng = np.random.default_rng(parity)
    first_pad = 12 * (jh_decoder.RS_K + min(parity & ~1, 64))
    pad = np.arange(first_pad, code.k)
    value = pad % 2
    context = jh_decoder.Context(code)
    ld = np.zeros(code.n, dtype=np.int64)
    for count in range(8):
        # Push every pad bit hard toward the wrong value
        ls = rng.integers(-32, 32, code.n)
        ls[pad] = np.where(value == 0, -32, 31)
        if count:
            ld[pad] = np.where(value == 0, -128, 127)
        result = jh_decoder.decode_pass(code, context, ls, ld, count == 0, 0, parity=parity)
        assert np.array_equal(result["hard"][pad], value), f"pass {count + 1}"
        assert np.all(np.abs(result["posterior"][pad]) >= 224)
        assert np.array_equal(result["message_sum"][pad], np.where(value == 0, 127, -127))
        ld = np.array(result["message_sum"])
    print(f"rs_parity {parity}: {pad.size} pad bits held over 8 adversarial passes")

    # Check the float twin too
    context = jh_decoder.Context(code, np.float64)
    ls = rng.normal(0, 20, code.n)
    ls[pad] = np.where(value == 0, -1.0e4, 1.0e4)
    result = jh_decoder.decode_pass(code, context, ls, np.zeros(code.n), True, 0.5, exact=False,
                                    parity=parity)
    assert np.array_equal(result["hard"][pad], value)


def test_no_known_bits_without_parity_set(main_code):
    code = main_code
    ls = np.full(code.n, -5, dtype=np.int64)
    result = jh_decoder.decode_pass(code, jh_decoder.Context(code), ls,
                                    np.zeros(code.n, dtype=np.int64), True, 0)
    first_pad = 12 * (jh_decoder.RS_K + 64)
    assert result["hard"][first_pad:code.k].all()


def test_message_sum_is_exact_sum_of_messages(main_code):
    code = main_code
    rng = np.random.default_rng(9)
    context = jh_decoder.Context(code)
    ld = np.zeros(code.n, dtype=np.int64)
    for count in range(3):
        ls = rng.integers(-32, 32, code.n)
        result = jh_decoder.decode_pass(code, context, ls, ld, count == 0, 1)
        ld = result["message_sum"]
    total = np.zeros((code.nb, code.z), dtype=np.int64)
    for layer in range(code.mb):
        for j in range(code.dc):
            col, sh = int(code.layer_col[layer][j]), int(code.layer_shift[layer][j])
            total[col] += np.roll(context.messages[layer, j], sh)
    assert np.array_equal(total.reshape(-1), ld)
    assert np.abs(ld).max() <= 93


def test_dr03_column_keeps_full_sum(proof_code):
    """L_d beyond the L_s range is used exactly on the next pass."""
    code = proof_code
    context = jh_decoder.Context(code)
    ls = np.full(code.n, 31, dtype=np.int64)
    first = jh_decoder.decode_pass(code, context, ls, np.zeros(code.n, dtype=np.int64), True, 0)
    assert first["message_sum"].max() > 31
    ls2 = np.full(code.n, -20, dtype=np.int64)
    second = jh_decoder.decode_pass(code, context, ls2, first["message_sum"], False, 0)
    messages = {}
    scalar_ld, _ = scalar_pass(code, messages, ls.tolist(), [0] * code.n, True, 0)
    scalar_ld2, _ = scalar_pass(code, messages, ls2.tolist(), scalar_ld, False, 0)
    assert second["message_sum"].tolist() == scalar_ld2


def test_first_pass_ignores_message_sum(main_code):
    code = main_code
    rng = np.random.default_rng(3)
    ls = rng.integers(-32, 32, code.n)
    a = jh_decoder.decode_pass(code, jh_decoder.Context(code), ls, np.zeros(code.n, dtype=np.int64), True, 1)
    b = jh_decoder.decode_pass(code, jh_decoder.Context(code), ls, rng.integers(-128, 128, code.n), True, 1)
    assert np.array_equal(a["message_sum"], b["message_sum"])


def noisy_sector(sigma, seed):
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 256, 4096, dtype=np.uint8).tobytes()
    sector = jh_write.encode_sector(data, 77, jh_write.pset_defaults())
    x = 1.0 - 2.0 * sector["codeword"]
    received = x + rng.normal(0, sigma, x.size)
    return sector, 2 * received / sigma**2


def test_decodes_noisy_write_model_codeword(main_code):
    sector, llr = noisy_sector(0.4, 1)
    ls = jh_decoder.quantize_llr(llr, 2.0)
    result, passes = jh_decoder.decode(main_code, ls, 1, 12)
    print(f"fixed point converged after {passes} passes, {result['unsatisfied']} unsatisfied")
    assert result["converged"]
    assert np.array_equal(result["hard"], sector["codeword"])
    assert main_code.check(result["hard"])
    flt, flt_passes = jh_decoder.decode(main_code, llr, 0.25, 12, exact=False)
    print(f"float twin converged after {flt_passes} passes")
    assert flt["converged"] and np.array_equal(flt["hard"], sector["codeword"])


def test_unsatisfied_count_matches_matrix(main_code):
    sector, llr = noisy_sector(0.9, 2)
    ls = jh_decoder.quantize_llr(llr, 2.0)
    result = jh_decoder.decode_pass(main_code, jh_decoder.Context(main_code), ls,
                                    np.zeros(main_code.n, dtype=np.int64), True, 1)
    h = main_code.matrix().astype(np.int32)
    expected = int(((h @ result["hard"].astype(np.int32)) % 2).sum())
    print(f"unsatisfied after one pass: {expected}")
    assert expected > 0
    assert result["unsatisfied"] == min(expected, 2047)
    assert not result["converged"]


# Noisy sectors at the edge of the waterfall, where the pad bits tell
PAD_SIGMA = 0.415
PAD_SECTORS = 20


def converges_with_parity(code, parity, seed):
    """Write a sector with its own rs_parity, add noise of seed and decode it with its pad bits."""
    pset = jh_write.pset_defaults()
    pset["rs_parity"] = parity
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 256, 4096, dtype=np.uint8).tobytes()
    sector = jh_write.encode_sector(data, 77, pset)
    noise = np.random.default_rng(1_000_000 + seed).normal(0, PAD_SIGMA, code.n)
    llr = 2 * (1.0 - 2.0 * sector["codeword"] + noise) / PAD_SIGMA**2
    result, passes = jh_decoder.decode(code, jh_decoder.quantize_llr(llr, 2.0), 1, 12,
                                       parity=parity)
    return bool(result["converged"]) and np.array_equal(result["hard"], sector["codeword"]), passes


def test_short_parity_converges_at_least_as_often(main_code):
    counts = {}
    for parity in (16, 64):
        outcomes = [converges_with_parity(main_code, parity, seed) for seed in range(PAD_SECTORS)]
        counts[parity] = sum(good for good, _ in outcomes)
        passes = np.mean([count for _, count in outcomes])
        print(f"rs_parity {parity}: {counts[parity]} of {PAD_SECTORS} sectors converged at sigma "
              f"{PAD_SIGMA}, {passes:.2f} passes on average", flush=True)
    assert 0 < counts[64] < PAD_SECTORS, "sigma is off the waterfall, so the test shows nothing"
    assert counts[16] >= counts[64]
