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
  CTU carries its job index through the pipeline, so a job with other parameters can enter the pipeline
  while the job before it is still in flight.
- The full intra decision of the format specification. A pre-selection core ranks intra modes by 8x8
  Hadamard SATD one CTU ahead of decision and keeps three modes per 8x8 CU and two per 16x16 and 32x32
  CU. At 16x16 and 32x32 it ranks planar, DC, modes 10 and 26 and the first two modes of each child, and
  issues planar, DC and mode 10 of a 16x16 or 32x32 CU before its children are final. Decision costs
  every kept mode of a CU, and in P slices its inter candidates after them, ranks them on luma J and costs
  the chroma of the winner only, the same in I and P slices. It issues a quadrant's 16x16 candidates right
  after its first 8x8 CU. In I slices the first 32x32 candidate goes into the wait of a quadrant's last
  8x8 CU and the second follows at the quadrant's close, and in P slices a CTU's last 32x32 candidate
  goes once the 8x8 CUs of its last quadrant are decided. Decision compares each node with its split
  bottom-up, stops a quadrant's split path early once it cannot beat the 16x16 winner (dropping its
  jobs in flight), and regenerates a 16x16 or 32x32 winner. Candidates are costed against CTU, quadrant and working context banks. An 8x8 CU's record is
  written in a luma part at its luma decision and a chroma part once its chroma cost is back, and each part
  is replayed into its half of the working bank at once, the luma half at two context bins per cycle. The
  bitstream equals the
  reference encoder's byte for byte, and the C decoder rebuilds exactly the reconstruction that the block
  writes to memory, on ffmpeg clips with partial CTUs at the right and bottom edges and slices that start
  in the middle of a CTU row. `VERSION` reads 1.1.
- Inter decision in P slices. Decision takes each CU's candidate entry from the stream, costs up to two
  inter candidates per CU after its intra modes with the motion vector difference against the predictor
  of the decided neighbours, issues the next 8x8 CU's inter candidates ahead of the current decision with
  the predictor handed to the rate estimator at that decision, frees candidate blocks as they lose or are
  spent, names the 32x32 luma winner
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
- Packer with slice headers from the queue entry, AXI4 bursts into the ring under the host read pointer
  with each burst's W beats from the cycle after its AW is presented (never waiting for AWREADY),
  and recon write-out on its own ID that never waits for ring space.
- Abort and AXI error handling: one completion record per pushed job, with the failing job's status,
  `ABORTED` for the other jobs in flight and `DISCARDED` for queued jobs, and the failing burst's address
  in `ERR_ADDR`. Resets in the middle of read and write bursts are tested.
- A C reference encoder with the same decision and an exhaustive search over every intra mode and split,
  which is the baseline of the rate-distortion target, and decision variants for the rate-distortion study.
- Verification: unit testbenches of the hardest units, top-level tests against the reference model over
  DPI, which also fail on any chosen-cost violation or context-bank mismatch that the model counts in its
  own encode, checks of the early stop against the model's stop points with slot and candidate-block counts
  at every CTU end, a check of every start of decision against the job-gap rule, formal proofs of the FIFOs, the job queue and its abort bound, the coder's range and the AXI drains,
  bounded checks of the syntax FIFO's regions and the candidate buffer, with the same properties as
  concurrent assertions in simulation, line, branch and cover-point coverage, and 30 mutants.
  `make test-top_regen_cost_check` (seed 5) drives 358 regenerated 16x16 and 32x32 winners of I and P
  slices (commit 3addf65) under random memory and stream timing through the assertions that a regenerated winner costs
  exactly what its cost-only run cost. A seed sweep outside CI (`make sweep`) runs the randomized
  top-level tests at many seeds and `top_sweep`, one case per seed: a clip window from 8x8 to 320x192, I
  and P frames at QP 0 to 51, random slices and memory and stream timing. It writes each failure's seed
  and rerun command to `build/sweep/failures.txt`.

## Running the checks

You need Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with yices,
bitwuzla and yosys-abc, Verible, gcc, Python 3 with NumPy and SciPy, and ffmpeg with the DejaVu fonts.
`.ci/run` installs ffmpeg, the DejaVu fonts and ccache from Debian's packages and SciPy from PyPI, then runs the test
command:

```
make lint elab test COVERAGE=1
```

