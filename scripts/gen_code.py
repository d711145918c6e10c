#!/usr/bin/env python3
"""LDPC code table generator."""

import itertools
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
SEED = 20261220
DEC_PIPE = 12


def log(text):
    print(f"gen_code: {text}", flush=True)


# Circulant ring GF(2)[x]/(x^Z + 1), elements held as Python ints
def rotate(value, shift, z):
    shift %= z
    if shift == 0:
        return value
    return ((value << shift) | (value >> (z - shift))) & ((1 << z) - 1)


def ring_mul(a, b, z):
    if a.bit_count() > b.bit_count():
        a, b = b, a
    result = 0
    while a:
        low = a & -a
        result ^= rotate(b, low.bit_length() - 1, z)
        a ^= low
    return result


def ring_frobenius(value, power, z):
    result = 0
    while value:
        low = value & -value
        result ^= 1 << (((low.bit_length() - 1) << power) % z)
        value ^= low
    return result


def ring_inverse(unit, z):
    # Invert 1 + m with m nilpotent, which holds because Z is a power of two
    nilpotent = unit ^ 1
    result = 1
    for power in range(z.bit_length() - 1):
        result = ring_mul(result, 1 ^ ring_frobenius(nilpotent, power, z), z)
    return result


def ring_matrix_inverse(matrix, z):
    size = len(matrix)
    work = [row[:] + [int(i == j) for j in range(size)] for i, row in enumerate(matrix)]
    for col in range(size):
        pivot = next((r for r in range(col, size) if work[r][col].bit_count() & 1), None)
        if pivot is None:
            return None
        work[col], work[pivot] = work[pivot], work[col]
        scale = ring_inverse(work[col][col], z)
        work[col] = [ring_mul(scale, x, z) for x in work[col]]
        for row in range(size):
            factor = work[row][col]
            if row != col and factor:
                work[row] = [x ^ ring_mul(factor, y, z) for x, y in zip(work[row], work[col])]
    return [row[size:] for row in work]


def gf2_inverse(base):
    size = base.shape[0]
    work = np.concatenate([base % 2, np.eye(size, dtype=np.int64)], axis=1)
    for col in range(size):
        rows = np.nonzero(work[col:, col])[0]
        if rows.size == 0:
            return None
        pivot = col + rows[0]
        work[[col, pivot]] = work[[pivot, col]]
        for row in range(size):
            if row != col and work[row, col]:
                work[row] ^= work[col]
    return work[:, size:]


def close_differences(shifts, z, spacing=1):
    # Count pairs of shared columns whose block-row differences are under spacing apart
    count = 0
    rows = shifts.shape[0]
    for a, b in itertools.combinations(range(rows), 2):
        cols = np.nonzero((shifts[a] >= 0) & (shifts[b] >= 0))[0]
        diff = (shifts[a, cols] - shifts[b, cols]) % z
        apart = np.abs(diff[:, None] - diff[None, :])
        apart = np.minimum(apart, z - apart)
        count += int(np.triu(apart < spacing, 1).sum())
    return count


def inverse_terms(shifts, z):
    rows, cols = shifts.shape
    matrix = [[(1 << int(shifts[r, c])) if shifts[r, c] >= 0 else 0 for c in range(cols)] for r in range(rows)]
    inverse = ring_matrix_inverse(matrix, z)
    if inverse is None:
        return None, None
    return sum(x.bit_count() for row in inverse for x in row), inverse


# Parity part search
def search_parity(mb, z, rng, restarts, moves):
    patterns = [sum(1 << r for r in combo) for combo in itertools.combinations(range(mb), 3)]
    bases = []
    for combo in itertools.combinations(patterns, mb):
        base = np.array([[(p >> r) & 1 for p in combo] for r in range(mb)], dtype=np.int64)
        inverse = gf2_inverse(base)
        if inverse is not None:
            bases.append((int(inverse.sum()), base))
    lightest = min(weight for weight, _ in bases)
    bases = [base for weight, base in bases if weight == lightest]
    log(f"parity bases with a {lightest}-term GF(2) inverse: {len(bases)}")

    def cost(shifts):
        terms, _ = inverse_terms(shifts, z)
        return terms + 1000 * close_differences(shifts, z)

    best = None
    for restart in range(restarts):
        base = bases[rng.randrange(len(bases))]
        shifts = np.where(base == 1, 0, -1)
        places = list(zip(*np.nonzero(base)))
        for place in places:
            shifts[place] = rng.randrange(8)
        current = cost(shifts)
        for _ in range(moves):
            trial = shifts.copy()
            place = places[rng.randrange(len(places))]
            step = rng.choice([1, -1, 2, -2, rng.randrange(z)])
            trial[place] = (trial[place] + step) % z
            value = cost(trial)
            if value <= current:
                shifts, current = trial, value
        if best is None or current < best[0]:
            best = (current, shifts)
            log(f"parity restart {restart}: {current} inverse terms")
    assert best[0] < 1000, "parity part without 4-cycles not found"
    return best[1]


