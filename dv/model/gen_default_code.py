#!/usr/bin/env python3
import argparse
import random
from math import gcd
from pathlib import Path

import numpy as np

# CONSTRUCTION RULES
#
# The default code has 2 layers, Nb = 32 block columns, Z = 192 and all 64
# circulants nonzero, so every column has weight 2 and the parity block is of
# the full form. Writing delta_j = (s_0j - s_1j) mod Z and rho_j = h_1j / h_0j:
#
# 1. No 4-cycles: the 32 values delta_j are distinct. With weight-2 columns
#    and two layers every Tanner cycle alternates layers, so the girth is 8.
# 2. No weight-4 codewords: a length-8 cycle through block columns a, b, c, d
#    exists when delta_a - delta_b + delta_c - delta_d = 0 mod Z, and its four
#    symbols carry a nonzero codeword exactly when rho_a rho_c = rho_b rho_d.
#    The pairs (delta_j, log rho_j) are therefore drawn as a Sidon set in
#    Z_192 x Z_63: all sums of two of them (a column may repeat) are distinct.
# 3. The full parity block is invertible: with g = rho_p0 / rho_p1,
#    d = (delta_p1 - delta_p0) mod Z and L = Z / gcd(d, Z), g^L != 1.
# 4. Soft-engine turnaround: with G = Z / 16 groups, layer i runs groups
#    start_i, start_i + 1, ... (mod G), and group g of layer i touches the
#    symbols (16 g + s_ij + l) mod Z, l = 0..15, of column j. The first group
#    of layer 1 touches no symbol touched by the last two groups of layer 0,
#    the second group of layer 1 none touched by the last group of layer 0,
#    and the same holds from layer 1 to layer 0 of the next iteration.
#
# Draws use random.Random(SEED): a greedy Sidon search over the allowed delta
# values, restarted until 32 columns fit and rule 3 holds, then s_1j and h_0j
# uniform. Every rule is checked again on the final table before it is written.
#
# With --reduced the script writes the code of the reduced build instead, the
# same 2 x 32 shape at Z = 32, into its own table. Rule 1 then takes every
# delta value, and a backtracking search for rule 2 under that constraint found
# no table in five minutes, so rule 2 is dropped there. Its two groups a layer
# leave no group clear of the previous layer, so rule 4 is dropped as well and
# the soft engine stalls at every layer turnaround.

SEED = 0x42474E31
NB = 32
Z = 192
GROUPS = Z // 16
START = (2, 8)
TURNAROUND = True
SIDON = True
GF_POLY = 0x43

REDUCED_SEED = 0x42474E32
REDUCED_Z = 32
REDUCED_START = (0, 1)

ROOT = Path(__file__).resolve().parents[2]
INC_PATH = ROOT / "dv/model/default_code.inc"
TABLE_PATH = ROOT / "dv/tests/cases/default_code.txt"
REDUCED_TABLE_PATH = ROOT / "dv/tests/cases/reduced_code.txt"

# GF(64)
EXP = [0] * 63
LOG = [0] * 64
value = 1
for power in range(63):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x40:
        value ^= GF_POLY


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[(LOG[a] + LOG[b]) % 63]


def gf_pow(a, e):
    result = 1
    for _ in range(e):
        result = gf_mul(result, a)
    return result


def window(group, shift):
    return {(16 * group + shift + lane) % Z for lane in range(16)}


def turnaround_ok(s0, s1, start):
    last0 = [(start[0] - 1) % GROUPS, (start[0] - 2) % GROUPS]
    last1 = [(start[1] - 1) % GROUPS, (start[1] - 2) % GROUPS]
    first0 = [start[0], (start[0] + 1) % GROUPS]
    first1 = [start[1], (start[1] + 1) % GROUPS]
    for j in range(len(s0)):
        # first group against the last two, second group against the last one
        pairs = [(first1[0], last0[0], 1, 0), (first1[0], last0[1], 1, 0), (first1[1], last0[0], 1, 0),
                 (first0[0], last1[0], 0, 1), (first0[0], last1[1], 0, 1), (first0[1], last1[0], 0, 1)]
        for reader, writer, reader_layer, writer_layer in pairs:
            shifts = (s0[j], s1[j])
            if window(reader, shifts[reader_layer]) & window(writer, shifts[writer_layer]):
                return False
    return True


def allowed_deltas(start):
    return [delta for delta in range(Z) if not TURNAROUND or turnaround_ok([delta], [0], start)]


def sidon_search(rng, deltas):
    if not SIDON:
        chosen = rng.sample(deltas, NB)
        return [(delta, rng.randrange(63)) for delta in chosen]
    candidates = [(delta, log) for delta in deltas for log in range(63)]
    while True:
        rng.shuffle(candidates)
        chosen = []
        used_deltas = set()
        sums = set()
        for delta, log in candidates:
            if delta in used_deltas:
                continue
            new_sums = [((delta + other[0]) % Z, (log + other[1]) % 63) for other in chosen]
            new_sums.append(((2 * delta) % Z, (2 * log) % 63))
            if len(set(new_sums)) != len(new_sums) or any(s in sums for s in new_sums):
                continue
            chosen.append((delta, log))
            used_deltas.add(delta)
            sums.update(new_sums)
            if len(chosen) == NB:
                return chosen


