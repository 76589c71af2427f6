#!/usr/bin/env python3
"""Rate-distortion check of the full decision against the exhaustive search"""

import argparse
import concurrent.futures
import re
import subprocess
import sys
import tempfile
import time

CLIPS = ["testsrc2", "gradient", "noise", "scroll"]
# Clips of the second set, made at run time, on which no decision variant was chosen
SECOND_CLIPS = {
    "mandelbrot": "mandelbrot=size={size}:rate=25",
    "smptehdbars": "smptehdbars=size={size}:rate=25",
    "life": "life=size={size}:rate=25:seed=7:ratio=0.35:mold=16:life_color=0xE0C060:death_color=0x203048:"
            "mold_color=0x70A050",
    "zoneplate": "zoneplate=size={size}:rate=25:kx2=40:ky2=40:kt=4",
}
SECOND_FRAMES = 3
QPS = [22, 27, 32, 37]
LIMIT = 1.04
P_FRAMES = [1, 2]
SLICE_LINE = re.compile(r"^frame (\d+) ([IP]) slice CTU \d+\+(\d+): (\d+) bytes, .*, (\d+) inter, .* ssd (\d+), J (\d+)$")
STATS_LINE = re.compile(r"^decision: presel blocks (\d+), at most (\d+) per CTU, luma jobs (\d+)/(\d+)/(\d+), "
                        r"chroma jobs (\d+)/(\d+)/(\d+) \(8/16/32\)$")
# Decision counts: SATD blocks, luma jobs and chroma jobs per CU size, summed, then the most SATD blocks of a CTU
COUNTS = 8
# Forward transform cycles of one luma job and one chroma job (both components) per CU size
LUMA_CYCLES = (16, 64, 192)
CHROMA_CYCLES = (8, 32, 128)
P_ARGS = ["-t", "P", "--me", "search"]


def add_counts(a, b):
    return [x + y for x, y in zip(a[:-1], b[:-1])] + [max(a[-1], b[-1])]


def encode(tool, path, width, height, qp, mode, variant, frame_type, extra=()):
    """Encode a clip and return the slices of the frame type as (frame, CTUs, bytes, inter CUs, ssd, J) and
    the decision counts of the whole encode"""
    command = [tool, "encode", "-i", path, "-w", str(width), "-h", str(height), "-q", str(qp),
               "--mode", mode, "-o", "/dev/null", "--stats", "1"] + list(extra)
    if variant:
        command += ["--variant", variant]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} failed: {result.stderr.strip()}")
    slices = []
    counts = [0] * COUNTS
    for line in result.stdout.splitlines():
        match = SLICE_LINE.match(line)
        stats = STATS_LINE.match(line)
        if match:
            if match.group(2) == frame_type:
                slices.append(tuple(int(match.group(i)) for i in (1, 3, 4, 5, 6, 7)))
        elif stats:
            values = [int(value) for value in stats.groups()]
            counts = add_counts(counts, values[:1] + values[2:] + values[1:2])
        else:
            raise RuntimeError(f"unparsed line from {mode} encode of {path}: {line}")
    if not slices:
        raise RuntimeError(f"{mode} encode of {path} at QP {qp} wrote no {frame_type} slice")
    return slices, counts


def frame_bytes(size):
    return size[0] * size[1] * 3 // 2


def clip_path(cases, clip, size):
    return f"{cases}/{clip}_{size[0]}x{size[1]}.yuv"


def write_frame(source, index, size, target):
    """Copy one frame of a raw clip into a file of its own"""
    length = frame_bytes(size)
    with open(source, "rb") as handle:
        handle.seek(index * length)
        data = handle.read(length)
    if len(data) != length:
        raise RuntimeError(f"{source} has no frame {index}")
    with open(target, "wb") as handle:
        handle.write(data)


