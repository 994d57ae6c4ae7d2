#!/usr/bin/env python3
"""Check the logic BIST constant table and write its package and document.

The constants were picked once with --search 16 and are kept below. Every run
checks them again and exits non-zero if any rule fails.
"""

import argparse
import random
import sys
import textwrap
import time
from pathlib import Path

WIDTH = 32
MASK = (1 << WIDTH) - 1
ORDER = MASK
ORDER_FACTORS = (3, 5, 17, 257, 65537)
CHAINS = 128
CHANNELS = (1, 2, 4, 8)
LENGTH = 128
MIN_SEPARATION = 4096
SEPARATION_CAP = 65536
WINDOW = 8
TARGET = 0.99
CUBES = 10000
CUBE_SEED = 1
SEARCH_CUBE_SEED = 2

# N, K, fraction of cells specified
DEFAULT_CASE = (64, 4, 0.02)
CASES = (DEFAULT_CASE, (64, 4, 0.01), (64, 4, 0.03), (32, 1, 0.02), (128, 8, 0.02))
SEARCH_CASES = (DEFAULT_CASE, (64, 4, 0.03), (32, 1, 0.02), (128, 8, 0.02))

# Chosen by --search 16, which picked seed 3. MISR_POLY has five terms, the fewest a primitive
# polynomial of degree 32 can have, which keeps the MISR's XOR gates few.
RING_POLY = 0x9a9a80fd
MISR_POLY = 0x00400007
INJ_STAGE = {
    1: (30,),
    2: (1, 18),
    4: (0, 8, 16, 24),
    8: (1, 8, 11, 14, 18, 22, 26, 30),
}
PS_TAP = (
    (12, 14, 16), (9, 25, 30), (9, 14, 24), (0, 4, 10), (1, 2, 19), (17, 24, 30), (25, 27, 28), (6, 8, 23),
    (13, 16, 27), (19, 24, 26), (14, 22, 26), (1, 17, 21), (6, 10, 20), (13, 17, 18), (4, 7, 30), (5, 22, 30),
    (4, 9, 26), (1, 18, 27), (2, 7, 26), (2, 21, 24), (2, 15, 17), (0, 4, 19), (16, 18, 26), (8, 20, 23),
    (6, 24, 29), (15, 17, 27), (16, 19, 27), (0, 19, 21), (1, 20, 26), (3, 8, 24), (21, 22, 29), (16, 19, 29),
    (11, 20, 23), (16, 19, 24), (1, 6, 8), (14, 17, 19), (6, 20, 27), (14, 21, 28), (5, 10, 21), (13, 17, 28),
    (8, 22, 26), (18, 22, 26), (2, 9, 26), (0, 12, 30), (2, 14, 27), (2, 12, 27), (7, 10, 19), (1, 15, 26),
    (3, 7, 21), (8, 16, 30), (3, 14, 22), (7, 10, 12), (8, 15, 17), (0, 25, 31), (3, 17, 27), (3, 4, 7),
    (2, 5, 30), (10, 20, 31), (19, 23, 24), (7, 8, 27), (2, 11, 23), (4, 14, 27), (1, 8, 27), (0, 6, 20),
    (9, 15, 30), (2, 5, 24), (6, 11, 24), (5, 18, 19), (3, 6, 20), (4, 11, 15), (11, 15, 29), (16, 23, 25),
    (22, 25, 26), (9, 10, 25), (8, 11, 28), (14, 18, 20), (13, 17, 26), (1, 17, 19), (12, 24, 30), (9, 20, 30),
    (1, 29, 30), (2, 4, 25), (2, 10, 16), (11, 20, 27), (5, 7, 16), (3, 18, 22), (11, 19, 30), (4, 6, 11),
    (15, 17, 22), (7, 9, 17), (12, 25, 26), (8, 9, 25), (10, 11, 12), (12, 16, 23), (6, 14, 31), (8, 9, 29),
    (5, 13, 21), (4, 12, 27), (4, 13, 27), (1, 19, 31), (2, 11, 29), (16, 23, 28), (14, 23, 25), (1, 10, 25),
    (7, 10, 28), (3, 11, 31), (3, 15, 25), (2, 3, 30), (12, 21, 30), (7, 11, 26), (11, 22, 24), (14, 28, 30),
    (10, 17, 22), (2, 24, 31), (1, 9, 10), (0, 21, 23), (13, 14, 18), (12, 21, 22), (10, 13, 20), (9, 12, 18),
    (14, 29, 30), (8, 21, 26), (14, 17, 29), (1, 7, 20), (2, 4, 23), (5, 16, 26), (17, 29, 30), (3, 17, 18),
)

