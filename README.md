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

## Status

The specification, the shared packages, the common library, the reference model and the testbenches are
in place. Of the eleven units, these are built and pass their own tests or checks:

| Unit | Built | Checked by |
| --- | --- | --- |
| `gve_xfm` transform and quantizer | all sizes, 8 samples per cycle | `unit_xfm` against the reference model |
| `gve_inv` inverse path | all sizes, 8 samples per cycle | `unit_inv` against the reference model |
| `gve_cabac` arithmetic coder | one context bin and four bypass bins per cycle | `unit_cabac`, `unit_cabac_ff_carry` |
| `gve_bin` binarizer | every syntax element | lint and elaboration only (tested at the top level) |

The top level `gve_top` is not assembled yet, so the top-level tests fail to build and are listed as known
issues. The remaining units are listed under known issues as not built.

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, gcc, Python 3 with NumPy and SciPy, and
ffmpeg with the DejaVu fonts. `.ci/run` installs ffmpeg, the fonts (Debian packages) and SciPy (PyPI).

```
make lint elab test
```

`make test` ends with one `N passed, N failed` line. A failing test that is listed in
`dv/known_issues.txt` is counted as failed but does not fail the target.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on every shipped top, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys `read_slang`, fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | unit tests, reference model self-tests, the SciPy transform check and the top-level tests |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Back-to-back 8x8 forward transforms | 16 cycles each | 15.83 cycles | `make test-unit_xfm` |
| Back-to-back 8x8 inverse transforms | 16 cycles each | 16.00 cycles | `make test-unit_inv` |
| Sustained coder rate | 1 context bin per cycle | 1.000 | `make test-unit_cabac` |
| Cycles per CTU at QP 22 to 37 | at most 5,200 | not measured (no top level) | `make test-top_intra_dc8` |
| Rate-distortion cost against exhaustive search | within 4% | not measured | none yet |
| SRAM per instance | at most 160 Kbit | not measured | `make synth` |

## Known issues

- The top level `gve_top` is not assembled, so every top-level test fails to build.
- `gve_regs`, `gve_fetch`, `gve_nbr`, `gve_intra`, `gve_dec`, `gve_rate` and `gve_pack` are not in the
  shipped build yet.
- 16x16 and 32x32 blocks take 71 and 202 cycles in `gve_xfm` and 72 and 200 cycles in `gve_inv`, against
  64 and 192 in the cycle budget, because each unit has one 16x16 level store.
- The reference model's exhaustive-search mode is not implemented.
- No synthesis or timing result exists for the shipped build.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, common library, units, macro simulation models, file lists |
| `dv/model/` | C reference encoder and decoder, command-line tool, DPI wrapper |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/tests/cases/` | the clip generator (clips are made at test time) |
| `doc/` | format, interface and architecture specifications, design review, verification plan |
| `sw/include/` | register header |
