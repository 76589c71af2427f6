# Givors-VENC

Givors-VENC is the back end of a video encoder for 8-bit 4:2:0 video up to 1920x1080 at 30 frames per
second. It chooses the quadtree and prediction of each 32x32 coding tree unit by rate-distortion cost,
codes the result with a context-adaptive binary arithmetic coder, and writes the bitstream to a ring in
memory. The bitstream format is the project's own and is given in the format specification in `doc/`.

```
             APB4                                   AXI4-Stream (candidates)
              |                                              |
          +---v----+   job table, start, done   +-----------v-----------+
          |  regs  |<-------------------------->|        fetch          |<--- AXI4 reads
          +---+----+                            +--+--------+--------+--+
              |                       source rows  |        |        | candidate predictions
              |                        +-----------+   +----v----+   |
              |                        |               |  intra  |   |
              |                        |               +----+----+   |
              |                        v      predictions   |        v
              |                   +--------+   levels   +---v----+  recon   +-------+
              |                   |  xfm   |----------->|  inv   |--------->|  nbr  |---+
              |                   +---+----+            +---+----+          +---+---+   |
              |                       | levels              | distortion        ^       |
              |                   +---v----+   rate     +---v----+  commits     |       |
              |                   |  rate  |----------->|  dec   |--------------+       |
              |                   +--------+            +---+----+                      |
              |                                              | syntax FIFO              |
              |                                         +----v---+  +-------+  +-----v-+
              +---------------------------------------->|  bin   |->| cabac |->| pack  |---> AXI4 writes
                                                        +--------+  +-------+  +-------+
```

## Features

- `gve_top` with its final ports: APB4 registers, a 64-bit AXI4 manager, a 64-bit AXI4-Stream candidate
  input with a first-beat marker in TUSER, and completion and error interrupts. One clock, one synchronous
  active-low reset.
- Eight-entry job queue. An entry stays allocated until its job's completion record is written, and every
  CTU carries its job index through the pipeline, so jobs with different parameters follow each other
  without a gap.
- The full intra decision of the format specification: three pre-selected intra candidates per 8x8 CU and
  two per 16x16 and 32x32 CU, the bottom-up split comparison with regeneration of a 16x16 or 32x32 winner,
  and CTU, quadrant and working context banks. The bitstream equals the reference encoder's byte for byte,
  and the C decoder rebuilds exactly the reconstruction that the block writes to memory, on ffmpeg clips
  with partial CTUs at the right and bottom edges.
- Transform and inverse transform for 4 to 32 points at 8 samples per cycle, with skewed eight-bank
  transposes and flip-flop ping-pong buffers for 8x8 and smaller blocks.
- Arithmetic coder with one context bin and four bypass bins per cycle, and carry resolution through a
  counter of outstanding 0xFF bytes passed on as runs.
- Packer with slice headers from the queue entry, AXI4 bursts into the ring under the host read pointer,
  and recon write-out on its own ID that never waits for ring space.
- Abort and AXI error handling: one completion record per pushed job, with the failing job's status,
  `ABORTED` for the other jobs in flight and `DISCARDED` for queued jobs, and the failing burst's address
  in `ERR_ADDR`.
- Intra prediction cores for all 35 modes and every block size, and the pre-selection core.

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, gcc, Python 3 with NumPy and SciPy, and
ffmpeg with the DejaVu fonts. `.ci/run` installs ffmpeg and the fonts from Debian's packages and SciPy from
PyPI, then runs the test command:

```
make lint elab test
```

`make test` ends with one `N passed, N failed` line. A failing test that is listed in
`dv/known_issues.txt` is counted as failed but does not fail the target.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on `gve_top`, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys `read_slang` of `gve_top`, fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | unit tests, reference model self-tests, the SciPy transform check and the top-level tests |
| `make test-<name>` | one test, for example `make test-top_intra_dc8` |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7, outside CI (see `syn/README.rst`) |

To see where a CU's time goes in the restricted decision, run the top-level testbench with `+chain`, for
example `build/tb/one/sim +test=top_intra_dc8 +cases=build/cases +chain` after `make test-top_intra_dc8`.
At the end of the run it prints, for every step of an 8x8 CU of instance 0 (issue, reference fetch,
prediction rows, levels, rate, distortion, cost, record, commit and replay), the mean, minimum and maximum
number of cycles from the CU's luma issue.

