#!/usr/bin/env python3
"""Intra prediction of the C model against a second implementation."""

import ctypes
import random
import sys

ANGLES = [32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5, -9, -13, -17, -21, -26, -32,
          -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32]
INVERSE = {11 + i: b for i, b in enumerate(
    [-4096, -1638, -910, -630, -482, -390, -315, -256, -315, -390, -482, -630, -910, -1638, -4096])}


def predict(line, n, mode, luma):
    log2n = n.bit_length() - 1

    # Map the visiting order onto p[x][y]
    def raw(x, y):
        if x == -1:
            return line[2 * n - 1 - y]
        return line[2 * n + 1 + x]

    p = {}
    for y in range(-1, 2 * n):
        p[(-1, y)] = raw(-1, y)
    for x in range(0, 2 * n):
        p[(x, -1)] = raw(x, -1)

    threshold = {8: 7, 16: 1, 32: 0}.get(n)
    if luma and mode != 1 and threshold is not None and min(abs(mode - 26), abs(mode - 10)) > threshold:
        order = [(-1, y) for y in range(2 * n - 1, -2, -1)] + [(x, -1) for x in range(0, 2 * n)]
        smoothed = dict(p)
        for i in range(1, len(order) - 1):
            smoothed[order[i]] = (p[order[i - 1]] + 2 * p[order[i]] + p[order[i + 1]] + 2) >> 2
        p = smoothed

    pred = [[0] * n for _ in range(n)]
    if mode == 0:
        for y in range(n):
            for x in range(n):
                pred[y][x] = ((n - 1 - x) * p[(-1, y)] + (x + 1) * p[(n, -1)] + (n - 1 - y) * p[(x, -1)]
                              + (y + 1) * p[(-1, n)] + n) >> (log2n + 1)
        return pred
    if mode == 1:
        dc = (sum(p[(i, -1)] for i in range(n)) + sum(p[(-1, i)] for i in range(n)) + n) >> (log2n + 1)
        return [[dc] * n for _ in range(n)]

    angle = ANGLES[mode - 2]
    vertical = mode >= 18

    def main_ref(i):
        return p[(-1 + i, -1)] if vertical else p[(-1, -1 + i)]

    def side_ref(j):
        return p[(-1, j)] if vertical else p[(j, -1)]

    ref = {}
    for i in range(0, n + 1):
        ref[i] = main_ref(i)
    if angle < 0 and (n * angle) >> 5 < -1:
        for i in range((n * angle) >> 5, 0):
            ref[i] = side_ref(-1 + ((i * INVERSE[mode] + 128) >> 8))
    else:
        for i in range(n + 1, 2 * n + 1):
            ref[i] = main_ref(i)
    for y in range(n):
        for x in range(n):
            along, across = (y, x) if vertical else (x, y)
            idx = ((along + 1) * angle) >> 5
            fact = ((along + 1) * angle) & 31
            a = ref[across + idx + 1]
            b = ref[across + idx + 2] if fact else 0
            pred[y][x] = ((32 - fact) * a + fact * b + 16) >> 5
    return pred


def main():
    if len(sys.argv) != 2:
        print("usage: intra_check.py libgvemodel.so")
        return 2
    lib = ctypes.CDLL(sys.argv[1])
    lib.gve_intra_predict.argtypes = [ctypes.POINTER(ctypes.c_uint8), ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                      ctypes.POINTER(ctypes.c_uint8)]
    random.seed(11)
    failures = 0
    checks = 0
    for n, luma in [(4, 0), (8, 0), (16, 0), (8, 1), (16, 1), (32, 1)]:
        for trial in range(12):
            if trial == 0:
                line = [128] * (4 * n + 1)
            elif trial < 4:
                line = [random.choice([0, 255]) for _ in range(4 * n + 1)]
            else:
                line = [random.randint(0, 255) for _ in range(4 * n + 1)]
            buffer = (ctypes.c_uint8 * (4 * n + 1))(*line)
            for mode in range(35):
                out = (ctypes.c_uint8 * (n * n))()
                lib.gve_intra_predict(buffer, n, mode, luma, out)
                expected = predict(line, n, mode, luma)
                checks += 1
                if any(out[y * n + x] != expected[y][x] for y in range(n) for x in range(n)):
                    failures += 1
                    print(f"  mismatch N={n} luma={luma} mode={mode} trial={trial}")
        print(f"intra N={n} {'luma' if luma else 'chroma'}: {checks} checks so far, {failures} mismatches")
    print(f"{checks - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