def make_second_set(target, size):
    """Write the clips of the second set with ffmpeg into the work folder"""
    text = f"{size[0]}x{size[1]}"
    for clip, graph in SECOND_CLIPS.items():
        path = clip_path(target, clip, size)
        command = ["ffmpeg", "-hide_banner", "-loglevel", "error", "-nostdin", "-y", "-f", "lavfi",
                   "-i", graph.format(size=text), "-frames:v", str(SECOND_FRAMES), "-pix_fmt", "yuv420p",
                   "-f", "rawvideo", path]
        try:
            result = subprocess.run(command, capture_output=True, text=True, check=False)
        except FileNotFoundError as error:
            raise RuntimeError(f"cannot run ffmpeg for the second set: {error}") from error
        if result.returncode != 0:
            raise RuntimeError(f"ffmpeg failed for {clip} at {text}: {result.stderr.strip()}")
        with open(path, "rb") as handle:
            length = len(handle.read())
        if length != SECOND_FRAMES * frame_bytes(size):
            raise RuntimeError(f"{path} has {length} bytes, expected {SECOND_FRAMES * frame_bytes(size)}")
        print(f"rd-check: made {clip} at {text} ({SECOND_FRAMES} frames)", flush=True)


def run_chain(tool, cases, work, clip, size, qp):
    """Encode the clip as an intra frame and P frames with the default full decision, and keep each P frame's
    source and reference in files of their own, so that every P encode after it sees the same inputs"""
    path = clip_path(cases, clip, size)
    recon = f"{work}/{clip}_{qp}_recon.yuv"
    start = time.monotonic()
    slices, _ = encode(tool, path, size[0], size[1], qp, "full", "", "P", P_ARGS + ["-r", recon])
    inputs = {}
    for frame in P_FRAMES:
        source = f"{work}/{clip}_{qp}_{frame}_source.yuv"
        reference = f"{work}/{clip}_{qp}_{frame}_ref.yuv"
        write_frame(path, frame, size, source)
        write_frame(recon, frame - 1, size, reference)
        inputs[frame] = (source, reference)
    return {"clip": clip, "qp": qp, "slices": slices, "inputs": inputs, "seconds": time.monotonic() - start}


def run_encode(tool, cases, frame_type, clip, size, qp, mode, variant, chain, frame):
    """One encode of a clip's intra frames, or of one P frame from the chain's reference"""
    start = time.monotonic()
    if frame_type == "I":
        slices, counts = encode(tool, clip_path(cases, clip, size), size[0], size[1], qp, mode, variant, "I")
    else:
        source, reference = chain["inputs"][frame]
        slices, counts = encode(tool, source, size[0], size[1], qp, mode, variant, "P",
                                P_ARGS + ["--ref", reference])
        slices = [(frame,) + s[1:] for s in slices]
    return {"slices": slices, "counts": counts, "seconds": time.monotonic() - start}


def combine(parts):
    slices = [s for part in parts for s in part["slices"]]
    counts = [0] * COUNTS
    for part in parts:
        counts = add_counts(counts, part["counts"])
    return slices, counts


def summarize(full_parts, exhaustive_parts):
    full, counts = combine(full_parts)
    exhaustive, _ = combine(exhaustive_parts)
    if [s[0] for s in full] != [s[0] for s in exhaustive]:
        raise RuntimeError("the two encodes wrote different slices")
    return {
        "full": sum(s[5] for s in full),
        "exhaustive": sum(s[5] for s in exhaustive),
        "full_bytes": sum(s[2] for s in full),
        "exhaustive_bytes": sum(s[2] for s in exhaustive),
        "full_inter": sum(s[3] for s in full),
        "exhaustive_inter": sum(s[3] for s in exhaustive),
        "slices": len(full),
        "ctus": sum(s[1] for s in full),
        "counts": counts,
    }


