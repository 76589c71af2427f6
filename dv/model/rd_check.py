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
SLICE_LINE = re.compile(r"^frame (\d+) [IP] slice CTU \d+\+\d+: (\d+) bytes, .* ssd (\d+), J (\d+)$")


def encode(tool, path, width, height, qp, mode):
    """Encode one clip and return its slices as (frame, bytes, ssd, J)"""
    command = [tool, "encode", "-i", path, "-w", str(width), "-h", str(height), "-q", str(qp),
               "--mode", mode, "-o", "/dev/null"]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} failed: {result.stderr.strip()}")
    slices = []
    for line in result.stdout.splitlines():
        match = SLICE_LINE.match(line)
        if not match:
            raise RuntimeError(f"unparsed line from {mode} encode of {path}: {line}")
        slices.append(tuple(int(value) for value in match.groups()))
    if not slices:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} wrote no slice")
    return slices


def run_case(tool, cases, clip, size, qp):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    full = encode(tool, path, width, height, qp, "full")
    middle = time.monotonic()
    exhaustive = encode(tool, path, width, height, qp, "exhaustive")
    end = time.monotonic()
    if [s[0] for s in full] != [s[0] for s in exhaustive]:
        raise RuntimeError(f"{clip} QP {qp}: the two encodes wrote different slices")
    return {
        "clip": clip,
        "qp": qp,
        "full": sum(s[3] for s in full),
        "exhaustive": sum(s[3] for s in exhaustive),
        "full_bytes": sum(s[1] for s in full),
        "exhaustive_bytes": sum(s[1] for s in exhaustive),
        "slices": len(full),
        "full_seconds": middle - start,
        "exhaustive_seconds": end - middle,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--size", default="256x144")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    size = tuple(int(value) for value in args.size.split("x"))
    if size[0] < 256 or size[1] < 144:
        print(f"FAIL rd-check: pictures of {args.size} are below 256x144")
        return 1

    print("rd-check: J = SSD(recon, source) * 2^13 + Lambda[QP] * 32 * 8 * slice bytes")
    print("rd-check: the scale of the format's Cost section (D << 13, rate in 1/32 bit), summed over the")
    print("rd-check: clip's slices, slice bytes being header and payload as written, padding excluded")
    print("rd-check: ratio = J(full decision) / J(exhaustive search), both from the reference model")
    print("rd-check: the block's J equals the model's full-decision J only where the block is bit-exact")
    print("rd-check: with the model, which the top-level test top_full_decision checks")

    # Encode every clip and QP, several at a time
    cases = [(clip, qp) for clip in CLIPS for qp in QPS]
    results = {}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(run_case, args.tool, args.cases, clip, size, qp): (clip, qp) for clip, qp in cases}
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results[(result["clip"], result["qp"])] = result
                print(f"rd-check: {result['clip']} QP {result['qp']} done "
                      f"({result['full_seconds']:.1f} s full, {result['exhaustive_seconds']:.1f} s exhaustive)",
                      flush=True)
    except RuntimeError as error:
        print(f"FAIL rd-check: {error}")
        return 1

    # Print the table and the mean
    print(f"{'clip':10} {'QP':>3} {'slices':>6} {'full bytes':>10} {'exh. bytes':>10} "
          f"{'J full':>16} {'J exhaustive':>16} {'ratio':>7}")
    ratios = []
    for clip, qp in cases:
        result = results[(clip, qp)]
        ratio = result["full"] / result["exhaustive"]
        ratios.append(ratio)
        print(f"{clip:10} {qp:>3} {result['slices']:>6} {result['full_bytes']:>10} {result['exhaustive_bytes']:>10} "
              f"{result['full']:>16} {result['exhaustive']:>16} {ratio:>7.4f}")
    mean = sum(ratios) / len(ratios)
    seconds = sum(r["full_seconds"] + r["exhaustive_seconds"] for r in results.values())
    print(f"rd-check: mean ratio {mean:.4f} over {len(ratios)} clip and QP pairs at {args.size}, limit {LIMIT}")
    print(f"rd-check: {seconds:.1f} s of encoder run time summed over the encodes")
    if mean > LIMIT:
        print(f"FAIL rd-check: mean ratio {mean:.4f} above {LIMIT}")
        return 1
    print("PASS rd-check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
