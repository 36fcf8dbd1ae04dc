#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

try:
    import galois
    import numpy as np
except ImportError as error:
    sys.exit(f"check_code: the {error.name} package is not installed")

GF = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
failures = []


def fail(message):
    failures.append(message)
    print("FAIL " + message)


def read_nonempty(path):
    path = Path(path)
    if not path.is_file() or path.stat().st_size == 0:
        sys.exit(f"check_code: {path} is missing or empty")
    return path.read_text().splitlines()


# FIELD TABLES
def check_tables(path):
    rows = {}
    mul = {}
    for number, line in enumerate(read_nonempty(path), 1):
        fields = line.split()
        if fields and fields[0] == "mul" and len(fields) == 66:
            mul[int(fields[1])] = [int(v) for v in fields[2:]]
        elif fields and fields[0] in ("poly", "exp", "log", "inv"):
            rows[fields[0]] = [int(v) for v in fields[1:]]
        else:
            sys.exit(f"check_code: {path}:{number} not understood")
    if set(rows) != {"poly", "exp", "log", "inv"} or sorted(mul) != list(range(64)):
        sys.exit(f"check_code: {path} lacks a table")

    if not GF.irreducible_poly.is_primitive():
        fail("x^6 + x + 1 is not primitive")
    if rows["poly"] != [0x43]:
        fail(f"model polynomial {rows['poly']}")
    alpha = GF(2)
    expected_exp = [int(alpha**i) for i in range(63)]
    if rows["exp"] != expected_exp:
        fail("exp table differs")
    expected_log = [-1] + [int(np.log(GF(a))) for a in range(1, 64)]
    # the log table takes logarithms to the base alpha = 2, which galois must agree is primitive
    if GF.primitive_element != alpha or rows["log"] != expected_log:
        fail("log table differs")
    expected_inv = [0] + [int(GF(a) ** -1) for a in range(1, 64)]
    if rows["inv"] != expected_inv:
        fail("inverse table differs")
    elements = GF(np.arange(64))
    product = elements[:, None] * elements[None, :]
    table = np.array([mul[a] for a in range(64)])
    wrong = int(np.count_nonzero(np.asarray(product) != table))
    if wrong:
        fail(f"{wrong} products differ")
    print(f"tables: exp, log, inverse and 4096 products checked")


# CODES
class Code:
    def __init__(self, nb, z, start):
        self.nb, self.z, self.start = nb, z, start
        self.entries = {}

    def parity_matrix(self):
        h = GF.Zeros((2 * self.z, self.nb * self.z))
        rows = np.arange(self.z)
        for (i, j), (shift, coef) in self.entries.items():
            h[i * self.z + rows, j * self.z + (rows + shift) % self.z] = GF(coef)
        return h


def parse_entry(code, fields, where):
    i, j, nz, shift, coef = (int(v) for v in fields)
    if not (0 <= i < 2 and 0 <= j < code.nb):
        sys.exit(f"check_code: {where}: entry outside the base matrix")
    if nz:
        code.entries[(i, j)] = (shift, coef)