def report(variant, frame_type, results, cases, size):
    """Print the table of one variant and frame type and return its mean ratio"""
    print(f"rd-check: variant '{variant or 'default'}', {frame_type} frames")
    print(f"{'clip':12} {'QP':>3} {'slices':>6} {'full bytes':>10} {'exh. bytes':>10} {'inter CUs':>11} "
          f"{'J full':>16} {'J exhaustive':>16} {'ratio':>7}")
    ratios = []
    counts = [0] * COUNTS
    ctus = 0
    for clip, qp in cases:
        result = results[(frame_type, clip, qp)]
        ratio = result["full"] / result["exhaustive"]
        ratios.append(ratio)
        counts = add_counts(counts, result["counts"])
        ctus += result["ctus"]
        inter = f"{result['full_inter']}/{result['exhaustive_inter']}"
        print(f"{clip:12} {qp:>3} {result['slices']:>6} {result['full_bytes']:>10} {result['exhaustive_bytes']:>10} "
              f"{inter:>11} {result['full']:>16} {result['exhaustive']:>16} {ratio:>7.4f}")
    mean = sum(ratios) / len(ratios)
    worst_clip, worst_qp = cases[ratios.index(max(ratios))]
    luma = counts[1:4]
    chroma = counts[4:7]
    transform = sum(n * c for n, c in zip(luma, LUMA_CYCLES)) + sum(n * c for n, c in zip(chroma, CHROMA_CYCLES))
    print(f"rd-check: {frame_type} frames per CTU, {counts[0] / ctus:.1f} pre-selection 8x8 SATD blocks "
          f"({8 * counts[0] / ctus:.0f} core cycles, at most {counts[7]} blocks in one CTU), "
          f"{sum(luma) / ctus:.2f} luma and {sum(chroma) / ctus:.2f} chroma cost jobs, "
          f"{transform / ctus:.0f} forward transform cycles without regeneration")
    print(f"rd-check: {frame_type} frames: mean ratio {mean:.4f} over {len(ratios)} clip and QP pairs at "
          f"{size[0]}x{size[1]}, worst {max(ratios):.4f} ({worst_clip} QP {worst_qp}), limit {LIMIT}")
    return mean