def parity_invertible(s0, s1, h0, h1):
    p0, p1 = NB - 2, NB - 1
    h_a, h_b, h_c, h_e = h0[p0], h0[p1], h1[p0], h1[p1]
    g = gf_mul(gf_mul(h_b, h_c), EXP[(63 - LOG[gf_mul(h_e, h_a)]) % 63])
    d = (s0[p1] - s1[p1] + s1[p0] - s0[p0]) % Z
    length = Z // gcd(d, Z) if d else 1
    return gf_pow(g, length) != 1


def check_all(s0, s1, h0, h1, start):
    # no two columns share a pair of checks (4-cycles), on the lifted graph
    pair_count = np.zeros((Z, Z), dtype=np.int32)
    rows = np.arange(Z)
    for j in range(NB):
        symbols = rows
        check0 = (symbols - s0[j]) % Z
        check1 = (symbols - s1[j]) % Z
        pair_count[check0, check1] += 1
    assert pair_count.max() == 1, "4-cycle"

    # every length-8 cycle has coefficient product != 1
    deltas = [(s0[j] - s1[j]) % Z for j in range(NB)]
    logs = [(LOG[h1[j]] - LOG[h0[j]]) % 63 for j in range(NB)]
    for a in range(NB if SIDON else 0):
        for b in range(NB):
            if b == a:
                continue
            for c in range(NB):
                if c == b:
                    continue
                d_delta = (deltas[a] - deltas[b] + deltas[c]) % Z
                for d in range(NB):
                    if d in (a, c) or deltas[d] != d_delta:
                        continue
                    assert (logs[a] + logs[c] - logs[b] - logs[d]) % 63 != 0, "weight-4 codeword"

    assert parity_invertible(s0, s1, h0, h1), "parity not invertible"
    assert not TURNAROUND or turnaround_ok(s0, s1, start), "turnaround rule"
    assert all(0 <= s < Z for s in s0 + s1) and all(h != 0 for h in h0 + h1)


def table_lines(s0, s1, h0, h1):
    lines = [f"{NB} {Z} {START[0]} {START[1]}"]
    for layer, (shifts, coefs) in enumerate(((s0, h0), (s1, h1))):
        for j in range(NB):
            lines.append(f"{layer} {j} 1 {shifts[j]} {coefs[j]}")
    return lines


def main():
    global SEED, Z, GROUPS, START, TURNAROUND, SIDON
    parser = argparse.ArgumentParser()
    parser.add_argument("--reduced", action="store_true", help="write the Z = 32 code of the reduced build")
    args = parser.parse_args()
    if args.reduced:
        SEED, Z, START, TURNAROUND, SIDON = REDUCED_SEED, REDUCED_Z, REDUCED_START, False, False
        GROUPS = Z // 16

    rng = random.Random(SEED)
    deltas = allowed_deltas(START)
    while True:
        pairs = sidon_search(rng, deltas)
        s1 = [rng.randrange(Z) for _ in range(NB)]
        s0 = [(s1[j] + pairs[j][0]) % Z for j in range(NB)]
        h0 = [rng.randrange(1, 64) for _ in range(NB)]
        h1 = [gf_mul(h0[j], EXP[pairs[j][1]]) for j in range(NB)]
        if parity_invertible(s0, s1, h0, h1):
            break
    check_all(s0, s1, h0, h1, START)

    if args.reduced:
        header = "# Generated by dv/model/gen_default_code.py --reduced. Do not edit; rerun the script instead."
        REDUCED_TABLE_PATH.write_text("\n".join([header] + table_lines(s0, s1, h0, h1)) + "\n")
        print(f"reduced code written, deltas {sorted((s0[j] - s1[j]) % Z for j in range(NB))}")
        return

    rows = []
    for layer, (shifts, coefs) in enumerate(((s0, h0), (s1, h1))):
        cells = ", ".join(f"{{true, {shifts[j]}, {coefs[j]}}}" for j in range(NB))
        rows.append(f"  {{{cells}}}")
    inc = ("// Generated by gen_default_code.py. Do not edit; rerun the script instead.\n"
           f"{{{NB}, {Z}, {{{START[0]}, {START[1]}}},\n {{\n" + ",\n".join(rows) + "\n }}\n")
    INC_PATH.write_text(inc)
    TABLE_PATH.write_text("\n".join(table_lines(s0, s1, h0, h1)) + "\n")
    print(f"default code written, deltas {sorted((s0[j] - s1[j]) % Z for j in range(NB))}")


if __name__ == "__main__":
    main()
