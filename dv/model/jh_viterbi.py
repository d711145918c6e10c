"""16-state matched-filter Viterbi detector with radix-4 windows."""

import functools

import numpy as np

STATES = 16
METRIC_MAX = 131071
METRIC_MIN = -131072
FINAL_SPAN = 64
FINAL_WARMUP = 32
FINAL_TAIL = 32
EARLY_WARMUP = 16
EARLY_TAIL = 8


def signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def target_taps(target, a, b):
    """Detector target h[0..6] from g[0..4] and the whitening integers."""
    g = [int(v) for v in target] + [0, 0]
    return [16 * g[i] + a * (g[i - 1] if i >= 1 else 0) + b * (g[i - 2] if i >= 2 else 0)
            for i in range(7)]


def metric_inputs(samples, target, a, b):
    """Metric input M[p] for p over the stream, plus the correlation terms C[1..4]."""
    y = np.asarray(samples, dtype=np.int64)
    count = y.size
    h = target_taps(target, a, b)
    extended = np.concatenate([np.zeros(2, dtype=np.int64), y, np.zeros(16, dtype=np.int64)])
    # u[q] for q = 0 .. count + 13
    u = 16 * extended[2:] + a * extended[1:-1] + b * extended[:-2]
    m = np.zeros(count + 8, dtype=np.int64)
    for i in range(7):
        m += h[i] * u[i:i + count + 8]
    metric = np.clip(m >> 8, METRIC_MIN, METRIC_MAX)
    corr = [0] + [sum(h[i] * h[i + d] for i in range(7 - d)) >> 8 for d in range(1, 5)]
    return metric, corr


def _state_tables(corr):
    """Q[s] per state and the radix-4 predecessor structure."""
    return _state_tables_of(tuple(int(c) for c in corr))


@functools.lru_cache(maxsize=64)
def _state_tables_of(corr):
    def x(bit):
        return 2 * bit - 1
    q = np.zeros(STATES, dtype=np.int64)
    for s in range(STATES):
        b1, b2, b3, b4 = (s >> 3) & 1, (s >> 2) & 1, (s >> 1) & 1, s & 1
        q[s] = corr[1] * x(b1) + corr[2] * x(b2) + corr[3] * x(b3) + corr[4] * x(b4)
    pred = np.zeros((STATES, 4), dtype=np.int64)
    mid = np.zeros((STATES, 4), dtype=np.int64)
    for sn in range(STATES):
        for j in range(4):
            pred[sn, j] = 4 * (sn % 4) + j
            mid[sn, j] = 8 * ((sn >> 2) & 1) + 2 * (sn % 4) + (j >> 1)
    xp = 2 * ((np.arange(STATES) >> 2) & 1) - 1
    xp1 = 2 * ((np.arange(STATES) >> 3) & 1) - 1
    return q, pred, mid, xp, xp1


def run_windows(metric, corr, starts, stops):
    """Run independent windows in parallel; each covers positions start..stop-1.

    Every window must have the same even length. Returns decisions of shape
    (windows, length).
    """
    starts = np.asarray(starts, dtype=np.int64)
    length = int(stops[0] - starts[0])
    positions = starts[:, None] + np.arange(length, dtype=np.int64)[None, :]
    return decide_windows(np.asarray(metric)[..., positions], corr)