def check_chain(chains, results, cases):
    """The default full decision of each P frame alone must give the chain's slice, which shows that the P
    encodes saw the chain's source and reference"""
    for clip, qp in cases:
        chain = [(s[0],) + s[1:] for s in chains[(clip, qp)]["slices"]]
        alone = [s for frame in P_FRAMES for s in results[("P", clip, qp, frame)]["slices"]]
        if chain != alone:
            raise RuntimeError(f"{clip} QP {qp}: P frames coded alone differ from the chain ({alone} against {chain})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--size", default="256x144")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--variant", action="append",
                        help="decision variant of the full encode, repeatable; a field sets both slice types, "
                             "or one with an I: or P: prefix (see gve_model --variant)")
    parser.add_argument("--hold-out", action="store_true",
                        help="report another picture size, which is not the size of the target")
    parser.add_argument("--intra-only", action="store_true",
                        help="encode the intra frames only, to screen variants, and give no verdict")
    parser.add_argument("--second-set", action="store_true",
                        help="encode the second clip set (" + ", ".join(SECOND_CLIPS) + "), made with ffmpeg "
                             "at run time, and give no verdict")
    args = parser.parse_args()
    size = tuple(int(value) for value in args.size.split("x"))
    variants = args.variant or [""]
    if "" not in variants:
        variants = [""] + variants
    if not args.hold_out and (size[0] < 256 or size[1] < 144):
        print(f"FAIL rd-check: pictures of {args.size} are below 256x144")
        return 1

    print("rd-check: J = SSD(recon, source) * 2^13 + Lambda[QP] * 32 * 8 * slice bytes")
    print("rd-check: the scale of the format's Cost section (D << 13, rate in 1/32 bit), summed over the")
    print("rd-check: clip's slices, slice bytes being header and payload as written, padding excluded")
    print("rd-check: ratio = J(full decision) / J(exhaustive search), both from the reference model")
    print("rd-check: the block's J equals the model's full-decision J only where the block is bit-exact")
    print("rd-check: with the model, which the top-level test top_full_decision checks")
    print("rd-check: I line: three intra frames")
    print("rd-check: P line: P frames 1 and 2 of the clip, each coded alone by both searches from the same")
    print("rd-check: reference (the default full decision's recon of the frame before, in an encode of an")
    print("rd-check: intra frame and two P frames) and with the same two candidates per CU from the model's")
    print("rd-check: motion search (plus or minus 8 samples, full pel, SAD) against that reference")
    print("rd-check: inter CUs: inter CUs coded by the full decision / by the exhaustive search")

    clips = list(SECOND_CLIPS) if args.second_set else CLIPS
    cases = [(clip, qp) for clip in clips for qp in QPS]
    exhaustive = {}
    full = {variant: {} for variant in variants}
    seconds = 0.0
    try:
        with tempfile.TemporaryDirectory(prefix="rd_check_") as work, \
                concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            # Make the second set's clips beside the encodes
            if args.second_set:
                make_second_set(work, size)
                args.cases = work

            # Code the reference chains of the P frames
            chains = {}
            futures = [] if args.intra_only else \
                [pool.submit(run_chain, args.tool, args.cases, work, clip, size, qp) for clip, qp in cases]
            for future in concurrent.futures.as_completed(futures):
                chain = future.result()
                chains[(chain["clip"], chain["qp"])] = chain
                seconds += chain["seconds"]

            # Encode every case exhaustively once, then with each variant
            keys = [("I", clip, qp, 0) for clip, qp in cases]
            if not args.intra_only:
                keys += [("P", clip, qp, frame) for clip, qp in cases for frame in P_FRAMES]
            futures = {}
            for frame_type, clip, qp, frame in keys:
                chain = chains.get((clip, qp))
                key = (frame_type, clip, qp, frame)
                futures[pool.submit(run_encode, args.tool, args.cases, frame_type, clip, size, qp, "exhaustive", "",
                                    chain, frame)] = (None, key)
                for variant in variants:
                    futures[pool.submit(run_encode, args.tool, args.cases, frame_type, clip, size, qp, "full",
                                        variant, chain, frame)] = (variant, key)
            for future in concurrent.futures.as_completed(futures):
                variant, key = futures[future]
                result = future.result()
                seconds += result["seconds"]
                if variant is None:
                    exhaustive[key] = result
                    print(f"rd-check: {key[0]} {key[1]} QP {key[2]}"
                          f"{f' frame {key[3]}' if key[0] == 'P' else ''} exhaustive done "
                          f"({result['seconds']:.1f} s)", flush=True)
                else:
                    full[variant][key] = result
        if not args.intra_only:
            check_chain(chains, full[""], cases)

        # Sum each clip and QP over its encodes
        frame_types = ("I",) if args.intra_only else ("I", "P")
        results = {variant: {} for variant in variants}
        for variant in variants:
            for clip, qp in cases:
                for frame_type in frame_types:
                    frames = [0] if frame_type == "I" else P_FRAMES
                    parts = [full[variant][(frame_type, clip, qp, f)] for f in frames]
                    baseline = [exhaustive[(frame_type, clip, qp, f)] for f in frames]
                    results[variant][(frame_type, clip, qp)] = summarize(parts, baseline)
    except RuntimeError as error:
        print(f"FAIL rd-check: {error}")
        return 1

    # Print each variant's table and mean
    means = {(variant, frame_type): report(variant, frame_type, results[variant], cases, size)
             for variant in variants for frame_type in frame_types}
    print(f"rd-check: {seconds:.1f} s of encoder run time summed over the encodes")
    if args.intra_only:
        print("rd-check: intra frames only, so no verdict on the target is given")
        return 0

    # The P line means nothing unless both searches coded inter CUs
    for variant in variants:
        p_results = [results[variant][("P", clip, qp)] for clip, qp in cases]
        if sum(r["full_inter"] for r in p_results) == 0 or sum(r["exhaustive_inter"] for r in p_results) == 0:
            print(f"FAIL rd-check: variant '{variant or 'default'}' coded no inter CU in its P frames")
            return 1
    if args.second_set:
        print("rd-check: the second clip set is reported only, so no verdict on the target is given")
        return 0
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
