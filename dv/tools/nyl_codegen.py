#!/usr/bin/env python3
# ==============================================================================
# nyl_codegen.py
# Code design tool for the Nylon-LDPC test codes
# ==============================================================================
import argparse
import itertools
import random
import sys
from collections import Counter
from functools import lru_cache
from pathlib import Path

import numpy as np

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
TOOL = "dv/tools/nyl_codegen.py"
RULE = "# " + "=" * 78

# ------------------------------------------------------------------------------
# Code specifications
# ------------------------------------------------------------------------------
# edges: nonzero circulants in all. stride: step of the parity chain through the
# layers. spread: keep shared columns apart (False stacks them for hazards).
CODES = {
    "default":      dict(z=256, rows=16, info=128, edges=544, stride=3, spread=True,  seed=16144, steps=400),
    "low_rate":     dict(z=256, rows=20, info=128, edges=553, stride=3, spread=True,  seed=20148, steps=400),
    "small":        dict(z=32,  rows=4,  info=8,   edges=33,  stride=1, spread=True,  seed=412,   steps=3000),
    "hazard":       dict(z=256, rows=8,  info=32,  edges=113, stride=1, spread=False, seed=840,   steps=0),
    "small_hazard": dict(z=32,  rows=4,  info=8,   edges=33,  stride=1, spread=False, seed=412,   steps=0),
}

PIPE_TO_POP = 6         # last read of a layer to its first pop
POP_TO_COMMIT = 5       # pop to memory write
READS_IN_FLIGHT = 80    # issued and not yet popped
SIM_ITERATIONS = 8

# ------------------------------------------------------------------------------
# Circulant algebra over GF(2)[x] / (x^Z - 1), where x^k stands for P_k
# ------------------------------------------------------------------------------
@lru_cache(maxsize=None)
def lag_index(z, sign):
    return (np.arange(z)[:, None] + sign * np.arange(z)[None, :]) % z


def multiply(a, vectors):
    """Ring products a * v for each row v of vectors."""
    circulant = a[lag_index(len(a), -1)].astype(np.int64)     # [t, k] = a[t - k]
    return ((vectors.astype(np.int64) @ circulant.T) % 2).astype(np.uint8)


def unit_inverse(unit):
    # With Z a power of two every unit u satisfies u^Z = 1, so u^-1 = u^(Z-1).
    z = len(unit)
    result = np.zeros(z, np.uint8)
    result[0] = 1
    power = unit
    for _ in range(z.bit_length() - 1):
        result = multiply(power, result[None])[0]
        power = multiply(power, power[None])[0]
    return result


def invert(matrix):
    """Gauss-Jordan inverse of a block-circulant matrix, or None."""
    rows, _, z = matrix.shape
    work = np.concatenate([matrix, identity(rows, z)], axis=1)
    for j in range(rows):
        pivots = [i for i in range(j, rows) if work[i, j].sum() % 2]
        if not pivots:
            return None
        work[[j, pivots[0]]] = work[[pivots[0], j]]
        work[j] = multiply(unit_inverse(work[j, j]), work[j])
        for i in range(rows):
            if i != j and work[i, j].any():
                work[i] ^= multiply(work[i, j].copy(), work[j])
    return work[:, rows:]


def identity(rows, z):
    result = np.zeros((rows, rows, z), np.uint8)
    result[np.arange(rows), np.arange(rows), 0] = 1
    return result


def product(left, right):
    result = np.zeros_like(right)
    for i, k in itertools.product(range(len(left)), repeat=2):
        if left[i, k].any():
            result[i] ^= multiply(left[i, k], right[k])
    return result

# ------------------------------------------------------------------------------
# Code construction
# ------------------------------------------------------------------------------
def adjacent(a, b, rows):
    return (a - b) % rows in (1, rows - 1)