The reference model's command-line tool (`build/model/gve_model`, built by `make model`) encodes and decodes
YUV files, so you can reproduce a test result outside the simulator.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per CTU, full decision, QP 22 to 37, 908 CTUs of 64x64 to 200x120 clips | at most 5,200 | 5,657, missed | `make test-top_intra_dc8` |
| Sustained coder rate | 1 context bin per cycle | 1.000 | `make test-unit_cabac` |
| Back-to-back 8x8, 16x16 and 32x32 forward transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_xfm` |
| Back-to-back 8x8, 16x16 and 32x32 inverse transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_inv` |
| Back-to-back 8x8 intra candidates of one CU, from one prediction core | 8 cycles each | 8.0 cycles | `make test-unit_intra` |
| Rate-distortion cost against exhaustive search | within 4% | not measured, the exhaustive search is not built | none yet |
| SRAM per instance | at most 160 Kbit | 134.25 Kbit in 15 macros, see below | `make synth` |
| Cell area of `gve_top` at the slow corner, macros included | none | 70,211 um2, 488,530 cells, 60,086 flip-flops | `make synth` |

The synthesis figures were taken with the restricted decision of an earlier release. Because `gve_dec` then issues only 8x8 jobs,
synthesis removes the 16x16 and 32x32 paths of `gve_xfm` and `gve_inv`, including their sixteen 64x20
transpose macros (20 Kbit). With them the macro total is 154.25 Kbit. No timing or layout result exists
for `gve_top`.

The `gve_top` figures predate the smoothed reference line that each intra prediction core now keeps. On its
own, `gve_intra` went from 6,455 to 8,553 flip-flops and from 15,398 to 16,957 um2 of cells with that change
(`make synth SYN_TOP=gve_intra`).

## Known issues

- The full decision takes 5,657 cycles per CTU in `make test-top_intra_dc8`, above the target of 5,200. The
  figure was measured with the testbench's default memory timing, so it is not exactly the target's
  condition of no memory stalls.
- The commit of each 8x8 CU waits for the CU's chroma cost, because `gve_nbr` holds
  every reference fetch while a commit is queued, including the fetches of the chroma job that the commit
  waits for. This puts the chroma job's whole pipe latency on the chain of every 8x8 CU. If a queued commit
  did not hold the fetches of the job it names, the commit could go out with the chroma job.
- Inter candidates are not built, so `gve_dec` costs intra candidates only. Inter is not reachable: `gve_dec` has no port for a CU's candidate count and motion vectors from
  `gve_fetch`. P jobs with candidate packets are not tested and may stall, because `gve_fetch` frees
  candidate blocks by following inter jobs.
- 16x16 and 32x32 blocks take 71 and 202 cycles in `gve_xfm` and 72 and 200 cycles in `gve_inv`, against
  64 and 192 in the cycle budget, because each unit has one 16x16 level store.
- The reference fetch of a CU's first intra candidate waits until `gve_nbr` has copied the previous CU's
  recon slot into the recon plane, two cycles per word for twelve words. In the restricted decision this
  wait is about 20 of the roughly 220 cycles between two CU issues (`+chain` on `make test-top_intra_dc8`).
- A prediction core sends a reference request while its line is still in use only if the whole reply fits
  in the neighbor store's output queue and the core's skid buffer (6 beats, so 8x8 luma and chroma up to
  8x8). The references of 16x16 and 32x32 luma and of 16x16 chroma are requested once the line is free.
- Back-to-back 16x16 and 32x32 blocks meet 64 and 192 cycles only while the level consumers take a group
  about every cycle, because the datapath then has no spare cycle and `gve_xfm` starts a large block's
  second pass only as fast as the scan sends the block before it. With 10% random stalls on the level port,
  `make test-unit_xfm` reports 64.02 and 191.93 cycles per 16x16 and 32x32 block, against 64 and 192
  without stalls. `gve_rate` takes two cycles per group behind a four-entry FIFO, so dense large blocks are
  expected to take longer in the full decision. This is not measured.
- Each intra core fetches and filters its references before it predicts, without overlap (about 15 cycles
  per 8x8 block). With the full decision this is expected, but not yet measured, to exceed the plan's
  1,472 cycles per CTU for each core.
- `gve_dec` frees a recon slot once the CU's commit is accepted, and `gve_nbr` copies the slot after that.
  Intra jobs cannot overtake the copy, because their reference fetch waits for every accepted commit. An
  inter job's recon, which needs no reference fetch, could reach the same slot before the copy ends, so
  this must be closed before inter lands.
- The reference model's exhaustive-search mode is not implemented.
- The coverage, formal and mutant targets are not built yet.
- No timing or layout result exists for `gve_top`, and its synthesis figures leave out the logic that the
  restricted decision of the earlier release did not use. The full decision has not been synthesized.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, common library, units, macro simulation models, the file list `gve_top.f` |
| `dv/model/` | C reference encoder and decoder, command-line tool, DPI wrapper |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/tests/cases/` | the clip generator (clips are made at test time) |
| `doc/` | format, interface and architecture specifications, design review, verification plan |
| `sw/include/` | register header |
| `syn/` | synthesis and layout configuration |
