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
- The full intra decision of the format specification. A pre-selection core ranks intra modes by 8x8
  Hadamard SATD one CTU ahead of decision. Decision costs three intra candidates per 8x8 CU and two per
  16x16 and 32x32 CU, compares each node with its split bottom-up, and regenerates a 16x16 or 32x32
  winner. Candidates are costed against CTU, quadrant and working context banks. The bitstream equals the
  reference encoder's byte for byte, and the C decoder rebuilds exactly the reconstruction that the block
  writes to memory, on ffmpeg clips with partial CTUs at the right and bottom edges and slices that start
  in the middle of a CTU row. `VERSION` reads 1.1.
- Transform and inverse transform for 4 to 32 points at 8 samples per cycle, with skewed eight-bank
  transposes and flip-flop ping-pong buffers for 8x8 and smaller blocks.
- Intra prediction cores for all 35 modes and every block size. A core fetches a CU's references once for
  all of its candidates.
- Arithmetic coder with one context bin and four bypass bins per cycle, and carry resolution through a
  counter of outstanding 0xFF bytes passed on as runs. The binarizer offers a bin in every cycle in which
  it has syntax, apart from two cycles each time the syntax FIFO fills again after running dry.
- Packer with slice headers from the queue entry, AXI4 bursts into the ring under the host read pointer,
  and recon write-out on its own ID that never waits for ring space.
- Abort and AXI error handling: one completion record per pushed job, with the failing job's status,
  `ABORTED` for the other jobs in flight and `DISCARDED` for queued jobs, and the failing burst's address
  in `ERR_ADDR`. Resets in the middle of read and write bursts are tested.
- A C reference encoder with the same decision and an exhaustive search over every intra mode and split,
  which is the baseline of the rate-distortion target.

## Running the checks

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, gcc, Python 3 with NumPy and SciPy, and
ffmpeg with the DejaVu fonts. `.ci/run` installs ffmpeg and the fonts from Debian's packages and SciPy from
PyPI, then runs the test command:

```
make lint elab test
```

`make test` first builds what several tests share (the reference model, the top-level testbenches and the
clips), then runs the tests side by side, half as many at a time as the machine has processors (set
`TEST_JOBS` to change it). It ends with one `N passed, N failed` line. A failing test that is listed in
`dv/known_issues.txt` is counted as failed but does not fail the target.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on `gve_top`, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys `read_slang` of `gve_top`, fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | unit tests, reference model self-tests, the SciPy transform check, the top-level tests and the mutants of the units that have their own testbench |
| `make test-<name>` | one test, for example `make test-top_full_decision` |
| `make rd-check` | the rate-distortion target on the reference model, outside `make test` |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, outside `make test` |
| `make mutants-top` | the mutant rows of the units without a testbench of their own, against `top_partial_ctu`, outside `make test` |
| `make mutant-eqy MUTANT_ID=<id>` | the eqy equivalence check of one mutant row |
| `make synth`, `make synth-timing`, `make synth-flops`, `make pnr` | the OpenROAD flow on ASAP7, outside CI (see `syn/README.rst`) |

The reference model's command-line tool (`build/model/gve_model`, built by `make model`) encodes and decodes
YUV files, so you can reproduce a test result outside the simulator.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per CTU in decision, no memory stalls, 256x144, worst clip and QP | at most 5,200 | 10,077 (noise, QP 22), missed. Per clip at QP 22, 27, 32 and 37: testsrc2 5,150 to 4,935, gradient 5,426 to 5,238, noise 10,077 to 6,664, scroll 4,951 to 4,709 | `make test-top_cycles_qp_sweep` |
| Cycles per CTU, whole slice, same runs | none | testsrc2 5,226 to 5,011, gradient 5,508 to 5,315, noise 10,194 to 6,754, scroll 5,019 to 4,777 | `make test-top_cycles_qp_sweep` |
| Cycles per CTU, 908 CTUs of 64x64 to 200x120 clips, default memory timing | none | 5,308 | `make test-top_intra_dc8` |
| Context bins coded per cycle by the coder with bins always offered | 1 | 1.000 | `make test-unit_cabac` |
| Context bins per cycle over a slice's coding time, noise 200x120, QP 22 | none | 0.254, with 0 cycles in which the coder held a context bin; decision supplies the syntax more slowly | `make test-top_coder_rate` |
| Longest run of 0xFF bytes resolved by a carry, bit-exact and decoded | at least 16 | 33 | `make test-top_carry_chain` |
| Back-to-back 8x8, 16x16 and 32x32 forward transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_xfm` |
| Back-to-back 8x8, 16x16 and 32x32 inverse transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_inv` |
| Back-to-back 8x8 intra candidates of one CU, from one prediction core | 8 cycles each | 8.0 cycles | `make test-unit_intra` |
| Mean J of the full decision against the exhaustive search, 4 clips at 4 QPs, reference model | at most 1.04 | 1.088, missed (worst gradient at QP 37, 1.476) | `make rd-check` |
| SRAM per instance | at most 160 Kbit | 134.25 Kbit in 15 macros, earlier release, see below | `make synth` |
| Cell area of `gve_top` at the slow corner, macros included | none | 70,258 um2, 489,394 cells, 60,088 flip-flops, earlier release | `make synth` |

The rate-distortion figure compares two runs of the reference model. The block's J equals the model's
full decision wherever the two are bit-exact, which `make test-top_full_decision` checks.

