"""Reed-Solomon code over GF(2^12): systematic encoder and errors-and-erasures decoder."""

import functools

import numpy as np

M = 12
PRIM = 0x1053
Q = 1 << M
ORDER = Q - 1
K = 2747


def _tables():
    exp = np.zeros(2 * ORDER, dtype=np.int64)
    log = np.zeros(Q, dtype=np.int64)
    value = 1
    for power in range(ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & Q:
            value ^= PRIM
    exp[ORDER:] = exp[:ORDER]
    return exp, log


EXP, LOG = _tables()


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return int(EXP[LOG[a] + LOG[b]])


def inv(a):
    if a == 0:
        raise ZeroDivisionError("inverse of zero")
    return int(EXP[(ORDER - LOG[a]) % ORDER])


def power(exponent):
    return int(EXP[exponent % ORDER])


def generator(parity):
    """g(x) = prod_{i=1}^{parity} (x - alpha^i), highest degree first."""
    poly = [1]
    for i in range(1, parity + 1):
        root = power(i)
        out = poly + [0]
        for j, coef in enumerate(poly):
            out[j + 1] ^= mul(coef, root)
        poly = out
    return poly


def encode(message, parity):
    """Message symbols (highest degree first) followed by parity symbols."""
    message = [int(s) for s in message]
    if parity == 0:
        return list(message)
    products = _feedback_products(parity)
    remainder = np.zeros(parity + 1, dtype=np.int64)
    for symbol in message:
        remainder[:parity] = remainder[1:] ^ products[symbol ^ int(remainder[0])]
    return message + [int(v) for v in remainder[:parity]]


@functools.lru_cache(maxsize=8)
def _feedback_products(parity):
    """Row f holds f times each coefficient of g(x) below its leading 1."""
    coefficients = np.asarray(generator(parity)[1:], dtype=np.int64)
    feedback = np.arange(Q)[:, None]
    product = EXP[LOG[feedback] + LOG[coefficients][None, :]]
    return np.where((feedback == 0) | (coefficients[None, :] == 0), 0, product)


def syndromes(codeword, parity):
    """S_i = c(alpha^i) for i = 1..parity."""
    n = len(codeword)
    word = np.asarray(codeword, dtype=np.int64)
    nonzero = np.flatnonzero(word)
    logs = LOG[word[nonzero]]
    degrees = (n - 1 - nonzero)
    out = []
    for i in range(1, parity + 1):
        terms = EXP[(logs + degrees * i) % ORDER]
        out.append(int(np.bitwise_xor.reduce(terms)) if terms.size else 0)
    return out


def _poly_eval(poly, x):
    """Evaluate a polynomial stored lowest degree first."""
    result = 0
    for coef in reversed(poly):
        result = mul(result, x) ^ coef
    return result


def decode(codeword, parity, erasures=()):
    """Correct errors and erasures.

    Positions are indices into the codeword (0 is the first, highest-degree
    symbol). Returns (corrected codeword, error count, erasure count) or None
    when the word is uncorrectable, with 2e + f <= parity required.
    """
    word = [int(s) for s in codeword]
    n = len(word)
    erasures = sorted(set(int(p) for p in erasures))
    if len(erasures) > parity:
        return None
    synd = syndromes(word, parity)
    if not any(synd) and True:
        return word, 0, 0
    # Erasure locator, lowest degree first
    locator = [1]
    for position in erasures:
        x = power(n - 1 - position)
        locator = [a ^ mul(x, b) for a, b in zip(locator + [0], [0] + locator)]
    # Berlekamp-Massey started from the erasure locator
    f = len(erasures)
    sigma = list(locator)
    prev = list(locator)
    length = f
    shift = 1
    prev_disc = 1
    for r in range(f, parity):
        disc = 0
        for j in range(len(sigma)):
            if j <= r:
                disc ^= mul(sigma[j], synd[r - j])
        if disc == 0:
            shift += 1
            continue
        scale = mul(disc, inv(prev_disc))
        candidate = list(sigma) + [0] * max(0, len(prev) + shift - len(sigma))
        for j, coef in enumerate(prev):
            candidate[j + shift] ^= mul(scale, coef)
        if 2 * length <= r + f:
            length = r + 1 + f - length
            prev = sigma
            prev_disc = disc
            shift = 1
        else:
            shift += 1
        sigma = candidate
    while len(sigma) > 1 and sigma[-1] == 0:
        sigma.pop()
    degree = len(sigma) - 1
    if 2 * (degree - f) + f > parity:
        return None
    # Chien search over the codeword positions
    positions = []
    for position in range(n):
        x_inv = power(-(n - 1 - position))
        if _poly_eval(sigma, x_inv) == 0:
            positions.append(position)
    if len(positions) != degree:
        return None
    # Forney with first root alpha^1: e = X * Omega(X^-1) / (X * Lambda'(X^-1)) reduces to
    # e = Omega(X^-1) / Lambda'(X^-1) for fcr = 1
    omega = [0] * parity
    for i in range(parity):
        acc = 0
        for j in range(min(i + 1, len(sigma))):
            acc ^= mul(sigma[j], synd[i - j])
        omega[i] = acc
    derivative = [sigma[j] if j % 2 == 1 else 0 for j in range(1, len(sigma))]
    for position in positions:
        x_inv = power(-(n - 1 - position))
        denominator = _poly_eval(derivative, x_inv)
        if denominator == 0:
            return None
        word[position] ^= mul(_poly_eval(omega, x_inv), inv(denominator))
    if any(syndromes(word, parity)):
        return None
    # Count the roots outside the erasures, L - f, whatever the erased symbols held
    return word, degree - f, len(erasures)