def decide_windows(inputs, corr):
    """Decisions of windows whose metric inputs are the rows of the last two axes of inputs.

    Leading axes (sectors of a batch) are taken as more windows.
    """
    shape = inputs.shape
    length = shape[-1]
    inputs = inputs.reshape(-1, length)
    q, pred, mid, xp, xp1 = _state_tables(corr)
    windows = inputs.shape[0]
    metrics = np.zeros((windows, STATES), dtype=np.int64)
    choices = np.zeros((length // 2, windows, STATES), dtype=np.int8)
    offsets = [xp * q[pred[:, j]] + xp1 * q[mid[:, j]] for j in range(4)]

    # Compare the four branches in order, so a tie keeps the first as argmax does
    for step in range(length // 2):
        common = xp * inputs[:, 2 * step, None] + xp1 * inputs[:, 2 * step + 1, None]
        best = metrics[:, pred[:, 0]] + common - offsets[0]
        choice = choices[step]
        for j in range(1, 4):
            candidate = metrics[:, pred[:, j]] + common - offsets[j]
            better = candidate > best
            best = np.where(better, candidate, best)
            choice[better] = j
        metrics = best
    state = metrics.argmax(axis=1)
    bits = np.zeros((windows, length), dtype=np.uint8)
    rows = np.arange(windows)
    for step in range(length // 2 - 1, -1, -1):
        bits[:, 2 * step + 1] = (state >> 3) & 1
        bits[:, 2 * step] = (state >> 2) & 1
        j = choices[step, rows, state]
        state = 4 * (state % 4) + j
    return bits.reshape(shape)


def _decide(metric, corr, count, span, warmup, tail):
    """Decisions of positions 0..count-1 with windows of the given span."""
    out = np.zeros(count, dtype=np.uint8)
    windows = (count + span - 1) // span

    # Windows that would start before position 0 start there, so they run alone
    clipped = min(windows, -(-warmup // span))
    for k in range(clipped):
        bits = run_windows(metric, corr, [0], [k * span + span + tail])
        stop = min(k * span + span, count)
        out[k * span:stop] = bits[0, k * span:stop]
    if windows > clipped:
        ks = np.arange(clipped, windows)
        starts = ks * span - warmup
        stops = starts + warmup + span + tail
        bits = run_windows(metric, corr, starts, stops)
        decided = bits[:, warmup:warmup + span].reshape(-1)
        first = clipped * span
        out[first:] = decided[:count - first]
    return out


def metric_range(samples, first, stop, target, a, b, count=None):
    """M[p] for p = first .. stop-1 of a stream whose samples are zero outside the array.

    samples may carry leading batch axes, and count then gives the samples of each stream.
    """
    y = np.asarray(samples, dtype=np.int64)
    size = y.shape[-1] if count is None else count
    h = target_taps(target, a, b)
    low = first - 2
    high = stop + 6
    segment = np.zeros(y.shape[:-1] + (high - low,), dtype=np.int64)
    inside_low, inside_high = max(low, 0), min(high, size)
    if inside_high > inside_low:
        segment[..., inside_low - low:inside_high - low] = y[..., inside_low:inside_high]
    # u[q] for q = first .. stop+5
    u = 16 * segment[..., 2:] + a * segment[..., 1:-1] + b * segment[..., :-2]
    m = np.zeros(y.shape[:-1] + (stop - first,), dtype=np.int64)
    for i in range(7):
        m += h[i] * u[..., i:i + stop - first]
    return np.clip(m >> 8, METRIC_MIN, METRIC_MAX)


def correlation(target, a, b):
    """C[0..4], with C[0] unused."""
    h = target_taps(target, a, b)
    return [0] + [sum(h[i] * h[i + d] for i in range(7 - d)) >> 8 for d in range(1, 5)]


def final_decisions(samples, target, a, b):
    """Final decisions of a window stream."""
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.size
    pad = FINAL_SPAN + FINAL_TAIL + 8
    metric, corr = metric_inputs(np.concatenate([samples, np.zeros(pad, dtype=np.int64)]),
                                 target, a, b)
    return _decide(metric, corr, count, FINAL_SPAN, FINAL_WARMUP, FINAL_TAIL)


def detect(samples, target, a, b, lanes=8):
    """Final and early decisions for one window stream of equalized samples."""
    samples = np.asarray(samples, dtype=np.int64)
    count = samples.size
    # Positions past the stream see zero samples
    pad = FINAL_SPAN + FINAL_TAIL + 8
    metric, corr = metric_inputs(np.concatenate([samples, np.zeros(pad, dtype=np.int64)]),
                                 target, a, b)
    final = _decide(metric, corr, count, FINAL_SPAN, FINAL_WARMUP, FINAL_TAIL)
    early = _decide(metric, corr, count, lanes, EARLY_WARMUP, EARLY_TAIL)
    return final, early