def parity_columns(spec):
    """Dual-diagonal parity part with one weight-3 column, as row -> shift maps."""
    rows, stride = spec["rows"], spec["stride"]
    chain = [(stride * i) % rows for i in range(rows)]
    columns = [{chain[0]: 1, chain[rows // 2]: 0, chain[-1]: 1}]
    columns += [{chain[i - 1]: 0, chain[i]: 0} for i in range(1, rows)]
    return columns


@lru_cache(maxsize=None)
def row_sets(rows, weight):
    """Row sets of one weight with the fewest cyclically adjacent layers."""
    sets = list(itertools.combinations(range(rows), weight))
    count = [sum(adjacent(a, b, rows) for a, b in itertools.combinations(s, 2)) for s in sets]
    fewest = min(count)
    return [s for s, n in zip(sets, count) if n == fewest]


def information_rows(spec, parity, rng):
    """Row set of every information column."""
    rows, info = spec["rows"], spec["info"]
    total = spec["edges"] - sum(map(len, parity))
    weights = [total // info + (c < total % info) for c in range(info)]
    if not spec["spread"]:
        return [[(c + t) % rows for t in range(w)] for c, w in enumerate(weights)]
    load = Counter(r for column in parity for r in column)
    pairs = Counter()
    result = []
    for weight in weights:
        best = min(row_sets(rows, weight), key=lambda s: (sum(load[r] for r in s),
                                                          sum(pairs[p] for p in itertools.combinations(s, 2)),
                                                          rng.random()))
        load.update(best)
        pairs.update(itertools.combinations(best, 2))
        result.append(list(best))
    return result


def place(shifts, used, z):
    """Record a column's differences, refusing any that close a 4-cycle."""
    items = sorted(shifts.items())
    differences = [((a, b), (sa - sb) % z) for (a, sa), (b, sb) in itertools.combinations(items, 2)]
    if any(d in used[p] for p, d in differences):
        return False
    for p, d in differences:
        used[p].add(d)
    return True


def build(spec, rng):
    """Layers as lists of (column, shift), in design row order."""
    z = spec["z"]
    used = {p: set() for p in itertools.combinations(range(spec["rows"]), 2)}
    parity = parity_columns(spec)
    for column in parity:
        assert place(column, used, z)
    columns = []
    for rows in information_rows(spec, parity, rng):
        for _ in range(10000):
            shifts = {r: rng.randrange(z) for r in rows}
            if place(shifts, used, z):
                columns.append(shifts)
                break
        else:
            raise RuntimeError("no 4-cycle-free shift found")
    layers = [[] for _ in range(spec["rows"])]
    for index, column in enumerate(columns + parity):
        for r, s in column.items():
            layers[r].append((index, s))
    return layers

# ------------------------------------------------------------------------------
# Pipeline timing model
# ------------------------------------------------------------------------------
def simulate(layers, iterations=SIM_ITERATIONS):
    """First issue of every layer instance and last pop of every instance."""
    latest = {}
    pop_start, last_pop, first_issue = [], [], []
    cycle = -1
    for instance in range(iterations * len(layers)):
        layer = layers[instance % len(layers)]
        for position, (column, _) in enumerate(layer):
            issue = cycle + 1
            if position == 0 and instance >= 2:
                issue = max(issue, last_pop[instance - 2] + 1)
            if column in latest:
                owner, slot = latest[column]
                issue = max(issue, pop_start[owner] + slot + POP_TO_COMMIT + 1)
            while True:
                waiting = position + sum(max(0, min(last_pop[g] - issue + 1, len(layers[g % len(layers)])))
                                         for g in range(max(0, instance - 2), instance))
                if waiting < READS_IN_FLIGHT:
                    break
                issue += 1
            if position == 0:
                first_issue.append(issue)
            latest[column] = (instance, position)
            cycle = issue
        start = cycle + PIPE_TO_POP
        if instance:
            start = max(start, last_pop[-1] + 1)
        pop_start.append(start)
        last_pop.append(start + len(layer) - 1)
    return first_issue, last_pop


def timing(layers):
    """Iteration lengths and slot use of one layer order."""
    rows = len(layers)
    edges = sum(map(len, layers))
    first_issue, last_pop = simulate(layers)
    starts = first_issue[::rows]
    lengths = [b - a for a, b in zip(starts, starts[1:])]
    steady = lengths[1:]
    cycles = last_pop[3 * rows - 1] + POP_TO_COMMIT - starts[0] + 1
    # A layer starts only after the last pop of the layer two back, so every
    # other layer forms a chain that costs at least 2d + 5 cycles a layer.
    spans = [2 * len(layer) + PIPE_TO_POP - 1 for layer in layers]
    floor = max(sum(spans[0::2]), sum(spans[1::2])) if rows % 2 == 0 else (sum(spans) + 1) // 2
    return dict(first=lengths[0], steady=steady[-1], constant=len(set(steady)) == 1,
                stalls=steady[-1] - edges, cycles3=cycles, use3=3 * edges / cycles,
                use=edges / steady[-1], floor=floor)


def shared(layers):
    columns = [{c for c, _ in layer} for layer in layers]
    return [len(columns[l] & columns[(l + 1) % len(layers)]) for l in range(len(layers))]


def cost(layers):
    result = timing(layers)
    return (not result["constant"], result["steady"], sum(shared(layers)), result["cycles3"])


def sort_edges(layers, spread):
    """Order each layer by the neighbouring layers that share its columns."""
    rows = len(layers)
    columns = [{c for c, _ in layer} for layer in layers]

    def rank(l, c):
        def near(step):
            return c in columns[(l + step) % rows]
        if spread:
            # Columns that the next layers read go first, so their writes commit
            # early, and columns that the last layers wrote go last.
            return 4 * (near(-1) - near(1)) + near(-2) - near(2)
        return 4 * near(1) - 5 * near(-1)

    return [sorted(layer, key=lambda edge: (rank(l, edge[0]), edge[0])) for l, layer in enumerate(layers)]


def search(layers, steps, rng):
    """Local search over layer swaps and edge swaps, keeping the best model cost."""
    best = cost(layers)
    for _ in range(steps):
        trial = [list(layer) for layer in layers]
        if rng.random() < 0.2:
            a, b = rng.sample(range(len(trial)), 2)
            trial[a], trial[b] = trial[b], trial[a]
        else:
            layer = trial[rng.randrange(len(trial))]
            a, b = rng.sample(range(len(layer)), 2)
            layer[a], layer[b] = layer[b], layer[a]
        trial_cost = cost(trial)
        if trial_cost <= best:
            layers, best = trial, trial_cost
    return layers

# ------------------------------------------------------------------------------
# Code checks
# ------------------------------------------------------------------------------
def four_cycles(layers, z):
    """Row pairs whose common columns repeat a shift difference."""
    shifts = [dict(layer) for layer in layers]
    found = []
    for a, b in itertools.combinations(range(len(layers)), 2):
        common = shifts[a].keys() & shifts[b].keys()
        differences = [(shifts[a][c] - shifts[b][c]) % z for c in common]
        if len(set(differences)) != len(differences):
            found.append((a, b))
    return found


def six_cycles(layers, z):
    """Lifted 6-cycles, counted from closed row triples of the base graph."""
    shifts = [dict(layer) for layer in layers]

    def histogram(a, b):
        counts = np.zeros(z, np.int64)
        for c in shifts[a].keys() & shifts[b].keys():
            counts[(shifts[a][c] - shifts[b][c]) % z] += 1
        return counts

    # Without 4-cycles the only false closure is one column through all three rows.
    total = 0
    for a, b, c in itertools.combinations(range(len(layers)), 3):
        two = histogram(b, c)[lag_index(z, -1)] @ histogram(a, b)
        total += int(two @ histogram(c, a)[(-np.arange(z)) % z])
        total -= len(shifts[a].keys() & shifts[b].keys() & shifts[c].keys())
    return total * z


def parity_matrix(layers, z, info):
    rows = len(layers)
    matrix = np.zeros((rows, rows, z), np.uint8)
    for r, layer in enumerate(layers):
        for c, s in layer:
            if c >= info:
                matrix[r, c - info, s] = 1
    return matrix


def encode(layers, inverse, message):
    """Parity p_i = XOR_j XOR_k a_ij[k] (P_k s_j) with s = B m."""
    rows, _, z = inverse.shape
    sums = np.zeros((rows, z), np.uint8)
    for r, layer in enumerate(layers):
        for c, s in layer:
            if c < len(message):
                sums[r] ^= np.roll(message[c], -s)
    rotations = sums[:, lag_index(z, 1)]                     # [j, k, t] = s_j[t + k]
    parity = inverse.reshape(rows, -1).astype(np.int64) @ rotations.reshape(-1, z).astype(np.int64)
    return np.concatenate([message, (parity % 2).astype(np.uint8)])


def syndrome_weight(layers, word):
    checks = np.zeros((len(layers), word.shape[1]), np.uint8)
    for r, layer in enumerate(layers):
        for c, s in layer:
            checks[r] ^= np.roll(word[c], -s)
    return int(checks.sum())


def connected(layers, z, cols):
    """Lifted Tanner graph connectivity from the shift voltages of base cycles."""
    potential = {("row", 0): 0}
    frontier = [("row", 0)]
    voltages = [z]
    edges = [(r, c, s) for r, layer in enumerate(layers) for c, s in layer]
    while frontier:
        node = frontier.pop()
        for r, c, s in edges:
            ends = (("row", r), ("col", c))
            if node not in ends:
                continue
            other = ends[1] if node == ends[0] else ends[0]
            value = potential[node] + (s if node == ends[0] else -s)
            if other not in potential:
                potential[other] = value
                frontier.append(other)
            else:
                voltages.append(abs(value - potential[other]))
    return len(potential) == len(layers) + cols and np.gcd.reduce(voltages) == 1

# ------------------------------------------------------------------------------
# Files
# ------------------------------------------------------------------------------
def banner(name):
    return [RULE, f"# {name}", f"# Generated by {TOOL}. Do not edit by hand.", RULE]


def write_code(path, layers, spec, length):
    lines = banner(path.name) + [
        f"z {spec['z']}",
        f"rows {len(layers)}",
        f"cols {spec['info'] + spec['rows']}",
        f"iteration_length {length}",
        "degrees " + " ".join(str(len(layer)) for layer in layers)]
    lines += [f"edge {c} {s}" for layer in layers for c, s in layer]
    path.write_text("\n".join(lines) + "\n")


def write_inverse(path, inverse):
    rows, _, z = inverse.shape
    lines = banner(path.name)
    for i, j in itertools.product(range(rows), repeat=2):
        value = int("".join(str(bit) for bit in inverse[i, j][::-1]), 2)
        lines.append(f"{value:0{z // 4}x}")
    path.write_text("\n".join(lines) + "\n")


def write_report(path, name, layers, spec, result, sixes):
    info, z = spec["info"], spec["z"]
    weights = Counter(c for layer in layers for c, _ in layer)
    histogram = Counter(weights.values())
    degrees = [len(layer) for layer in layers]
    pairs = shared(layers)
    rows = [
        ("code", name),
        ("circulant size Z", z),
        ("block rows x columns", f"{len(layers)} x {info + len(layers)} ({info} information)"),
        ("nonzero circulants", sum(degrees)),
        ("row degrees", f"{min(degrees)} to {max(degrees)}"),
        ("column weights", ", ".join(f"{w}: {n} columns" for w, n in sorted(histogram.items()))),
        ("girth", "no 4-cycles, girth " + ("6" if sixes else "8 or more")
         + f" ({sixes} six-cycles in the lifted graph)"),
        ("parity part A", "invertible, A * A^-1 = I checked, random codewords have zero syndrome"),
        ("iteration 1", f"{result['first']} cycles from first issue"),
        ("steady-state iteration", f"{result['steady']} cycles (two-layer limit floor {result['floor']})"),
        ("stall cycles per iteration", result["stalls"]),
        ("slot use, steady state", f"{100 * result['use']:.1f} %"),
        ("slot use at 3 iterations", f"{100 * result['use3']:.1f} % ({3 * sum(degrees)} circulants "
                                     f"in {result['cycles3']} cycles, first issue to last commit)"),
        ("shared columns, layer l and l+1", f"{sum(pairs)} in all, per layer: " + " ".join(map(str, pairs))),
    ]
    width = max(len(label) for label, _ in rows) + 2
    lines = banner(path.name) + [f"{label:<{width}}{value}" for label, value in rows]
    path.write_text("\n".join(lines) + "\n")

# ------------------------------------------------------------------------------
# Loading and self-check
# ------------------------------------------------------------------------------
def data_lines(path):
    lines = path.read_text().splitlines()
    if not lines or lines[0] != RULE or not any(TOOL in line for line in lines[:4]):
        raise ValueError(f"{path.name}: generated banner missing")
    comments = sum(1 for _ in itertools.takewhile(lambda line: line.startswith("#"), lines))
    if any(line.startswith("#") or not line.strip() for line in lines[comments:]):
        raise ValueError(f"{path.name}: comment or blank line after the banner")
    return lines[comments:]


def load_code(path):
    lines = data_lines(path)
    header = {}
    for key in ("z", "rows", "cols", "iteration_length"):
        word, value = lines.pop(0).split()
        if word != key:
            raise ValueError(f"{path.name}: expected {key}, found {word}")
        header[key] = int(value)
    words = lines.pop(0).split()
    degrees = [int(d) for d in words[1:]]
    if words[0] != "degrees" or len(degrees) != header["rows"] or len(lines) != sum(degrees):
        raise ValueError(f"{path.name}: degree line does not match the edges")
    edges = []
    for line in lines:
        word, column, shift = line.split()
        edges.append((int(column), int(shift)))
        if word != "edge" or not (0 <= edges[-1][0] < header["cols"] and 0 <= edges[-1][1] < header["z"]):
            raise ValueError(f"{path.name}: bad edge line '{line}'")
    starts = np.cumsum([0] + degrees)
    layers = [edges[a:b] for a, b in zip(starts, starts[1:])]
    return header, layers


def load_inverse(path, rows, z):
    lines = data_lines(path)
    if len(lines) != rows * rows or any(len(line) != z // 4 for line in lines):
        raise ValueError(f"{path.name}: expected {rows * rows} lines of {z // 4} hex digits")
    bits = [[(int(line, 16) >> k) & 1 for k in range(z)] for line in lines]
    return np.array(bits, np.uint8).reshape(rows, rows, z)


def check(name, spec, directory, rng):
    """Reload one code's files and return the list of failures."""
    failures = []
    header, layers = load_code(directory / f"{name}.code")
    z, rows, cols = header["z"], header["rows"], header["cols"]
    info = cols - rows
    weights = Counter(c for layer in layers for c, _ in layer)
    if (z, rows, cols) != (spec["z"], spec["rows"], spec["info"] + spec["rows"]):
        failures.append("header does not match the code specification")
    if not (4 <= rows <= 20 and cols <= 152 and all(4 <= len(layer) <= 40 for layer in layers)
            and sum(map(len, layers)) <= 800):
        failures.append("code outside the table limits")
    if any(len({c for c, _ in layer}) != len(layer) for layer in layers):
        failures.append("two circulants at one position")
    if any(weights[c] < (3 if c < info else 2) for c in range(cols)):
        failures.append("column weight below 3 (information) or 2 (parity)")
    if four_cycles(layers, z):
        failures.append(f"4-cycles between rows {four_cycles(layers, z)}")
    result = timing(layers)
    if not result["constant"] or result["steady"] != header["iteration_length"]:
        failures.append("iteration_length does not match the timing model")
    inverse = load_inverse(directory / f"{name}.ainv", rows, z)
    if not np.array_equal(product(parity_matrix(layers, z, info), inverse), identity(rows, z)):
        failures.append("A * A^-1 is not the identity")
    for _ in range(2):
        message = rng.integers(0, 2, (info, z), dtype=np.uint8)
        if syndrome_weight(layers, encode(layers, inverse, message)):
            failures.append("encoded message has a nonzero syndrome")
    if f"{header['iteration_length']} cycles" not in "\n".join(data_lines(directory / f"{name}.txt")):
        failures.append("report does not give the iteration length")
    return failures

# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def generate(name, spec, directory):
    rng = random.Random(spec["seed"])
    z, info = spec["z"], spec["info"]
    layers = sort_edges(build(spec, rng), spec["spread"])
    layers = search(layers, spec["steps"], rng)
    assert not four_cycles(layers, z)
    assert connected(layers, z, info + spec["rows"])
    matrix = parity_matrix(layers, z, info)
    inverse = invert(matrix)
    assert inverse is not None, f"{name}: A is singular"
    assert np.array_equal(product(matrix, inverse), identity(len(layers), z))
    result = timing(layers)
    assert result["constant"], f"{name}: iteration length does not settle"
    write_code(directory / f"{name}.code", layers, spec, result["steady"])
    write_inverse(directory / f"{name}.ainv", inverse)
    write_report(directory / f"{name}.txt", name, layers, spec, result, six_cycles(layers, z))
    failures = check(name, spec, directory, np.random.default_rng(spec["seed"]))
    assert not failures, f"{name}: {failures}"
    print(f"{name:<13} E {sum(map(len, layers)):4}  iteration 1 {result['first']:4}  "
          f"steady {result['steady']:4}  slot use {100 * result['use']:.1f} % "
          f"(3 iterations {100 * result['use3']:.1f} %)  shared {sum(shared(layers))}")


def main():
    parser = argparse.ArgumentParser(description="Build or check the Nylon-LDPC code tables.")
    parser.add_argument("--check", action="store_true", help="verify the written files")
    parser.add_argument("--out", type=Path, default=CASES, help="folder of the code files")
    parser.add_argument("--code", action="append", choices=sorted(CODES), help="one code only")
    args = parser.parse_args()
    names = args.code or list(CODES)
    if not args.check:
        args.out.mkdir(parents=True, exist_ok=True)
        for name in names:
            generate(name, CODES[name], args.out)
        return 0
    failed = False
    rng = np.random.default_rng(1)
    for name in names:
        spec = CODES[name]
        try:
            failures = check(name, spec, args.out, rng)
        except (OSError, ValueError, IndexError) as error:
            failures = [str(error)]
        for failure in failures:
            print(f"{name}: {failure}")
        print(f"{name}: {'FAIL' if failures else 'ok'}")
        failed |= bool(failures)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