`make test` first builds what several tests share (the reference model, the top-level testbenches and the
clips), then runs the tests side by side, half as many at a time as the machine has processors (set
`TEST_JOBS` to change it). It ends with one `N passed, N failed` line.

A test that measures a target prints one line per figure, exactly `MET name: value` or `MISS name: value` from
the first character of the line. The name is the test's own, a dot and the figure's in lower case (for example
`top_cycles_inter.cycles`), and a test reports each figure once. Every other line whose first word is `MET` or
`MISS`, for example one with a leading space or a null byte, one without the colon or the value, one named for
another test, or a second report of a figure, is counted as unparsed and fails `make test`.
`make test-runner_check` runs the runner on made-up logs of these forms. A missed figure alone does not fail
its test, because every other check of the test must still pass. `make test` fails on a test that reports
`FAIL`, a simulator error or a failed assertion, exits with an error or prints no `PASS`, and on a missed
figure that `dv/known_issues.txt` does not name. That list holds one name and its reason per line, where the
name is a test, a figure or an item outside `make test` (for example `pnr`). A listed figure that misses is
reported as a known issue. A listed figure that a test of the run does not report fails the target as not
measured. A failing test that is listed by its own name is counted as failed but does not fail the target.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on `gve_top`, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys `read_slang` of `gve_top`, fails on latches, combinational loops, undriven or multiply driven nets |
| `make test` | unit tests, reference model self-tests, the SciPy transform check, the rate-distortion check (`rd_check`), the top-level tests, the formal proofs (`formal`), all 30 mutant rows and the line and branch coverage of the unit tests (`coverage_units`, at least 90% each); with `COVERAGE=1`, as in `.ci/run`, the top-level testbenches are built with coverage too, and it ends with the whole coverage check (`coverage`) instead |
| `make coverage` | top-level coverage and the cover points. It runs the simulated tests with line, branch and user coverage (or merges the data of a `make test COVERAGE=1`), and checks 90% of the RTL's lines and branches and the cover points of the verification plan |
| `make formal` | every SymbiYosys proof and bounded check in `dv/formal/`, one line each with its engine and `proved` or the depth it reached, including the candidate buffer check that `make test` leaves out |
| `make test-<name>` | one test, for example `make test-top_full_decision`; `TB_SEED` and `TB_PLUSARGS` (for example `+cycle_report_size`) reach a top-level test's simulator |
| `make rd-check` | the rate-distortion target on the reference model, judged on the clip sets that no decision variant was chosen on, and in `make test` as the test `rd_check`, because it takes about 76 s on two processors; `RD_ARGS` adds decision variants (a field sets both slice types, or one with `I:` or `P:`), `--set` to run some sets only, or `--intra-only` |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, outside `make test` |
| `make mutants-top` | the mutant rows of `gve_dec`, `gve_regs`, `gve_bin` and `gve_pack` against `top_partial_ctu`, outside `make test` |
| `make mutant-eqy MUTANT_ID=<id>` | the eqy equivalence check of one mutant row |
| `make mutant-seq MUTANT_ID=<id>` | the sequential equivalence check of one mutant row from equal initial states, for a changed reset value |
| `make synth`, `make synth-timing`, `make synth-flops`, `make pnr` | the OpenROAD flow on ASAP7, outside CI (see the synthesis and layout notes) |
| `make gls` | outside CI: the netlist of `make synth SYN_TOP=gve_top` started from X in Icarus, with reads of ID and STATUS after reset and the reset levels of the handshake and interrupt outputs (`gls-xcheck`), and an intra picture and an intra plus P picture on the netlist in Verilator (`gls-top`), see the synthesis and layout notes, section Gate-level simulation |
| `make sweep` | outside CI: every test of `SWEEP_TESTS` at every seed of `SWEEP_SEEDS` on one build, `SWEEP_JOBS` (2) runs at a time, one line per run; fails on any failing run |
| `make format-check` | Verible `--verify` on every `.sv`, `.svh` and `.v` file under `rtl/` and `dv/` |