The synthesis figures of `gve_top` were taken on the restricted decision of the earlier release (every CU
8x8 DC), with which synthesis removes the 16x16 and 32x32 paths of `gve_xfm` and `gve_inv` and their
sixteen 64x20 transpose macros (20 Kbit; with them the macro total is 154.25 Kbit). The full decision has
not been synthesized as a whole yet. Unit by unit figures, with the pre-selection core and the storage
reductions of the packer and fetch unit, are in `syn/README.rst`.

## Known issues

- The cycle target is missed. On noise the decision takes 6,664 to 10,077 cycles per CTU and on gradient
  5,238 to 5,426, while testsrc2 and scroll stay within 5,200 (`make test-top_cycles_qp_sweep`). Each 8x8
  CU takes about 300 cycles: about 175 from the issue of a luma candidate to its cost, the three costs
  about 50 cycles apart, then about 88 cycles for the chroma job, because the CU's commit waits for the
  chroma cost and `gve_nbr` holds every reference fetch while a commit is queued. A 16x16 regeneration
  adds about 600 cycles, and a 32x32 cost-only job holds the pipe for about 200. `gve_rate` takes about 37
  cycles from the last levels of an 8x8 block to its rate, and its luma replay about 65 cycles per record.
- The rate-distortion target is missed on the reference model itself (`make rd-check`, mean 1.088). The
  format specification ranks a CU's candidates by luma cost alone and offers 16x16 and 32x32 CUs only
  planar, DC and the children's best modes. A model experiment (not committed) reached 1.033 by ranking
  16x16 and 32x32 candidates by luma plus chroma cost, taking the children's two best modes, adding modes
  10 and 26 at 32x32 and keeping three candidates at both sizes, at a cost of about 700 pre-selection
  cycles and 1,800 transform cycles per CTU.
- On an 8x8 picture the packer writes 4-beat recon bursts that span four picture rows, against the
  interface specification's one or two bursts per CTU row segment. The bytes are right
  (`make test-top_full_decision` fails only on this).
- Inter candidates are not built, so `gve_dec` costs intra candidates only. `gve_dec` has no port for a
  CU's candidate count and motion vectors from `gve_fetch`. P jobs with candidate packets are not tested
  and may stall, because `gve_fetch` frees candidate blocks by following inter jobs.
- Area. The pre-selection core holds about 6,600 flip-flops (two reference lines with smoothed copies,
  64 SATD accumulators, two `presel_t` registers), and `make synth SYN_TOP=gve_intra` gives 13,701
  flip-flops and 30,027 um2 for the intra unit. The smoothed line that each prediction core keeps added
  about 2,100 flip-flops. Storage beyond the microarchitecture's list was found, and not yet removed, in
  `gve_dec` (level slots of 5,208 bits against 3 Kbit, 2,560 bits of syntax FIFO side words in flip-flops),
  `gve_inv` (a second 16x16 level store of 3,072 bits), `gve_xfm` (3,840 bits of scan buffers against 3
  Kbit), `gve_nbr` (2,048 bits of column copies also held in the recon plane) and `gve_fetch` (three
  1,280-bit prefetch rings on the source read ports).
- Back-to-back 16x16 and 32x32 blocks meet 64 and 192 cycles only while the level consumers take a group
  about every cycle. With 10% random stalls on the level port, `make test-unit_xfm` reports 64.02 and
  191.93 cycles, and `gve_inv` loses cycles when its recon output stalls.
- A prediction core sends a reference request while its line is still in use only if the whole reply fits
  in the neighbor store's output queue and the core's skid buffer (6 beats). The references of 16x16 and
  32x32 luma and of 16x16 chroma are requested once the line is free. Nothing checks the 6-beat figure if
  the queue depth changes.
- `o_syntax_ready` of `gve_bin` and `o_cand_tready` of the candidate parser depend combinationally on
  their consumers' ready. The rate estimator's replay lanes still use the binarizer's older residual
  engine (`gve_bin_resid`), so the residual bin order is written twice.
- The packer buffers one bitstream burst, which relies on the coder making well under one byte per cycle.
- `gve_dec_tree.sv` has about 615 lines of logic, a little over the size at which a module is split.
  Regeneration costs are not compared with the costs of the first run.
- The exhaustive search decides bottom-up, so its J is not below the full decision's in every slice (2 of
  80 self-test slices are up to 0.46% above). Its self-test checks the totals and a lone 8x8 CU.
- The coverage and formal targets are not built. Of the 30 mutants, CI runs the 15 of `gve_cabac`, `gve_xfm`,
  `gve_inv`, `gve_nbr` and `gve_intra`, all killed by their units' testbenches except M16, which eqy proves
  equivalent (`make mutant-eqy MUTANT_ID=M16`). The 15 of the units without a testbench of their own run
  only in `make mutants-top`, because each needs its own top-level build. Of these, M06, M07, M11, M15 and
  M31 are killed by `top_partial_ctu`. M09 and M12 survive and are the two waivers allowed: no top-level
  test sends a candidate packet, and M12 moves the rate estimate by one bin without changing a decision. M17
  (expected equivalent, not proved) and M19 (a reset value) also survive, which is a miss. Six rows had not
  finished a run. The mutant step of `make test` has not been timed as a whole.
- No timing or layout result exists for `gve_top` with the full decision. Each unit synthesized alone on
  the earlier release meets 3,125 ps at the slow corner before layout (`make synth-timing`).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, common library, units, macro simulation models, the file list `gve_top.f` |
| `dv/model/` | C reference encoder and decoder, command-line tool, DPI wrapper |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | the mutant table (deliberate test bugs) and the scripts that draw and run it |
| `dv/tests/cases/` | the clip generator (clips are made at test time) |
| `doc/` | format, interface and architecture specifications, design review, verification plan |
| `sw/include/` | register header |
| `syn/` | synthesis and layout configuration |