ROOT = Path(__file__).resolve().parent.parent
SV_FILE = Path("rtl/ol_lbist_table.sv")
RST_FILE = Path("doc/lbist_table.rst")


# Polynomials over GF(2) modulo x^32 + poly
def mulmod(a, b, poly):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a >> WIDTH:
            a = (a ^ poly) & MASK
    return product


def x_power(exponent, poly):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = mulmod(result, base, poly)
        base = mulmod(base, base, poly)
        exponent >>= 1
    return result


def is_primitive(poly):
    if not poly & 1 or x_power(ORDER, poly) != 1:
        return False
    return all(x_power(ORDER // q, poly) != 1 for q in ORDER_FACTORS)


def poly_text(poly):
    terms = [f"x^{i}" for i in range(WIDTH - 1, 1, -1) if poly >> i & 1]
    terms += ["x"] * (poly >> 1 & 1) + ["1"] * (poly & 1)
    return " + ".join(["x^32"] + terms)


# Tap vectors under the ring step
def forward(v, poly):
    return (v >> 1) | (((v & poly).bit_count() & 1) << 31)


def backward(v, poly):
    shifted = (v << 1) & MASK
    return shifted | ((v >> 31) ^ ((shifted & poly).bit_count() & 1))


def tap_vector(taps):
    return sum(1 << stage for stage in taps)


def separation(vectors, poly, cap):
    """Smallest d > 0 with v_a M^d = v_b for two chains a and b, or cap."""
    owners = set(vectors)
    if len(owners) < len(vectors):
        return 0
    smallest = cap
    for v in vectors:
        for d in range(1, smallest):
            v = forward(v, poly)
            if v in owners:
                smallest = d
                break
    return smallest


def near_shifts(v, poly):
    shifts = {v}
    ahead = behind = v
    for _ in range(MIN_SEPARATION - 1):
        ahead = forward(ahead, poly)
        behind = backward(behind, poly)
        shifts.update((ahead, behind))
    return shifts


# Ring stages as linear forms, one bit per unknown
def step_forms(state, poly, stages, first):
    feedback = state[31]
    state = [feedback] + [state[i - 1] ^ (feedback if poly >> i & 1 else 0)
                          for i in range(1, WIDTH)]
    for channel, stage in enumerate(stages):
        state[stage] ^= 1 << (first + channel)
    return state


def load_history(poly, stages, length):
    """R_0 .. R_(I+L-2) of an external load, bit t*K+k standing for channel k at edge t."""
    channels = len(stages)
    state = [0] * WIDTH
    history = []
    for edge in range(WIDTH // channels + length - 1):
        history.append(state)
        state = step_forms(state, poly, stages, edge * channels)
    return history


def chain_forms(history, taps, length):
    """Cell i of the chain holds PS(R_(I+L-2-i)), counted back from the last entry."""
    return [state[taps[0]] ^ state[taps[1]] ^ state[taps[2]]
            for state in reversed(history[-length:])]


def cell_forms(poly, stages, taps, chains, length):
    history = load_history(poly, stages, length)
    forms = []
    for c in range(chains):
        forms += chain_forms(history, taps[c], length)
    return forms


def window_forms(poly, stages, taps):
    """Forms of one chain over WINDOW cycles of a full ring, its state being bits 0 to 31."""
    state = [1 << i for i in range(WIDTH)]
    forms = []
    for shift in range(WINDOW):
        forms.append(state[taps[0]] ^ state[taps[1]] ^ state[taps[2]])
        state = step_forms(state, poly, stages, WIDTH + shift * len(stages))
    return forms


def tied_cells(table):
    """Channel counts whose loads have a constant cell or two cells of equal value."""
    failures = []
    for k in CHANNELS:
        forms = cell_forms(table["ring"], table["inj"][k], table["taps"], CHAINS, LENGTH)
        if 0 in forms or len(set(forms)) < len(forms):
            failures.append(k)
    return failures


# Encoding
def encodable(forms, cells, values):
    pivots = {}
    for n, cell in enumerate(cells):
        row = forms[cell] << 1 | (values >> n & 1)
        while row > 1:
            top = row.bit_length()
            pivot = pivots.get(top)
            if pivot is None:
                pivots[top] = row
                break
            row ^= pivot
        if row == 1:
            return False
    return True


def encoding_rate(table, case, cubes, seed):
    chains, channels, fill = case
    forms = cell_forms(table["ring"], table["inj"][channels], table["taps"], chains, LENGTH)
    care = round(fill * chains * LENGTH)
    rng = random.Random(seed)
    passed = 0
    for _ in range(cubes):
        cells = rng.sample(range(chains * LENGTH), care)
        passed += encodable(forms, cells, rng.getrandbits(care))
    return passed / cubes, care


# Search
def spread_stages(rng, poly, channels):
    """Evenly spaced stages, each moved to the nearest free stage without a feedback tap."""
    free = [s for s in range(WIDTH) if s == 0 or not poly >> s & 1]
    gap = WIDTH // channels
    offset = rng.randrange(gap)
    stages = []
    for k in range(channels):
        target = offset + k * gap
        stages.append(min((s for s in free if s not in stages),
                          key=lambda s: (abs(s - target), s)))
    return tuple(stages)


def draw_table(seed):
    rng = random.Random(seed)
    while True:
        poly = rng.getrandbits(WIDTH) | 1
        if 13 <= (poly >> 1).bit_count() <= 19 and is_primitive(poly):
            break
    inj = {k: spread_stages(rng, poly, k) for k in CHANNELS}
    histories = {k: load_history(poly, inj[k], LENGTH) for k in CHANNELS}

    taps = []
    near = set()
    cells = {k: set() for k in CHANNELS}
    recent = {k: set() for k in CHANNELS}
    recent_pairs = {k: set() for k in CHANNELS}
    while len(taps) < CHAINS:
        candidate = tuple(sorted(rng.sample(range(WIDTH), 3)))
        v = tap_vector(candidate)
        if v in near:
            continue

        # Reject a constant cell or one equal to another, in any build
        forms = {k: chain_forms(histories[k], candidate, LENGTH) for k in CHANNELS}
        if any(0 in forms[k] or len(set(forms[k])) < LENGTH or cells[k].intersection(forms[k])
               for k in CHANNELS):
            continue

        # Three cells within a few shifts of each other caused most misses, so we
        # also reject any such dependent triple after the ring has filled
        window = {k: window_forms(poly, inj[k], candidate) for k in CHANNELS}
        pairs = {k: {a ^ b for i, a in enumerate(window[k]) for b in window[k][i + 1:]}
                 for k in CHANNELS}
        if any(recent_pairs[k].intersection(window[k]) or recent[k].intersection(pairs[k])
               or pairs[k].intersection(window[k]) for k in CHANNELS):
            continue

        taps.append(candidate)
        near |= near_shifts(v, poly)
        for k in CHANNELS:
            cells[k].update(forms[k])
            recent_pairs[k] |= pairs[k] | {a ^ b for a in window[k] for b in recent[k]}
            recent[k].update(window[k])
    return {"ring": poly, "misr": MISR_POLY, "inj": inj, "taps": tuple(taps)}


def search(candidates, cubes):
    best = None
    for seed in range(1, candidates + 1):
        start = time.time()
        table = draw_table(seed)
        misses = [round((1 - encoding_rate(table, case, cubes, SEARCH_CUBE_SEED)[0]) * cubes)
                  for case in SEARCH_CASES]
        print(f"seed {seed}: ring {table['ring']:#010x}, misses {misses}, "
              f"{time.time() - start:.0f} s", flush=True)
        if best is None or (sum(misses), misses) < best[0]:
            best = ((sum(misses), misses), seed, table)

    _, seed, table = best
    print(f"\nseed {seed}\n\nRING_POLY = {table['ring']:#010x}")
    print(f"MISR_POLY = {table['misr']:#010x}\nINJ_STAGE = {{")
    for k in CHANNELS:
        print(f"    {k}: {table['inj'][k]},")
    print("}\nPS_TAP = (")
    for c in range(0, CHAINS, 8):
        print("    " + " ".join(f"({a}, {b}, {d})," for a, b, d in table["taps"][c:c + 8]))
    print(")")


# Checks
def check(table, cubes):
    errors = []
    figures = {}

    for key, name in (("ring", "RING_POLY"), ("misr", "MISR_POLY")):
        poly = table[key]
        primitive = 0 <= poly <= MASK and is_primitive(poly)
        print(f"{name} {poly:#010x}: {'primitive' if primitive else 'NOT primitive'}")
        if not primitive:
            errors.append(f"{name} is not primitive")

    for k in CHANNELS:
        stages = tuple(table["inj"].get(k, ()))
        if len(stages) != k or len(set(stages)) != k or not all(0 <= s < WIDTH for s in stages):
            errors.append(f"injection stages for K = {k} are not {k} distinct stages")
        if any(s and table["ring"] >> s & 1 for s in stages):
            errors.append(f"an injection stage for K = {k} has a feedback tap")
        print(f"injection K = {k}: stages {', '.join(map(str, stages))}")

    taps = table["taps"]
    if len(taps) != CHAINS or not all(len(set(t)) == 3 and all(0 <= s < WIDTH for s in t)
                                      for t in taps):
        errors.append(f"phase shifter needs {CHAINS} triples of distinct stages")
        return errors, figures

    figures["separation"] = separation([tap_vector(t) for t in taps], table["ring"],
                                       SEPARATION_CAP)
    if figures["separation"] == SEPARATION_CAP:
        print(f"separation: no shift below {SEPARATION_CAP} cycles")
    else:
        print(f"separation: {figures['separation']} cycles")
    if figures["separation"] < MIN_SEPARATION:
        errors.append(f"separation is below {MIN_SEPARATION} cycles")

    tied = tied_cells(table)
    print("cells: none constant or equal to another, for every K" if not tied
          else f"cells: constant or equal cells for K = {tied}")
    if tied:
        errors.append("a cell is constant or equal to another")

    print(f"encoding, {cubes} cubes, seed {CUBE_SEED}:")
    print("    N    K  fill  care  encodable")
    for case in CASES:
        start = time.time()
        rate, care = encoding_rate(table, case, cubes, CUBE_SEED)
        figures[case] = (rate, care)
        chains, channels, fill = case
        print(f"  {chains:3}  {channels:3}  {fill:4.0%}  {care:4}  {rate:8.2%}"
              f"  ({time.time() - start:.1f} s)")
    if figures[DEFAULT_CASE][0] < TARGET:
        errors.append(f"encoding at the defaults is below {TARGET:.0%}")
    return errors, figures


# Outputs
def sv_rows(rows):
    """Concatenation members with a trailing comment each, commas before the comments."""
    last = len(rows) - 1
    return "\n".join(f"    {{{', '.join(values)}}}{',' if n < last else ''}  // {note}"
                     for n, (values, note) in enumerate(rows))


def sv_text(table):
    inj_rows = []
    for k in reversed(CHANNELS):
        stages = list(table["inj"][k]) + [0] * (max(CHANNELS) - k)
        inj_rows.append(([f"5'd{s}" for s in reversed(stages)], f"K = {k}"))
    tap_rows = [([f"5'd{s}" for s in reversed(table["taps"][c])], f"chain {c}")
                for c in reversed(range(CHAINS))]

    def hex32(value):
        return f"32'h{value >> 16:04x}_{value & 0xffff:04x}"

    return f"""\
// Generated by rtl/ol_lbist_table.py, do not edit by hand

package ol_lbist_table;

  // Nothing reads the constants when the package is linted on its own.
  // verilator lint_off UNUSEDPARAM

  // Feedback polynomials, bit i is the coefficient of x^i below x^32
  localparam logic [31:0] RING_POLY = {hex32(table['ring'])};
  localparam logic [31:0] MISR_POLY = {hex32(table['misr'])};

  // Both tables below list the highest index first, as packed concatenations do.

  // Injection stage of channel k, indexed [log2(K)][k], unused entries zero
  localparam logic [3:0][7:0][4:0] INJ_STAGE = {{
{sv_rows(inj_rows)}
  }};

  // Phase shifter taps, indexed [chain][tap]
  localparam logic [127:0][2:0][4:0] PS_TAP = {{
{sv_rows(tap_rows)}
  }};

  // verilator lint_on UNUSEDPARAM

endpackage
"""


def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(str(cell).ljust(w) for cell, w in zip(row, widths)).rstrip()
              for row in rows]
    return "\n".join(lines + [rule])


def rst_text(table, figures, cubes):
    polys = rst_table(
        ["Constant", "Value", "Polynomial"],
        [[f"``{name}``", f"``32'h{table[key]:08x}``", poly_text(table[key])]
         for name, key in (("RING_POLY", "ring"), ("MISR_POLY", "misr"))])
    stages = rst_table(
        ["K", "Stages of channels 0 to K-1"],
        [[k, ", ".join(map(str, table["inj"][k]))] for k in CHANNELS])
    groups = CHAINS // 32
    taps = rst_table(
        ["Chain", "Tap 0", "Tap 1", "Tap 2"] * groups,
        [[cell for g in range(groups) for cell in (row + 32 * g, *table["taps"][row + 32 * g])]
         for row in range(32)])

    chains, channels, fill = DEFAULT_CASE
    rate, care = figures[DEFAULT_CASE]
    if figures["separation"] == SEPARATION_CAP:
        apart = f"{SEPARATION_CAP:,} cycles, which is as far as the script looks"
    else:
        apart = f"{figures['separation']:,} cycles"

    parts = [
        "The constants of the logic BIST controller are listed below. They are generated by "
        "``rtl/ol_lbist_table.py``, which writes the same values to the package "
        "``ol_lbist_table`` in ``rtl/ol_lbist_table.sv``, so neither file is edited by hand. "
        "The script checks every rule of the table again on each run and stops with an error "
        "if one fails.",
        "Both polynomials are primitive. Bit i of a value is the coefficient of x^i, and the "
        "x^32 term is implied.",
        polys,
        "A build with K scan channels XORs channel k into the k-th stage of its row (counting "
        "from 0) after the ring step. The stages avoid the feedback taps of the ring, so no "
        "stage sums more than two terms.",
        stages,
        "Chain c of the phase shifter takes the XOR of its three ring stages. A build with N "
        "chains uses chains 0 to N-1, so the 32-chain build uses only the first group of "
        "columns and the 64-chain build the first two.",
        taps,
        f"With the ring running free, no bit sequence of a chain is a shift of the sequence of "
        f"another chain by fewer than {apart}. In the default build ({chains} chains, "
        f"{channels} channels and {LENGTH} cells per chain) we found {rate:.2%} of {cubes:,} "
        f"random cubes encodable, each with {fill:.0%} of the cells specified ({care} care "
        f"bits). The cubes were drawn with seed {CUBE_SEED}.",
    ]
    return "\n\n".join(part if part.startswith("=") else textwrap.fill(part, 96)
                        for part in parts) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cubes", type=int, default=CUBES,
                        help=f"random cubes per encoding figure (default {CUBES})")
    parser.add_argument("--search", type=int, metavar="TABLES",
                        help="draw this many candidate tables and print the best, writing nothing")
    args = parser.parse_args()

    if args.search:
        search(args.search, args.cubes)
        return 0

    start = time.time()
    table = {"ring": RING_POLY, "misr": MISR_POLY, "inj": INJ_STAGE, "taps": PS_TAP}
    errors, figures = check(table, args.cubes)
    if errors:
        for error in errors:
            print(f"error: {error}", file=sys.stderr)
        return 1

    (ROOT / SV_FILE).write_text(sv_text(table))
    (ROOT / RST_FILE).write_text(rst_text(table, figures, args.cubes))
    print(f"wrote {SV_FILE} and {RST_FILE} in {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