# Info column base matrix
def search_info_base(mb, kb, parity_base, dc, rng, sweeps):
    patterns = [np.array([int(r in combo) for r in range(mb)]) for combo in itertools.combinations(range(mb), 3)]
    target = dc - parity_base.sum(axis=1)
    choice = [rng.randrange(len(patterns)) for _ in range(kb)]

    def cost(choice):
        base = np.stack([patterns[p] for p in choice], axis=1)
        full = np.concatenate([base, parity_base], axis=1)
        rows = base.sum(axis=1) - target
        pairs = (full @ full.T)[np.triu_indices(mb, 1)]
        return 1000 * int((rows**2).sum()) + int(((pairs - pairs.mean()) ** 2).sum() * 10)

    current = cost(choice)
    for _ in range(sweeps * kb):
        trial = list(choice)
        trial[rng.randrange(kb)] = rng.randrange(len(patterns))
        value = cost(trial)
        if value <= current:
            choice, current = trial, value
    assert current < 1000, "row weights not met"
    choice.sort(key=lambda p: -int("".join(map(str, patterns[p])), 2))
    return np.stack([patterns[p] for p in choice], axis=1)


# Shift search over the info columns
def circular_convolve(a, b):
    return np.rint(np.fft.irfft(np.fft.rfft(a) * np.fft.rfft(b), n=a.size)).astype(np.int64)


class ShiftSearch:
    def __init__(self, base, parity_shifts, z, spacing, rng):
        self.mb, self.nb = base.shape
        self.z = z
        self.spacing = spacing
        self.rng = rng
        self.base = base
        self.kb = self.nb - parity_shifts.shape[1]
        self.diff = {}
        self.hist = {(a, b): np.zeros(z, dtype=np.int64) for a in range(self.mb) for b in range(self.mb) if a != b}
        self.rows = [tuple(np.nonzero(base[:, c])[0]) for c in range(self.nb)]
        self.placed = set()
        for p in range(parity_shifts.shape[1]):
            col = self.kb + p
            column = parity_shifts[:, p]
            self.place(col, {(a, b): int((column[a] - column[b]) % z) for a, b in itertools.permutations(self.rows[col], 2)})

    def place(self, col, diffs):
        for pair, value in diffs.items():
            self.hist[pair][value] += 1
        self.diff[col] = diffs
        self.placed.add(col)

    def remove(self, col):
        for pair, value in self.diff.pop(col).items():
            self.hist[pair][value] -= 1
        self.placed.discard(col)

    def pair_cost(self, a, b):
        # 6-cycles through an a-b edge, by the a-b difference
        total = np.zeros(self.z, dtype=np.int64)
        for f in range(self.mb):
            if f not in (a, b):
                total += circular_convolve(self.hist[(b, f)], self.hist[(f, a)])
        return np.roll(total[::-1], 1)

    def blocked(self, a, b):
        window = np.zeros(self.z, dtype=np.int64)
        window[:self.spacing] = 1
        window[self.z - self.spacing + 1:] = 1
        return circular_convolve(self.hist[(a, b)], window) > 0

    def best_response(self, col):
        a, b, e = self.rows[col]
        if col in self.placed:
            self.remove(col)
        grid = np.arange(self.z)
        x = grid[:, None]
        y = grid[None, :]
        both = (x + y) % self.z
        cost = self.pair_cost(a, b)[x] + self.pair_cost(b, e)[y] + self.pair_cost(a, e)[both]
        bad = self.blocked(a, b)[x] | self.blocked(b, e)[y] | self.blocked(a, e)[both]
        cost = np.where(bad, np.iinfo(np.int64).max, cost)
        low = cost.min()
        options = np.argwhere(cost == low)
        dx, dy = options[self.rng.randrange(len(options))]
        dx, dy = int(dx), int(dy)
        z = self.z
        diffs = {(a, b): dx, (b, e): dy, (a, e): (dx + dy) % z}
        diffs.update({(q, p): (-v) % z for (p, q), v in list(diffs.items())})
        self.place(col, diffs)
        return low

    def six_cycles(self):
        total = 0
        for a, b, f in itertools.combinations(range(self.mb), 3):
            ways = circular_convolve(self.hist[(b, f)], self.hist[(f, a)])
            total += int((self.hist[(a, b)] * np.roll(ways[::-1], 1)).sum())
            total -= int(np.sum(self.base[[a, b, f]].sum(axis=0) == 3))
        return total

    def run(self, sweeps):
        order = list(range(self.kb))
        self.rng.shuffle(order)
        for col in order:
            assert self.best_response(col) < np.iinfo(np.int64).max, "spacing infeasible"
        log(f"greedy fill: {self.six_cycles()} block 6-cycles")
        for sweep in range(sweeps):
            self.rng.shuffle(order)
            for col in order:
                self.best_response(col)
            log(f"sweep {sweep}: {self.six_cycles()} block 6-cycles")