The reference model's command-line tool (`build/model/gve_model`, built by `make model`) encodes and decodes
YUV files, so you can reproduce a test result outside the simulator.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per CTU in decision of I slices, no memory stalls, 256x160 (every CTU of full height): from the start of decision of the slice's first CTU to the commit of its last, over the CTU count. The worst of seven clips at four QPs is judged as `top_cycles_qp_sweep.cycles` | at most 5,200 | missed: 3,872 to 5,834, worst binary noise (every sample 0 or 255) at QP 22, and smooth waves at QP 22 take 5,246. At QP 22, 27, 32 and 37: testsrc2 4,078, 4,055, 4,110, 4,076; gradient 4,886, 4,551, 4,326, 4,350; noise 5,144, 5,138, 5,067, 4,981; scroll 3,885, 3,872, 3,936, 3,901; uniform noise 5,196, 4,651, 4,217, 5,143; waves 5,246, 5,150, 4,998, 4,815; binary noise 5,834, 5,161, 4,631, 4,215. Between recon writes at the AXI port, uniform noise at QP 22 takes 5,228, waves 5,253 and binary noise 5,883 (commit 9046912) | `make test-top_cycles_qp_sweep` |
| The same at 256x144, whose last CTU row is 16 lines high | none | 3,358 to 5,244: testsrc2 3,564 to 3,677, gradient 3,776 to 4,262, noise 4,421 to 4,574, scroll 3,358 to 3,441, uniform noise 3,791 to 4,671, waves 4,218 to 4,619, binary noise 3,791 to 5,244 (commit 9046912) | `make test-top_cycles_qp_sweep TB_PLUSARGS=+cycle_report_size` |
| Cycles per CTU, 908 CTUs of 64x64 to 200x120 clips, default memory timing | none | 3,733 (commit 3addf65) | `make test-top_intra_dc8` |
| Cycles per CTU in decision of P slices with the two candidates of the testbench's motion search on every CU, no memory or stream stalls, 256x160, counted as for I slices. The worst of two clips at four QPs is judged as `top_cycles_inter.cycles` | at most 5,200 | missed: 5,100 to 5,440, worst scroll at QP 32; scroll 5,307, 5,260, 5,440, 5,315 and testsrc2 5,438, 5,266, 5,231, 5,100 at QP 22, 27, 32 and 37 (commit 6eaaf2c) | `make test-top_cycles_inter` |
| The same at 256x144 | none | 4,485 to 4,784 (commit 6eaaf2c) | `make test-top_cycles_inter TB_PLUSARGS=+cycle_report_size` |
| Cycles per CTU of P slices with two candidates on every CU drawn within 3 samples of a base vector (the first at the base in 3 CUs of 4 where the case says so), no memory or stream stalls, 256x160: the spacing of the first recon write of consecutive CTUs at the AXI port (AW handshakes, first CTU to last, over the CTU count less one). The worst of five cases is judged as `top_cycles_inter_motion.cycles` | at most 5,200 | missed: 5,252 to 6,705, worst the dense_text clip at QP 22 with both candidates within 3 of (-9, 3), where no inter CU wins. At QP 22, scroll 5,252 with candidates at its motion (+4, 0) and 5,314 away from it, dense_text 5,787 and 6,705; testsrc2 at QP 37 with candidates around (-3, -2), which mostly miss its still content, 5,589. The decision span of each slice is within 22 cycles of these (commit dffe546) | `make test-top_cycles_inter_motion` |
| Pre-selection cycles of the slowest CTU of the worst case of 480 SATD blocks, from the CTU's handshake to its result, source never stalls, judged as `unit_presel_worst.cycles` | at most 3,840 (microarchitecture specification, section Intra pre-selection) | missed: 4,007 (commit 1e9257b) | `make test-unit_presel_worst` |
| Gap from the final commit of a job's last CTU to the next queued job's first start of decision | 3 cycles once that CTU's pre-selection has ended (microarchitecture specification, section CTU pipeline) | 3 cycles at 8 of 14 job boundaries, and every start of decision at the rule's edge (commit 1e9257b) | `make test-top_job_gap` |
| Context bins coded per cycle by the coder with bins always offered | 1 | 1.000 (commit 1e9257b) | `make test-unit_cabac` |
| Bin beats per cycle from the binarizer, syntax always offered and bins always taken | 1 | 1.000, with 2.64 bins and 0.40 context bins per cycle on dense, sparse and large-level slices (commit 1e9257b) | `make test-unit_bin` |
| Context bins per cycle over a slice's coding time, noise 200x120, QP 22 | none | 0.522, with 0 cycles in which the coder held a context bin; decision supplies the syntax more slowly (commit 3addf65) | `make test-top_coder_rate` |
| Longest run of 0xFF bytes resolved by a carry, bit-exact and decoded | at least 16 | 33 (commit 1e9257b) | `make test-top_carry_chain` |
| Back-to-back 8x8, 16x16 and 32x32 forward transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles (commit 1e9257b) | `make test-unit_xfm` |
| Back-to-back 8x8, 16x16 and 32x32 inverse transforms | 16, 64 and 192 cycles each | 16.00, 64.00 and 192.00 cycles (commit 1e9257b) | `make test-unit_inv` |
| Back-to-back 8x8 intra candidates of one CU, from one prediction core | 8 cycles each | 8.0 cycles (commit 1e9257b) | `make test-unit_intra` |
| Context bins per busy cycle of the luma replay lane of `gve_rate` | 2 per cycle at most | 1.83 (sparse) to 1.96 (dense), 1.92 on runs of one context, commit ba10b5e | `make test-unit_rate_lane` |
| Mean J of the full decision against the exhaustive search, reference model, over the 32 clip and QP pairs at 256x144 on which no decision variant was chosen (second and third sets) | at most 1.04 | I frames 1.0613, missed, and P frames 1.0198, met (commit 32c9506). Second set 1.0470 and 1.0160, third set 1.0755 and 1.0237, worst ramp at QP 27 (1.3038) and bars at QP 37 (1.0705). Not judged, because the decision was chosen on them: the tuning clips give 1.0724 and 1.0268, and 1.0564 and 1.0254 at 200x120. Per clip and QP in the verification plan | `make rd-check` (`rd_check` in `make test`) |
| SRAM per instance | at most 160 Kbit | 154.25 Kbit in 31 macros, commit 9558f6e | `make synth` |
| Cell area of `gve_top` at the slow corner, macros included | none | 94,436.6 um2 (86,362.4 without macros), 697,236 cells, 69,232 flip-flops, commit 9558f6e | `make synth` |
| Worst setup slack of `gve_top` at the slow corner before layout, 3,125 ps clock | at least 0 | 433.6 ps, no failing endpoint, commit 9558f6e, on a path from the luma replay lane of `gve_rate` into its working bank | `make synth-timing` |
| Seed sweep of the randomized top-level tests | none | 280 runs with no failure, the 18 default tests at seeds 2 to 11 and `top_sweep` at seeds 12 to 111, the largest a 312x192 I frame of testsrc2 in one slice of 60 CTUs; commit d02c08f | `make sweep` |
| Formal proofs at small sizes | none | 11 proved and the syntax FIFO checked to depth 12 with no failure in `make test` (commit 8ad27aa), and the candidate buffer checked to depth 24 with no failure in `make formal` (commit 648e6fb, 644 s) | `make formal` |
| `.ci/run` on this machine, clean clone, empty HOME | about 30 minutes | missed: 38 min 10 s confined to four processors (`taskset -c 0-3`, beside layouts), commit 4491a5b, and 52 min 48 s confined to two (row below); not run on all eight processors without other work beside it | `make lint elab test COVERAGE=1` in `.ci/run` |
| `.ci/run` confined to two processors, clean clone, empty HOME | well under two hours | 52 min 48 s (`taskset -c 0,1`, every other process kept off those two processors, layouts on the other six), commit 2d1a893, with 5,993 s of processor time in the tests (80 passed, with the five listed figure misses) | `make lint elab test COVERAGE=1` in `.ci/run` |
| Line and branch coverage of the RTL compiled by the unit tests, unit tests only | at least 90% each | checked in every `make test` without `COVERAGE=1`, where the whole check below takes its place | `make test-coverage_units` |
| Line and branch coverage of the RTL, all tests | at least 90% each | 99.3% of lines (7,414 of 7,468) and 99.0% of branches (2,417 of 2,442), all 252 cover points hit and none waived, commit 4799f68 | `make test COVERAGE=1` in `.ci/run` |

