#!/usr/bin/env python3
"""Rate-distortion check of the full decision against the exhaustive search"""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time

CLIPS = ["testsrc2", "gradient", "noise", "scroll"]
QPS = [22, 27, 32, 37]
LIMIT = 1.04
SLICE_LINE = re.compile(r"^frame (\d+) [IP] slice CTU \d+\+(\d+): (\d+) bytes, .* ssd (\d+), J (\d+)$")
STATS_LINE = re.compile(r"^decision: presel blocks (\d+), luma jobs (\d+)/(\d+)/(\d+), "
                        r"chroma jobs (\d+)/(\d+)/(\d+) \(8/16/32\)$")
# Forward transform cycles of one luma job and one chroma job (both components) per CU size
LUMA_CYCLES = (16, 64, 192)
CHROMA_CYCLES = (8, 32, 128)


def encode(tool, path, width, height, qp, mode, variant):
    """Encode one clip and return its slices as (frame, CTUs, bytes, ssd, J) and its decision counts"""
    command = [tool, "encode", "-i", path, "-w", str(width), "-h", str(height), "-q", str(qp),
               "--mode", mode, "-o", "/dev/null", "--stats", "1"]
    if variant:
        command += ["--variant", variant]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} failed: {result.stderr.strip()}")
    slices = []
    counts = [0] * 7
    for line in result.stdout.splitlines():
        match = SLICE_LINE.match(line)
        stats = STATS_LINE.match(line)
        if match:
            slices.append(tuple(int(value) for value in match.groups()))
        elif stats:
            counts = [total + int(value) for total, value in zip(counts, stats.groups())]
        else:
            raise RuntimeError(f"unparsed line from {mode} encode of {path}: {line}")
    if not slices:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} wrote no slice")
    return slices, counts


def run_exhaustive(tool, cases, clip, size, qp):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    slices, _ = encode(tool, path, width, height, qp, "exhaustive", "")
    return {"clip": clip, "qp": qp, "slices": slices, "seconds": time.monotonic() - start}


def run_full(tool, cases, clip, size, qp, variant, exhaustive):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    full, counts = encode(tool, path, width, height, qp, "full", variant)
    seconds = time.monotonic() - start
    if [s[0] for s in full] != [s[0] for s in exhaustive["slices"]]:
        raise RuntimeError(f"{clip} QP {qp}: the two encodes wrote different slices")
    return {
        "clip": clip,
        "qp": qp,
        "full": sum(s[4] for s in full),
        "exhaustive": sum(s[4] for s in exhaustive["slices"]),
        "full_bytes": sum(s[2] for s in full),
        "exhaustive_bytes": sum(s[2] for s in exhaustive["slices"]),
        "slices": len(full),
        "ctus": sum(s[1] for s in full),
        "counts": counts,
        "full_seconds": seconds,
        "exhaustive_seconds": exhaustive["seconds"],
    }


def report(variant, results, cases, size):
    """Print one variant's table and return its mean ratio"""
    print(f"rd-check: variant '{variant or 'default'}'")
    print(f"{'clip':10} {'QP':>3} {'slices':>6} {'full bytes':>10} {'exh. bytes':>10} "
          f"{'J full':>16} {'J exhaustive':>16} {'ratio':>7}")
    ratios = []
    counts = [0] * 7
    ctus = 0
    for clip, qp in cases:
        result = results[(clip, qp)]
        ratio = result["full"] / result["exhaustive"]
        ratios.append(ratio)
        counts = [total + value for total, value in zip(counts, result["counts"])]
        ctus += result["ctus"]
        print(f"{clip:10} {qp:>3} {result['slices']:>6} {result['full_bytes']:>10} {result['exhaustive_bytes']:>10} "
              f"{result['full']:>16} {result['exhaustive']:>16} {ratio:>7.4f}")
    mean = sum(ratios) / len(ratios)
    luma = counts[1:4]
    chroma = counts[4:7]
    transform = sum(n * c for n, c in zip(luma, LUMA_CYCLES)) + sum(n * c for n, c in zip(chroma, CHROMA_CYCLES))
    print(f"rd-check: per CTU, {counts[0] / ctus:.1f} pre-selection 8x8 SATD blocks "
          f"({8 * counts[0] / ctus:.0f} core cycles), "
          f"{sum(luma) / ctus:.2f} luma and {sum(chroma) / ctus:.2f} chroma cost jobs, "
          f"{transform / ctus:.0f} forward transform cycles without regeneration")
    print(f"rd-check: mean ratio {mean:.4f} over {len(ratios)} clip and QP pairs at {size[0]}x{size[1]}, "
          f"worst {max(ratios):.4f}, limit {LIMIT}")
    return mean


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--size", default="256x144")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--variant", action="append",
                        help="decision variant of the full encode, repeatable (see gve_model --variant)")
    parser.add_argument("--hold-out", action="store_true",
                        help="report another picture size, which is not the size of the target")
    args = parser.parse_args()
    size = tuple(int(value) for value in args.size.split("x"))
    variants = args.variant or [""]
    if not args.hold_out and (size[0] < 256 or size[1] < 144):
        print(f"FAIL rd-check: pictures of {args.size} are below 256x144")
        return 1

    print("rd-check: J = SSD(recon, source) * 2^13 + Lambda[QP] * 32 * 8 * slice bytes")
    print("rd-check: the scale of the format's Cost section (D << 13, rate in 1/32 bit), summed over the")
    print("rd-check: clip's slices, slice bytes being header and payload as written, padding excluded")
    print("rd-check: ratio = J(full decision) / J(exhaustive search), both from the reference model")
    print("rd-check: the block's J equals the model's full-decision J only where the block is bit-exact")
    print("rd-check: with the model, which the top-level test top_full_decision checks")

    # Encode every clip and QP exhaustively once, then with each variant
    cases = [(clip, qp) for clip in CLIPS for qp in QPS]
    exhaustive = {}
    results = {variant: {} for variant in variants}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_exhaustive, args.tool, args.cases, clip, size, qp) for clip, qp in cases]
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                exhaustive[(result["clip"], result["qp"])] = result
                print(f"rd-check: {result['clip']} QP {result['qp']} exhaustive done ({result['seconds']:.1f} s)",
                      flush=True)
            futures = {pool.submit(run_full, args.tool, args.cases, clip, size, qp, variant,
                                   exhaustive[(clip, qp)]): variant
                       for variant in variants for clip, qp in cases}
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results[futures[future]][(result["clip"], result["qp"])] = result
    except RuntimeError as error:
        print(f"FAIL rd-check: {error}")
        return 1

    # Print each variant's table and mean
    means = [report(variant, results[variant], cases, size) for variant in variants]
    seconds = sum(r["seconds"] for r in exhaustive.values())
    seconds += sum(r["full_seconds"] for variant in variants for r in results[variant].values())
    print(f"rd-check: {seconds:.1f} s of encoder run time summed over the encodes")
    if args.hold_out:
        print(f"rd-check: {args.size} is a hold-out size, so no verdict on the target is given")
        return 0
    failed = [variant or "default" for variant, mean in zip(variants, means) if mean > LIMIT]
    if failed:
        print(f"FAIL rd-check: mean ratio above {LIMIT} for {', '.join(failed)}")
        return 1
    print("PASS rd-check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