# Written order
def written_order(kb, nb, z, offsets, groups_full, pairs_full):
    k = kb * z
    order = []
    info = 0
    pair = 0
    for group in range(nb):
        used = offsets[:pairs_full] if group < groups_full else offsets[:pairs_full - 1]
        starts = set(used)
        position = 0
        while position < z:
            if position in starts:
                order += [k + 2 * pair, k + 2 * pair + 1]
                pair += 1
                position += 2
            else:
                order.append(info)
                info += 1
                position += 1
    assert info == k and pair * 2 == (nb - kb) * z
    return np.array(order)


def check_index(shifts, z):
    mb, nb = shifts.shape
    rows = []
    for a in range(mb):
        cols = np.nonzero(shifts[a] >= 0)[0]
        r = np.arange(z)[:, None]
        rows.append(cols[None, :] * z + (r + shifts[a, cols][None, :]) % z)
    return rows


def proximity_counts(shifts, z, order):
    # Count proximity short cycles as in "Architecture and Implementation of a First-Generation
    # Iterative Detection Read Channel", Section II: two checks joined by two written-adjacent pairs
    mb, nb = shifts.shape
    n = nb * z
    checks_of = [[] for _ in range(n)]
    for a, block in enumerate(check_index(shifts, z)):
        for r in range(z):
            for bit in block[r]:
                checks_of[bit].append(a * z + r)
    m = mb * z
    links = np.zeros((m, m), dtype=np.int64)
    for w in range(n - 1):
        for u in checks_of[order[w]]:
            for v in checks_of[order[w + 1]]:
                links[u, v] += 1
                links[v, u] += 1
    same_check = int(np.trace(links) // 2)
    pairs = links * (links - 1) // 2
    np.fill_diagonal(pairs, 0)
    row_of = np.arange(m) // z
    same_row = row_of[:, None] == row_of[None, :]
    return same_check, int(pairs[same_row].sum() // 2), int(pairs[~same_row].sum() // 2)


def set_column_offsets(shifts, z, kb, order):
    # Rotate each info column so its edges across block boundaries close no short proximity cycle
    mb, nb = shifts.shape
    links = {}
    for a in range(mb):
        for b in range(mb):
            both = np.nonzero((shifts[a] >= 0) & (shifts[b] >= 0))[0]
            table = np.zeros(z, dtype=np.int64)
            for step in (1, -1):
                np.add.at(table, (shifts[a, both] - shifts[b, both] + step) % z, 1)
            if a == b:
                table[0] = 1000
            links[(a, b)] = table
    edges = {}
    for w in range(nb * z - 1):
        left, right = int(order[w]), int(order[w + 1])
        if left // z != right // z:
            edges.setdefault(left // z, []).append((left, right))
            edges.setdefault(right // z, []).append((right, left))
    for col in range(kb):
        penalty = np.zeros(z, dtype=np.int64)
        for bit, other in edges.get(col, []):
            other_col = other // z
            if other_col < col or other_col >= kb:
                for a in np.nonzero(shifts[:, col] >= 0)[0]:
                    for b in np.nonzero(shifts[:, other_col] >= 0)[0]:
                        delta = (other % z - shifts[b, other_col]) - (bit % z - shifts[a, col])
                        penalty += np.roll(links[(a, b)], -delta)
        offset = int(np.argmin(penalty))
        rows = shifts[:, col] >= 0
        shifts[rows, col] = (shifts[rows, col] + offset) % z


# Layer schedule
def schedule_gaps(order, mb, dc, nb):
    touches = [[] for _ in range(nb)]
    for layer in range(mb):
        for pos, col in enumerate(order[layer]):
            if col >= 0:
                touches[col].append(layer * dc + pos)
    gaps = []
    for times in touches:
        cycle = times + [times[0] + mb * dc]
        gaps += [b - a for a, b in zip(cycle, cycle[1:])]
    return np.array(gaps)


def search_schedule(shifts, dc, rng, moves):
    mb, nb = shifts.shape
    order = []
    for layer in range(mb):
        cols = [int(c) for c in np.nonzero(shifts[layer] >= 0)[0]]
        after = shifts[(layer + 1) % mb] >= 0
        before = shifts[(layer - 1) % mb] >= 0
        cols.sort(key=lambda c: (int(before[c]) - int(after[c]), c))
        order.append(cols + [-1] * (dc - len(cols)))

    def score(order):
        gaps = schedule_gaps(order, mb, dc, nb)
        low = gaps.min()
        return (int(low), -int(np.sum(gaps == low)))

    current = score(order)
    for _ in range(moves):
        layer = rng.randrange(mb)
        i, j = rng.randrange(dc), rng.randrange(dc)
        trial = [list(x) for x in order]
        trial[layer][i], trial[layer][j] = trial[layer][j], trial[layer][i]
        value = score(trial)
        if value >= current:
            order, current = trial, value
    return order, current[0]


def schedule_stalls(order, mb, dc, nb, pipe):
    last = {}
    clock = 0
    stalls = 0
    for iteration in range(3):
        stalls = 0
        for layer in range(mb):
            for col in order[layer]:
                if col >= 0 and col in last and clock < last[col] + pipe:
                    stalls += last[col] + pipe - clock
                    clock = last[col] + pipe
                if col >= 0:
                    last[col] = clock
                clock += 1
    return stalls


# Parity inverse terms
def pinv_terms(inverse, z):
    terms = []
    for out, row in enumerate(inverse):
        for src, poly in enumerate(row):
            for shift in range(z):
                if (poly >> shift) & 1:
                    terms.append((out, src, shift))
    return terms


# Package text, laid out the way Verible formats it
def sv_literals(values, width):
    base = "b" if width == 1 else "d"
    return [f"{width}'{base}{int(v)}" for v in values]


def sv_pattern(items, indent, tail, limit=100):
    line = "'{" + ", ".join(items) + "}"
    if len(indent) + len(line) + len(tail) <= limit:
        return [indent + line + tail]
    inner = indent + "    "
    body = [inner + item + "," for item in items]
    body[-1] = body[-1][:-1]
    return [indent + "'{"] + body + [indent + "}" + tail]


def sv_list(head, values, width):
    items = sv_literals(values, width)
    single = f"  {head} = '{{" + ", ".join(items) + "};"
    if len(single) <= 100:
        return single
    body = [f"      {item}," for item in items]
    body[-1] = body[-1][:-1]
    return "\n".join([f"  {head} = '{{"] + body + ["  };"])


def sv_table(head, rows, width):
    patterns = ["'{" + ", ".join(sv_literals(row, width)) + "}" for row in rows]
    single = f"  {head} = '{{" + ", ".join(patterns) + "};"
    if len(single) <= 100:
        return single
    lines = [f"  {head} = '{{"]
    for index, row in enumerate(rows):
        tail = "," if index + 1 < len(rows) else ""
        lines += sv_pattern(sv_literals(row, width), "      ", tail)
    lines.append("  };")
    return "\n".join(lines)


def emit(path, title, name, notes, shifts, z, kb, order, gap, terms, placement):
    mb, nb = shifts.shape
    dc = len(order[0])
    dv = int((shifts >= 0).sum(axis=0).max())
    shift_w = max(1, (z - 1).bit_length())
    col_w = max(1, (nb - 1).bit_length())
    row_w = max(1, (mb - 1).bit_length())
    layers = {c: [l for l in range(mb) if shifts[l, c] >= 0] for c in range(nb)}
    col_rows = [[max(c, 0) for c in order[l]] for l in range(mb)]
    shift_rows = [[shifts[l, c] if c >= 0 else 0 for c in order[l]] for l in range(mb)]
    valid_rows = [[int(c >= 0) for c in order[l]] for l in range(mb)]
    first_rows = [[int(c >= 0 and layers[c][0] == l) for c in order[l]] for l in range(mb)]
    last_rows = [[int(c >= 0 and layers[c][-1] == l) for c in order[l]] for l in range(mb)]
    text = [
        f"// {title}",
        "// Generated by scripts/gen_code.py. Do not edit by hand.",
        "",
        f"package {name};",
        "",
    ]
    text += [f"  // {line}" if line else "" for line in notes]
    text += [
        "",
        "  // Each consumer reads only part of the tables.",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  // Code size",
        f"  localparam int unsigned Z = {z};",
        f"  localparam int unsigned MB = {mb};",
        f"  localparam int unsigned NB = {nb};",
        f"  localparam int unsigned KB = {kb};",
        f"  localparam int unsigned DV = {dv};",
        f"  localparam int unsigned DC = {dc};",
        "  localparam int unsigned SHIFT_W = $clog2(Z);",
        f"  localparam int unsigned COL_W = {'$clog2(NB)' if nb > 1 else '1'};",
        f"  localparam int unsigned ROW_W = {'$clog2(MB)' if mb > 1 else '1'};",
        "  localparam int unsigned N = Z * NB;",
        "  localparam int unsigned K = Z * KB;",
        "",
        "  // Layer schedule",
        f"  localparam int unsigned SCHEDULE_MIN_GAP = {gap};",
        sv_table("localparam logic [COL_W-1:0] LAYER_COL[MB][DC]", col_rows, col_w),
        sv_table("localparam logic [SHIFT_W-1:0] LAYER_SHIFT[MB][DC]", shift_rows, shift_w),
        sv_table("localparam logic LAYER_VALID[MB][DC]", valid_rows, 1),
        sv_table("localparam logic LAYER_FIRST[MB][DC]", first_rows, 1),
        sv_table("localparam logic LAYER_LAST[MB][DC]", last_rows, 1),
        "",
        "  // Parity inverse terms",
        f"  localparam int unsigned PINV_TERMS = {len(terms)};",
        sv_list("localparam logic [ROW_W-1:0] PINV_OUT[PINV_TERMS]", [t[0] for t in terms], row_w),
        sv_list("localparam logic [ROW_W-1:0] PINV_IN[PINV_TERMS]", [t[1] for t in terms], row_w),
        sv_list("localparam logic [SHIFT_W-1:0] PINV_SHIFT[PINV_TERMS]", [t[2] for t in terms], shift_w),
    ]
    if placement:
        offsets, groups_full = placement
        text += [
            "",
            "  // Parity pair placement",
            f"  localparam int unsigned PAIRS_FULL = {len(offsets)};",
            f"  localparam int unsigned GROUPS_FULL = {groups_full};",
            "  localparam int unsigned PAIR_OFFSET[PAIRS_FULL] = '{" + ", ".join(str(o) for o in offsets) + "};",
        ]
    text += ["", "  /* verilator lint_on UNUSEDPARAM */", "", f"endpackage : {name}", ""]
    path.write_text("\n".join(text))
    log(f"wrote {path.relative_to(ROOT)} ({path.stat().st_size} bytes)")


def main_code(rng):
    z, mb, nb, kb, dc = 256, 6, 138, 132, 69
    offsets = [21, 64, 106, 149, 192, 234]
    groups_full = 78
    spacing = 3

    log("main code: parity part")
    parity_shifts = search_parity(mb, z, rng, restarts=12, moves=300)
    parity_base = (parity_shifts >= 0).astype(np.int64)
    count, inverse = inverse_terms(parity_shifts, z)
    log(f"parity inverse: {count} circulant terms")

    log("main code: base matrix")
    info_base = search_info_base(mb, kb, parity_base, dc, rng, sweeps=60)
    base = np.concatenate([info_base, parity_base], axis=1)
    pairs = (base @ base.T)[np.triu_indices(mb, 1)]
    log(f"row weights {base.sum(axis=1).tolist()}, row pair overlaps {pairs.min()}..{pairs.max()}")

    log(f"main code: shifts, block-row differences at least {spacing} apart")
    search = ShiftSearch(base, parity_shifts, z, spacing, rng)
    search.run(sweeps=12)
    shifts = np.full((mb, nb), -1, dtype=np.int64)
    shifts[:, kb:] = parity_shifts
    for col in range(kb):
        rows = search.rows[col]
        shifts[rows[0], col] = 0
        for other in rows[1:]:
            shifts[other, col] = (-search.diff[col][(rows[0], other)]) % z
    six = search.six_cycles()

    order = written_order(kb, nb, z, offsets, groups_full, len(offsets))
    set_column_offsets(shifts, z, kb, order)
    assert close_differences(shifts, z) == 0
    same_check, same_row, cross_row = proximity_counts(shifts, z, order)
    log(f"4-cycles 0, block 6-cycles {six} ({six * z} lifted)")
    log(f"written neighbours sharing a check {same_check}")
    log(f"proximity 4-cycles: {same_row} within a block row, {cross_row} across block rows")

    layer_order, gap = search_schedule(shifts, dc, rng, moves=20000)
    stalls = schedule_stalls(layer_order, mb, dc, nb, DEC_PIPE)
    log(f"schedule minimum gap {gap} clocks, {stalls} stall clocks per iteration at DEC_PIPE={DEC_PIPE}")

    terms = pinv_terms(inverse, z)
    notes = [
        "Circulant with shift s puts the one of row r at column (r + s) mod Z,",
        "so P^s applied to a Z-bit vector x is a right rotation by s.",
        "",
        "The code has no 4-cycles. Between any two block rows the shift",
        "difference of an info block column is at least",
        f"{spacing} away from that of every other shared block column. The parity",
        "columns are exempt among themselves to keep the inverse sparse.",
        f"Proximity cycles across block rows: {cross_row}. Block 6-cycles: {six}.",
    ]
    emit(ROOT / "rtl/jh_code_main_pkg.sv", "Product LDPC code tables", "jh_code_main_pkg", notes, shifts, z, kb,
         layer_order, gap, terms, (offsets, groups_full))


def proof_code(rng):
    z, mb, nb, kb = 8, 2, 4, 2
    base = np.array([[1, 1, 1, 1], [1, 1, 0, 1]])
    best = None
    for second, third in itertools.product(range(z), repeat=2):
        shifts = np.where(base == 1, 0, -1)
        shifts[1, 1] = second
        shifts[1, 3] = third
        if close_differences(shifts, z):
            continue
        diff = np.sort((shifts[0, [0, 1, 3]] - shifts[1, [0, 1, 3]]) % z)
        spread = min(np.diff(np.append(diff, diff[0] + z)))
        if best is None or spread > best[0]:
            best = (spread, shifts)
    shifts = best[1]
    count, inverse = inverse_terms(shifts[:, kb:], z)
    log(f"proof code: difference spacing {best[0]}, parity inverse {count} terms")
    layer_order, gap = search_schedule(shifts, int(base.sum(axis=1).max()), rng, moves=200)
    stalls = schedule_stalls(layer_order, mb, len(layer_order[0]), nb, DEC_PIPE)
    log(f"proof schedule minimum gap {gap} clocks, {stalls} stall clocks per iteration")
    notes = [
        "Circulant with shift s puts the one of row r at column (r + s) mod Z,",
        "so P^s applied to a Z-bit vector x is a right rotation by s.",
        "Block column 2 has weight one and block row 1 leaves block column 2",
        "empty, so its last schedule entry is not valid. The code has no 4-cycles.",
        "Parity placement constants are left out because an 8-bit group cannot",
        "hold pairs 20 bits apart. The proof code is written in codeword order.",
    ]
    emit(ROOT / "rtl/jh_code_proof_pkg.sv", "Proof LDPC code tables", "jh_code_proof_pkg", notes, shifts, z, kb,
         layer_order, gap, pinv_terms(inverse, z), None)


def main():
    rng = random.Random(SEED)
    proof_code(rng)
    main_code(rng)
    log("done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