The rate-distortion figure compares two runs of the reference model. The block's J equals the model's
full decision wherever the two are bit-exact, which `make test-top_full_decision` checks.

`make synth SYN_TOP=gve_top` keeps each unit as a module of its own and maps it with the flow's area script.
On commit 9558f6e, whose RTL differs from that of this README in comments, in the place of one
elaboration check and in an assertion of `gve_fetch` that synthesis does not read, it took 25 min 32 s
and 3.6 GB on three processors beside layouts and testbench builds. The flip-flops and cell area of each
unit are in the synthesis and layout notes, section Measured results, and the area by submodule of
`gve_intra`, `gve_xfm`, `gve_inv` and `gve_rate` in the sections after it.

## Known issues

- The cycle target is missed at 256x160, where every CTU is of full height, on P frames (`make
  test-top_cycles_inter`, 5,100 to 5,440 cycles per CTU, worst scroll at QP 32, commit 6eaaf2c). At
  256x144 they take 4,485 to 4,784. The CTU's last 32x32 candidate goes out once the 8x8 CUs of its last
  quadrant are decided, but the CTU still waits about 720 to 990 cycles per CTU for its 32x32 costs, and
  the 4-entry job FIFOs of `gve_rate` and `gve_inv` are full for most of each CU's issue, filled by
  look-ahead candidates that wait for the luma replay, which makes the gap of about 67 to 87 cycles from a
  decision to the next CU's first issue. The early stop (microarchitecture specification, section Early
  stop) takes about 300 to 650 cycles per CTU off P slices.
