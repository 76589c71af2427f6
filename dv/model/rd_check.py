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
SLICE_LINE = re.compile(r"^frame (\d+) ([IP]) slice CTU \d+\+(\d+): (\d+) bytes, .* ssd (\d+), J (\d+)$")
STATS_LINE = re.compile(r"^decision: presel blocks (\d+), luma jobs (\d+)/(\d+)/(\d+), "
                        r"chroma jobs (\d+)/(\d+)/(\d+) \(8/16/32\)$")
# Forward transform cycles of one luma job and one chroma job (both components) per CU size
LUMA_CYCLES = (16, 64, 192)
CHROMA_CYCLES = (8, 32, 128)
FRAME_TYPES = {"I": [], "P": ["-t", "P", "--me", "search"]}


def encode(tool, path, width, height, qp, mode, variant, frame_type):
    """Encode one clip and return the slices of the frame type as (frame, CTUs, bytes, ssd, J) and the
    decision counts of the whole encode"""
    command = [tool, "encode", "-i", path, "-w", str(width), "-h", str(height), "-q", str(qp),
               "--mode", mode, "-o", "/dev/null", "--stats", "1"] + FRAME_TYPES[frame_type]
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
            if match.group(2) == frame_type:
                slices.append(tuple(int(match.group(i)) for i in (1, 3, 4, 5, 6)))
        elif stats:
            counts = [total + int(value) for total, value in zip(counts, stats.groups())]
        else:
            raise RuntimeError(f"unparsed line from {mode} encode of {path}: {line}")
    if not slices:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} wrote no slice")
    return slices, counts


def run_exhaustive(tool, cases, frame_type, clip, size, qp):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    slices, _ = encode(tool, path, width, height, qp, "exhaustive", "", frame_type)
    return {"type": frame_type, "clip": clip, "qp": qp, "slices": slices, "seconds": time.monotonic() - start}


def run_full(tool, cases, frame_type, clip, size, qp, variant, exhaustive):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    full, counts = encode(tool, path, width, height, qp, "full", variant, frame_type)
    seconds = time.monotonic() - start
    if [s[0] for s in full] != [s[0] for s in exhaustive["slices"]]:
        raise RuntimeError(f"{clip} QP {qp}: the two encodes wrote different slices")
    return {
        "type": frame_type,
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


def report(variant, frame_type, results, cases, size):
    """Print the table of one variant and frame type and return its mean ratio"""
    print(f"rd-check: variant '{variant or 'default'}', {frame_type} frames")
    print(f"{'clip':10} {'QP':>3} {'slices':>6} {'full bytes':>10} {'exh. bytes':>10} "
          f"{'J full':>16} {'J exhaustive':>16} {'ratio':>7}")
    ratios = []
    counts = [0] * 7
    ctus = 0
    for clip, qp in cases:
        result = results[(frame_type, clip, qp)]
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
    if frame_type == "I":
        print(f"rd-check: per CTU, {counts[0] / ctus:.1f} pre-selection 8x8 SATD blocks "
              f"({8 * counts[0] / ctus:.0f} core cycles), "
              f"{sum(luma) / ctus:.2f} luma and {sum(chroma) / ctus:.2f} chroma cost jobs, "
              f"{transform / ctus:.0f} forward transform cycles without regeneration")
    else:
        print("rd-check: no job counts per CTU, because the counts of a P encode include its intra frame")
    print(f"rd-check: {frame_type} frames: mean ratio {mean:.4f} over {len(ratios)} clip and QP pairs at {size[0]}x{size[1]}, "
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
    print("rd-check: I line: three intra frames; P line: an intra frame then two P frames, whose slices")
    print("rd-check: alone are summed, with two candidates per CU from the model's motion search")
    print("rd-check: (plus or minus 8 samples, full pel, SAD) against each encode's own previous recon")

    # Encode every frame type, clip and QP exhaustively once, then with each variant
    cases = [(clip, qp) for clip in CLIPS for qp in QPS]
    keys = [(frame_type, clip, qp) for frame_type in FRAME_TYPES for clip, qp in cases]
    exhaustive = {}
    results = {variant: {} for variant in variants}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_exhaustive, args.tool, args.cases, frame_type, clip, size, qp)
                       for frame_type, clip, qp in keys]
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                exhaustive[(result["type"], result["clip"], result["qp"])] = result
                print(f"rd-check: {result['type']} {result['clip']} QP {result['qp']} exhaustive done "
                      f"({result['seconds']:.1f} s)", flush=True)
            futures = {pool.submit(run_full, args.tool, args.cases, frame_type, clip, size, qp, variant,
                                   exhaustive[(frame_type, clip, qp)]): variant
                       for variant in variants for frame_type, clip, qp in keys}
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results[futures[future]][(result["type"], result["clip"], result["qp"])] = result
    except RuntimeError as error:
        print(f"FAIL rd-check: {error}")
        return 1

    # Print each variant's table and mean
    means = {(variant, frame_type): report(variant, frame_type, results[variant], cases, size)
             for variant in variants for frame_type in FRAME_TYPES}
    seconds = sum(r["seconds"] for r in exhaustive.values())
    seconds += sum(r["full_seconds"] for variant in variants for r in results[variant].values())
    print(f"rd-check: {seconds:.1f} s of encoder run time summed over the encodes")
    if args.hold_out:
        print(f"rd-check: {args.size} is a hold-out size, so no verdict on the target is given")
        return 0
    failed = [f"{variant or 'default'} ({frame_type} frames)" for (variant, frame_type), mean in means.items()
              if mean > LIMIT]
    if failed:
        print(f"FAIL rd-check: mean ratio above {LIMIT} for {', '.join(failed)}")
        return 1
    print("PASS rd-check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
