#!/usr/bin/env python3
"""Integer transform against the SciPy DCT."""

import argparse
import ctypes
import math
import sys

try:
    import numpy as np
    from scipy.fft import dctn, idctn
except ImportError as error:
    print(f"xfm_scipy_check: FAIL, cannot import numpy and scipy ({error})")
    sys.exit(1)

SEED = 20261220
RANDOM_BLOCKS = 1500


def matrix(n):
    # Round the scaled DCT-II basis
    t = np.zeros((n, n), dtype=np.int64)
    for k in range(n):
        ck = math.sqrt(1.0 / n) if k == 0 else math.sqrt(2.0 / n)
        for i in range(n):
            value = 64.0 * math.sqrt(n) * ck * math.cos(math.pi * (2 * i + 1) * k / (2.0 * n))
            t[k, i] = math.floor(value + 0.5)
    return t


def clip16(a):
    return np.clip(a, -32768, 32767)


def forward(x, t):
    n = x.shape[0]
    log2n = n.bit_length() - 1
    keep = min(n, 16)
    s1 = log2n - 1
    s2 = log2n + 6
    # Rows first, then columns
    y = clip16((x @ t[:keep, :].T + (1 << (s1 - 1))) >> s1)
    c = clip16((t[:keep, :] @ y + (1 << (s2 - 1))) >> s2)
    full = np.zeros((n, n), dtype=np.int64)
    full[:keep, :keep] = c[:, :keep]
    return full


def inverse(d, t):
    n = d.shape[0]
    keep = min(n, 16)
    # Columns first, then rows
    z = clip16((t[:keep, :].T @ d[:keep, :keep] + 64) >> 7)
    return clip16((z @ t[:keep, :] + 2048) >> 12)


def blocks(n, rng):
    yield "flat +255", np.full((n, n), 255, dtype=np.int64)
    yield "flat -255", np.full((n, n), -255, dtype=np.int64)
    yield "zero", np.zeros((n, n), dtype=np.int64)
    ramp = np.add.outer(np.arange(n), np.arange(n))
    yield "ramp", (ramp * 510 // (2 * n - 2) - 255).astype(np.int64)
    yield "horizontal ramp", np.tile((np.arange(n) * 510 // (n - 1) - 255), (n, 1)).astype(np.int64)
    yield "checker", np.where(np.add.outer(np.arange(n), np.arange(n)) % 2 == 0, 255, -255).astype(np.int64)
    for index in range(RANDOM_BLOCKS):
        yield f"random {index}", rng.integers(-255, 256, size=(n, n), dtype=np.int64)
    for index in range(RANDOM_BLOCKS // 3):
        yield f"random extreme {index}", rng.choice(np.array([-255, 255], dtype=np.int64), size=(n, n))


def load_model(path):
    if not path:
        return None
    lib = ctypes.CDLL(path)
    array = ctypes.c_int * 1024
    lib.gve_fwd_transform.argtypes = [ctypes.c_int, array, array]
    lib.gve_inv_transform.argtypes = [ctypes.c_int, array, array]
    return lib


def model_call(function, log2n, block):
    n = 1 << log2n
    source = (ctypes.c_int * 1024)(*[int(v) for v in block.reshape(-1)], *([0] * (1024 - n * n)))
    result = (ctypes.c_int * 1024)()
    function(log2n, source, result)
    return np.array(result[: n * n], dtype=np.int64).reshape(n, n)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model-lib", help="shared library of the C model to compare as well")
    args = parser.parse_args()

    model = load_model(args.model_lib)
    rng = np.random.default_rng(SEED)
    violations = 0
    mismatches = 0

    for log2n in range(2, 6):
        n = 1 << log2n
        keep = min(n, 16)
        t = matrix(n)
        worst_forward = 0.0
        worst_inverse = 0.0
        checked = 0
        for name, x in blocks(n, rng):
            c = forward(x, t)
            r = inverse(c, t)

            # Forward bound on the retained square
            reference = (128.0 / n) * dctn(x.astype(np.float64), type=2, norm="ortho")
            error = np.abs(c[:keep, :keep] - reference[:keep, :keep]).max()
            bound = (1.5 / n) * np.linalg.norm(x) + 2.0
            worst_forward = max(worst_forward, error / bound)
            if error > bound:
                violations += 1
                print(f"  N={n} {name}: forward error {error:.3f} above bound {bound:.3f}")

            # Inverse bound on the coefficients of the forward transform
            reference = (n / 128.0) * idctn(c.astype(np.float64), type=2, norm="ortho")
            error = np.abs(r - reference).max()
            bound = 0.003 * np.linalg.norm(c) + 1.0
            worst_inverse = max(worst_inverse, error / bound)
            if error > bound:
                violations += 1
                print(f"  N={n} {name}: inverse error {error:.3f} above bound {bound:.3f}")

            if model is not None and checked < 300:
                if not np.array_equal(model_call(model.gve_fwd_transform, log2n, x), c):
                    mismatches += 1
                    print(f"  N={n} {name}: C model forward differs")
                if not np.array_equal(model_call(model.gve_inv_transform, log2n, c), r):
                    mismatches += 1
                    print(f"  N={n} {name}: C model inverse differs")
            checked += 1

        print(
            f"N={n}: {checked} blocks, worst forward error {worst_forward:.3f} of bound, "
            f"worst inverse error {worst_inverse:.3f} of bound"
        )

    if model is not None:
        print(f"C model comparison: {mismatches} mismatches")
    else:
        print("C model comparison: not run (no --model-lib)")
    if violations or mismatches:
        print(f"xfm_scipy_check: FAIL, {violations} bound violations, {mismatches} model mismatches")
        return 1
    print("xfm_scipy_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