- The cycle target is missed on I frames at 256x160 on two of the 28 clip and QP pairs of `make
  test-top_cycles_qp_sweep` (commit 9046912). Binary noise, where every sample is 0 or 255, takes 5,834
  cycles per CTU in decision at QP 22 (5,883 between recon writes). Its 5,911 bin beats per CTU (`make
  test-top_coder_rate TB_PLUSARGS="+coder_clip=binary +coder_width=256 +coder_height=160"`, commit
  a8dc06b) take the coder alone past 5,200 cycles at one beat per cycle, no quadrant stops early, the
  luma replay lane is busy 3,341 cycles per CTU and the 8x8 CU chain averages 303 cycles per CU. Smooth
  waves take 5,246 at QP 22, with 3.73 quadrant regenerations per CTU and 1,132 cycles per CTU in which
  the 8x8 issue waits for room in the pipe. Uniform noise at QP 22 takes 5,196 in decision and 5,228
  between recon writes, and the noise clip 5,144. These are the worst of the seven clips measured, not a
  bound on legal content. The seed sweep on the current decision (commit d02c08f) ran pictures up to 312x192,
  and no 1920x1080 picture has been coded on it.
- With candidates drawn around a base vector (`make test-top_cycles_inter_motion`), P slices take 5,252 to
  6,705 cycles per CTU between recon writes (commit dffe546), worst on the dense_text clip at QP 22 with both candidates within 3 samples of (-9, 3),
  where every CU is intra, and 5,787 on the same clip with candidates at its motion.
