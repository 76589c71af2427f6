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
- Inter decision in P slices. Decision takes each CU's candidate entry from the stream, costs up to two
  inter candidates per CU after its intra modes with the motion vector difference against the predictor
  of the decided neighbours, frees candidate blocks as they lose or are spent, names the 32x32 luma winner
  and regenerates 16x16 and 32x32 inter winners. P slices equal the reference encoder's bytes under
  back-to-back and throttled streams, random memory timing, queued jobs, aborts during the 32x32 chroma
  hold, resets mid-packet and malformed packets (`make test-top_inter_decision` and the other
  `top_inter_*` and packet tests).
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
| `make rd-check` | the rate-distortion target on the reference model, outside `make test`; `RD_ARGS` adds decision variants, a hold-out size or `--intra-only` |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, outside `make test` |
| `make mutants-top` | the mutant rows of the units without a testbench of their own, against `top_partial_ctu`, outside `make test` |
| `make mutant-eqy MUTANT_ID=<id>` | the eqy equivalence check of one mutant row |
| `make mutant-seq MUTANT_ID=<id>` | the sequential equivalence check of one mutant row from equal initial states, for a changed reset value |
| `make synth`, `make synth-timing`, `make synth-flops`, `make pnr` | the OpenROAD flow on ASAP7, outside CI (see `syn/README.rst`) |