def check_structure(code, name, girth=False):
    nb, z = code.nb, code.z
    p0, p1 = nb - 2, nb - 1
    if not (32 <= z <= 192 and 3 <= nb <= 36):
        fail(f"{name}: Nb {nb} or Z {z} out of range")
        return
    present = {key for key in code.entries}
    staircase = {(0, p0), (1, p0), (1, p1)} <= present and (0, p1) not in present
    full = {(0, p0), (1, p0), (1, p1), (0, p1)} <= present
    if not (staircase or full):
        fail(f"{name}: parity block in neither form")
        return
    for (i, j), (shift, coef) in code.entries.items():
        if not (0 <= shift < z) or not (0 < coef < 64):
            fail(f"{name}: entry ({i}, {j}) has shift {shift} coefficient {coef}")
    for j in range(nb - 2):
        if (0, j) not in present and (1, j) not in present:
            fail(f"{name}: data column {j} empty")
    for i in range(2):
        if sum(1 for (layer, _) in present if layer == i) < 2:
            fail(f"{name}: layer {i} has fewer than two entries")
    groups = -(-z // 16)
    if not all(0 <= s < groups for s in code.start):
        fail(f"{name}: starting group out of range")

    # the 2Z x 2Z parity part must have full rank over GF(64)
    h = code.parity_matrix()
    parity = h[:, p0 * z:]
    rank = np.linalg.matrix_rank(parity)
    if rank != 2 * z:
        fail(f"{name}: parity part has rank {rank} of {2 * z}")

    if girth:
        binary = (np.asarray(h) != 0).astype(np.int64)
        shared = binary @ binary.T
        np.fill_diagonal(shared, 0)
        if shared.max() > 1:
            fail(f"{name}: 4-cycle, two checks share {shared.max()} symbols")
        adjacency = (shared > 0).astype(np.int64)
        if np.trace(adjacency @ adjacency @ adjacency):
            fail(f"{name}: 6-cycle")
        kind = "full" if full else "staircase"
        print(f"{name}: {kind} parity block of rank {rank}, no 4- or 6-cycles")
    return h


def check_default(path):
    lines = read_nonempty(path)
    nb, z, start0, start1 = (int(v) for v in lines[0].split())
    code = Code(nb, z, (start0, start1))
    for number, line in enumerate(lines[1:], 2):
        fields = line.split()
        if len(fields) != 5:
            sys.exit(f"check_code: {path}:{number} not understood")
        parse_entry(code, fields, f"{path}:{number}")
    if len(code.entries) != 64 or nb != 32 or z != 192:
        fail(f"default code: {len(code.entries)} circulants, Nb {nb}, Z {z}")
    check_structure(code, "default code", girth=True)


def check_words(folder, count_path=None):
    files = sorted(Path(folder).glob("*.txt"))
    if not files:
        sys.exit(f"check_code: no word files in {folder}")
    total = 0
    for path in files:
        lines = read_nonempty(path)
        code = None
        words = []
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if fields[0] == "code" and len(fields) == 5 and code is None:
                nb, z, start0, start1 = (int(v) for v in fields[1:])
                code = Code(nb, z, (start0, start1))
            elif fields[0] == "entry" and len(fields) == 6 and code is not None:
                parse_entry(code, fields[1:], f"{path}:{number}")
            elif fields[0] == "word" and code is not None and len(fields) == 1 + code.nb * code.z:
                words.append([int(v) for v in fields[1:]])
            else:
                sys.exit(f"check_code: {path}:{number} not understood")
        if not words:
            sys.exit(f"check_code: {path} holds no word")
        h = check_structure(code, path.name)
        if h is None:
            continue
        syndromes = h @ GF(np.array(words, dtype=np.int64).T)
        bad = int(np.count_nonzero(np.any(np.asarray(syndromes) != 0, axis=0)))
        if bad:
            fail(f"{path.name}: {bad} of {len(words)} words have H c != 0")
        total += len(words)
    print(f"words: H c = 0 checked on {total} words from {len(files)} codes")
    if count_path is not None:
        count = read_nonempty(count_path)
        if len(count) != 1 or not count[0].strip().isdigit():
            sys.exit(f"check_code: {count_path} not understood")
        if int(count[0]) != total:
            fail(f"{count[0].strip()} words written, {total} found")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tables")
    parser.add_argument("--code")
    parser.add_argument("--words", required=True)
    parser.add_argument("--word-count")
    args = parser.parse_args()
    if args.tables:
        check_tables(args.tables)
    if args.code:
        check_default(args.code)
    check_words(args.words, args.word_count)
    if failures:
        sys.exit(f"check_code: {len(failures)} failures")
    print("check_code: all checks passed")


if __name__ == "__main__":
    main()