- Pre-selection takes 8 cycles per SATD block plus about 170 to 250 idle cycles per CTU. A CTU of the worst
  case of 480 blocks takes 4,007 cycles, above its budget of 3,840 and below the decision's 5,200 (`make
  test-unit_presel_worst`, a listed known issue). At 480 blocks the SATD alone fills the budget, so
  meeting it needs the next CTU to start beside the last one's drain or the 8x8 chain to stay busy, and
  neither is built.
- Planned tests not built: `top_reset_one_of_two` and `top_reset_random` (`dv/known_issues.txt`,
  `planned_tests`). A reset in the middle of an APB access runs only in `unit_regs`, apart from the push
  whose access phase is under way in the last reset cycle in `top_push_at_reset_edge`.
  `top_random_traffic` runs four random cases back to back on fixed case seeds, and `top_sweep` one case
  per seed.
- The fifth slot pair costs about 1,250 flip-flops in `gve_dec` (an estimate from the slot levels of a
  synthesized variant). On commit 3c323e1 the level slots hold 6,490 flip-flops (`make synth-flops
  SYN_TOP=gve_top SYN_DEPTH=2`), with the level FIFO in front of them cut from four groups to two. Two
  groups cost up to 69 cycles per CTU, on noise at QP 22, in `make test-top_cycles_qp_sweep` (4,719 on
  commit 8a90878, against 4,650 with four groups on commit a63d5f6), and at most one on P frames. On
  commit 648e6fb a FIFO of three groups cost 34 cycles on the same clip.
- The rate-distortion target is missed on I frames. With the requirements' candidate counts and chroma
  rule, `make rd-check` gives a mean ratio of 1.0613 on the I frames of the judged sets and 1.0198 on their
  P frames (`rd_check.i_frames`, a listed known issue). The excess is largest on smooth and flat content (ramp 1.14
  to 1.30, smptehdbars 1.13 at QP 32). No pre-selection variant within that rule reached 1.04 on the I
  frames of the tuning clips (best 1.0464). The verification plan, section Rate-distortion check, gives
  every set with its ratios and cost jobs per CTU.
- Synthesis. A module synthesized alone carries the 937.5 ps port delays of the constraints on ports that
  are internal to its unit, so its slack is not that of the design. `make synth-timing SYN_TOP=gve_xfm_mac`
  gave -223.9 ps on paths from `i_row_meta` on an RTL whose even half was folded once, and it has not been
  run on the current RTL. `gve_xfm` with its submodules kept (`make synth-timing SYN_TOP=gve_xfm
  SYN_KEEP_SIZE=2000`, 588.6 ps, commit c3de7e2) and `gve_top` (433.6 ps, commit 9558f6e) have no failing
  path. Areas of repeated runs of one module differ by up to about 200 um2 between runs of the mapping, so
  smaller differences between submodule figures show no change. The whole design is mapped with the area
  script, but `make synth` of `gve_inv_rob` and `gve_bin` alone gave more area with it than with the speed
  script (898.0 against 734.3 um2 and 1,134.5 against 1,128.2 um2, sources of commit 4f32d6f). Both
  differences are within the spread of repeated runs, and the whole design has not been mapped with the
  speed script, so whether the area script gives the smaller design is not known.
- Area. Storage beyond the microarchitecture's list remains in `gve_dec` (the motion vectors of all 21
  candidate entries, 672 flip-flops, kept so that early entries never stall the candidate stream, and the
  level FIFO above) and in `gve_nbr` (the right and left CTU columns, 1,024 flip-flops, whose reasons the
  microarchitecture gives). The reorder buffer of `gve_inv` keeps 12 beats (900 flip-flops in `gve_top`,
  commit 3c323e1), the least that keeps 192 cycles per 32x32 block, because it also covers the five cycles
  between a row's reservation and its write. In `gve_fetch` the source prefetch rings of the transform and
  inverse ports keep five 256-bit words each, which a 32-wide strip needs at full rate, and that of the
  pre-selection port three. In `gve_rate` the job FIFO keeps 4 entries, the gate FIFO 4 and the two bank
  operation FIFOs 3 each, the least that lose no cycle in `make test-top_cycles_qp_sweep` and `make
  test-top_cycles_inter` on the decision of commit 45bd02f, and the microarchitecture gives each depth's
  reason and why it cannot deadlock. `make synth SYN_TOP=gve_rate` gives 8,702 flip-flops and 10,712.4 um2
  (commit 78e34b3).
  The level FIFO stores no job tag. The largest logic left is the product sums of the two transform
  datapaths (about 5,570 um2 in `gve_xfm` and 6,600 um2 in `gve_inv`), the
  pre-selection predictor (4,344.0 um2), each intra core's predictor (about 3,240 um2), the pre-selection
  SATD (3,273.8 um2) and the cost engine of `gve_rate` (3,512.1 um2), all from unit runs with kept
  submodules (synthesis and layout notes). The two-cycle inverse datapath has 308 fewer flip-flops than a
  four-cycle one but about 160 um2 more area, for a reason that was not found. Synthesis maps every
  flip-flop to `DFFHQx4_ASAP7_75t_R` (0.3645 um2), the one flip-flop type in the netlists of the layouts
  and of `gve_top`, where the library's `DFFHQNx1_ASAP7_75t_R` takes 0.2916 um2. Over the 69,232
  flip-flops of commit 9558f6e that is about 5,000 um2, less the inverters that the inverted output of the
  smaller cell would need. Yosys `dfflibmap`, which the flow calls, takes a cell with a true output
  whenever one exists, whatever its area, and `DFFHQx4` is the only such flip-flop in the library. A
  techmap file that maps every flip-flop to `DFFHQNx1` with an inverter at its input, tried outside the
  tree on the sources of commit 4f32d6f, gave 697.0 against 734.3 um2 for `gve_inv_rob` and 1,077.9
  against 1,128.2 um2 for `gve_bin` in `make synth` with the speed script, and a hold slack of -3.0 ps
  before layout at an output of `gve_bin` at the fast corner, which hold repair would have to buffer. It
  is not used, because every layout would have to be run again.
- The syntax FIFO of `gve_dec` stores the fields shared by a block's groups once per block in the header
  word and rebuilds the others from the record order, so it relies on the order in which `gve_dec` writes
  records. Its assertions check that order on every write in simulation, and its formal check assumes it.
  Its CTU and quadrant marks stay between the commit and write positions, because a CTU rollback takes the
  quadrant mark back with it and a commit moves both marks, and `sfifo:regions` checks this with region
  operations in any order. It reaches depth 12 in 61 s in `make test-formal` (commit 2e463fd).
- Back-to-back 16x16 and 32x32 blocks of `gve_inv` lose cycles when its recon output stalls. With 10%
  random stalls there, `make test-unit_inv` reports 64.50 and 204.80 cycles per block, while 30% stalls on
  its level input and 10% on the level port of `gve_xfm` (`make test-unit_xfm`) keep 64.00 and 192.00
  (commit 1e9257b).
- A prediction core sends a reference request while its line is still in use only if the whole reply fits
  in the neighbor store's output queue and the core's skid buffer (6 beats). The references of 16x16 and
  32x32 luma and of 16x16 chroma are requested once the line is free. Nothing checks the 6-beat figure if
  the queue depth changes.
- `o_cand_tready` of the candidate parser stays one gate after its register (`ready_r && !i_stop`), because
  TREADY must be low from the first cycle of an abort, and `o_run_ready` of `gve_pack` is combinational.
  Both pass the whole-design timing of commits 5352ec5 and 3c323e1, in which no path fails.
- The packer buffers one bitstream burst, which relies on the coder making well under one byte per cycle.
- Test gaps. No stall counters exist for the buffer ports of `gve_fetch` or for pre-selection.
  `top_stop_equal_cost` makes the split side equal the unsplit cost at a stop point, but no content was
  found that makes the final comparison of all four CUs a tie.
- The base lane of the reference window in both intra predictors follows from the mode numbering, and the
  single availability flag per 4 reference samples relies on the neighbor store giving the same
  availability to every group of 4. Only simulation assertions check either.
- Started as separate make goals in one parallel make (`make -j2 test-top_a test-top_b`), two top-level
  tests generate the clips at the same time, and one can read a clip of 0 bytes. `make test` generates the
  clips once before its tests.
- The exhaustive search decides bottom-up, so its J is not below the full decision's in every slice (2 of
  80 self-test slices are 0.36% and 2.35% above, `make test-model`). Its self-test checks the totals and a
  lone 8x8 CU.
- Coverage. `.ci/run` runs `make test COVERAGE=1`, which builds every testbench with line, branch and user
  coverage and ends with the whole check of `make coverage`: 90% of the RTL's lines and of its branches
  and every cover point of the verification plan (figures in the table above). The only exclusion is
  `rtl/macros/`, with its reason. No cover point is waived. The abort tests bound the return to idle at 16
  cycles after the last owed transfer, a figure of the test, not of the interface specification.
- Formal. The candidate buffer check reaches only the first allocations within its depth of 24, so its
  frees, the 32x32 chroma hold and the cut sections are checked in simulation only, and it runs in
  `make formal` only. The syntax FIFO is checked to depth 12. Slot ownership and tag order in `gve_dec`
  have no proof, and the abort chain through `gve_top` is left to the top-level tests.
- Mutants. All 30 rows are in `make test`: the rows of units with a testbench run against it, and M07 of
  `gve_dec` against `top_partial_ctu`. The three listed survivors (M16, M17 and M25) have their lines
  checked and are not run again there. Each mutant copy compiles with one job, a row that gives no result
  runs once more alone, and the summary names every failing row. The CI of commit d3d35db failed in this
  step on a row that gave no result or survived unlisted, and the same step alone on a clean clone of that
  commit passed (27 rows killed), so the cause of that failure is not known. M16 (`make mutant-eqy`), M17
  and M25 (`make mutant-seq`) are proved equivalent, M17 on the sequencer (`gve_dec_seq`), and no row is
  waived.
- CI time. The half-hour aim is missed. Confined to two processors (`taskset -c 0,1`, every other process
  kept off them), `.ci/run` on a clean clone of commit 2d1a893 passed in 52 min 48 s, with 80 tests passed,
  5,993 s of processor time in the tests and the five listed figure misses, while layouts ran on the other
  six processors. Confined to four processors beside layouts, it passed in 38 min 10 s on commit 4491a5b. It
  has not been timed on all eight processors without other work beside it.
- `unit_presel` reads only the first two kept modes of a 16x16 or 32x32 CU from the RTL, so it passes a
  core that keeps a third mode there. Only `top_intra_candidate_rule`, which counts the cost jobs of each
  CU, fails on such a core (verification plan, row `unit_presel`).
- Layout and netlist simulation. With the minimum port delays of 32 ps at the inputs and -32 ps at the
  outputs and the power straps of `fakeram_64x20`, `make pnr` has laid out `gve_bin`, `gve_cabac`,
  `gve_regs`, `gve_pack`, `gve_nbr`, `gve_fetch_cand`, `gve_fetch_src_port`, `gve_fetch_walk`,
  `gve_fetch_axi`, `gve_dec_sfifo`, `gve_inv_tbuf`, `gve_inv_front`, `gve_inv_recon`, `gve_inv_rob`,
  `gve_xfm_quant`, `gve_xfm_tpose`, `gve_xfm_line`, `gve_intra_presel_load` and `gve_intra_presel_sched`,
  each with every net routed, no DRC error and no negative setup or hold slack at either corner, with the
  parasitics read for each corner (synthesis and layout notes, section Layouts, with the commit and figures
  of each). The layout report loads the Liberty files of both corners in one OpenSTA process, which loses
  some BC transitions of XOR2, XNOR2 and HAxp5 cells whose arcs differ between the corners. A check outside
  the repository timed each corner with its own Liberty on the ten pieces of commit f7d54c0 and moved only
  the BC hold slack of `gve_fetch_cand` (29.6 ps against 30.7 ps) and, by 0.04 ps, the BC setup slack of
  `gve_intra_presel_sched`. The other nine pieces were not checked that way. The rest of the block has no
  layout. `gve_dec_tree`, `gve_dec_slots`, `gve_rate_banks`, `gve_intra_core` and `gve_intra_presel_satd`
  have never been laid out. `gve_xfm_mac`, `gve_inv_dp`, `gve_rate_cost` and `gve_intra_presel_pred` are
  above the 40,000 cells of a piece when synthesized alone, and `gve_xfm_scan`, which was not synthesized
  alone, has 46,517 cells in its unit's synthesis. The instances `u_pre_port` and `u_column_line`, whose
  parameters differ from the defaults, have no layout top. The rest of each split unit, its own logic with
  the submodules that are not pieces (for example `gve_fetch_src_buf`, `gve_xfm_resid`, `gve_inv_sched` and
  the replay lanes of `gve_rate`), is not one module and has no layout top. The whole-design synthesis is
  the only timing of these parts, and the setup of paths between pieces is checked only by `make
  synth-timing SYN_TOP=gve_top`, with ideal clocks and wires. `make gls` passes at seed 1 on the netlist of
  `make synth SYN_TOP=gve_top` of commit 9558f6e, whose RTL differs from that of this README in comments,
  in the place of one elaboration check and in an assertion of `gve_fetch` that synthesis does not read.
  The X check, `gls_intra` (15,632 cycles) and `gls_inter`
  (32,689 cycles, both pictures equal to the model's) passed (synthesis and layout notes, section Gate-level
  results). Yosys `read_slang` sign-extends a bit-select or part-select of a signed typedef wherever it is
  widened, where the language and Verilator zero-extend, so the RTL widens such selects by concatenation.
  The testbench build waives Verilator's circular-logic warning between the unit libraries, which would also
  hide a real loop between units, so only `make elab` checks for such loops, on the RTL.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | packages, common library, units, macro simulation models, the file list `gve_top.f` |
| `dv/model/` | C reference encoder and decoder, command-line tool, DPI wrapper |
| `dv/tb/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/gls/` | netlist simulation testbenches, cell models missing from the platform's file, Verilator configuration |
| `dv/mutants/` | the mutant table (deliberate test bugs) and the scripts that draw and run it |
| `dv/tests/cases/` | the clip generator (clips are made at test time) |
| `doc/` | format, interface and architecture specifications, design review, verification plan |
| `sw/include/` | register header |
| `syn/` | synthesis and layout configuration and notes |