The reference model's command-line tool (`build/model/gve_model`, built by `make model`) encodes and decodes
YUV files, so you can reproduce a test result outside the simulator.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per CTU in decision, no memory stalls, 256x144, worst clip and QP | at most 5,200 | 6,698 (noise, QP 22), missed on noise only. At QP 22, 27, 32 and 37: testsrc2 4,272, 4,238, 4,187, 4,141; gradient 4,728, 4,551, 4,481, 4,447; noise 6,698, 6,687, 6,460, 5,793; scroll 4,136, 4,077, 4,024, 3,982 | `make test-top_cycles_qp_sweep` |
| Cycles per CTU, whole slice, same runs | none | testsrc2 4,365 to 4,233, gradient 4,826 to 4,540, noise 6,829 to 5,897, scroll 4,207 to 4,053 | `make test-top_cycles_qp_sweep` |
| Cycles per CTU, 908 CTUs of 64x64 to 200x120 clips, default memory timing | none | 4,482 | `make test-top_intra_dc8` |
| Cycles per CTU in decision, P frames with two candidates per CU, no memory stalls, 256x144 | at most 5,200 | missed: at QP 22, 27, 32 and 37 scroll 5,832, 5,869, 5,953, 5,914; testsrc2 5,892, 5,765, 5,769, 5,681 | `make test-top_cycles_inter` |
| Context bins coded per cycle by the coder with bins always offered | 1 | 1.000 | `make test-unit_cabac` |
| Bin beats per cycle from the binarizer, syntax always offered and bins always taken | 1 | 1.000, with 2.64 bins and 0.40 context bins per cycle on dense, sparse and large-level slices | `make test-unit_bin` |
| Context bins per cycle over a slice's coding time, noise 200x120, QP 22 | none | 0.372, with 0 cycles in which the coder held a context bin; decision supplies the syntax more slowly | `make test-top_coder_rate` |
| Longest run of 0xFF bytes resolved by a carry, bit-exact and decoded | at least 16 | 33 | `make test-top_carry_chain` |
| Back-to-back 8x8, 16x16 and 32x32 forward transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_xfm` |
| Back-to-back 8x8, 16x16 and 32x32 inverse transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles | `make test-unit_inv` |
| Back-to-back 8x8 intra candidates of one CU, from one prediction core | 8 cycles each | 8.0 cycles | `make test-unit_intra` |
| Mean J of the full decision against the exhaustive search, 4 clips at 4 QPs, reference model | at most 1.04 | I frames 1.0713, missed (worst gradient at QP 37, 1.248); P frames with the model's motion search, both searches from the same reference and candidates, 1.0253, met (worst gradient at QP 37, 1.119); per clip and QP in the verification plan | `make rd-check` |
| SRAM per instance | at most 160 Kbit | 154.25 Kbit in 31 macros, commit 65a0b7a | `make synth` |
| Cell area of `gve_top` at the slow corner, macros included | none | 116,492 um2, 873,408 cells, 86,009 flip-flops, commit 65a0b7a | `make synth` |
| Worst setup slack of `gve_top` at the slow corner before layout, 3,125 ps clock | at least 0 | -896.1 ps, 17 failing endpoints, commit 65a0b7a; both failing paths have been pipelined since, and the whole block has not been timed again; see below | `make synth-timing` |

The rate-distortion figure compares two runs of the reference model. The block's J equals the model's
full decision wherever the two are bit-exact, which `make test-top_full_decision` checks.

The synthesis figures of `gve_top` come from commit 65a0b7a, which runs the full decision, before
the storage reductions of the intra predictors, the transform level block, the pre-selection source
ring and the inverse level store, and before the inter path. Eight of its 17 failing endpoints are the DC
value of a pre-selection line (-896.1 ps), which a later commit adds as a balanced tree. The other nine
end in the CTU split total of `gve_dec_choice` (-395.1 ps), which now adds the quadrant's total one cycle
after the quadrant's comparison. On commit 6e9b475, which holds both changes, `make synth-timing
SYN_TOP=gve_intra` and `make synth-timing SYN_TOP=gve_dec` report no failing endpoint (951.2 ps and
445.3 ps, port delays included). `make synth SYN_TOP=gve_top` on that commit had not finished technology
mapping after 2 hours 6 minutes and was stopped, so the whole block has not been timed again. Unit by
unit figures are in `syn/README.rst`.

## Known issues

- The cycle target is missed on noise, where the decision takes 5,793 (QP 37) to 6,698 (QP 22) cycles per
  CTU. Testsrc2, gradient and scroll stay within 5,200 at every QP (`make test-top_cycles_qp_sweep`). On
  noise the chain of an 8x8 CU runs through the previous CU's luma replay: a CU's record is written only
  once its chroma cost is back (about 130 cycles after the chroma job is issued), and the luma lane then
  walks its context bins at one per cycle (about 3,200 per CTU at QP 22). The next CU's candidates wait for
  it in `gve_rate` (about 1,550 cycles of gate wait per CTU at QP 22, measured with `+cycle_profile` on
  `top_cycles_qp_sweep`). Writing the luma part of a record at the decision and a lane of two context bins
  per cycle are the remedies left to try.
- The rate-distortion target is missed on intra frames of the reference model itself (`make rd-check`, mean
  1.0713, worst gradient at QP 37 with 1.248). Oracle variants of the model put most of the excess on the
  choice between the two kept 32x32 modes: with the two of lowest real luma J the mean would be 1.0454, and
  with chroma ranked as well 1.0263. No pre-selection variant within the requirements (3 candidates kept at
  8x8 and 2 at 16x16 and 32x32, chroma costed for the winner only, at most 516 SATD blocks per CTU) reaches
  1.04. The best at 256x144, which ranks 16x16 and 32x32 modes by clipped Hadamard energy, widens the 32x32
  search and adds chroma estimates, gives 1.0464, but 1.0641 at 200x120 against 1.0596 for the default. The
  variants that reach 1.04 keep 3 candidates at 32x32 and cost the chroma of every 32x32 candidate. The
  figures are in the verification plan, section Rate-distortion check.
- Inter candidates of an 8x8 CU are issued only after the decision of the CU before it, because
  `gve_rate` holds a working-bank job until that CU's luma replay, which waits for the CU's chroma cost.
  `gve_dec` therefore never sets `mvp_late` and keeps the predictor hand-over to `gve_rate` low. With four
  level and recon slots, an 8x8 CU with two inter candidates waits for slots freed by the CU before it and
  by its own results. In a P slice the last 32x32 luma candidate is issued only once every quadrant is
  decided, so that the frees of the quadrants reach `gve_fetch` before the 32x32 chroma hold ends.
- The cycle target is missed on P frames (`make test-top_cycles_inter`, 5,681 to 5,953 cycles per CTU with
  two candidates on every CU). An 8x8 CU puts five luma jobs on the chain instead of three, and its fourth
  and fifth jobs wait for slots. More level and recon slots, or writing the luma part of a record at the
  decision, would shorten the chain.
- Area. `make synth SYN_TOP=gve_intra_presel` gives 7,206 flip-flops and 15,020 um2 of cells for the
  pre-selection core (two reference lines with smoothed copies, 64 SATD accumulators, two `presel_t`
  registers). `make synth SYN_TOP=gve_intra`, run before the pre-selection lists were widened, gives 13,533
  flip-flops and 30,718 um2 for the intra unit, of which 2,311 flip-flops are the reference line, smoothed
  copy and availability bits of each prediction core. The quantizer's level block of `gve_xfm` now holds
  four 8x8 quarters (3,072 flip-flops in `make synth SYN_TOP=gve_xfm`). The level slots of
  `gve_dec` now keep only the levels and one set of block fields per block (4,812 flip-flops, down from
  5,208), and its syntax FIFO reads two beats ahead instead of four (`make synth SYN_TOP=gve_dec`: 13,356 to
  12,540 flip-flops with the inter path). Storage beyond the microarchitecture's list was found, and not yet
  removed, in `gve_dec` (2,580 flip-flops of syntax FIFO side words, which two more 64x20 macros would hold,
  and an 876-flip-flop level FIFO in front of the slots), `gve_nbr` (2,048 bits of column copies also held
  in the recon plane) and `gve_inv` (a reorder buffer of 1,197 flip-flops that the storage list does not
  name). In `gve_fetch` the source prefetch rings of the transform and inverse
  ports keep five 256-bit words each, which a 32-wide strip needs at full rate, and that of the
  pre-selection port three. `gve_inv` no longer keeps a second 16x16 level store. Its first pass reads the
  level columns from the quantizer's level block of `gve_xfm`, which holds a block until both the scan and
  `gve_inv` are done with it (synthesis notes, section Shared level block).
- Back-to-back 16x16 and 32x32 blocks meet 64 and 192 cycles only while the level consumers take a group
  about every cycle. With 10% random stalls on the level port, `make test-unit_xfm` reports 63.96 and
  192.07 cycles, and `gve_inv` loses cycles when its recon output stalls.
- A prediction core sends a reference request while its line is still in use only if the whole reply fits
  in the neighbor store's output queue and the core's skid buffer (6 beats). The references of 16x16 and
  32x32 luma and of 16x16 chroma are requested once the line is free. Nothing checks the 6-beat figure if
  the queue depth changes.
- `o_syntax_ready` of `gve_bin` and `o_cand_tready` of the candidate parser depend combinationally on
  their consumers' ready. `gve_fetch` reports a malformed packet and a read error response from the
  accepted beat itself, so paths run from `i_cand_tdata` and `i_axi_rresp` through `gve_fetch` into the
  abort registers of `gve_regs`. `gve_top` has not been timed with them. The rate estimator's replay lanes walk the residual context bins with a
  walker of their own (`gve_rate_walk`), so the residual bin order is written twice. The walker, the
  binarizer and the cost engine share the capture of a group in coding order and the coded group
  neighbours from `gve_bin_pkg`.
- `gve_bin` holds `o_syntax_ready` high in reset cycles. No beat offered then reaches the next slice in
  `make test-unit_bin`, and the syntax FIFO offers nothing in reset, but the unit's own port does not
  refuse transfers while it is in reset. `gve_regs` drives `o_ring_size` to zero for one cycle after each
  write of `RING_BASE` or `RING_SIZE`, while the register reads back the new value at once.
- The ports between `gve_regs` and the other units (start, done, idle, stop and flush) have no cycle-level
  specification. `make test-unit_regs` therefore compares the completion records, the entries and the
  interrupts eight cycles after a completion report and after the flush of an abort, not in the cycles in
  between, and it reports every job done in push order with status `OK`.
- The packer buffers one bitstream burst, which relies on the coder making well under one byte per cycle.
- `gve_pack` relies on `i_stop` staying high through the flush of an abort, as `gve_regs` drives it. With
  the stop low in the flush cycle, the packer presents a stale 16-beat bitstream AW in the cycle after the
  flush, and its assertion "write data not buffered for its burst" fires. `make test-unit_pack` therefore
  keeps the stop up through the flush. It also allows one cycle from an AW handshake to the burst's first W
  beat, which the packer takes, although the interface specification says that W beats wait for nothing
  but `i_axi_wready`.
- `gve_dec_tree.sv` has about 620 lines of logic, a little over the size at which a module is split.
  Regeneration costs are not compared with the costs of the first run.
- The exhaustive search decides bottom-up, so its J is not below the full decision's in every slice (2 of
  80 self-test slices are up to 0.46% above). Its self-test checks the totals and a lone 8x8 CU.
- The coverage and formal targets are not built. Of the 30 mutants, CI runs the 28 of `gve_cabac`, `gve_xfm`,
  `gve_inv`, `gve_nbr`, `gve_intra`, `gve_regs`, `gve_rate`, `gve_pack` and `gve_fetch`, which their units'
  testbenches kill, apart from M16, which eqy proves equivalent (`make mutant-eqy MUTANT_ID=M16`), and M25,
  a reset value that `make mutant-seq MUTANT_ID=M25` proves equivalent. The 2 rows of `gve_dec` run only in
  `make mutants-top`, because `gve_dec` has no testbench of its own and each row needs its own top-level
  build. M07 is killed by `top_partial_ctu`, and M17 (expected equivalent, eqy did not finish) survives and
  is the one waiver. The mutant step of `make test` took 1,068 s of a 1,876 s `.ci/run` on 8 cores, two rows
  at a time.
- `gve_top` has not been synthesized or timed since commit 65a0b7a (-896.1 ps, 17 failing endpoints). Its
  two failing paths are pipelined and pass in their units, but a run of the whole block on commit 6e9b475
  did not finish, and the inter path, the shared level block and the fetch error paths have come in
  since. The same 65a0b7a run holds 86,009 flip-flops, the largest groups being the prediction cores of
  `gve_intra` (8,190), pre-selection (7,191), the level slots of `gve_dec` (6,000), the context banks of
  `gve_rate` (5,613), the scan of `gve_xfm` (4,384), the job queue of `gve_regs` (3,798) and the syntax
  FIFO of `gve_dec` (3,662) (`make synth-flops SYN_TOP=gve_top SYN_DEPTH=2`). No layout of the full
  decision has been run.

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
