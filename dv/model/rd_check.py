#!/usr/bin/env python3
"""Rate-distortion check of the full decision against the exhaustive search, on I and P frames"""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import time

CLIPS = ["testsrc2", "gradient", "noise", "scroll"]
QPS = [22, 27, 32, 37]
LIMIT = 1.04
SLICE_LINE = re.compile(r"^frame (\d+) ([IP]) slice CTU \d+\+\d+: (\d+) bytes, .* ssd (\d+), J (\d+)$")
FRAME_TYPES = {"I": [], "P": ["-t", "P", "--me", "search"]}


def encode(tool, path, width, height, qp, mode, frame_type):
    """Encode one clip and return the slices of the frame type as (frame, bytes, ssd, J)"""
    command = [tool, "encode", "-i", path, "-w", str(width), "-h", str(height), "-q", str(qp),
               "--mode", mode, "-o", "/dev/null"] + FRAME_TYPES[frame_type]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} failed: {result.stderr.strip()}")
    slices = []
    for line in result.stdout.splitlines():
        match = SLICE_LINE.match(line)
        if not match:
            raise RuntimeError(f"unparsed line from {mode} encode of {path}: {line}")
        if match.group(2) == frame_type:
            slices.append(tuple(int(match.group(i)) for i in (1, 3, 4, 5)))
    if not slices:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} wrote no slice")
    return slices


def run_case(tool, cases, clip, size, qp, frame_type):
    width, height = size
    path = f"{cases}/{clip}_{width}x{height}.yuv"
    start = time.monotonic()
    full = encode(tool, path, width, height, qp, "full", frame_type)
    middle = time.monotonic()
    exhaustive = encode(tool, path, width, height, qp, "exhaustive", frame_type)
    end = time.monotonic()
    if [s[0] for s in full] != [s[0] for s in exhaustive]:
        raise RuntimeError(f"{clip} QP {qp}: the two encodes wrote different slices")
    return {
        "type": frame_type,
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

    print("rd-check: I line: three intra frames; P line: an intra frame then two P frames, whose slices")
    print("rd-check: alone are summed, with two candidates per CU from the model's motion search")
    print("rd-check: (plus or minus 8 samples, full pel, SAD) against each encode's own previous recon")

    # Encode every clip, QP and frame type, several at a time
    cases = [(frame_type, clip, qp) for frame_type in FRAME_TYPES for clip in CLIPS for qp in QPS]
    results = {}
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = [pool.submit(run_case, args.tool, args.cases, clip, size, qp, frame_type)
                       for frame_type, clip, qp in cases]
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                results[(result["type"], result["clip"], result["qp"])] = result
                print(f"rd-check: {result['type']} {result['clip']} QP {result['qp']} done "
                      f"({result['full_seconds']:.1f} s full, {result['exhaustive_seconds']:.1f} s exhaustive)",
                      flush=True)
    except RuntimeError as error:
        print(f"FAIL rd-check: {error}")
        return 1

    # Print the table and the mean of each frame type
    print(f"{'type':4} {'clip':10} {'QP':>3} {'slices':>6} {'full bytes':>10} {'exh. bytes':>10} "
          f"{'J full':>16} {'J exhaustive':>16} {'ratio':>7}")
    means = {}
    for frame_type in FRAME_TYPES:
        ratios = []
        for clip in CLIPS:
            for qp in QPS:
                result = results[(frame_type, clip, qp)]
                ratio = result["full"] / result["exhaustive"]
                ratios.append(ratio)
                print(f"{frame_type:4} {clip:10} {qp:>3} {result['slices']:>6} {result['full_bytes']:>10} "
                      f"{result['exhaustive_bytes']:>10} {result['full']:>16} {result['exhaustive']:>16} {ratio:>7.4f}")
        means[frame_type] = sum(ratios) / len(ratios)
    seconds = sum(r["full_seconds"] + r["exhaustive_seconds"] for r in results.values())
    for frame_type, mean in means.items():
        print(f"rd-check: {frame_type} frames: mean ratio {mean:.4f} over {len(CLIPS) * len(QPS)} clip and QP pairs "
              f"at {args.size}, limit {LIMIT}")
    print(f"rd-check: {seconds:.1f} s of encoder run time summed over the encodes")
    status = 0
    for frame_type, mean in means.items():
        if mean > LIMIT:
            print(f"FAIL rd-check: {frame_type} frames: mean ratio {mean:.4f} above {LIMIT}")
            status = 1
    if status == 0:
        print("PASS rd-check")
    return status

if __name__ == "__main__":
    sys.exit(main())
