Verification plan
=================

Givors-VENC is checked against one transaction-level reference model written in C. Each top-level test runs
the RTL in Verilator inside a SystemVerilog testbench that drives the APB4 port, serves the AXI4 manager from
a memory model and feeds the candidate stream. The same job is encoded by the reference model through DPI,
and the testbench compares bytes, reconstruction and completion records. The model and the tests must
be written from the format specification and the interface specification, without reading the RTL. When the
RTL and the model disagree, the specification decides which of the two is fixed.

Every test checks its own result, and its expected values come from the reference model or an independent
implementation, never from the RTL. A test that cannot run (missing tool or file, crash, time-out, unparsed
output) fails.

Reference model
---------------

The model has three parts, built from one C11 source tree with gcc 12:

* The encoder is bit-exact with the block. Given the same source, parameters and candidate packets, it makes
  the same pre-selection, the same decisions (including the fixed tie order) and writes the same ring bytes
  and reconstruction.
* The decoder reads the format as the format specification defines it and shares no code with the encoder's
  decision logic. It rebuilds the picture from a slice's bytes.
* The exhaustive-search mode of the encoder tries all 35 intra modes at every CU size (and every inter
  candidate of the CU's packet record) and every split. It decides bottom-up with the same cost J,
  context banks and split comparison as the full decision, but ranks each candidate by its whole CU cost,
  chroma included, because the chroma follows the luma mode. Its cost is the baseline of the
  rate-distortion target.

A motion search stands in for the motion-estimation engine. For each CU that lies wholly inside the picture
it tries every full-pel vector within plus or minus 8 samples against the previous frame's reconstruction and
keeps the two with the lowest luma SAD, taking the shorter vector and then the earlier position in raster
order on a tie. It builds each CTU's packet in the layout of the interface specification, with predictions
made by the format specification's inter prediction. The encoder takes its inter candidates only from these
packets, through a parser that checks the layout, each malformed cause and every prediction sample.

``make test-model`` runs the model's self-tests. The inter part (``gve_inter_test``) checks the inter
prediction against the format's formulas written out apart from the model, the motion search against a
plain scan of the window, the beats and flags of every packet at the six test sizes with 0, 1 and 2
candidates, and the parser's cause for each malformed case. It then codes an intra frame and two P frames
at each test size through packets, encoder and decoder, with the full decision and the exhaustive search,
and the decoder must rebuild the encoder's reconstruction exactly.

A command-line front end runs all three on YUV files, so you can reproduce any test result outside the
simulator. The DPI wrapper exposes the same entry points to the testbench: encode a job, decode a slice, and
produce the candidate packets of a CTU.

Test inputs
-----------

The clips are raw 8-bit 4:2:0 YUV made by ffmpeg's lavfi sources. A script in the test case folder
generates them, so you never need to fetch an input from elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Clip
     - Source
     - Used for
   * - ``testsrc2``
     - the ``testsrc2`` source
     - moving mixed content, every mode and split
   * - ``gradient``
     - the ``gradients`` source
     - smooth areas, planar and angular modes, long zero runs
   * - ``noise``
     - a ``color`` source through the ``noise`` filter
     - dense residuals at QP 22, long replays, long carry runs, slow pre-selection
   * - ``scroll``
     - a ``color`` source with ``drawtext`` moving the text by a function of ``t`` (DejaVu font)
     - sharp edges and steady motion for inter frames
   * - ``dense_text``
     - a ``color`` source with ``drawtext`` of 16 lines of 9-point glyphs from a fixed generator, moving
       4 samples left per frame
     - dense text that fills the picture, for the P-slice cycle cases (``top_cycles_inter_motion``)
   * - ``flat``
     - a plain ``color`` source
     - short streams for stream, abort and reset tests
   * - ``stripes``
     - a ``nullsrc`` source through ``geq``, sinusoidal stripes along the angle of one intra mode per frame
     - 32x32 intra modes that no natural clip makes win (``top_intra32_modes``)
   * - ``ramp``, ``bars``, ``uniform``
     - a ``nullsrc`` source through ``geq``, with the rules of section Rate-distortion check
     - the third set of the rate-distortion check
   * - ``text``
     - a ``color`` source with ``drawtext`` scrolling twelve lines by 4 samples per frame (DejaVu Sans Mono)
     - the third set of the rate-distortion check

The script makes each of the first five clips at the sizes below, three frames each. ``stripes`` has
nine frames at 96x64 only, ``ramp``, ``bars``, ``text`` and ``uniform`` have two frames at 256x144 only, and
``dense_text`` has three frames at 256x160 only. Sizes that are not multiples of 32 leave partial CTUs at
the right or the bottom.

* 8x8, the smallest picture
* 32x64 and 64x96, pictures one and two CTUs wide
* 40x24, 64x64, 96x64, 72x40 and 200x120
* 256x144, the size of the cycle and rate-distortion checks

The ``carry`` input is made from the reference model instead of ffmpeg, by a small search program in the
test case folder (``gve_carry_search``). It encodes seeded noise at 64x64, sets a run of 34 bytes inside the
slice to zero, decodes the edited slice and encodes the decoded picture again, with the blocks that decoded
as before kept at their source. Where the quantizer gives back the decoded levels, the new slice carries
the zeros, and its encoder held them as pending 0xFF bytes until a carry. The model's coder counts the
longest such run, and the search keeps the first input whose run reaches 32 bytes, trying QP 22, 27, 32
and 37. It writes one frame for each decision mode, with its QP and run, next to the clips.

Tests in the ten-minute CI set use pictures up to 256x144. The largest picture, 1920x1080 with a bottom
CTU row 24 lines high, is planned for a longer set that is run outside the per-landing CI.

Testbench
---------

The top-level testbench is plain SystemVerilog classes, tasks and mailboxes. It can instantiate one or two
copies of ``gve_top``, each with its own APB4 driver, candidate-stream source and reset, on one shared memory
model.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Behavior
   * - APB4 driver
     - Writes job descriptors, pushes jobs, reads completion records and status, requests aborts. It can
       start an access in any cycle, including the first cycle after a reset.
   * - AXI4 memory model
     - Holds source frames, reference frames and rings for all instances. Latency profiles are zero-stall,
       fixed, uniform random and bursty. Each of AR, R, AW, W and B has a random ready or valid
       backpressure setting. An error response (SLVERR or DECERR) can be injected on a chosen read or write
       burst. It checks the AXI4 rules for every transfer, the IDs the interface specification assigns, and
       that no burst runs past the buffer it targets. Addresses wrap modulo 2^32, so a buffer can cross the
       top of the address space. The error injection compares plain address ranges, so a rule whose own
       range crosses 2^32 would not match, and no test uses such a rule.
   * - Memory port per instance
     - Each instance reaches the model through its own port, which is reset together with that instance.
       On that reset the port drops an unfinished write burst and every response and read beat still owed
       to the instance before it accepts a new request, as the interface specification requires of the
       interconnect in its section Reset. A test can have the port stop after a chosen beat of a
       multi-beat read or write burst and hold the rest of the burst until the test resets the instance.
   * - Candidate-stream source
     - Stands in for the motion-estimation engine. It gets each CTU's packet from the reference model's
       motion search against the model's reconstruction of the previous frame, and the model encoder
       takes its candidates from the same beats. Its timing profiles are back-to-back, random gaps,
       bursts of 16 beats, late packets (300 to 3,000 idle cycles before each) and throttled, drawn from
       the seed or set by the test. A packet is offered as soon as its job is pushed, so packets of queued
       jobs arrive early. The source can corrupt a packet with each malformed cause, send packets for I
       jobs and unknown tags, count the cycles in which the block waited on the stream, and count the cycles in
       which a beat inside a packet waited for the block.
   * - Host ring model
     - Reads the ring for each instance and moves the host read pointer, at full speed, at a throttled rate
       or not at all.
   * - Cycle watchdog
     - Fails the run when no CTU is committed and no completion record appears for ten times the
       5,200-cycle budget plus the memory model's largest latency. It is paused while the host ring model
       holds the read pointer on purpose. The inter tests also stop the run at 20,000 cycles per CTU of the
       test plus 100,000 (``+inter_ctu_cycles`` changes the figure), so a block that keeps moving without
       finishing fails too.

The RTL is built with ``--x-assign unique --x-initial unique`` and assertions enabled. Every run starts
from a random initial state (``+verilator+rand+reset+2``) with a fixed seed that the test prints.

Scoreboards and invariants
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Scoreboard
     - Compares
   * - Ring bytes
     - Every slice's bytes in the ring, header and padding included, with the reference encoder's bytes for
       the same job and candidate packets.
   * - Reconstruction
     - The reference frame that the block wrote to memory with the picture that the C decoder builds from
       the block's own ring bytes.
   * - Completion records
     - One record per accepted push, in the order and with the status and byte length that the interface
       specification defines in its sections Completion records and Status codes. Refused pushes get no record
       and set the sticky status bit.

Three invariants hold in every run, and a violation fails the test:

* Decoding the block's bitstream in C gives exactly the block's reconstruction (the reconstruction
  scoreboard).
* After every bin, the coder's range lies within the normalized bounds given in the format specification's
  section Arithmetic coder. An assertion in ``gve_cabac`` checks this every cycle, and ``unit_cabac`` also
  checks it in the testbench. ``make formal`` proves it for every input that the format allows (section
  Formal proofs).
* The chosen cost is never above the cost of any evaluated candidate, on the measure that ranks the
  candidates. In both slice types a CU's winner has the lowest luma J of its candidates, and every split
  comparison uses full J (luma plus chroma). An assertion in ``gve_dec`` compares each winner with every
  cost returned for its CU.

The reference model counts its own breaks of two rules in every encode: the chosen-cost rule above, over every
CU it decides and every CU cost that enters a split comparison, and the equality of its working bank with its
coder's contexts at the end of every CTU (full decision only). Every top-level test reads both counts after
each encode that it asks of the model, including reference pictures that only the model codes, and fails with
a message that names the slice (tag, frame number, frame type, QP and CTU range) when either count is not
zero. The context captures of ``top_bank_snapshot_check`` repeat the encode of a pushed slice, and a capture
whose encode breaks either rule prints the slice and returns no CTU starts, which fails the test. With a copy
of the model that adds two chosen-cost violations to every slice that starts at CTU 0, ``top_partial_ctu``
failed with the message for each such slice and for no other.

Tests on rate-estimator state also peek at the context banks by hierarchical reference. At every CTU start
the CTU bank of ``gve_rate`` must equal the coder's contexts at the start of the same CTU and the reference
model's contexts.

Internal events
---------------

A few tests observe handshakes between units of instance 0 through hierarchical references into
``gve_top``. They read only nets of the top level and the arrays and flags below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Nets
   * - Start of decision of a CTU
     - ``ctu_valid`` and ``ctu_ready`` (``u_fetch`` to ``u_dec``), with ``ctu.first`` and ``ctu.job``
   * - Commit of a CTU
     - ``commit_valid`` and ``commit_ready`` (``u_dec`` to ``u_nbr``) with ``commit.kind`` equal to
       ``COMMIT_CTU_FINAL``, and ``commit.ctu.last`` for a slice's last CTU
   * - Replay of a CU record
     - ``replay_valid`` and ``replay_ready`` (``u_dec`` to ``u_rate``), the CTU of the last header beat
   * - Cost job of a candidate
     - ``rdo_push`` and ``rdo_job`` (``u_dec`` to the pipe), with the job's CTU address, CU size, first 8x8
       block (``zidx``), luma or chroma, intra or inter and run (cost, store or regeneration)
   * - First bin of a CTU
     - ``bin_valid`` and ``bin_ready`` (``u_bin`` to ``u_cabac``), with ``bin.ctu`` and ``bin.ctx_reset``
   * - Rate estimator CTU bank
     - ``u_rate.u_banks.ctu_r``, logged per half (contexts 0 to 57 and 58 to 92) whenever it changes
   * - Coder contexts
     - ``u_cabac.u_ctx.store_r``, sampled at the first bin of every CTU
   * - Pre-selection of a CTU done
     - ``pre_done`` (``u_intra`` to ``u_fetch``), the first edge at which it is high for the CTU
   * - Early stop of a quadrant
     - ``u_dec.quad_stop``, a one-cycle pulse when a quadrant's split path stops early, and
       ``u_dec.quad_stop_skipped`` (3 bits, valid with it), the number of the quadrant's 8x8 CUs that were
       never issued (0 to 3)
   * - Held level and recon slots
     - ``u_dec.u_tree.slot_busy``, one bit per held slot pair of the five. Every bit must be 0 at the final
       commit of every CTU.
   * - Free candidate blocks
     - ``u_fetch.u_cand.u_buf.free_map_r``, one bit per block of the 48, 1 for a free block. Every bit must
       be 1 once a job has completed and no candidate is on the stream.

A job's tag is read from ``job_table`` at the queue index that the event carries. The early stop nets come
with the early stop itself. The testbench build reads them only when ``gve_dec`` declares them, and a test
that needs a stop fails with a message that says the nets are not in the build.

Rate-distortion check
---------------------

``make rd-check`` compares the reference model's full decision with its exhaustive search on four clip
sets, each clip at QP 22, 27, 32 and 37. For each clip and QP it sums over the slices

``J = SSD(recon, source) * 2^13 + Lambda[QP] * 32 * 8 * L``

where ``L`` is the slice length in bytes as written (header and payload, without padding). This is the
scale of the format specification's section Cost, with distortion shifted by 13 and the rate in 1/32 bit.
It prints the ratio of the full decision's J to the exhaustive search's J per clip and QP, on I and P
frames apart, and the mean ratio of each set. The check runs the reference model only. The block's J equals
the model's full-decision J only where the block is bit-exact with the model, which ``top_full_decision``
checks.

.. list-table::
   :header-rows: 1
   :widths: 14 30 10 10 22 14

   * - Set
     - Clips
     - Size
     - I frames
     - P frames and candidates
     - Judged
   * - ``tuning``
     - ``testsrc2``, ``gradient``, ``noise``, ``scroll``
     - 256x144
     - 0, 1, 2
     - 1 and 2, motion search
     - no
   * - ``tuning-200x120``
     - the same four clips
     - 200x120
     - 0, 1, 2
     - 1 and 2, motion search
     - no
   * - ``second``
     - ``mandelbrot``, ``smptehdbars``, ``life``, ``zoneplate``
     - 256x144
     - 0, 1, 2
     - 1 and 2, motion search
     - yes
   * - ``third``
     - ``ramp``, ``bars``, ``text``, ``uniform``
     - 256x144
     - 0
     - 1, near a base vector
     - yes

The decision variants were chosen on the tuning clips, so the two tuning sets are reported without a
verdict. The target is judged on the second and third sets, on which no variant was chosen. Their 32 clip
and QP pairs are pooled, and the mean ratio of the pooled pairs is judged against 1.04 for each frame type
on a line of its own, ``MET`` or ``MISS`` followed by ``rd_check.i_frames`` or ``rd_check.p_frames``. The
verdict is given on the default decision only, and only when both judged sets ran with their P frames. The
check fails when a clip cannot be made or read, an encode fails, a line of the model's tool cannot be
parsed, or a set's P frames code no inter CU in either search. ``make test`` runs it as the test
``rd_check``, which passes when every set ran, and judges a missed figure by the known-issues list.

The tuning clips come from the clip generator (section Test inputs). ``rd_check.py`` makes the second set
with ffmpeg at run time from the ``mandelbrot``, ``smptehdbars``, ``life`` and ``zoneplate`` sources, three
frames each with the parameters in the script. The clip generator makes the third set at 256x144, two
frames each, from these rules:

* ``ramp`` has the luma ``x*255/(W-1)/2 + y*255/(H-1)/2 + 3`` in integer division, clipped at 255, and
  both chroma components ``64 + ((X + 2*Y + 3) >> 3)``, where (X, Y) is the luma position of the chroma
  sample. It stands still.
* ``bars`` has eight vertical luma bars of 235, 210, 170, 145, 106, 81, 41 and 16, with Cb ``40 + 25*bar``
  and Cr ``200 - 20*bar``. A 48x32 box and a disc of radius 24 invert every component in diagonal stripes
  8 samples wide. The box, the disc and their stripes move by (3, 2) samples per frame, and the bars stand
  still.
* ``text`` has twelve lines of DejaVu Sans Mono at size 10 on a plain colour, scrolling left by 4 samples
  per frame.
* ``uniform`` has every sample of each component uniform from 0 to 255, from a hash of its position, plane
  and frame.

For P frames the check first codes each clip and QP as an intra frame followed by its P frames with the
default full decision, which gives the reference of each P frame (the recon of the frame before). Then each
P frame is coded alone from that reference, once with the full decision and once with the exhaustive search.
Both get the same two candidates per CU, which the exhaustive search tries beside all 35 intra modes as the
format specification's section Candidates and decision lists them. Because both searches start from the
same reference, the P ratio measures the decision of the P frame and not the quality of the frame before
it. The full decision of each P frame coded alone must give the slice of the chained encode. In the tuning
and second sets the candidates come from the model's motion search against the reference. In the third set
the model's tool draws them with ``--me near`` and seed 1. The first candidate is the base vector in three
cases of four and otherwise one of the 48 other vectors within 3 samples of it, and the second candidate
is always one of those 48 vectors. The draw hashes the seed with the CU's position and size, so both
searches get the same candidates. The base vector follows the motion of the content: (4, 0) for ``text``,
(-3, -2) for ``bars``, whose box and disc move but whose bars do not, and zero for ``ramp`` and
``uniform``.

The exhaustive search runs once per intra clip and per P frame at each QP, and each full-decision variant is
then compared with it on the same inputs. The default decision always runs, because its P references come
from it.
``make rd-check RD_ARGS="--variant children16=3"`` compares the default decision with a variant of the
reference model's candidate lists on every set. ``--set`` runs the named sets only (repeatable, for
example ``RD_ARGS="--set third"``) and gives a verdict only if it names both judged sets. ``--intra-only``
leaves out the P frames to screen variants faster, and it gives no verdict. A variant names, per CU size,
the modes kept (``keep``), the modes taken from each child's list (``children``), each child's best angular
mode (``angular``), modes 10 and 26 (``axes``), ranking by luma plus chroma cost (``rank``), the coarse-to-fine search of 8x8
(``search``), a shortlist of that many modes whose chroma SATD is added to the pre-selection cost
(``chroma``), ranking of the intra candidates by luma J plus the chroma estimate (``estimate``), the
clipped Hadamard energy in place of the SATD (``energy``), a second costing of the first 32x32 modes at full
resolution (``fine``), the mode above costed as a most probable mode (``above``), kept modes spread apart
(``distinct``), and the oracle variants ``oracle``, ``refs`` and ``late``. The format specification,
section Pre-selection variants, gives the rules from ``search`` on. A field sets both slice types, and the
prefix ``I:`` or ``P:`` sets one of them (``--variant I:keep16=3``). Fields that a variant does not name
keep the default decision, which that section gives in the same syntax. For each variant the check
also prints, per CTU, the 8x8 SATD blocks of pre-selection (eight core cycles each), the luma and chroma
cost jobs, and the forward transform cycles of those jobs without regenerations.

Measured ratios
~~~~~~~~~~~~~~~

With the default decision (format specification, section Candidates and decision), ``make rd-check`` gives
these mean ratios on commit 32c9506:

.. list-table::
   :header-rows: 1

   * - Set
     - Pairs
     - I frames
     - P frames
     - Judged
   * - ``tuning``
     - 16
     - 1.0724
     - 1.0268
     - no
   * - ``tuning-200x120``
     - 16
     - 1.0564
     - 1.0254
     - no
   * - ``second``
     - 16
     - 1.0470
     - 1.0160
     - yes
   * - ``third``
     - 16
     - 1.0755
     - 1.0237
     - yes
   * - second and third, pooled
     - 32
     - **1.0613**
     - **1.0198**
     - limit 1.04

The target is missed on I frames and met on P frames, and ``dv/known_issues.txt`` lists
``rd_check.i_frames``. Most of the I-frame excess is on smooth and flat content
(``ramp`` at every QP and ``smptehdbars`` at QP 32 and 37), while ``life``, ``text`` and ``uniform`` stay
near 1.01. The judged pairs give these ratios:

.. list-table::
   :header-rows: 1

   * - Clip
     - Frames
     - QP 22
     - QP 27
     - QP 32
     - QP 37
   * - mandelbrot
     - I
     - 1.0367
     - 1.0369
     - 1.0628
     - 1.0608
   * - mandelbrot
     - P
     - 1.0069
     - 1.0072
     - 1.0087
     - 1.0043
   * - smptehdbars
     - I
     - 1.0105
     - 1.0418
     - 1.1295
     - 1.0939
   * - smptehdbars
     - P
     - 1.0011
     - 1.0196
     - 1.0263
     - 1.0253
   * - life
     - I
     - 1.0177
     - 1.0044
     - 1.0037
     - 1.0061
   * - life
     - P
     - 1.0170
     - 1.0028
     - 1.0079
     - 1.0067
   * - zoneplate
     - I
     - 1.0757
     - 1.0659
     - 1.0591
     - 1.0470
   * - zoneplate
     - P
     - 1.0291
     - 1.0323
     - 1.0286
     - 1.0319

.. list-table::
   :header-rows: 1

   * - Clip
     - Frames
     - QP 22
     - QP 27
     - QP 32
     - QP 37
   * - ramp
     - I
     - 1.2622
     - 1.3038
     - 1.3009
     - 1.1400
   * - ramp
     - P
     - 1.0054
     - 1.0012
     - 1.0297
     - 1.0646
   * - bars
     - I
     - 1.0203
     - 1.0280
     - 1.0183
     - 1.0439
   * - bars
     - P
     - 1.0554
     - 1.0493
     - 1.0607
     - 1.0705
   * - text
     - I
     - 1.0161
     - 1.0123
     - 1.0125
     - 1.0119
   * - text
     - P
     - 1.0045
     - 1.0034
     - 1.0031
     - 1.0020
   * - uniform
     - I
     - 1.0112
     - 1.0112
     - 1.0111
     - 1.0038
   * - uniform
     - P
     - 1.0115
     - 1.0111
     - 1.0026
     - 1.0035

On the judged sets the I frames take 52.00 luma and 18.80 chroma cost jobs per CTU (1,792 forward transform
cycles) and the P frames 89.60 and 18.80 (3,021 cycles). Pre-selection takes 326.0 SATD blocks per CTU on
the I frames of the second set and 315.1 on those of the third set, at most 454 in one CTU. On two
processors (``taskset -c 0,1``) beside other builds on the machine, the whole check took 76 s and 111 s of
processor time on commit 32c9506.

On the tuning set, which is reported and not judged, the ratios per clip are (``make rd-check``, commit
787dc26, whose reference model is that of commit 32c9506):

.. list-table::
   :header-rows: 1

   * - Clip
     - Frames
     - QP 22
     - QP 27
     - QP 32
     - QP 37
   * - testsrc2
     - I
     - 1.0440
     - 1.0471
     - 1.0671
     - 1.0575
   * - testsrc2
     - P
     - 1.0289
     - 1.0329
     - 1.0383
     - 1.0476
   * - gradient
     - I
     - 1.0890
     - 1.1691
     - 1.2260
     - 1.2919
   * - gradient
     - P
     - 1.0091
     - 1.0295
     - 1.0414
     - 1.1348
   * - noise
     - I
     - 1.0097
     - 1.0037
     - 1.0045
     - 1.0030
   * - noise
     - P
     - 1.0131
     - 1.0033
     - 1.0044
     - 1.0029
   * - scroll
     - I
     - 1.0362
     - 1.0340
     - 1.0418
     - 1.0333
   * - scroll
     - P
     - 1.0271
     - 1.0033
     - 1.0090
     - 1.0032

The tuning set is not judged. Its mean is 1.0724 on I frames and 1.0268 on P frames. The worst pairs
are gradient at QP 37 on I frames (1.2919) and on P frames (1.1348). Per CTU the I frames take 309.2 SATD
blocks (at most 436 in one CTU), 52.00 luma and 18.80 chroma cost jobs, and the P frames 308.6 SATD blocks,
89.60 luma and 18.80 chroma cost jobs. The references of the P frames come from the default decision of
the I frame, so their ratios also move with the I-slice rule.

Three-candidate I-slice rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant ``I:keep16=3,I:keep32=3,I:rank16=1,I:rank32=1`` keeps three modes at 16x16 and 32x32 in I
slices, costs each of them with its chroma and ranks them by full cost. It gives 1.0304 on I frames at
256x144 and 1.0388 at 200x120, with 56.40 luma and 27.60 chroma cost jobs per CTU of the I frames at
256x144 against 52.00 and 18.80 (``make rd-check RD_ARGS="--variant
I:keep16=3,I:keep32=3,I:rank16=1,I:rank32=1"`` and the same with ``--size 200x120 --hold-out``, commit
787dc26). It keeps more candidates at 16x16 and 32x32 than the requirements allow and costs chroma for
modes that are not chosen, so the decision does not use it.

Measurements against an earlier default
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables from here on were measured on an earlier default, which is the default decision above without
modes 10 and 26 at 16x16 and 32x32 (``axes16=0,axes32=0``). Every variant left the fields that it does not
name at those values. These measurements showed that no pre-selection within the requirements' candidate
counts and chroma rule reaches 1.04 on I frames.

That earlier default gave these ratios at 256x144 (``make rd-check``, commit 648e6fb). ``make rd-check
RD_ARGS="--intra-only --variant axes16=0,axes32=0"`` gives the same I-frame mean of 1.0713 on commit
787dc26.

.. list-table::
   :header-rows: 1

   * - Clip
     - QP 22
     - QP 27
     - QP 32
     - QP 37
   * - testsrc2
     - 1.0440
     - 1.0477
     - 1.0692
     - 1.0554
   * - gradient
     - 1.0890
     - 1.1691
     - 1.2396
     - 1.2481
   * - noise
     - 1.0097
     - 1.0037
     - 1.0044
     - 1.0032
   * - scroll
     - 1.0362
     - 1.0372
     - 1.0486
     - 1.0351

The mean was 1.0713, above the limit of 1.04, and most of the excess was on gradient. At 200x120, which is
not the target's size, the mean was 1.0596 (``make rd-check RD_ARGS="--size 200x120 --hold-out"``).

On P frames the same check gave these ratios (``make rd-check``, commit 648e6fb):

.. list-table::
   :header-rows: 1

   * - Clip
     - QP 22
     - QP 27
     - QP 32
     - QP 37
   * - testsrc2
     - 1.0289
     - 1.0361
     - 1.0372
     - 1.0359
   * - gradient
     - 1.0091
     - 1.0295
     - 1.0402
     - 1.1188
   * - noise
     - 1.0131
     - 1.0033
     - 1.0046
     - 1.0030
   * - scroll
     - 1.0271
     - 1.0035
     - 1.0097
     - 1.0047

The mean was 1.0253, within the limit. The full decision coded 2,002 inter CUs in these P frames and the
exhaustive search 1,937, none of them on noise. Per CTU the P frames took 89.60 luma cost jobs against 52.00
on intra frames, because every CU adds its two inter candidates.

The variants below were measured with the same target. Pre-selection blocks and cost jobs are per CTU,
averaged over the clips at 256x144, where the bottom CTU row is partial. The row in bold is the previous
default. The requirements allow at most 2 kept candidates at 16x16 and 32x32 and chroma costed for the
chosen mode only, and the last column names the rule that a variant breaks. Every variant that reaches
1.04 keeps 3 candidates at 32x32 and costs the chroma of every 32x32 candidate.

.. list-table::
   :header-rows: 1
   :widths: 34 9 9 10 9 9 20

   * - Variant
     - Mean ratio
     - 200x120
     - SATD blocks
     - Luma jobs
     - Chroma jobs
     - Outside the requirements
   * - ``children16=1,children32=1`` (an earlier default)
     - 1.0884
     - 1.0811
     - 254.7
     - 52.00
     - 18.80
     -
   * - **children16=2,children32=2**
     - **1.0713**
     - **1.0596**
     - **278.2**
     - **52.00**
     - **18.80**
     -
   * - ``children16=3``
     - 1.0709
     -
     - 304.6
     - 52.00
     - 18.80
     -
   * - ``angular16=1,angular32=1``
     - 1.0715
     -
     - 293.8
     - 52.00
     - 18.80
     -
   * - ``children16=3,angular32=1``
     - 1.0708
     -
     - 307.3
     - 52.00
     - 18.80
     -
   * - ``axes16=1,axes32=1``
     - 1.0724
     -
     - 309.2
     - 52.00
     - 18.80
     -
   * - ``axes16=1,axes32=1,rank16=1,rank32=1``
     - 1.0610
     -
     - 309.2
     - 52.00
     - 23.20
     - chroma of every 16x16 and 32x32 candidate
   * - ``children16=1,children32=1,rank8=1,rank16=1,rank32=1``
     - 1.0696
     -
     - 254.7
     - 52.00
     - 52.00
     - chroma of every candidate
   * - ``children16=1,children32=1,keep32=3,rank32=1``
     - 1.0670
     -
     - 254.7
     - 52.50
     - 20.10
     - 3 kept at 32x32, chroma of every 32x32 candidate
   * - ``keep32=3,rank32=1``
     - 1.0595
     -
     - 278.0
     - 52.67
     - 20.27
     - 3 kept at 32x32, chroma of every 32x32 candidate
   * - ``keep32=3,rank32=1,axes32=1``
     - 1.0383
     - 1.0450
     - 283.4
     - 52.80
     - 20.40
     - 3 kept at 32x32, chroma of every 32x32 candidate
   * - the same with ``axes16=1``
     - 1.0375
     - 1.0444
     - 309.0
     - 52.80
     - 20.40
     - 3 kept at 32x32, chroma of every 32x32 candidate
   * - the same with ``rank16=1``
     - 1.0351
     - 1.0416
     - 283.4
     - 52.80
     - 24.00
     - 3 kept at 32x32, chroma of every 16x16 and 32x32 candidate
   * - the same with ``keep16=3,rank16=1``
     - 1.0328
     - 1.0390
     - 283.4
     - 55.59
     - 26.79
     - 3 kept at 16x16 and 32x32, chroma of every 16x16 and 32x32 candidate

The pre-selection variants below stay within the requirements, because they change only which modes are
kept and how the intra candidates of a CU are ranked, and chroma is still costed for the winner alone.
They were measured with ``make rd-check`` on commit 9428911. The SATD blocks include the chroma blocks, and
the worst case is the largest number of blocks that one CTU can need.

.. list-table::
   :header-rows: 1
   :widths: 40 9 9 20 9 9

   * - Variant
     - I frames
     - P frames
     - Worst I ratio
     - SATD blocks
     - Worst case
   * - **default**
     - **1.0713**
     - **1.0253**
     - **1.2481 (gradient, QP 37)**
     - **278.2**
     - **440**
   * - ``search32=1,children32=1``
     - 1.0702
     - 1.0253
     - 1.2411 (gradient, QP 32)
     - 310.4
     - 476
   * - ``chroma16=4,chroma32=4``
     - 1.0736
     - 1.0263
     - 1.2839 (gradient, QP 37)
     - 307.7
     - 480
   * - ``estimate16=1,estimate32=1``
     - 1.0748
     - 1.0291
     - 1.3548 (gradient, QP 37)
     - 295.8
     - 460
   * - ``chroma16=4,chroma32=4,estimate16=1,estimate32=1``
     - 1.0774
     - 1.0287
     - 1.3943 (gradient, QP 37)
     - 307.7
     - 480
   * - ``chroma8=3``
     - 1.0685
     - 1.0240
     - 1.2438 (gradient, QP 37)
     - 323.4
     - 488
   * - ``chroma8=4``
     - 1.0666
     - 1.0237
     - 1.2296 (gradient, QP 32)
     - 337.8
     - 504
   * - ``estimate8=1``
     - 1.0709
     - 1.0253
     - 1.2481 (gradient, QP 37)
     - 321.5
     - 488
   * - ``chroma8=4,estimate8=1``
     - 1.0676
     - 1.0238
     - 1.2296 (gradient, QP 32)
     - 337.9
     - 504
   * - ``chroma8=4,chroma16=4``
     - 1.0683
     - 1.0244
     - 1.2347 (gradient, QP 32)
     - 362.4
     - 536
   * - ``search32=1,children32=1,chroma16=4,chroma32=4``
     - 1.0696
     - 1.0251
     - 1.2262 (gradient, QP 37)
     - 341.5
     - 516
   * - ``search32=1,children32=1,estimate16=1,estimate32=1``
     - 1.0690
     - 1.0261
     - 1.2448 (gradient, QP 37)
     - 328.0
     - 496
   * - ``search32=1,children32=1,chroma16=4,chroma32=4,estimate16=1,estimate32=1``
     - 1.0708
     - 1.0270
     - 1.2902 (gradient, QP 37)
     - 341.5
     - 516
   * - the same with ``chroma8=4,estimate8=1``
     - 1.0708
     - 1.0260
     - 1.2741 (gradient, QP 37)
     - 401.0
     - 580
   * - ``search32=1,children32=1,chroma8=4``
     - 1.0654
     - 1.0237
     - 1.2335 (gradient, QP 32)
     - 369.8
     - 540
   * - ``search32=1,children32=1,chroma8=4,chroma16=4``
     - 1.0666
     - 1.0244
     - 1.2426 (gradient, QP 32)
     - 394.6
     - 572
   * - ``search32=1,children32=1,chroma8=4,estimate8=1``
     - 1.0666
     - 1.0239
     - 1.2335 (gradient, QP 32)
     - 369.9
     - 540

No pre-selection variant reaches 1.04 on intra frames. The best, ``search32=1,children32=1,chroma8=4``,
gives 1.0654 and costs 91.6 more SATD blocks per CTU than the earlier default (about 730 core cycles), with a
worst case of 540 blocks, above the 516 that the pre-selection budget allows. ``chroma8=4`` alone gives
1.0666 for 59.6 more blocks and a worst case of 504. At 200x120 (``make rd-check RD_ARGS="--size 200x120
--hold-out"``, same commit) they give 1.0558 and 1.0562 against 1.0596 for the earlier default, and 1.0235 on P
frames against 1.0253.

The chroma term at 16x16 and 32x32 makes the result worse, in the shortlist and in the ranking alike. The
chroma SATD of pre-selection is taken against the source column of the left CTU, while the candidate's
chroma is predicted from its reconstruction, and at high QP many 32x32 CUs get the same chroma cost from
every mode. Ranking every mode of these CUs by luma J plus the estimate was also tried outside the check
with the estimate scaled by 0.25 to 2 and with the chroma SATD at full resolution, and none of them did
better than luma J alone at 32x32 on gradient.

Where the loss is
~~~~~~~~~~~~~~~~~

This analysis was made on the earlier default. The oracle variants of the format specification, section Pre-selection variants, each make one step of
the decision exact and leave the rest as it is. The table gives their intra-frame figures at 256x144 and,
for some, at 200x120. They cannot be built and were run only to locate the loss.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12

   * - Step made exact
     - Variant
     - I frames
     - Gradient, QP 37
     - 200x120
   * - none (the earlier default)
     - default
     - 1.0713
     - 1.2481
     - 1.0596
   * - 8x8, luma ranking
     - ``oracle8=1``
     - 1.0658
     - 1.2467
     -
   * - 8x8, luma and chroma ranking
     - ``oracle8=2``
     - 1.0512
     - 1.2449
     - 1.0313
   * - 16x16, luma ranking
     - ``oracle16=1``
     - 1.0636
     - 1.2070
     -
   * - 16x16, luma and chroma ranking
     - ``oracle16=2``
     - 1.0584
     - 1.1976
     -
   * - 32x32, luma ranking of the modes searched
     - ``oracle32=3``
     - 1.0549
     - 1.2812
     -
   * - 32x32, luma ranking of every mode
     - ``oracle32=1``
     - 1.0454
     - 1.1493
     - 1.0449
   * - 32x32, luma and chroma ranking
     - ``oracle32=2``
     - 1.0263
     - 1.0495
     - 1.0351
   * - luma ranking at every size
     - ``oracle8=1,oracle16=1,oracle32=1``
     - 1.0359
     - 1.0980
     - 1.0293
   * - every size (the exhaustive search)
     - ``oracle8=2,oracle16=2,oracle32=2``
     - 1.0000
     - 1.0000
     -
   * - references from the reconstruction at 8x8, 16x16, 32x32
     - ``refs8=1``, ``refs16=1``, ``refs32=1``
     - 1.0674, 1.0729, 1.0738
     - 1.2481, 1.2891, 1.2839
     -
   * - chroma SATD estimate from the reconstruction at 8x8, 16x16, 32x32
     - ``late8=1``, ``late16=1``, ``late32=1``
     - 1.0686, 1.0706, 1.0735
     - 1.2481, 1.2598, 1.3452
     -

The 32x32 CU carries most of the excess. Ranking its modes by real luma J would take the mean from 1.0713
to 1.0454, and ranking them by luma and chroma J to 1.0263. Most of the 32x32 luma loss lies in the SATD
ranking of modes that pre-selection already evaluates (1.0549 with the real luma J of those modes alone,
1.0479 when the coarse-to-fine search of ``search32=1,children32=1`` is added). At 8x8 the loss is mainly
chroma, on testsrc2 and scroll, where ``oracle8=2`` gives 1.0038 to 1.0136. With every size exact the ratio
is exactly 1, so the split comparison and the regeneration, which use real costs in both searches, add
nothing of their own. Source references are not the cause, because pre-selection from the reconstruction
does worse at 16x16 and 32x32. On gradient at QP 37 the two searches write nearly the same number of
bytes, and two thirds of the extra distortion is chroma (over three frames, Cb and Cr 402,004 against
256,782, luma 226,739 against 170,149).

Pre-selection by clipped Hadamard energy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These variants were measured against the earlier default. Because a 32x32 CU at high QP codes few coefficients, its luma J is close to the squared error of the
prediction, which a SATD ranks poorly. The ``energy`` variant ranks by the squared Hadamard coefficients,
each clipped at the cost of coding it, and gives the chroma estimate on the same scale. Its rule is in
the format specification, section Pre-selection variants, and its one constant (4 bits per coded
coefficient) was set from the binarization before any run and not varied. The rows below were measured
with ``make rd-check`` and ``make rd-check RD_ARGS="--size 200x120 --hold-out"`` on the commit that adds
the variants, and where the P figure at 200x120 was not run, with ``--intra-only`` as well. The worst case is the largest number of SATD blocks that one CTU can need, which must stay
within 516.

.. list-table::
   :header-rows: 1
   :widths: 44 8 8 18 8 8 8

   * - Variant
     - I frames
     - P frames
     - Worst I ratio
     - SATD blocks
     - Worst case
     - 200x120 I, P
   * - **default**
     - **1.0713**
     - **1.0253**
     - **1.2481 (gradient, QP 37)**
     - **278.2**
     - **440**
     - **1.0596, 1.0253**
   * - ``search32=1,children32=1,energy32=1``
     - 1.0570
     - 1.0245
     - 1.2070 (gradient, QP 37)
     - 310.3
     - 476
     - 1.0663, not run
   * - ``search32=1,children32=1,energy32=1,estimate32=1``
     - 1.0492
     - 1.0235
     - 1.1963 (gradient, QP 37)
     - 313.5
     - 480
     - 1.0631, 1.0257
   * - the same with ``chroma8=4,children16=1``
     - 1.0473
     - 1.0231
     - 1.1742 (gradient, QP 37)
     - 352.9
     - 480
     - 1.0632, not run
   * - the same with ``energy16=1,estimate16=1``
     - 1.0464
     - 1.0225
     - 1.1752 (gradient, QP 37)
     - 367.3
     - 496
     - 1.0641, 1.0248

No variant within the requirements reaches 1.04 on intra frames. The best at 256x144 gives 1.0464, but at
200x120 it gives 1.0641 against 1.0596 for the earlier default, so its gain does not carry over to another size
and it is not proposed for the block. The other variants were screened on intra frames only with
``make rd-check RD_ARGS="--intra-only --variant ..."``, and some of them also at 200x120 on intra
frames. In the table, A stands for ``search32=1,children32=1,energy32=1`` and B for A with
``estimate32=1``. None of them does better than the earlier default at 200x120 by more than 0.0011, while
``search32=1,children32=1,chroma8=4`` of the earlier table gives 1.0558 there and ``chroma8=4`` 1.0562.

.. list-table::
   :header-rows: 1
   :widths: 52 9 9 9 9

   * - Variant
     - I frames
     - SATD blocks
     - Worst case
     - 200x120
   * - ``energy32=1``
     - 1.0702
     - 278.0
     - 440
     - 1.0585
   * - ``energy16=1,energy32=1``
     - 1.0706
     - 277.8
     - 440
     -
   * - ``energy8=1,energy16=1,energy32=1``
     - 1.1021
     - 278.1
     - 440
     -
   * - ``energy32=1,chroma8=4``
     - 1.0644
     - 337.7
     - 504
     - 1.0585
   * - ``energy32=1,estimate32=1``
     - 1.0672
     - 281.3
     - 444
     - 1.0619
   * - ``energy32=1,estimate32=1,chroma8=4``
     - 1.0582
     - 340.8
     - 508
     - 1.0590
   * - A with ``chroma8=4``
     - 1.0524
     - 369.7
     - 540
     -
   * - A with ``chroma8=4,children16=1``
     - 1.0542
     - 349.7
     - 476
     -
   * - A with ``children16=3``
     - 1.0548
     - 335.9
     - 540
     -
   * - A with ``energy16=1``
     - 1.0572
     - 310.4
     - 476
     -
   * - A with ``search16=1,energy16=1``
     - 1.0563
     - 460.4
     - 684
     -
   * - A with ``fine32=4``
     - 1.0634
     - 361.5
     - 540
     -
   * - A with ``fine32=8``
     - 1.0609
     - 412.8
     - 604
     -
   * - A with ``distinct32=3``
     - 1.0596
     - 310.3
     - 476
     -
   * - A with ``above32=1``
     - 1.0575
     - 310.3
     - 476
     -
   * - A with ``chroma32=2``
     - 1.0570
     - 313.5
     - 480
     -
   * - A with ``chroma32=4``
     - 1.0588
     - 316.7
     - 484
     -
   * - A with ``chroma32=4,estimate32=1``
     - 1.0493
     - 316.7
     - 484
     -
   * - B with ``chroma8=4``
     - 1.0453
     - 372.9
     - 544
     -
   * - B with ``energy16=1,estimate16=1``
     - 1.0491
     - 327.9
     - 496
     -
   * - B with ``chroma8=4,children16=1,energy16=1,estimate16=1,chroma16=4``
     - 1.0462
     - 373.8
     - 512
     -
   * - B with ``chroma8=4,children16=1,energy16=1,estimate16=1,above16=1,above32=1``
     - 1.0463
     - 367.3
     - 496
     -
   * - B with ``chroma8=4,children16=1,energy16=1,estimate16=1,distinct32=2``
     - 1.0495
     - 367.3
     - 496
     -

Unit testbenches
----------------

The units below have testbenches of their own. The other units are tested at the top level.

* ``gve_xfm``: random residual blocks of every size and QP, compared with the model's transform and quantizer,
  with random backpressure at its output. Back-to-back 8x8, 16x16 and 32x32 blocks of random residuals must
  take 16, 64 and 192 cycles each without stalls. The 16x16 and 32x32 runs are repeated with 10% random
  stalls on the level port, and that rate is reported without a limit.
* ``gve_inv``: random level blocks, compared with the model's dequantizer, inverse transform, reconstruction
  and SSD. Back-to-back 8x8, 16x16 and 32x32 blocks must take 16, 64 and 192 cycles each without stalls,
  and 16x16 and 32x32 blocks also with 30% random gaps in the level stream. The rate with 10% stalls on
  the recon and result ports is reported without a limit, because the second pass sends one recon row per
  cycle.
* ``gve_cabac``: random mixes of context and bypass bins, runs of one context, and packer backpressure.
  The bytes must equal the model's coder, and one context bin per cycle must be sustained.
* ``gve_bin``: CU records and level groups in the syntax FIFO's read-side format, from a source that
  withholds beats at random, into a bin sink with random backpressure. The testbench draws random coding
  trees, modes, motion vectors and levels, derives each record's split context increments, MPM fields and
  motion vector differences from the model's neighbour state, and takes the expected bins from the model's
  own binarization of the same CUs through a trace sink. Every bin is compared in order (context index
  and value, bypass values, terminating bins), with the CTU tag and ``ctx_reset`` of each beat. A bin
  beat must stay unchanged until it is taken. Without backpressure the testbench requires a bin beat in
  every cycle while bins are still expected, and it reports the bins per cycle. A flush and a reset in
  the middle of a slice must leave no bin behind, and the next slice must follow from the first cycle.
  The run fails if any of its coverage items (CU sizes, MPM cases, split increments, motion vector
  difference classes, residual sizes and densities, slice ends) or any of the 93 contexts is never hit.
* ``gve_pack``: eight jobs per round, each a slice of byte runs (single bytes, runs of pending 0xFF bytes,
  long zero runs) and the recon of one to three CTUs sent quadrant by quadrant, on pictures with partial CTUs
  and 4-sample chroma segments. The testbench builds each slice's header from the job table as the format
  specification lays it out and expects the ring to hold the slices back to back with their padding. A memory
  model with random AW and W ready and B responses in random order between the two IDs checks every burst as
  it is written: the next ring position for the bitstream, recon bursts inside one picture row and 4 KB, the
  strobes, the data, W beats in AW order, each burst's first beat in the cycle after its AW is first presented
  unless beats of earlier bursts are still owed, no gap but ``WREADY`` after it, W beats taken before their AW
  (the run fails if none is), at most four bursts per ID, ``o_ring_wrptr`` after each response and the space
  left below the host read pointer. The host reads the ring behind the write pointer at random. Each
  completion must come in order with its length and offset and only after every byte of its slice and its
  recon has been answered. In a full round the host stops reading until the ring is full and the recon of the
  last two jobs has been written behind it, and the last recon beat of two jobs waits until their slice has
  been taken. Two rounds are cut short by a SLVERR or DECERR on a recon burst, which must be reported on
  ``o_err_write_*`` with its job, response and burst address, followed by a stop, the drain of every open
  burst, ``o_idle`` and a flush. The stop stays high through the flush in the first of them and falls in the
  flush cycle in the second. Another round is cut short by a reset. Each is followed by a round that must
  start at the right ring offset. The run fails if no recon row is cut at 4 KB, the ring never wraps or no
  two-beat recon burst is seen.
* ``gve_regs``: every register and field of the register map against a model written from the interface
  specification, through an APB4 driver that varies the address bits 1:0, ``PPROT`` and the idle gaps and
  also runs back-to-back transfers. It checks reset values, read-only and reserved bits, partial strobes,
  unmapped offsets, refused ring writes, each push check alone and in mixes, the eight-entry queue, start
  order, the completion FIFO in push order with a record that waits for a pop, the interrupt outputs,
  host and error aborts with their status codes and the priority of errors at one edge, errors and
  abort requests during an abort, an abort whose records wait for a pop, an abort request and an error at
  one edge, a push at the edge where an error starts an abort, resets in mid-traffic, while the units
  drain and while abort records wait, an access in the first cycle after each reset and an access whose
  access phase is under way in the last reset cycle.
  Widths and heights above 2040 are left to ``unit_regs_push_range``, which pushes jobs with WIDTH or
  HEIGHT of 2056 and 4088 and checks that the RANGE check uses the values as written.
  The model also follows the cycle-level rules of the microarchitecture specification, section Job and
  register unit, and compares ``o_start_valid``, ``o_start_job``, ``o_job_valid``, ``o_stop``,
  ``o_flush``, the ring outputs with ``o_ring_restart`` and both interrupts in every cycle. It stands in
  for the fetch unit and packer, which report idle some random cycles after ``o_stop`` and send
  completion reports back to back, a quarter of them with a status other than ``OK``. Reports arrive one
  cycle before an abort starts, at the abort edge and during the drain, and a pop during the drain
  leaves room that no record may take before the flush. A report and every error input in a reset cycle
  must change nothing.

Transform check against SciPy
-----------------------------

``xfm_scipy_check`` checks the transform against SciPy's DCT, independently of the C model. For N = 4, 8, 16
and 32 it builds the orthonormal DCT-II basis D with ``scipy.fft.dct`` (``norm="ortho"``) and checks that
every entry of the constant matrix table in the RTL lies within 0.5 of :math:`64\sqrt{N}\,D`, which is the
rounding that the format specification's section Matrices defines.

It then reads the coefficients that the ``gve_xfm`` testbench captures at the quantizer input for random
residual blocks (samples from -255 to 255) of every size. Each coefficient is compared with SciPy's
two-dimensional DCT-II of the block (``scipy.fft.dctn``, ``norm="ortho"``) at the scale and within the error
bound that the format specification states in its section Forward transform. For 32x32 only
the 16x16 low-frequency coefficients are compared. The script prints the largest ratio of error to bound,
and it fails when that ratio exceeds 1 or when the capture is missing or empty.

Resets and corner cases
-----------------------

The block has one reset input, and its interconnect port is reset with it. The top-level reset tests
assert ``i_rst_n`` with a job in flight and in the middle of a read burst, a write burst and a stream packet.
A push whose access phase is under way in the last reset cycle runs at the top level
(``top_push_at_reset_edge``), and other APB accesses across a reset run only at the ports of ``gve_regs``
(``unit_regs``). No test
resets one of two instances while the other keeps encoding, because ``top_reset_one_of_two`` is not built
(``dv/known_issues.txt``). An abort and an AXI error each flush the block in the middle of traffic as well. In the first cycle after each reset or flush ends, the testbench
starts an APB access and offers a stream beat, and the memory model is ready for a request. It then runs a
job that must match the reference model.

The corner cases that the tests target are partial CTUs, context reset and neighbor loss at slice starts,
carry chains over long runs of 0xFF bytes, a full ring stalling the whole pipeline, an abort in the middle of
a frame, and two instances on one memory model. The cases of the design review's second reading have tests
of their own as well:

* a packet of a queued inter job that arrives while an intra job runs
* stale read beats and an unfinished write burst around a reset in mid-traffic
* pre-selection references under slow fetch
* a slice start while the previous slice's chroma replay is still running
* an abort while a stopped quadrant drains (``top_stop_abort``)

Early stop
----------

The reference model does not model the early stop, because the stop never changes the decision. The model's
trace still tells where a stop may come. For each 16x16 node it gives the full J of each decided 8x8 CU, the
split and unsplit costs, and so the split flag's cost, and the testbench finds the first number of CUs whose
J plus the split flag reaches the unsplit cost. The block may stop a quadrant only where 16x16 beats its
split, and only from that point on, because its 16x16 winner's full J may come later. The stop tests
(``top_stop_quadrant``, ``top_stop_many_inter32``, ``top_stop_equal_cost`` and ``top_stop_abort``)
check, on top of the bytes, the decoder and the cycle watchdog:

* no more stops in a CTU than 16x16 nodes that beat their split in the model
* no stop that skips more 8x8 CUs than remain after the model's first stop point in that CTU
* every slot free at the final commit of every CTU
* every candidate block and slot free once the jobs are done and the stream is empty

They count the stops through ``u_dec.quad_stop`` with the slots and blocks held at each.

Seed sweep
----------

``make sweep`` runs the randomized top-level tests at many seeds, outside ``make test``. It builds the
one-instance testbench (and the two-instance one when a listed test needs it) and the clips once, then runs
every test of ``SWEEP_TESTS`` at every seed of ``SWEEP_SEEDS``, ``SWEEP_JOBS`` runs at a time (2 by
default). Each run prints one line with its result, wall time, cycles per CTU and, for ``top_sweep``, the
case that the seed drew. The target ends with a summary and fails if any run fails or gives no result line.
Every failure is written to ``build/sweep/failures.txt`` with its first error, its log and a command that
reruns it alone.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Variable
     - Meaning
     - Default
   * - ``SWEEP_TESTS``
     - Tests to run, ``top_sweep`` or any top-level test
     - ``top_sweep`` and the partial CTU, inter, regeneration, stop, abort, AXI error and reset tests
   * - ``SWEEP_SEEDS``
     - Seeds, each passed as ``+verilator+seed``
     - 2 to 11
   * - ``SWEEP_PLUSARGS``
     - Plusargs added to every run, for example to pin a ``top_sweep`` case
     - none
   * - ``SWEEP_TIMEOUT``
     - Wall time of one run in seconds, after which the run fails
     - 3600
   * - ``SWEEP_JOBS``
     - Runs at a time
     - 2
   * - ``SWEEP_LOGS``
     - Folder of the logs, the result lines and ``failures.txt``
     - ``build/sweep``

The seed sets everything that the tests draw: memory latencies and backpressure, stream timing, strides and
buffer bases, and the random initial state of the RTL. Each test keeps its own clips, sizes and QPs.

``top_sweep`` runs one case drawn from the seed. It cuts a window of one clip (``testsrc2``, ``gradient``,
``noise``, ``scroll`` or ``flat``) at 256x160, reflected at the clip's edges when the window runs past
them. The width is a multiple of 8 from 8 to 320 and the height from 8 to 192, each 8 in about one case in
eight, so most cases have partial CTUs and many have odd multiples of 8. It codes one to three frames, an I
frame and then P frames, each P frame predicted from the frame before and with candidates from the model's
motion search. Each frame has its own QP from 0 to 51 and is cut into one slice, into slices that start in
the middle of a CTU row, or into up to four slices of random length. In about one case in three with P
frames, the model alone codes the I frame. The memory profile (zero stall, random, write heavy or slow
reads), the stream timing and the candidate count (two per CU, or 0 to 2 drawn per record) are drawn too.
The bytes must equal the model's full decision and decode to the recon in memory, and the early stop
checks of the previous section apply to every CTU, as does the check that every candidate block and slot
is free at the end. The run fails on the idle limit of the cycle watchdog and at 20,000 cycles per CTU
plus 100,000. These plusargs pin a part of the case, which helps to shrink a failure:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Sets
   * - ``+sweep_clip=<name>``
     - the clip
   * - ``+sweep_width=<n>``, ``+sweep_height=<n>``
     - the picture size, multiples of 8 up to 1920x1080
   * - ``+sweep_x=<n>``, ``+sweep_y=<n>``
     - the top-left corner of the window in the clip, multiples of 8
   * - ``+sweep_frames=<n>``
     - the number of frames, 1 to 3
   * - ``+sweep_qp=<n>``
     - one QP for every frame
   * - ``+sweep_model_first=<0|1>``
     - whether the model alone codes the I frame
   * - ``+sweep_memory=<profile>``
     - ``zero``, ``random``, ``write_heavy`` or ``slow_read``
   * - ``+sweep_timing=<timing>``
     - ``back_to_back``, ``random_gaps``, ``bursts``, ``late`` or ``throttled``
   * - ``+sweep_vary=<n>``
     - 0 for two candidates per CU, otherwise the seed of the drawn counts

In ``make test``, ``top_random_traffic`` draws four cases from fixed case seeds and runs them back to back.
``top_sweep`` at seed N draws the same case as case seed N, with other strides, memory latencies and
stream gaps, so you can run one case alone with ``make sweep SWEEP_TESTS=top_sweep SWEEP_SEEDS=N``.

Results
~~~~~~~

The sweep below ran on commit d02c08f, whose RTL, testbench, model and scripts are those of this document,
with two runs at a time beside two layouts. The first command built the one-instance testbench, the model
library and the clips in about 300 s and then ran for 1,352 s, and the second reused that build.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 28

   * - Command
     - Runs
     - Failed
     - Wall time
   * - ``make sweep``, 18 tests at seeds 2 to 11
     - 180
     - 0
     - 1,654 s
   * - ``make sweep SWEEP_TESTS=top_sweep SWEEP_SEEDS="$(seq -s ' ' 12 111)"``
     - 100
     - 0
     - 485 s

No run failed and ``failures.txt`` stayed empty. The 110 ``top_sweep`` cases pushed 85 I frames and 124 P
frames to the block, and the model alone coded 25 more I frames. Every QP from 0 to 51 but 23 was drawn. The
largest picture was a 312x192 I frame of ``testsrc2`` in one slice of 60 CTUs (seed 76, 4,075 cycles per
CTU). The most cycles per CTU, 11,654, came from seed 6, a 32x64 window of ``gradient`` with slow memory
reads, four CTUs and random stream gaps. That figure counts from the first push to the last record over
the CTUs coded, with memory and stream stalls, so it says nothing about the cycle target. Seeds 12 and 44,
whose three-CTU pictures the mid-row cut of ``top_sweep`` once split into an empty slice, pass.

An earlier sweep on commit 24be919, before the two-candidate I-slice rule, ran one 1920x1080 I frame of the
``flat`` clip (5,426 cycles per CTU). No sweep on the current decision has run a picture of that size.

The sweep has not run the two-instance tests, the carry, ring and coverage tests, or ``top_sweep`` with
more than one instance. A run of ``top_sweep`` codes one case, so a fault that needs two cases in one queue
can show only in the fixed tests.

Tests
-----

``make test`` runs every test of the Makefile's ``TESTS`` on fixed seeds and then ``coverage_units``. The
status column gives each test's state and the commit of the run that gave it. The CI runs (``.ci/run``) of
commit 9bdb85e, whose RTL, testbench and Makefile are those of commit d3d35db, and of commit dffe546 passed,
so every test that ``make test`` ran there and the known-issues list of that commit did not name passed,
because ``make test`` fails on any other failing test. A listed test fails without failing ``make test``, and its row gives the reason. A test that measures a target
reports each figure on a line of its own (``MET`` or ``MISS``, with a name such as
``top_cycles_inter.cycles``), and a missed figure alone does not fail the test. ``make test`` fails on a
missed figure that the list does not name, on a listed figure that a test of the run does not report, and on
a line that begins with ``MET`` or ``MISS`` but is not exactly ``MET test.figure: text`` or
``MISS test.figure: text`` with the test's own name (README, section Running the checks). A
test outside ``make test`` gives the result of its own run, or says that it was not run. A row marked planned names a test that is not
built, and the tests that run part of its case where there are any.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Checks
     - Status
   * - ``top_intra_dc8``
     - Intra frames of every clip at 64x64, 96x64, 72x40 and 200x120 with the full decision, as a full queue
       of jobs with changing QP and slice range, through coder and packer. The bytes equal the reference
       encoder's, and the C decoder decodes them. The name is kept from the first release, which coded
       every CU as 8x8 DC.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_intra_full``
     - Intra frames of every clip at QP 22, 27, 32 and 37 with the full decision.
     - planned, not built. ``top_cycles_qp_sweep`` codes these frames at 256x160 and 256x144 and compares
       every slice with the model's bytes, but does not decode them
   * - ``top_full_decision``
     - Intra frames of every clip at 8x8, 32x64, 64x96, 72x40, 200x120 and 256x144 with the full decision,
       cut into slices that start in the middle of a CTU row, as a queue of jobs with changing QP. The bytes
       equal the model's full decision, and the C decoder rebuilds the recon in memory from the block's
       bytes.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_inter_basic``
     - An intra frame of scroll at 72x40 followed by two P frames, two candidates per CU, back-to-back
       stream. The bytes equal the model's and decode to the recon.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_inter_decision``
     - P frames of scroll and testsrc2 at 8x8, 32x64, 64x96, 72x40, 200x120 and 256x144, the second one
       cut into slices that start mid-row, mixed with intra jobs in one queue of changing QP. testsrc2 sends
       0 to 2 candidates per record, drawn from the seed. The stream timing is drawn from the seed. The bytes
       equal the model's and the C decoder rebuilds the recon in memory.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_partial_ctu``
     - Sizes 8x8, 40x24, 72x40 and 200x120 in intra and inter frames, under random memory timing and a
       stream timing drawn from the seed. Every clip is coded as an intra frame at QP 22 and 32 at the three
       smaller sizes and once at 200x120, and a frame of scroll at 72x40 in three slices. P frames of scroll
       and testsrc2 follow at the three smaller sizes, at QP 27 and 37, and one of scroll at 200x120, each
       from the model's intra frame. Implicit splits, no records for CUs outside the picture, unavailable
       samples past the edge. The bytes equal the model's and decode to the recon in memory.
     - passes in ``make test`` (CI of commit 9bdb85e). Alone on the merged sources of commit 925205c
       (``make test-top_partial_ctu``, seed 1) it took 873,672 cycles in 121 s
   * - ``top_narrow_picture``
     - Sizes 32x64 and 64x96, where pre-selection waits for the CTU above or above-right.
     - planned, not built. ``top_full_decision`` and ``top_inter_decision`` code both sizes bit-exact with
       the model, but no test checks that pre-selection waited
   * - ``top_slice_start``
     - Several slices per frame, some starting mid-row. Contexts reset at every slice and no neighbor is
       used across a slice edge.
     - planned, not built as a test of its own. ``top_full_decision`` codes slices that start mid-row
       bit-exact with the model and decodes them, and ``top_bank_snapshot_check`` compares the banks at
       every CTU start
   * - ``top_back_to_back_jobs``
     - Consecutive jobs that differ in QP, frame type and slice range, with the queue kept full. Each slice
       header carries its own job's fields.
     - planned, not built as a test of its own. ``top_inter_decision`` and ``top_job_gap`` queue intra and P
       jobs of changing QP and slice range, and every slice, header included, must equal the model's
   * - ``top_push_refused``
     - A push to a full queue and pushes with invalid parameters are refused, with the sticky status bit
       and the error interrupt, and get no completion record.
     - planned, not built. ``unit_regs`` pushes to a full queue and runs every push check at the ports of
       ``gve_regs``, and ``top_abort_mid_frame`` checks a push refused during an abort
   * - ``top_coder_rate``
     - The noise clip at 200x120 and QP 22 as one slice, with a ring that never fills and a memory that
       never stalls. From the first bin offered to ``gve_cabac`` to the last bin it takes, the test counts
       context bins, the cycles in which the coder holds a context bin, and the cycles in which ``gve_bin``
       has syntax and the coder is ready but no bin is offered. It prints the context bins per cycle. It
       fails if the coder holds a context bin when the packer has not held back its output in that cycle
       or the one before, or if ``gve_bin`` idles with syntax waiting in more than two cycles per refill
       of the syntax FIFO after it ran empty. The bytes must equal the model's and decode to the recon.
       It also prints the bin beats per CTU. ``+coder_clip``, ``+coder_width`` and ``+coder_height`` code
       another clip of the generated set instead.
     - passes in ``make test`` (CI of commit 9bdb85e). With ``TB_PLUSARGS="+coder_clip=binary
       +coder_width=256 +coder_height=160"`` it passes with 5,911 bin beats per CTU and no coder stall
       (commit a8dc06b)
   * - ``top_carry_chain``
     - The ``carry`` input, with the QP that the search chose for the decision mode in use. The model's
       coder must resolve a run of at least 16 pending 0xFF bytes with a carry in this slice, and the
       block's bytes must equal the model's and decode to the recon. The test prints the longest run.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_carry_chain_mid``
     - As ``top_carry_chain`` on the ``carry_mid`` input, which the same search finds by zeroing 24 bytes
       of a coded slice instead of 34. The model's longest carry-resolved run of pending 0xFF bytes must be
       16 to 31 bytes.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_intra32_modes``
     - The nine frames of the ``stripes`` clip at 96x64 and QP 37, one slice each. Frame n carries
       sinusoidal stripes with a period of 12 samples along the angle of intra mode 8, 12, 16, 17, 18, 19,
       24, 28 or 29 (format specification, section Angular), so that the model codes 32x32 CUs of that
       mode from their top and left neighbours. The test fails if the model's trace shows no 32x32 CU of
       the frame's mode. The bytes equal the model's and decode to the recon.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_ring_full``
     - A small ring whose read pointer the host holds. The pipeline stalls back to the stream, nothing is
       lost after release, and the reference frame in memory matches the decoder.
     - passes in ``make test`` (CI of commit 9bdb85e), intra frames only
   * - ``top_ring_full_inter``
     - A 4 KB ring that the host holds for 120,000 cycles and then releases slowly, while a P job of noise
       at 200x120 and QP 22 runs. Its slice is about four times the ring. An intra job and a P job of
       scroll follow in the queue. The test fails unless the ring fills and a beat inside a packet waits
       while the ring is held. The bytes match the model, and the reference frames match the decoder.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_two_instances``
     - Two instances on one memory model with heavy write backpressure. Both streams and both reference
       frames match.
     - passes in ``make test`` (CI of commit 9bdb85e), intra frames only
   * - ``top_two_instances_inter``
     - As ``top_two_instances``, with a queue of intra and P jobs on each instance: an intra frame, a P
       frame, an intra frame of another clip and a second P frame. Instance 0 codes scroll at 72x40 with a
       back-to-back stream and its last P frame in two slices, and instance 1 codes testsrc2 at 96x64 with
       random gaps in its stream. The candidates come from the model's motion search. Both streams match
       the model, and both reference frames match the decoder.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_abort_mid_frame``
     - A host abort in mid-frame with a full queue of eight intra jobs, two of them in flight. In one round
       ``CTRL.ENABLE`` is cleared before the abort, so the queued jobs are known exactly, and in the other it
       stays 1. One record per push in push order with the ``OK``, ``ABORTED`` and ``DISCARDED`` codes, a
       push during the abort refused with ``PUSH_ABORT``, the status and interrupt bits, the block idle, and
       a clean job afterwards that matches the model and the decoder.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_axi_error_read``
     - SLVERR on a luma read and DECERR on a Cr read of the second of eight jobs. The failing job reports
       ``READ_ERROR``, the others ``OK``, ``ABORTED`` or ``DISCARDED``, with ``ERR_STATUS``, ``ERR_JOB``,
       ``ERR_ADDR`` (the failing burst's address from the memory model) and the error interrupt checked, and
       a clean job afterwards.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_axi_error_write``
     - As ``top_axi_error_read``, with SLVERR on a recon write and DECERR on a bitstream write inside the
       second job's slice.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_abort_during_hold``
     - An abort while the stream has waited 16 cycles at the first chroma beat of a 32x32 record, then a P
       job on flat content. The rest of the held packet stays on the stream and must be dropped.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_malformed_packet``
     - A packet with the tag of an I job and one with an unknown tag are dropped without an error. Then
       packet 1 of a P job carries each of the seven malformed causes in turn, and one round sends a packet
       after the job's last. Each round checks ``ERR_STATUS``, ``ERR_JOB`` with the cause, the
       ``MALFORMED`` record and the interrupts, and the model's parser must find the same cause in the
       corrupted packet. A good job follows, so the parser resynchronizes on the next first beat.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_reset_first_cycle``
     - Registers read in the first cycle after reset ends, after several resets, then a job encodes
       bit-exactly.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_push_at_reset_edge``
     - A valid job and a ring are staged, then a write to ``JOB_PUSH`` has its setup phase in the third of
       four reset cycles and its access phase in the fourth. It must complete in the first cycle after reset
       with ``o_apb_pslverr`` high, and ``ERR_PUSH`` must read 0x407 (``WIDTH``, ``HEIGHT``, ``COUNT`` and
       ``RING``, the checks that the reset values fail), with ``PUSH_INVALID`` and the error interrupt bit
       set and the queue empty. The same push set up in the first cycle after a reset must give the same.
     - passes in ``make test`` (CI of commit dffe546)
   * - ``top_reset_mid_traffic``
     - A reset with a job in flight, with the memory port reset with the block, then a new job encodes
       bit-exactly.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_reset_mid_packet``
     - A reset after the block has taken 30 beats of a packet. The rest of the packet is offered in the
       first cycle after the reset, when ``STATUS`` is read as well. An intra job and a P job follow and
       must match the model.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_reset_mid_apb``
     - A reset during an APB access and an APB access in the first cycle after reset.
     - planned, not built. ``unit_regs`` runs an access whose access phase is under way in the last reset
       cycle and an access in the first cycle after each reset, ``top_reset_first_cycle`` reads
       registers in the first cycle after reset, and ``top_push_at_reset_edge`` runs a push whose access
       phase is under way in the last reset cycle
   * - ``top_reset_mid_read``
     - A reset right after R beat 1, 2 or 3 of a four-beat source read of the noise clip at QP 22, under
       random memory timing. The memory port holds the rest of the burst until the reset and then drops
       it. In the first cycle after the reset an APB read returns the reset value of ``STATUS`` and a
       stream beat is offered. No AXI transaction is left open, and the next job's bytes equal the model's
       and decode to its recon, so no late beat of the old burst reached it.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_reset_mid_write``
     - As ``top_reset_mid_read``, with the reset after W beat 1, 2 and 8 of 16-beat bitstream bursts and
       after W beat 1 of a two-beat recon burst. The next job's writes are complete and correct.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_reset_one_of_two``
     - One of two instances is reset mid-traffic. The other instance's output is unchanged.
     - planned, not built, so not run. Listed in ``dv/known_issues.txt``
   * - ``top_reset_random``
     - Resets, aborts and error responses at random points under full traffic on fixed seeds, each followed
       by an access in the first cycle and a checked job.
     - planned, not built, so not run. Listed in ``dv/known_issues.txt``
   * - ``top_random_traffic``
     - Four ``top_sweep`` cases in one run, drawn from the case seeds 301 to 304 whatever the run's seed.
       Each case is drawn once the last push of the case before it returns, so its first jobs queue behind
       that case's last jobs. Its memory profile and stream timing take effect when it is drawn and last
       until the next case is drawn, so they apply to whatever jobs are queued in that time rather than to
       the case's own jobs. Every slice must equal the model's bytes and decode to the recon in memory,
       the early stop checks apply, and every candidate block and slot must be free at the end. The watchdog allows 20,000 cycles per CTU of all four cases plus 100,000. The
       ``top_sweep`` plusargs pin every case alike.
     - passes in ``make test`` (CI of commit dffe546). On commit c59d808 ``make test-top_random_traffic``
       (seed 1) gave 15 slices and 130 CTUs in its four cases (flat 264x160, gradient 136x152 with two P
       frames, scroll 8x104 and scroll 64x80), all matched and decoded, in 800,242 cycles
   * - ``top_inter_latency_sweep``
     - P frames of scroll at 64x64, where 16x16 wins in some quadrants, under each of the five stream
       timings and four memory profiles (zero stall, random, write heavy, slow reads), with the watchdog
       armed. The test fails if 16x16 never beats its split in the model.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_inter_stream_timing``
     - The same P job of testsrc2 at 200x120 with a back-to-back stream and zero-stall memory, then with a
       throttled stream and random memory. Both runs give the model's bytes. The test prints the cycles
       the block waited on the stream in each run.
     - passes in ``make test`` (CI of commit 9bdb85e). On commit 648e6fb
       ``make test-top_inter_stream_timing`` (seed 1) passed, and its throttled run waited 65,403 cycles
       on the stream
   * - ``top_inter_regen_quadrant``
     - As ``top_inter_stream_timing`` on scroll, where 16x16 beats its split after its four 8x8 decisions in
       quadrants 0 to 2. The test fails if the model shows no such node. A monitor counts the inter
       candidates that the rate estimator costs ahead of their CU, those costed while the chroma cost of
       the CU in decision is outstanding, those of them in the quadrant right after a 16x16 regeneration,
       and those costed while that regeneration's chroma is still costed or replayed. The test fails if
       the third count is zero. The fourth count is reported only, because the quadrant mark waits for the
       regenerated record, so the regeneration's chroma is always done before the next quadrant's first
       decision.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_bank_snapshot_check``
     - At every CTU start, the CTU bank equals the coder's contexts and the model's contexts, which the
       model exports through DPI. It runs intra slices of three clips, some starting mid-row. It runs no P
       slice, so the banks around inter regenerations are not compared.
     - passes in ``make test`` (CI of commit 9bdb85e), intra slices only
   * - ``top_regen_cost_check``
     - Two assertions of ``gve_dec_choice`` compare a regenerated 16x16 or 32x32 winner with its cost-only
       run. Its luma J and its chroma J must be exactly those of the first run, since both are costed
       against the same snapshot bank. The assertions are on in every test, and this test drives many
       regenerations through them. It codes I frames of gradient and testsrc2 at 96x64, each cut into
       three slices, at QP 27, 32 and 37, then P frames 1 and 2 of scroll (two candidates per CU) and of
       testsrc2 (0 to 2 candidates) at QP 32, 37 and 27. The block is drained before each round, which
       takes the next of the random, write-heavy and slow-read memory profiles, and each P round takes a
       stream timing drawn from the seed. The test runs at seed 5, set for it in ``dv/tb/tb.mk`` and
       overridden by ``TB_SEED`` on the command line. It counts the regenerated winners that reach the two
       assertions by slice type and node size, prints the counts, and fails if any of the four is zero.
     - ``make test-top_regen_cost_check`` (seed 5, commit 1e9257b) passes, with 30 slices equal to the
       model's and 358 regenerated winners checked, each on its luma and its chroma J: 109 at 16x16 and 18 at
       32x32 in I slices, and 205 and 26 in P slices. A deliberate test bug in a copy of the RTL, which tied
       open the hold of regenerated records in both lanes of ``gve_rate`` and kept its counts of frozen
       regeneration jobs at zero, made the test fail in its first round, where ``a_regen_luma_cost`` found a
       regenerated 16x16 luma cost of 5,494,663 against 5,550,691 in its cost-only run
   * - ``top_slow_fetch_preselect``
     - The noise clip as an intra frame at QP 22 with reads of 120 to 400 cycles, so that decision of CTU n
       ends before CTU n+1 is fetched. The bytes equal the model's, and the test fails if that wait is
       never seen.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_presel_slow_two``
     - Noise and flat intra frames at 256x144 and 200x120, at QP 22 and 37, on two instances that share
       the memory model, each with the slow reads of ``top_slow_fetch_preselect``. Each instance codes the
       four pictures in its own order. Pre-selection of CTU n+1 then runs past the final decision of CTU
       n, on noise at QP 22 and on flat content at QP 37, so its latched left column and above-left
       sample decide the kept modes. Pre-selection is luma only, so no chroma sample is latched. Both
       streams equal the model's and decode to the recon in memory.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_abort_repeat_two``
     - Two instances on one memory with random timing. Instance 0 fills its queue, freezes it with
       ``CTRL.ENABLE`` at 0 once two jobs are in flight and aborts, then writes ``CTRL.ABORT`` again
       while ``STATUS.ABORTING`` reads 1, and a third time once records are being written if the host sees
       that step. Every push gets exactly one record with an allowed status, the registers after the abort
       are those of a single abort, and a following job matches the model. Instance 1 keeps encoding
       throughout, and its slices match the model.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_abort_owed_beats``
     - Three intra jobs, the first the noise clip at 200x120 and QP 22. After its first 40 write bursts the
       memory stops taking W beats, and once an AW has been accepted the host clears ``CTRL.ENABLE`` and
       aborts. The memory holds the beats for 400 more cycles, in which ``STATUS.ABORTING`` must stay 1,
       and then takes them at full speed. From the abort's access edge no new AR or AW may be presented,
       ``STATUS.ABORTING`` must read 0 within 16 cycles of the last owed transfer (the 10 cycles of
       ``regs:abort_bound``, two for the idle reports and four for the polling read), and the records, the
       registers and the job after the abort are checked as in ``top_abort_mid_frame``.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_abort_owed_response``
     - As ``top_abort_owed_beats``, with the memory holding back B responses and taking no AW, so that at
       the abort every W beat of the accepted bursts has been taken and only their responses are owed,
       and a presented AW waits for its handshake through the abort.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_queued_packet_held``
     - With ``CTRL.ENABLE`` at 0 an intra job and a P job are queued, and the P job's first beat must
       wait 3,000 cycles untaken. Then the jobs run, and a second round queues a P job behind a running
       intra job. No packet is lost, and the P jobs match the model.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_slice_start_reset``
     - Back-to-back slices of one to four CTUs on noise at QP 22, so that a slice's first CTU starts
       decision while replays of the previous slice still run. The bytes equal the model's, and the test
       fails if no replay is seen after the next slice's start.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``top_stop_quadrant``
     - Quadrants that stop with candidates, a chroma job and look-ahead candidates in flight. Intra frames of
       flat (QP 27) and testsrc2 (QP 37) at 72x40 and gradient at 64x64 (QP 32), then P frames of scroll at
       72x40 (QP 32 and 37, the second in two slices) and flat at 64x64 (QP 27), under random memory timing
       and a stream timing drawn from the seed, with the cycle watchdog. On flat content at these QPs every
       16x16 node beats its split after one or two 8x8 CUs, and at QP 32 and 37 scroll and testsrc2 have
       such nodes among others, so the next CU's candidates and the last CU's chroma job are in flight when
       the stop comes. The checks of section Early stop apply. The test fails unless a stop is seen with two
       or more slots held in an I slice and in a P slice.
     - passes in ``make test`` (CI of commit 9bdb85e). On commit 3addf65 (``make test-top_stop_quadrant``,
       seed 1) it passed in 119,906 cycles with 36 stops, 20 in I and 16 in P slices, each with two or more
       slots held and at most 5, against 36 stop points of the model, and skipped 13 8x8 CUs
   * - ``top_stop_many_inter32``
     - P frames of flat (QP 32 and 37) and gradient (QP 37) at 64x64, with two candidates on every CU. In the
       model every quadrant of these CTUs reaches the unsplit cost before its last CU, and their 32x32 inter
       record follows the four stopped quadrants. The checks of section Early stop apply, the model must code
       a 32x32 inter CU, and the test fails unless a P CTU has three or more stops.
     - passes in ``make test`` (CI of commit 9bdb85e). On the merged sources of the early stop
       (``make test-top_stop_many_inter32``, seed 1, 76,222 cycles). It took 47 stops in P slices, as many as the model's stop points, before the 32x32 inter records, and skipped no 8x8 CU
   * - ``top_stop_equal_cost``
     - A picture on which the split side equals the unsplit cost exactly at the stop point. The test paints
       64x64 pictures of flat 16x16 luma squares with flat chroma, drawn from seeds 5000 and up, encodes each
       with the model at QP 22 or 27 in turn and takes the first on which the model's trace shows a 16x16
       node whose decided 8x8 CUs plus the split flag equal the unsplit cost before its last CU. With no
       distortion difference this takes equal fractional rates, and the first such picture is number 25.
       The block must code it bit-exactly and stop in that CTU. No searched content made the final
       comparison itself equal, so a tie of all four CUs against the unsplit side is not tested.
     - passes in ``make test`` (CI of commit 9bdb85e). On the merged sources of the early stop
       (``make test-top_stop_equal_cost``, seed 1). The search took picture 25 at QP 27, and the block took 16 stops in its 4 CTUs, the one at the equal-cost node among them
   * - ``top_stop_abort``
     - Two rounds, an I job of flat at 200x120 and a P job of flat at 200x120, each followed by an I job of
       testsrc2 at 72x40 in the queue. The host aborts in the cycle after the third stop, while the stopped
       quadrant's dropped jobs drain, and the records, registers and a clean job afterwards are checked as in
       ``top_abort_mid_frame``. After each abort every slot and candidate block must be free. The test fails
       if no stop came before an abort. Without the stop nets it aborts after the third CTU.
     - passes in ``make test`` (CI of commit 9bdb85e). On the merged sources of the early stop
       (``make test-top_stop_abort``, seed 1, 48,272 cycles). Each round aborted after 3 stops, with 3 and 5 slots held, and the records, registers, slots, blocks and clean jobs were as required
   * - ``top_flat_intra``
     - Flat and single-colour intra frames at QP 22, 27, 32 and 37: the flat clip at 72x40 and a 64x64
       picture of one colour per QP (luma, Cb and Cr of 128, 128, 128 at QP 22, 255, 255, 255 at QP 27, 16,
       128, 128 at QP 32 and 100, 90, 160 at QP 37), under random memory timing. The test fails unless every
       8x8 CU of the model ranks planar and DC first. It prints the fewest modes in a 16x16 list and the
       16x16 intra candidates costed. The bytes equal the model's and decode to the recon. Stops are counted
       but not required.
     - passes in ``make test`` (CI of commit 9bdb85e). On commit 3addf65 ``make test-top_flat_intra`` (seed 1)
       passed in 130,938 cycles. All 436 8x8 lists ranked planar and DC first, all 96 16x16 lists held 4
       modes or more, 192 16x16 intra candidates were costed, and the block took 96 stops in I slices, as
       many as the model's stop points, which skipped 90 8x8 CUs
   * - ``top_job_gap``
     - Queues of eight jobs (intra and P frames at 40x24, 64x64 and 72x40, QP 22 to 37, one frame in two
       slices), pushed while ``CTRL.ENABLE`` is 0 so that each is queued before the first starts, once
       with zero-stall memory and once with random memory. Every start of decision but the first of a round,
       which waits for the host, must come at the edge ``max(C + 3, P + 1)`` of the microarchitecture document (section CTU pipeline),
       where ``C`` is the final commit of the CTU before and ``P`` the first edge of ``pre_done`` for the CTU.
       Between jobs the gap from the final commit to the start must be exactly 3 cycles where the
       pre-selection ended by the commit, and the test fails if no job boundary has that case. A result ready
       before the commit is handed over two edges after it, and ``pre_done`` is seen then. The test prints
       every job boundary with its edges, the boundaries of each kind and the longest gap.
     - passes in ``make test`` (CI of commit dffe546). On commit 1e9257b ``make test-top_job_gap`` (seed 1)
       passes. All 54 checked starts came at the edge of the rule. Of the 14 job boundaries, 8 had the
       pre-selection done by the commit and a gap of exactly 3 cycles, and the other 6, each behind a partial
       CTU of 72x40 or 40x24, waited 1,598 to 3,728 cycles for it
   * - ``top_intra_candidate_rule``
     - I slices coded one at a time: testsrc2 at 64x64 (QP 27), the flat clip at 64x64 (QP 37), whose
       16x16 and 32x32 CUs win and are regenerated, scroll at 72x40 (QP 32) with partial CTUs, and gradient
       at 200x120 (QP 32) as a slice of 10 CTUs and one of 18 that starts in the middle of a CTU row. At the
       cost job port it counts, for each 16x16 and 32x32 CU, the intra and inter luma jobs and the chroma jobs
       issued before the CU's first regeneration job. Every such CU wholly inside the picture must have
       exactly 2 intra luma jobs, no inter job and 1 chroma job, and no cost job after its regeneration, and
       no other 16x16 or 32x32 CU may have a job. The model's counts of costed CUs, intra candidates and
       chroma costs must follow the same rule, and the bytes must equal the model's.
     - passes in ``make test-top_intra_candidate_rule`` (seed 1, commit 3addf65): all 152 CUs (124 16x16
       and 28 32x32) have 2 intra luma jobs and 1 chroma job, and the 5 slices equal the model
   * - ``top_plane_wrap``
     - Buffers across the top of the address space, which the interface specification allows (section
       Push checks). Each of the six planes (source and recon luma, Cb and Cr) is placed in turn so that its
       first rows lie below 2^32 and the rest continue from address 0, while the other planes lie low in
       memory. Seven I pictures of 2 to 6 CTUs at 32x64, 40x24, 64x64 and 72x40 cover the six planes. A P
       picture follows a reference whose recon crosses and which the block codes first, and three P
       pictures predicted from the model's intra frame have their own source luma, source Cb or recon Cr
       across 2^32. The cases put a row end, a CTU segment boundary, a 4-byte segment at the right edge
       with the read of its whole last word, and the middle of a segment or of a quadrant's part at 2^32,
       so reads and writes must be split there. The ring is then placed at 0xFFFFF000, first 8 KB across
       2^32 and then 4 KB ending at 2^32, and slices of noise at 64x64 are pushed until one runs across that
       point. Memory timing is random and the stream timing is drawn from the seed. Every slice must equal
       the model's bytes and decode to the recon in memory, and every assertion must hold.
     - passes in ``make test-top_plane_wrap`` at seeds 1, 2 and 3 (commit 082c5b0; seed 1: 18 slices, 76
       CTUs, 415,488 cycles in 26 s)
   * - ``top_sweep``
     - One case drawn from the seed (section Seed sweep): a window of a clip at a size from 8x8 to 320x192,
       one to three I and P frames at QPs from 0 to 51, cut into slices, under drawn memory and stream
       timing. The bytes equal the model's and decode to the recon, with the early stop checks.
     - outside ``make test``, run by ``make sweep`` at 110 seeds on commit d02c08f without a failure
   * - ``top_cycles_qp_sweep``
     - Cycles per CTU of I slices of seven clips at QP 22, 27, 32 and 37 separately, with AXI ready in every
       cycle, reads at the memory model's minimum latency and a ring that never fills. The clips are
       testsrc2, gradient, noise and scroll, uniform noise (every sample of each component drawn from a
       hash, as in the rate-distortion check's uniform clip), binary noise (every sample 0 or 255 from the
       same hash) and smooth waves (luma ``128 + trunc(90 sin p)`` and chroma ``128 + trunc(30 sin p)`` at
       the luma position of each chroma sample, with ``p = 2 pi (X cos t + Y sin t + 1) / 59`` and ``t = 4
       pi / 70 + 0.02``). The limit of 5,200 is judged on
       the worst clip and QP at 256x160, where every CTU is of full height, as the figure
       ``top_cycles_qp_sweep.cycles``. With ``+cycle_report_size`` (``make
       test-top_cycles_qp_sweep TB_PLUSARGS=+cycle_report_size``) it also codes every slice at 256x144, whose
       last CTU row is 16 lines high, and prints those figures beside the judged ones. ``make test`` leaves
       that size out, because it is not judged and took about 40 % of the test's time. The figure is the span from the start of decision of
       a slice's first CTU to the commit of its last, over the CTU count, printed beside the whole slice from
       push to record and the spacing of the first recon writes of consecutive CTUs at the AXI port. Every
       slice is also compared with the model's bytes. With ``+cycle_profile`` the test
       also prints, per slice, the mean 8x8 CU chain, the jobs of each kind per CTU with their issue to
       result latencies and gate waits, replay lane busy cycles, regenerations, 8x8 issue waits, level
       stalls by consumer, slot waits, the inter candidates issued ahead with their cycles at the rate
       gate, the sequencer's cycles by state, and on one line the stopped quadrants and skipped 8x8 CUs
       counted through ``u_dec.quad_stop``, in total and per CTU, or a note that the stop nets are not in
       the build. At the end of the run it prints the early stops of the whole run by slice type.
       ``+sweep_clip`` and ``+sweep_qp`` restrict the run to one clip or QP.
     - passes in ``make test-top_cycles_qp_sweep`` (seed 1, commit 9046912) with every slice equal to the
       model's, and its figure ``top_cycles_qp_sweep.cycles`` missed, a listed known issue: 3,872 (scroll,
       QP 27) to 5,834 (binary noise, QP 22) cycles per CTU at 256x160, with waves at QP 22 also above
       5,200 (5,246), and 3,358 to 5,244 at 256x144. Section Cycle profile of the I-slice rule gives the
       profile
   * - ``top_cycles_inter``
     - Cycles per CTU of P frames of scroll and testsrc2 with two candidates on every CU, at QP 22, 27, 32 and
       37, judged at 256x160, and with ``+cycle_report_size`` printed at 256x144 as in
       ``top_cycles_qp_sweep``. The limit of 5,200 is judged on the worst slice as the figure
       ``top_cycles_inter.cycles``. With
       ``+cycle_profile`` it prints the profile of each slice, which adds the cycles per CTU in which a luma
       candidate of the CU in decision or of the next CU waits for a free luma half, and a chroma job for
       its chroma half, the inter candidates issued ahead and their cycles at the rate gate. The
       pre-selection counter and the stall counters of the buffer ports are not built.
     - passes with its figure missed, which ``dv/known_issues.txt`` lists as ``top_cycles_inter.cycles``. On
       commit 6eaaf2c ``make test-top_cycles_inter`` (seed 1)
       gives P slices equal to the model's but 5,100 (testsrc2, QP 37) to 5,440 (scroll, QP 32) cycles per
       CTU at 256x160, above 5,200 in 7 of 8 slices, and 4,485 to 4,784 at 256x144. The model alone codes
       the intra pictures that these P frames reference. Section Cycle profile gives where the cycles go
   * - ``rd_check``
     - The rate-distortion check of section Rate-distortion check (``make rd-check``). The limit is a mean
       ratio of 1.04 on each frame type, over the pooled clip and QP pairs of the second and third sets.
     - passes with the figure ``rd_check.i_frames`` missed, which ``dv/known_issues.txt`` lists. On commit
       32c9506 the pooled mean is 1.0613 on I frames, above the limit, and 1.0198 on P frames (worst ramp
       at QP 27, 1.3038, and bars at QP 37, 1.0705)
   * - ``top_cycles_inter_motion``
     - Cycles per CTU of P slices of 256x160 with two candidates on every CU, the stream offered in every
       cycle and no memory stall. The reference is the model's I frame at the slice's QP. The candidates are
       drawn from seed 1 with each component within 3 samples of a base vector and the second differing
       from the first, and where the case says so the first is the base itself in 3 CUs of 4
       (``+cand_rule=base`` with ``+cand_base_x``, ``+cand_base_y``, ``+cand_spread``, ``+cand_exact`` and
       ``+cand_seed`` gives any P test the same rule). The cases are scroll and the dense text clip at
       QP 22, each with candidates at the motion (+4, 0) and with both within 3 of (-9, 3), and testsrc2
       at QP 37 around (-3, -2), which mostly misses its still content. The measure is the spacing of
       the first recon AW handshakes of consecutive CTUs at the AXI port, from the first CTU to the last,
       over the CTU count less one, printed beside the decision span and the model's inter CUs. The limit
       of 5,200 is judged on the worst case as the figure ``top_cycles_inter_motion.cycles``.
       ``+motion_case`` runs one case.
     - passes in ``make test-top_cycles_inter_motion`` (seed 1, commit dffe546) with its figure missed, which
       ``dv/known_issues.txt`` lists as ``top_cycles_inter_motion.cycles``: 5,252 to 6,705 cycles per CTU,
       worst text with both candidates away from the motion, where no inter CU wins. Scroll gives 5,252 at
       the motion and 5,314 away from it, text 5,787 and 6,705, and testsrc2 5,589
   * - ``unit_xfm``
     - The ``gve_xfm`` testbench, including back-to-back 8x8 blocks at 16 cycles each.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_xfm_scan``
     - The level scan of ``gve_xfm`` alone. Two 16x16 blocks follow each other while the output is held on
       each group from 15 down to 2 in turn, and the second block writes every region of four columns by
       eight rows as soon as the scan opens it. Every group is compared with a diagonal scan written in the
       testbench, and no region may be open while one of its groups is unsent.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_inv``
     - The ``gve_inv`` testbench.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_cabac``
     - The ``gve_cabac`` testbench. It measures the sustained context bin rate and checks the range after
       every bin.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_cabac_ff_carry``
     - Bin sequences that leave runs of tens of thousands of pending 0xFF bytes before a carry, compared
       with the model's bytes.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_intra``
     - The forward and reconstruction core of ``gve_intra`` against the reference model's substitution and
       prediction. Random CU sizes, positions, modes, chroma jobs and inter jobs run under random stalls
       on every port, and a CU is revisited after a job of another CTU. A second phase without stalls
       checks that the three 8x8 candidates of a CU are 8 cycles apart.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_presel``
     - The pre-selection core ``gve_intra_presel`` against the reference model. It checks the SATD lambda of
       every QP, then runs six pictures of random and structured content, with partial CTUs, a slice start and
       random stalls, in which every mode cost, the modes evaluated, the modes kept for each CU (three at
       8x8, two at 16x16 and 32x32) and each reference line with its DC value must equal the model's and the
       testbench's own search. Two pictures of flat and single-color content must have planar and DC as the
       first two kept modes of every 8x8 CU in the model, and every 16x16 and 32x32 CU must still keep two
       distinct modes. Five pictures, one per content, run at QP 22 without
       stalls, and the test fails when a CTU without stalls takes more cycles than the budget of section Intra
       pre-selection of the architecture document. It prints the SATD blocks, the cycles and the cycles
       without an issued row of every CTU. The testbench reads only the first two kept modes of a 16x16 or
       32x32 CU from the RTL, so a core that keeps a third mode there passes this test. On a copy of commit
       d02c08f with three kept modes at those sizes it passed, and ``top_intra_candidate_rule`` failed.
     - passes in ``make test`` (CI of commit dffe546). ``make test-unit_presel`` (seed 1, commit 1e9257b) gives
       at most 3,654 cycles per CTU at QP 22 without stalls
   * - ``unit_presel_worst``
     - The same testbench with ``+worst``. The two lower CTUs of a 96x64 picture are filled, quadrant by
       quadrant, with 8x8 blocks that the model predicts by angular modes three apart, until the model
       evaluates every mode of every list (480 SATD blocks). The test fails if the content does not reach 480
       blocks or on any check of ``unit_presel``. The slowest CTU is judged against the 3,840 cycles of the
       budget as the figure ``unit_presel_worst.cycles``.
     - passes in ``make test-unit_presel_worst`` (seed 1, commit 1e9257b) with its figure missed, which
       ``dv/known_issues.txt`` lists as ``unit_presel_worst.cycles``: 4,007 cycles per CTU at 480 blocks
   * - ``unit_bin``
     - The ``gve_bin`` testbench against the model's binarization, with its bins per cycle without
       backpressure. It fails if ``o_syntax_ready`` is high in a reset cycle.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_regs``
     - The ``gve_regs`` testbench against a model of the register map, the job queue and the abort
       sequence.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_regs_push_range``
     - Pushes with WIDTH or HEIGHT of 2056 and 4088, refused by their size check, must not also fail the
       RANGE check.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_fetch``
     - Two testbenches. The first drives the candidate path of ``gve_fetch`` (parser, buffer and read
       ports) against the testbench's own model of the packet layout. Cases: packets sent early in bursts,
       late with gaps and backpressure on every output, stray tags, an I job's tag and a finished job's
       tag, a queued job's first beat held until the job starts, the 32x32 chroma hold, frees in three
       orders per CU with skipped quadrants, frees held back until the full buffer stops the stream, every
       malformed cause with an abort and a following packet, CTUs released before, during and after their
       packets by a decision that takes no entries (with a job that ends before its last packet, and 12
       releases that each wait for the writer to take the first beat of a block of the same table, after
       a random number of beats), and a packet cut by a reset and by a host abort. It checks each
       candidate entry, every read port beat, that every block is free after each CTU, that a block taken
       in the cycle of its table's release is free in the next cycle, and that each malformed packet is
       reported in the cycle after its failing beat, with no beat accepted in that cycle. The second
       drives the source walk, the AXI read port and the source buffer of ``gve_fetch`` with six jobs
       (whole and partial CTUs, slices that start mid-row, one CTU of 8x8 samples, and strides that
       split row segments at 4 KB boundaries) from a memory model with random AR backpressure, latencies
       and gaps in the read data, and an error response on about one burst in 40. It checks every AR
       against the picture rows and the 4 KB rule, each CTU offered to decision in order, every source
       word of each filled slot against memory, and that each error response is reported with its job and
       burst address in the cycle after its beat. It then reads one burst under a stop with an error on its
       last beat twice, flushing in the cycle after the beat, when the report must be dropped, and in the
       cycle after that, when it must be made.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_fetch_cand_seed4``
     - The candidate testbench of ``unit_fetch`` at seed 4, which draws other release points, frees and
       stalls than seed 1. It shares the build of ``unit_fetch`` and runs in about a second.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_nbr``
     - The ``gve_nbr`` testbench: a picture of three by two CTUs, partial at the right and bottom, in two
       slices, decided by a script of store, cost-only and regeneration jobs with 16x16 and 32x32
       regenerations, against the testbench's model of the decided picture. An 8x8 winner is committed in
       two parts, luma at its decision and chroma after its chroma job, as ``gve_dec`` does. It checks
       every reference beat and its availability, every neighbour answer (availability, prediction type,
       depth, intra mode and motion vector) and every written-out sample. Neighbour answers across the
       left and top CTU edges must include CUs of each depth and an inter CU with a motion vector on each
       edge. The seed picks one of the two regenerations on the bottom edge of the first CTU row (the
       16x16 one of CTU 0 and the 32x32 one of CTU 1), which then decides an inter CU with a motion vector,
       so that every seed meets the top edge check and either regeneration can still be intra. In the second 8x8 CU of quadrants 1 and 3 an inter candidate wins, its chroma needs no references
       either, and the next CU's inter candidate reuses its slot at once with its recon ready, so the
       recon reaches the store while the luma copy out of that slot runs. A monitor fails the test if a
       job pushed after a slot commit writes the words that the commit copies before the copy has ended,
       and the test fails if no recon was held back that way.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_rate``
     - The ``gve_rate`` testbench, which plays the part of ``gve_dec``. It issues the candidates of random
       CTUs as decision does: 8x8, 16x16 and 32x32 luma jobs, intra and inter, with their chroma jobs, the
       gates, snapshots, restores and slice resets of the bank channel, 16x16 and 32x32 regenerations, and
       each 8x8 CU's record to the replay in two parts, the luma part at the CU's decision and the chroma
       part once its chroma cost is back. The model applies each part to its own half of the working bank.
       Regenerated records are replayed whole. Most inter jobs of odd 8x8 CUs are
       issued with ``mvp_late`` and a wrong ``mvd``, some ahead of the previous CU's record, and their
       hand-over comes either at the previous CU's decision or up to 200 cycles after that record. The
       level, replay and result ports stall at random. Every result is compared with the rate that the
       reference model's bins give on its copy of the banks. Runs start with a job in the first cycle after
       a reset or a flush, three of them are cut by the next flush or reset with jobs in flight, and one
       passes 256 records so the record count wraps.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_rate_inter_ahead``
     - As ``unit_rate``, with every slice a P slice, but the inter candidates of the next 8x8 CU are issued
       before the current CU's decision, as the scheduler's priority list allows. The next CU's jobs wait at
       the head of the in-order rate queue for the current CU's luma part and hand-over, both of which the
       stimulus sends at the decision, while the current CU's chroma job waits behind them.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_rate_lane``
     - The luma and chroma replay lanes of ``gve_rate`` with the context banks, without the cost engine.
       Records of dense, sparse and large-level content, and of runs in which consecutive context bins
       use one context (levels of one, levels above one, a dense first group behind empty groups), are
       replayed in I and P slices with split flags and motion vector differences of 0 and 1 in either
       sign. After every record, the lane's half of the working bank must equal the reference model's
       contexts (probability and adaptation count) after that record. Two segments stall the beats at
       random and apply snapshots, restores and resets of the banks between records, and every segment
       starts after a reset or a flush. The test fails if no cycle applies two bins of one context in a
       header and in a residual. It prints the context bins per busy cycle of each lane for each content.
       With no cost engine, the lanes' hold of a regenerated record is tied open, so only ``unit_rate`` and
       the top-level tests run it.
     - passes in ``make test`` (CI of commit 9bdb85e). On commit ba10b5e the luma lane applied 1.962 bins per
       busy cycle on dense, 1.828 on sparse, 1.963 on large-level and 1.915 on same-context content, and the
       chroma lane 0.96 to 0.99
   * - ``unit_pack``
     - The ``gve_pack`` testbench against the slices, ring positions and recon bytes that it draws, with
       a ring stall, an abort and a reset described above.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``unit_dec_sfifo``
     - A small testbench of the syntax FIFO of ``gve_dec`` that carries the concurrent form of
       ``gve_dec_sfifo_check`` (section Formal proofs). It writes random records in the FIFO's record order
       (whole records, and 8x8 records as a luma part and a chroma header rewrite), each block from a random
       top group down to group 0, and marks, rolls back and commits in any order, so that quadrant
       rollbacks also follow a CTU rollback or a commit without a new mark. It flushes and resets, with
       random stalls on both outputs, and compares every committed beat and every replay beat with its own
       model. It fails with 100 or fewer quadrant rollbacks to a mark that the FIFO moved (132 on seed 1).
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``common_fifo_d5``
     - ``gve_fifo`` at depth 5 against a cycle model in the testbench, with ``gve_order_check`` bound in. A
       push in the first cycle after reset, random traffic in phases that favour full and empty, and a reset in
       mid-traffic followed by a push in the first cycle after it.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``common_fifo_d8``
     - As ``common_fifo_d5`` at depth 8 with seed 7.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``common_skid``
     - ``gve_skid`` against a cycle model, with ``gve_order_check`` bound in. A transfer in the first cycle
       after reset, a stream at full rate, random traffic and a reset in mid-traffic.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``common_ram_sp``
     - ``gve_ram_sp``: every word written once, then random reads, writes and idle cycles, each read checked
       one cycle later.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``common_ram_1r1w``
     - ``gve_ram_1r1w``: every word written once, then random reads and writes that never read the word being
       written, each read checked after the addresses have moved on.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``formal``
     - Every proof of the section Formal proofs except the candidate buffer check.
     - passes in ``make test`` (CI of commit 9bdb85e). ``make formal`` on commit 648e6fb passed too, with the
       candidate buffer check and its cover run
   * - ``mutants_units``
     - Every row of the mutant table (``make test-mutants_units``, section Mutants), run against the
       testbenches of its unit that compile the mutated file and then ``top_partial_ctu``. It fails on a
       survivor that ``dv/mutants/survivors.txt`` does not list, on a row whose line is gone, and on a build
       error, a test that never starts or a time-out.
     - passes in ``make test`` (CI of commit 9bdb85e), so each of the 27 unlisted rows was killed and the lines
       of the listed survivors M16, M17 and M25 were found
   * - ``coverage_units``
     - Lines and branches of the RTL that the unit tests compile, over the data that the unit tests of the
       same ``make test`` wrote (section Coverage). The limit is 90 % of each. It runs after every other
       test.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``model``
     - The reference model's self-tests (``make test-model``, section Reference model): the encoder and decoder
       tests, ``gve_inter_test``, a round trip through the command-line tool, a Python check of the intra
       prediction against a second implementation, and a Verilator build that calls the DPI wrapper.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``xfm_scipy_check``
     - The matrix and block checks against SciPy described above.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``tb_build``
     - Builds the one-instance and the two-instance top-level testbenches beside the unit tests, so that
       the top-level tests that follow find them built (section CI time). It fails on a build error.
     - passes in ``make test`` (CI of commit 9bdb85e)
   * - ``runner_check``
     - Runs the test runner with a stand-in for make on made-up logs and checks the exit status and the
       figures summary of each. A met figure and a listed miss must pass and an unlisted miss must fail.
       A line with a leading space, a null byte, a tab, a carriage return, upper case, a missing colon,
       value or test name, a figure of another test or a second report of a figure must count as unparsed
       and fail. Lines that only begin like one (``METRIC``, ``MISSING``) must not count.
     - passes in ``make test-runner_check`` (commit f5115ed)
   * - ``make synth`` (SRAM total)
     - ``make synth SYN_TOP=gve_top`` sums the macro bits per instance and fails above the specification's
       limit of 160 Kbit. It is a make target outside ``make test``, not a registered test.
     - passes, outside ``make test``. On commit 83e24f3 it reported 154.25 Kbit in 31 macros

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof and bounded check in ``dv/formal/`` one after the other and
prints one line per proof with its engine and either ``proved`` or, for a bounded check, the depth it
reached. It fails on a failed or undecided proof, a missing tool, a proof that reaches its time limit
(``FORMAL_TIME_LIMIT``, 1,800 s by default) and a bounded check that states no depth. ``make test`` runs the
proofs, except the candidate buffer check, as the test ``formal``.

Each checker is a module of its own, bound to the RTL with ``bind``, so that no RTL file changes. Yosys
proves only immediate assertions and one-expression clocked assertions, so the proof form of each property
is a set of immediate assertions over registers of the checker that hold the history it needs. The same
checker holds the property as a concurrent assertion, which the unit tests below compile and which stops
the simulation when it fails. The rules that a proof assumes of its inputs are assertions in simulation, so
the testbenches are checked against the same rules.

The order proofs follow one item that the solver picks freely at its push (an ``anyseq`` input of the
checker) and count the items ahead of it. A wrong, lost or duplicated item then shows as a different value
when the tracked item is popped, or as a count that differs from the buffer's own. In simulation a 16-bit
LFSR in the checker picks about one push in four, so that the testbench's random sequence does not change.
The pick, the tracked item with its data and the assumption that a proof starts in reset are one module,
``gve_check_pick``, which ``gve_order_check`` and ``gve_dec_sfifo_check`` share.
The proofs of the job queue and of the read and write channels use k-induction, and their checkers add
invariants that tie the RTL's pointers, flags, burst records and order FIFO to the checker's model, so that
induction closes. These invariants name internal registers and must be updated when those registers
change. The other proofs use abc pdr, which needs no such invariants. The syntax FIFO check keeps the FIFO's RAM
as an SMT array, which bitwuzla handles several times faster than yices.

.. list-table::
   :header-rows: 1
   :widths: 16 22 38 14 10

   * - Proof
     - Module and size
     - Property
     - Engine
     - Result
   * - ``common:fifo_d3``, ``common:fifo_d4``
     - ``gve_fifo``, 2 bits wide, 3 and 4 deep
     - Items leave in push order with their data, none is lost or duplicated, a push is taken only with
       room, ``o_count`` equals the items held, and ``o_pop_valid`` is high exactly when one is held.
       A flush empties the buffer.
     - abc pdr
     - proved
   * - ``common:skid``
     - ``gve_skid``, 2 bits wide
     - As for the FIFO, with two entries.
     - abc pdr
     - proved
   * - ``cabac:range``
     - ``gve_cabac_range``
     - The range stays within 256 to 510 after every bin and in the register, and bitsLeft within 12
       to 23.
     - abc pdr
     - proved
   * - ``regs:queue``
     - ``gve_regs_queue`` with its completion FIFO
     - Jobs start in push order. Every accepted push gets exactly one record, in push order, and only
       after its job completed or an abort began. The record carries the job's tag and the status of the
       interface specification's section Abort: the error code for the job that met the error, the
       reported status for a job that completed, ``ABORTED`` for a started job and ``DISCARDED`` for a
       queued one. The queue and completion levels equal the pushes and records outstanding.
     - smtbmc yices, k-induction at depth 4
     - proved
   * - ``regs:abort_bound``
     - as ``regs:queue``
     - ``STATUS.ABORTING`` falls within 10 cycles (the flush, then one record per allocated job) once the
       fetch unit and the packer both report idle, when the host pops every record at once.
     - smtbmc yices, k-induction at depth 4
     - proved
   * - ``fetch:axi_drain``
     - ``gve_fetch_axi``
     - The read channel reports idle only when no AR is presented and every beat of every accepted burst
       has been taken. A stop presents no new AR, and at most 4 bursts of at most 4 beats are outstanding.
     - smtbmc yices, k-induction at depth 6
     - proved
   * - ``fetch:axi_bound``
     - ``gve_fetch_axi``
     - With a memory that takes every AR and offers every owed beat at once, the channel is idle at most
       16 cycles after a stop begins.
     - smtbmc yices, k-induction at depth 6
     - proved
   * - ``pack:axi_drain``
     - ``gve_pack_axi``
     - The write channel reports idle only when no AW or W beat is presented, every accepted burst has had
       its last W beat taken and every write response of both IDs has been taken. A stop presents no new
       AW, and at most 4 bursts per ID are outstanding.
     - smtbmc yices, k-induction at depth 6
     - proved
   * - ``sfifo:regions``
     - ``gve_dec_sfifo``
     - Only committed beats are read, in write order and unchanged, a committed beat is never rolled
       back, and ``o_uncommitted`` is high exactly while written beats wait for a commit. Region
       operations come in any order, so a rollback without a new mark (a quadrant rollback after a CTU
       rollback or a commit, or any rollback after a commit) must remove exactly the beats written since
       the last mark, rollback or commit.
     - smtbmc bitwuzla
     - no failure to depth 12
   * - ``cand:buf_blocks``
     - ``gve_fetch_cand`` (parser, buffer and read ports), with RAMs that return free data
     - A block is allocated only while no chain holds it, a free returns only a block of the chain being
       freed, a chain holds no block after its last free, and the free map equals the blocks that no
       chain holds, through releases and flushes.
     - smtbmc bitwuzla
     - no failure to depth 24
   * - ``fetch:axi_rready``, ``pack:axi_bready``
     - ``gve_fetch_axi``, ``gve_pack_axi``
     - ``o_axi_rready`` and ``o_axi_bready`` are high in every cycle that is not a reset cycle (interface
       specification, sections AXI4 usage and Clock and reset). A reset cycle follows an edge that samples
       ``i_rst_n`` low, so the cycle in which ``i_rst_n`` rises again is still one.
     - smtbmc yices
     - proved

On commit 648e6fb, ``make formal`` (``taskset -c 2-5`` on the shared machine, at a load average of about 17 on
its 8 processors) gave the results in the table and reached the cover of ``cand:buf_cover``, in 644 s in all.
The proofs took 1 to 13 s each, except ``pack:axi_drain`` (48 s) and ``pack:axi_bready`` (32 s).
``sfifo:regions`` took 122 s, ``cand:buf_blocks`` 273 s and ``cand:buf_cover``, which finds the first block
allocation at step 16, 118 s with its VCD trace turned off. ``make test-formal``, which runs the same proofs
without the two candidate buffer tasks, passed in the CI run of commit 9bdb85e.

Since the syntax FIFO rebuilds the group fields from the record order, the checker of ``sfifo:regions``
assumes that order, and the proof takes longer. Run alone with ``dv/formal/run_formal.sh`` at a load
average of about 55, it passed to depth 12 in 689 s, and in a later ``make test-formal`` at a load average
of about 60 in 447 s. Since the FIFO moves its marks with a CTU rollback and a commit, the proof no longer
assumes anything of the rollbacks. At the same depth of 12 it passed in 55 s before that change, run alone
with ``dv/formal/run_formal.sh`` beside other builds at a load average of about 15, and after it in 89 s,
107 s and 181 s in such runs at a load average of about 15 to 30, and in 61 s in ``make test-formal`` on
commit 2e463fd, where all 11 proofs passed too. A one-off copy of ``gve_dec_sfifo`` whose CTU rollback leaves
the quadrant mark where it was (a deliberate test bug, not kept) fails the proof at step 6 on
``o_uncommitted``, and ``unit_dec_sfifo`` on the same copy fails on ``a_marks_in_order`` and, with that
assertion removed, on its own model's uncommitted flag.

The proofs assume these rules of their inputs:

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Proof
     - Assumption
     - Rule
   * - every proof
     - The first cycle is a reset cycle.
     - Interface specification, section Reset
   * - ``regs:queue``
     - No push while the queue holds 8 jobs or an abort is in progress.
     - Interface specification, section Push checks
   * - ``regs:queue``
     - No abort starts during an abort, and an error names an allocated job with an error code.
     - Interface specification, sections Errors and Abort, and section Packet matching and discard for
       packets of jobs that are not allocated
   * - ``regs:queue``
     - Done reports come in push order, for jobs that have started.
     - Interface specification, section Queue and job states
   * - ``regs:queue``
     - A completion pop only while the FIFO holds a record.
     - Interface specification, section Completion records
   * - ``regs:abort_bound``
     - The host pops every record as soon as it is there.
     - A condition of the bound, not a rule
   * - ``cabac:range``
     - A context bin comes with an LPS scale of at most 128, a bypass beat with 1 to 4 bins, and the kind
       is one of the three bin kinds.
     - Format specification, section Arithmetic coder (``q`` is at most 16384)
   * - ``fetch:axi_drain``
     - R beats come only for accepted bursts, in order on ID 0, with RLAST on the last beat.
     - Interface specification, section AXI4 usage
   * - ``fetch:axi_drain``
     - The flush comes only after the wait for outstanding beats, during the stop.
     - Interface specification, section Abort
   * - ``fetch:axi_bound``
     - The memory takes every AR and offers every owed beat at once.
     - A condition of the bound, not a rule
   * - ``pack:axi_drain``
     - A write response comes only for a burst of its ID whose AW has been accepted and whose last W beat
       has been taken.
     - Interface specification, section AXI4 usage, and the AXI4 rule that a response follows the last
       beat
   * - ``pack:axi_drain``
     - The flush comes only after the wait for outstanding responses. The stop may be high or low in the
       flush cycle.
     - Interface specification, section Abort
   * - ``sfifo:regions``
     - The writes keep the record order, and a region operation falls between records, never inside a
       block or between the two parts of an 8x8 record.
     - Microarchitecture document, section Syntax FIFO and coding back end (the record order), also
       assertions in ``gve_dec_sfifo``
   * - ``cand:buf_blocks``
     - None beyond the first reset cycle. The stream, the job table, the jobs, frees, winners and
       releases are free.
     - The stream rules of the interface specification are not assumed, so malformed packets are
       covered too.

The concurrent forms run in these unit tests:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Unit tests
   * - ``gve_order_check`` on every ``gve_fifo``
     - ``common_fifo_d5``, ``common_fifo_d8``, ``unit_cabac``, ``unit_cabac_ff_carry``, ``unit_regs``,
       ``unit_regs_push_range``, ``unit_fetch``, ``unit_fetch_cand_seed4``, ``unit_pack``
   * - ``gve_order_check`` on every ``gve_skid``
     - ``common_skid``
   * - ``gve_cabac_range_check``
     - ``unit_cabac``, ``unit_cabac_ff_carry``
   * - ``gve_regs_queue_check``
     - ``unit_regs``, ``unit_regs_push_range``
   * - ``gve_fetch_axi_check``
     - ``unit_fetch`` (source path)
   * - ``gve_pack_axi_check``
     - ``unit_pack``
   * - ``gve_dec_sfifo_check``
     - ``unit_dec_sfifo``
   * - ``gve_fetch_cand_buf_check``
     - ``unit_fetch`` (candidate path), ``unit_fetch_cand_seed4``

These parts are not proved:

* The proofs run at the sizes above. The FIFO is proved at depths 3 and 4, and its unit tests run the
  concurrent form at depths 5 and 8.
* ``regs:queue`` checks each record as it enters the completion FIFO, whose order ``common:fifo_d4``
  proves on its own. The length and offset of ``OK`` records, and the record at the pop, are checked in
  simulation only. The push checks of ``gve_regs`` are assumed here and checked by the assertions of
  ``gve_regs_queue`` in simulation.
* A job whose completion was reported but whose record waits for room in the full completion FIFO keeps
  its reported status when an abort starts. The checker expects this, although the section Queue and job
  states counts such a job as in flight.
* The abort bound covers the read channel and the queue. For the write channel only the drain is proved,
  not a bound, because its W data comes from the packer's own buffers. The chain from an error through
  ``gve_top`` to the flush is left to ``top_abort_mid_frame``, ``top_axi_error_read`` and
  ``top_axi_error_write``.
* ``cand:buf_blocks`` starts from reset with a free stream, and a cover run of the same harness first
  allocates a block at step 16. Within its depth of 24 it therefore checks the first allocations,
  releases and flushes, but no chain is freed. The frees, the 32x32 chroma hold and the cut sections are
  checked only by the concurrent form in ``unit_fetch``, which also checks that every block is free after
  each CTU. The check takes too long for CI and runs only in ``make formal``.
* ``sfifo:regions`` is bounded at depth 12, which holds a few marks, rollbacks and commits but never fills
  the 128-beat FIFO. ``unit_dec_sfifo`` fills it. Neither checks that ``gve_dec`` marks, rolls back and
  commits at the right records, which the top-level tests cover through the bitstream.
* The ownership of the level and recon slots of ``gve_dec`` and the tag order through the decision pipe
  have no proof.

Cycle profile
-------------

The table gives the ``+cycle_profile`` output of ``make test-top_cycles_qp_sweep`` at QP 22 for each clip,
run with ``+sweep_qp=22`` on the testbench of commit 3882cc3 (before) and on commit 3691d37 (after), and
the P slices of ``make test-top_cycles_inter`` at QP 22 on commit 3691d37. The profile of P slices was not
printed before commit 3691d37. Intra slices give the same figures on commit 29f29dd, which writes the
luma part of a record at the decision, because only P slices issue candidates ahead. Every figure is in
cycles per CTU except the 8x8 CU chain, which is the mean per CU from its first candidate's issue to its
decision and from its decision to the next CU's first issue in the quadrant. The last three columns are
the cycles that the decision sequencer spends waiting for the record writer before it marks a quadrant,
issuing the candidates of an 8x8 CU, and waiting for an 8x8 decision.

.. list-table::
   :header-rows: 1

   * - Slice
     - Cycles per CTU
     - 8x8 CU: issue to decision / decision to next issue
     - 8x8 luma gate wait
     - Luma lane busy
     - Chroma lane busy
     - Quadrant mark wait
     - 8x8 issue state
     - 8x8 wait state
   * - testsrc2, before
     - 4,272
     - 227 / 7
     - 584
     - 415
     - 419
     - 260
     - 860
     - 2,433
   * - testsrc2, after
     - 4,077
     - 213 / 7
     - 43
     - 422
     - 414
     - 259
     - 866
     - 2,234
   * - gradient, before
     - 4,728
     - 218 / 7
     - 368
     - 510
     - 455
     - 410
     - 876
     - 2,290
   * - gradient, after
     - 4,714
     - 217 / 7
     - 0
     - 520
     - 454
     - 410
     - 881
     - 2,274
   * - noise, before
     - 6,698
     - 309 / 8
     - 1,679
     - 3,247
     - 3,186
     - 1,228
     - 892
     - 3,590
   * - noise, after
     - 5,566
     - 231 / 8
     - 393
     - 3,578
     - 3,145
     - 1,227
     - 878
     - 2,487
   * - scroll, before
     - 4,136
     - 224 / 7
     - 578
     - 370
     - 173
     - 222
     - 856
     - 2,401
   * - scroll, after
     - 3,940
     - 211 / 7
     - 37
     - 372
     - 168
     - 220
     - 866
     - 2,198
   * - scroll P, after
     - 5,538
     - 234 / 60
     - 159
     - 310
     - 210
     - 231
     - 1,921
     - 1,939
   * - testsrc2 P, after
     - 5,570
     - 236 / 62
     - 183
     - 300
     - 312
     - 218
     - 1,960
     - 1,943

On noise, writing the luma part at the decision takes the chroma job's latency off each CU's chain (309 to
231 cycles) and the gate wait of the 8x8 luma candidates from 1,679 to 393 cycles per CTU. The luma lane
is then busy for 3,578 cycles per CTU at one context bin per cycle, and the quadrant start waits 1,227
cycles per CTU for the last records to enter the replay, so the chain still exceeds 5,200. In the P
slices, 21.6 inter candidates per CTU are issued ahead and wait 341 (scroll) and 365 (testsrc2) cycles per
CTU at the rate gate. The candidates of the CU in decision wait 466 and 463 cycles per CTU for a free luma
half, the candidates issued ahead 475 and 467, and chroma jobs never wait for their chroma half. The next
CU's first candidate is issued 60 cycles after a decision, against 7 in intra slices, and in the issue
state some unit of the pipe has no room for 1,762 (scroll) and 1,804 (testsrc2) cycles per CTU, against
about 800 in intra slices. Which unit's descriptor or level queue fills behind the candidates issued
ahead is not counted.

Cycle profile of the fifth slot and the deferred quadrant mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the ``+cycle_profile`` output of ``make test-top_cycles_inter`` at QP 22 on commit 6420207
(before: four slot pairs, the quadrant start waits for its mark) and with five slot pairs and the deferred
quadrant mark (after, microarchitecture specification, sections Mode decision and Syntax FIFO and coding
back end). Every figure is in cycles per CTU except the 8x8 CU chain, which is the mean per CU as in the
table above. Both runs were bit-exact.

.. list-table::
   :header-rows: 1

   * - Slice
     - Cycles per CTU
     - 8x8 CU: issue to decision / decision to next issue
     - Slot waits: CU's candidates / candidates ahead
     - Quadrant mark wait
     - 8x8 issue state
     - 8x8 wait state
     - Quadrant wait state
     - CTU wait state
   * - scroll P, before
     - 5,478
     - 232 / 58
     - 472 / 480
     - 217
     - 1,871
     - 1,945
     - 426
     - 641
   * - scroll P, after
     - 5,349
     - 182 / 53
     - 0 / 525
     - 3
     - 1,524
     - 1,389
     - 1,295
     - 645
   * - testsrc2 P, before
     - 5,516
     - 234 / 60
     - 468 / 475
     - 211
     - 1,899
     - 1,957
     - 401
     - 637
   * - testsrc2 P, after
     - 5,387
     - 182 / 54
     - 0 / 532
     - 3
     - 1,530
     - 1,411
     - 1,294
     - 642

The fifth slot takes the slot wait of the CU's candidates to zero and the 8x8 chain from about 233 to 182
cycles per CU, and the deferred mark takes the quadrant start's wait from about 215 cycles per CTU to 3. The
whole gain is only about 130 cycles per CTU, because the quadrant now waits about 1,295 cycles per CTU
instead of about 410 for its 16x16 costs. Cost-only jobs have the lowest priority and are not issued while
inter candidates issued ahead have not returned their cost, and with the 8x8 jobs no longer waiting for
slots that leaves them no gap before the quadrant's last 8x8 decision. The 32x32 tail (the CTU wait state,
about 640 cycles per CTU) is unchanged: in a P slice the last 32x32 luma candidate is issued only once every
quadrant is decided, and a lone 32x32 job takes about 470 cycles from issue to cost. Over QP 22 to 37 the
P slices give 5,302 to 5,581 cycles per CTU (worst scroll at QP 32), against 5,441 to 5,710, and
``top_cycles_qp_sweep`` gives a worst of 4,781 (noise, QP 22), against 4,907. The inter candidates issued
ahead still wait about 530 cycles per CTU for a slot, while the CU in decision holds up to five.

Cycle profile of the two-bin luma lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table compares the ``+cycle_profile`` output of ``top_cycles_qp_sweep`` at QP 22 on commit 3882cc3,
where the luma lane applied one bin per cycle, with commit ba10b5e, where it applies two. Both runs used the
testbench built with ``-O0`` C++, which changes no cycle. The lane is busy from a record's header to its
last bin, which includes waiting for the record's level groups, and the gate wait counts the cycles in
which an 8x8 luma job waited at the cost engine for the previous CU's luma replay. Every slice was
bit-exact in both runs.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Clip
     - Cycles per CTU
     - Luma lane busy per CTU
     - 8x8 luma gate wait per CTU
     - 8x8 CU issue to decision
   * - testsrc2
     - 4,272 to 4,151
     - 415 to 243 (339 bins)
     - 583.5 to 462.1
     - 226.7 to 219.1
   * - gradient
     - 4,728 to 4,723
     - 510 to 461 (105 bins)
     - 368.5 to 351.9
     - 218.2 to 217.9
   * - noise
     - 6,698 to 5,472
     - 3,247 to 1,833 (3,173 bins)
     - 1,678.9 to 1,041.8
     - 308.8 to 264.7
   * - scroll
     - 4,136 to 4,016
     - 370 to 194 (339 bins)
     - 578.3 to 448.7
     - 224.2 to 216.1

On commit ba10b5e the sweep gives, at QP 22, 27, 32 and 37: testsrc2 4,151, 4,132, 4,110 and 4,096;
gradient 4,723, 4,547, 4,478 and 4,445; noise 5,472, 5,465, 5,333 and 4,960; scroll 4,016, 3,985, 3,963
and 3,957 cycles per CTU. Noise still misses 5,200 at QP 22 to 32, because a CU's record, and with it the
luma replay, still waits for the CU's chroma cost.

Cycle profile of the early stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives ``make test-top_cycles_qp_sweep`` (seed 1) with ``+cycle_profile`` on commit 45bd02f
(without the early stop) and with the early stop of a quadrant (microarchitecture specification, section
Early stop). Figures are cycles per CTU in decision, and the stops and the 8x8 CUs that no job reached are
per CTU. Every slice was bit-exact in both runs, and the worst figure stays 4,719 (noise at QP 22), where
the split path wins every quadrant and no stop is taken.

.. list-table::
   :header-rows: 1

   * - Clip
     - Without the stop, QP 22 / 27 / 32 / 37
     - With the stop, QP 22 / 27 / 32 / 37
     - Stopped quadrants
     - Skipped 8x8 CUs
   * - testsrc2
     - 3,959 / 3,956 / 3,959 / 3,970
     - 3,645 / 3,696 / 3,694 / 3,645
     - 1.80 / 1.88 / 1.82 / 2.08
     - 1.23 / 0.80 / 0.85 / 1.15
   * - gradient
     - 4,604 / 4,441 / 4,376 / 4,344
     - 4,306 / 3,964 / 3,827 / 3,774
     - 2.65 / 3.10 / 3.25 / 3.25
     - 0.55 / 1.68 / 2.10 / 2.27
   * - noise
     - 4,719 / 4,716 / 4,635 / 4,534
     - 4,719 / 4,716 / 4,635 / 4,534
     - 0 / 0 / 0 / 0
     - 0 / 0 / 0 / 0
   * - scroll
     - 3,837 / 3,833 / 3,830 / 3,844
     - 3,496 / 3,469 / 3,439 / 3,425
     - 1.88 / 1.88 / 1.93 / 2.02
     - 1.43 / 1.57 / 1.75 / 1.88

In P slices the stop needs the 16x16 winner's full J early in the quadrant, which the early issue of the
16x16 candidates and of the winner's chroma job gives (microarchitecture specification, section Split-path
schedule). The table gives ``make test-top_cycles_inter`` (seed 1) with ``+cycle_profile`` with that issue
order, without and with the stop. The run without the stop used a copy of the sources in which the stop is
never taken. Every slice was bit-exact in both runs. Before the early 16x16 issue, the stop took no stop in
these P slices, because the 16x16 winner's chroma cost came back only after the quadrant's last 8x8 CU.

.. list-table::
   :header-rows: 1

   * - Clip
     - Without the stop, QP 22 / 27 / 32 / 37
     - With the stop, QP 22 / 27 / 32 / 37
     - Stopped quadrants
     - Skipped 8x8 CUs
   * - scroll P
     - 5,054 / 5,199 / 5,310 / 5,297
     - 4,715 / 4,822 / 4,844 / 4,650
     - 1.85 / 2.10 / 2.55 / 3.27
     - 0.05 / 0.17 / 0.25 / 0.70
   * - testsrc2 P
     - 5,107 / 5,032 / 5,070 / 5,032
     - 4,866 / 4,721 / 4,666 / 4,535
     - 1.95 / 1.95 / 2.27 / 2.70
     - 0.05 / 0.00 / 0.12 / 0.23

Few CUs are skipped in P slices, because the stop mostly comes while the quadrant's last CU is in
decision. The saving comes from the dropped candidates of that CU and from the 16x16 regeneration that
starts without waiting for its decision.

Cycle profile of the earlier last 32x32 candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives ``make test-top_cycles_inter`` (seed 1) with ``+cycle_profile`` at 256x160. Before is commit
d3d35db, and after issues the last 32x32 luma candidate of a P slice from the decision wait of the last
quadrant rather than from the CTU's (microarchitecture specification, section Split-path schedule). Every
slice was bit-exact with the model in both runs, and I slices do not change. The waits are the sequencer's
states at QP 22 in cycles per CTU.

.. list-table::
   :header-rows: 1

   * - Clip
     - Before, QP 22 / 27 / 32 / 37
     - After, QP 22 / 27 / 32 / 37
     - CTU wait at QP 22, before / after
     - Quadrant wait at QP 22, before / after
   * - scroll P
     - 5,355 / 5,305 / 5,517 / 5,363
     - 5,246 / 5,209 / 5,436 / 5,317
     - 1,063 / 837
     - 276 / 326
   * - testsrc2 P
     - 5,531 / 5,395 / 5,335 / 5,221
     - 5,401 / 5,296 / 5,246 / 5,150
     - 1,027 / 804
     - 346 / 377

The change saves 46 to 130 cycles per CTU at 256x160 and 32 to 127 at 256x144. The last 32x32 luma job
now waits in the pipe behind the last quadrant's chroma job and ahead of its regeneration, which lengthens
the quadrant's wait by 21 to 67 cycles per CTU, and the CTU still waits about 800 to 990 cycles per CTU for
the 32x32 costs, because that job takes about 485 cycles from issue to cost and the winner's chroma job
follows it.

Most of the remaining excess of P slices is in the 8x8 chain. A copy of the testbench that also counted,
in the sequencer's ``ST_CU_START`` and ``ST_CU_ISSUE``, which pipe unit had no room for a job showed on
scroll at QP 22 (cycles per CTU): in ``ST_CU_START`` (494 cycles) the chroma job of the decided CU found
the job FIFO of ``gve_rate`` full for 426 cycles and that of ``gve_inv`` for 355, and in ``ST_CU_ISSUE``
(2,105 cycles) ``gve_rate`` had no room for 1,517 and ``gve_inv`` for 1,046. The inter candidates issued
ahead fill these four-entry FIFOs while they wait for the decision's luma replay, so the next CU's first
issue comes about 75 cycles after each decision. A first job issued on the decision would find the same
full FIFOs. In I slices some unit has no room during 141 to 199 cycles of each 8x8 CU's issue at
256x160 (the profile's count of pipe-full issue waits).

Cycle profile of the I-slice rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the ``+cycle_profile`` output at QP 22 at 256x160 of ``make test-top_cycles_qp_sweep
TB_PLUSARGS="+cycle_report_size +cycle_profile"`` (seed 1, commit 6eaaf2c) for the I-slice decision of the
format specification, section Candidates and decision. Every slice was bit-exact with the model. The
states are those of the decision sequencer in cycles per CTU: the issue of an 8x8 CU's candidates, the
wait for its decision, the wait for the quadrant bank snapshot, the wait for a quadrant's decision, the
drain of a stopped or decided quadrant, and the drain at the end of the CTU.

.. list-table::
   :header-rows: 1

   * - Slice
     - Cycles per CTU
     - Stops / skipped CUs per CTU
     - 8x8 CU: issue to decision / decision to next issue
     - 8x8 issue
     - 8x8 wait
     - Quadrant snapshot
     - Quadrant wait
     - Quadrant drain
     - CTU drain
   * - testsrc2
     - 4,078
     - 2.12 / 1.45
     - 229.9 / 6.8
     - 1,129
     - 1,916
     - 114
     - 322
     - 126
     - 271
   * - gradient
     - 4,886
     - 2.40 / 0.53
     - 244.6 / 6.0
     - 1,302
     - 2,092
     - 173
     - 193
     - 169
     - 586
   * - noise
     - 5,144
     - 0.00 / 0.00
     - 248.0 / 6.0
     - 1,513
     - 2,471
     - 4
     - 687
     - 20
     - 304
   * - scroll
     - 3,885
     - 2.52 / 2.20
     - 236.2 / 7.1
     - 1,133
     - 1,755
     - 158
     - 231
     - 149
     - 256

Of these four clips, noise comes closest to the limit. Its 16x16 CU wins every quadrant (4.00 regenerations per CTU), but
only after the last 8x8 CU, so no quadrant stops. The luma replay of 3,527 context bins per CTU keeps the
luma lane busy for 2,231 cycles per CTU, and some pipe unit has no room for 1,431 cycles of the 8x8 issue
state. A copy of the RTL with a six-entry job FIFO in ``gve_rate`` took the same cycles on noise, with
``gve_intra`` and ``gve_inv`` full instead, so the depth of that FIFO does not set the chain. The
profile does not split the quadrant wait by quadrant. By reasoning most of it is quadrant 0's, whose last
CU's chroma job, on which the quadrant's decision waits, enters the pipe behind the first 32x32 luma job.
The CTU drain follows the regeneration of the last quadrant, because the final commit waits for its chroma
cost and its record.

Binary noise and waves miss the limit at QP 22 (``make test-top_cycles_qp_sweep TB_PLUSARGS="+cycle_profile
+sweep_clip=binary +sweep_qp=22"`` and the same with ``+sweep_clip=waves``, seed 1, commit 9046912). Binary
noise takes 5,834 cycles per CTU with no early stop and no regeneration. Its 8x8 CU takes 303.0 cycles
from first issue to decision, the luma lane is busy 3,341 cycles per CTU and the chroma lane 1,772, and
the levels wait 2,581 cycles per CTU for the rate estimator. The coder needs 5,911 bin beats per CTU on the
same picture (``top_coder_rate``), more than the limit by itself. Waves take 5,246 cycles per CTU with 1.73
quadrant stops, 3.73 quadrant and 1.00 CTU regenerations per CTU, 253.4 cycles per 8x8 CU, and 1,132
cycles per CTU in which the 8x8 issue waits for a full pipe.

The placements of the I-slice 16x16 and 32x32 jobs below were measured at QP 22 with ``make
test-top_cycles_qp_sweep TB_PLUSARGS=+sweep_qp=22`` (seed 1) on copies of the RTL of commit 9fd35c8, linked
with a copy of the reference model whose default rule was already that of commit 787dc26. Every slice was
bit-exact. The last row is the placement of commit 9fd35c8.

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - 16x16 jobs / 32x32 jobs
     - testsrc2
     - gradient
     - noise
     - scroll
   * - After the first CU / whenever no other job is ready
     - 4,236
     - 5,036
     - 5,435
     - 3,960
   * - From the quadrant's start / whenever no other job is ready
     - 4,153
     - 4,946
     - 5,324
     - 3,894
   * - From the quadrant's start / both from the close of quadrant 0
     - 4,127
     - 4,910
     - 5,201
     - 3,920
   * - From the quadrant's start / one from the close of each of quadrants 0 and 1
     - 4,220
     - 5,005
     - 5,209
     - 4,002
   * - From the quadrant's start / both from the close of quadrant 1
     - 4,131
     - 4,908
     - 5,189
     - 3,918
   * - From the quadrant's start / the first in the wait of a quadrant's third CU, the second at its close
     - 4,194
     - 5,006
     - 5,289
     - 3,961
   * - From the quadrant's start / the first in the wait of a quadrant's last CU, the second at its close
     - 4,093
     - 4,891
     - 5,159
     - 3,898
   * - After the first CU / the first in the wait of a quadrant's last CU, the second at its close
     - 4,078
     - 4,886
     - 5,144
     - 3,885

Later CI targets
----------------

``.ci/run`` runs ``make test COVERAGE=1``: the formal proofs, the mutants, and the line, branch and cover
point coverage of every simulated test, checked at the end by the same script as ``make coverage``. A
coverage build of the top-level testbench costs little more than a plain one, but the top-level
simulations with coverage take about 1.8 times the processor time (section Coverage). A whole run on a
clean clone of commit 8ad27aa passed, with the figures given at the end of the next section. It has not
been run confined to two processors.

CI time
~~~~~~~

``.ci/run`` aims at half an hour, the requirements' figure once every unit runs at the top level. It passes
one compile job per processor to the Verilator builds, and ``make test`` runs half as many tests at a time as there are
processors, but at least two. Most of its processor time goes to the simulations of the top-level tests
and to the C++ compiles of the Verilator builds, so the run is arranged as follows:

* The prebuild makes only what several tests share and takes little time: the reference model, the
  register and rate testbenches, the clips and the carry search, as many at a time as tests run. The two
  top-level testbenches are built by the test ``tb_build``, beside the unit tests and the mutant step.
* A top-level build holds a lock (``flock`` on ``build/tb/build.lock``) and checks its target again inside
  it. A top-level test that starts before its testbench exists waits for the lock instead of building a
  second copy, and the mutant copies take the same lock, so that no two top-level builds share the
  machine's memory.
* Tests start longest first, in the order of ``TEST_ORDER`` in the Makefile: the mutant step, then
  ``tb_build``, then the unit tests, which need no top-level testbench, then the top-level tests. Tests
  not named there follow in the registered order.
* The unit testbenches compile at ``-O0``. A unit test runs for seconds but builds for minutes, and some
  unit makefiles pass ``-O1`` themselves, so the compiler is called through
  ``dv/scripts/unoptimized_cxx.sh``, which puts ``-O0`` last. The DPI check of the reference model compiles
  at ``-O0`` too.
* The top-level testbenches compile the code that runs every cycle at ``TB_OPTIMIZE`` (``-O2``) and the
  code that runs once at ``-O0``, in a fixed number of files (``TB_OUTPUT_GROUPS``, 8).
* Every Verilator build compiles through ccache, in ``build/ccache``. A clean clone starts with an empty
  cache, so in CI the cache only saves the repeated compiles of Verilator's run-time library.
* The mutant copies compile at ``-O0``, and each row runs its own test first (see Mutants).

The two-instance testbench cannot reuse the objects of the one-instance testbench. Verilator 5 writes
the evaluation functions of each instance of ``gve_top`` separately, even with ``gve_top`` kept as a module
of its own (``no_inline``), so its C++ is about twice as large (45.3 MB against 24.7 MB). A hierarchical
build would compile ``gve_top`` once, but it forbids the testbench's references into ``gve_top`` (the
cycle profile and several tests use about 90), so it was not tried.

The aim is missed. On a clean clone of commit 9bdb85e, ``.ci/run`` passed in 49 min 18 s on six processors
(``taskset -c 2-7``) while a second CI run, a whole-design synthesis and other builds shared the machine. Its
tests took 11,279 s of processor time, against 6,723 s on commit 8ad27aa, because the two cycle tests also
run 256x160, ``top_partial_ctu`` runs all its sizes and P frames, and seven top-level tests were added. A
two-processor run on commit 83e24f3 lost mutant row M05 (a build error, no kill) when the machine ran out of
memory and a compile was killed, and it had not finished when this section was written, so no two-processor
time of the present test set was measured.

The last two-processor run was made before these tests were added. It used a clean clone of
commit 84799af, an empty HOME and ``taskset -c 0,1``, with processors 0 and 1 otherwise idle and the other
six running other builds. It took 45 min 38 s and 5,374 s of processor time (5,079 s user and 295 s
system), and no process used more than 1.5 GB. The test runner prints the processor time of every test,
and the largest items were these:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Step
     - Wall time
     - Processor time
   * - Package installs, lint and elaboration
     - 47 s
     - not separated
   * - Prebuild
     - 62 s
     - 120 s
   * - Mutant step, 27 rows run and 3 listed survivors skipped
     - 1,551 s
     - 1,810 s
   * - Both top-level testbenches (``tb_build``)
     - 1,387 s
     - 1,076 s
   * - Top-level tests, 36 in all
     - not separated
     - 1,510 s, of which ``top_intra_dc8`` 253 s
   * - Unit tests, 22 in all
     - not separated
     - 691 s
   * - Formal proofs
     - 99 s
     - 74 s

The mutant step and ``tb_build`` started together, and the unit tests ran beside the mutant step once
``tb_build`` had ended, 23 minutes into the tests. No 8-processor run of this commit was made. The last
landing CI, on 8 processors with commit a470cab, took 2,371 s. On four processors (``taskset -c 0-3``),
while the other four ran a second CI run, a netlist simulation and a layout, ``.ci/run`` on a clean clone
of commit 8ad27aa passed in 32 min 33 s and 5,518 s of processor time, so the aim of about half an hour on
this machine is met within a few minutes, but no run on all 8 processors was made.

With ``make test COVERAGE=1``, which ``.ci/run`` runs, a clean clone of the same commit passed in 52 min
52 s and 6,723 s of processor time on the other four processors (``taskset -c 4-7``) at the same time, with
99.3% of lines, 98.9% of branches and 243 of 243 cover points. No two-processor run with coverage was made.

No test, mutant row or proof was shortened or left out for time. The reference model's self-test was not
shortened either. Its checks take about 26 s of processor time, and its DPI check about 28 s to compile at
``-O0``, so its 1,000 s in an earlier two-processor run were time spent waiting for a processor.

The figures below are processor times (user time) on the shared 8-processor machine, with a cold cache
and ``BUILD_JOBS=2``, on the sources of the commit that made the change. The machine's load stayed near
20, so wall times there do not predict a CI machine.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Step
     - Before
     - After
   * - Compile of the pre-selection testbench, C++ only
     - 341 s (its ``-O1``)
     - 152 s (``-O0``)
   * - DPI check of the reference model, build
     - 73.5 s (``-O2``)
     - 28.0 s (``-O0``)
   * - Mutant row M06, killed
     - 745 s wall, ``unit_fetch`` (both testbenches)
     - 139 s wall, ``unit_fetch_src``

Coverage
~~~~~~~~

The unit testbenches are always built with Verilator ``--coverage-line --coverage-user``, and each unit
test writes its own data file to ``build/coverage/data``. At its end, ``make test`` runs the check
``coverage_units`` over the data of the unit tests of the same run, with no second run. It merges the data
with ``verilator_coverage``, exports it in lcov form, sums the line and branch points of the files under
``rtl/`` that the unit testbenches compile, per unit folder, and fails below the target. It has no cover
points to check. ``UNIT_COVERAGE=0`` builds the unit testbenches without coverage, and the mutant runner
uses it for its copies.

``make coverage`` covers the whole test set. With ``COVERAGE=1`` the top-level testbenches are coverage
builds too, and a complete ``make test COVERAGE=1`` marks its data as belonging to the current sources, so
that ``make coverage`` merges it without a rerun. When no complete data exists for the current sources,
``make coverage`` runs the simulated tests itself. It checks the lines and branches of all RTL and every
cover point.

The target is the requirements' figure: 90 % of the lines and 90 % of the branches of the shipped RTL,
summed over all units. ``coverage_units`` applies it to the RTL that the unit tests compile. The per-unit
figures are printed but have no target of their own. Testbench files carry no line or branch points
(``dv/coverage/testbench.vlt``), because they are not shipped. The exclusions below are listed in
``dv/coverage/exclusions.txt``, each with its reason, and no other point is left out.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Excluded
     - Kind
     - Reason
   * - ``rtl/macros/``
     - not shipped
     - Simulation models of the platform's RAM macros. Synthesis replaces them with the macros.

Concurrent assertions carry no line or branch points in Verilator, so they need no exclusion.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Figure
     - Target
     - Measured
   * - Lines of the RTL
     - 90 %
     - 99.3 % (7,410 of 7,464)
   * - Branches of the RTL
     - 90 %
     - 99.0 % (2,437 of 2,462)
   * - Cover points
     - all hit or waived
     - 258 of 258 hit, none waived

These figures come from the CI run of commit 9bdb85e (``make test COVERAGE=1`` in ``.ci/run``). The
per-unit figures below come from an earlier ``make coverage`` on commit 84799af, which gave 99.3 % of lines
(7,163 of 7,217), 98.9 % of branches (2,353 of 2,378) and 243 of 243 cover points. Its tests started on
the parent of that commit, which differs only in the waiver list. It ran the 58 simulated tests two at a time under ``taskset -c 2-5`` on
the shared machine, with both coverage builds of the top-level testbench made beforehand, and passed in 64
minutes and 3,558 s of processor time. ``top_cycles_inter`` failed as its known issue (cycles per CTU) and
its data was merged with the others. A line is counted once over all tests and instances, and so is a
branch. Branches are Verilator's if, else and conditional points. Per unit on commit 84799af, in lines and
then branches:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - ``bin``
     - 99.7 % (368 of 369)
     - 98.1 % (106 of 108)
   * - ``cabac``
     - 99.6 % (234 of 235)
     - 100.0 % (80 of 80)
   * - ``common``
     - 100.0 % (86 of 86)
     - 100.0 % (42 of 42)
   * - ``dec``
     - 99.5 % (1,009 of 1,014)
     - 97.7 % (430 of 440)
   * - ``fetch``
     - 99.5 % (1,110 of 1,116)
     - 99.7 % (355 of 356)
   * - ``intra``
     - 98.5 % (1,127 of 1,144)
     - 99.4 % (320 of 322)
   * - ``inv``
     - 96.3 % (501 of 520)
     - 95.4 % (145 of 152)
   * - ``nbr``
     - 100.0 % (736 of 736)
     - 100.0 % (234 of 234)
   * - ``pack``
     - 100.0 % (369 of 369)
     - 100.0 % (112 of 112)
   * - ``rate``
     - 99.3 % (530 of 534)
     - 98.5 % (191 of 194)
   * - ``regs``
     - 99.7 % (349 of 350)
     - 100.0 % (60 of 60)
   * - ``xfm``
     - 100.0 % (744 of 744)
     - 100.0 % (278 of 278)

Coverage costs simulation time. On ``unit_rate``, ``unit_bin`` and ``unit_xfm`` the simulator's own CPU time
grew from 0.87 s, 5.68 s and 2.02 s without coverage to 1.46 s, 9.24 s and 3.49 s with it (1.6 to 1.7 times),
measured on the same commit with ``COVERAGE=0`` in a separate build folder. The top-level tests took 2,749 s
of processor time in the ``make coverage`` above and 1,510 s without coverage in the two-processor CI run of
the same commit (497 s against 253 s for ``top_intra_dc8``), on different processors and under different
load. The unit tests, built with coverage in both runs, took 707 s and 691 s there, so the load changed the
processor times little.

A coverage build of the top-level testbench, alone under ``taskset -c 2-5`` with ``BUILD_JOBS=2`` and an
empty compiler cache on the shared machine (commit 1143ad0), costs the following. The plain builds of both
took 1,076 s of processor time in the two-processor CI run.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Testbench
     - Wall time
     - Processor time
     - Largest process
     - Whole build
   * - One instance
     - 11 min 12 s
     - 445 s
     - 1.0 GB
     - 2.4 GB
   * - Two instances
     - 21 min 50 s
     - 818 s
     - 1.0 GB
     - 2.8 GB

Their generated C++ is 35.2 MB and 53.2 MB, against 24.7 MB and 45.3 MB without coverage.

Cover points
~~~~~~~~~~~~

The cover points are covergroups and cover properties in ``dv/tb/gve_tb_cover.svh``. Decision outcomes are
taken from the reference model's trace of the same job, and they are sampled only once the scoreboard has
found the block's slice equal to the model's byte for byte, so every sample is also an outcome of the block.
Port events are counted from the handshakes of the instance's own interfaces. ``get_coverage()`` returns 0
in Verilator, so ``make coverage`` reads each bin's count from the merged data and fails on any bin or cover
property that was not hit, unless ``dv/coverage/cover_waivers.txt`` lists it with its reason. It also fails
on a listed point that is hit, so that a waiver leaves the list once a test reaches its point.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Group
     - Bins
     - Sampled from
   * - ``cg_cu``
     - CU size 8, 16 and 32 at QP 22, 27, 32 and 37, and each size chosen as intra and as inter
     - Chosen CUs of matched slices
   * - ``cg_intra_mode``
     - Each of the 35 intra modes chosen at each of the three sizes
     - Chosen intra CUs of matched slices
   * - ``cg_node``
     - Split and whole verdict of 16x16 and 32x32 nodes at each of the four QPs. A whole verdict is a
       regeneration.
     - Node verdicts of matched slices
   * - ``cg_intra_rank``
     - Rank of the winner (first or second) among the intra candidates of a coded 16x16 and of a coded
       32x32 CU in an I slice
     - Candidates and decided CUs of matched I slices, for the CUs that the slice codes
   * - ``cg_flat16``
     - Two intra candidates at a coded 16x16 CU of an I slice whose four 8x8 children all rank planar and
       DC first in pre-selection
     - Pre-selection lists and decided CUs of matched I slices
   * - ``cg_slice``
     - Slices starting at a row start and mid-row, in I and P frames
     - Matched slices
   * - ``cg_partial``
     - CTUs partial at the right edge, the bottom edge and both, in I and P frames
     - CTUs of matched slices
   * - ``cg_carry``
     - Longest 0xFF run resolved by a carry, 16 to 31 bytes and 32 or more
     - Model coder of matched slices
   * - ``cg_abort``
     - Abort started by the host, a read error and a write error. At the start, work left for each step of
       the abort sequence of the interface specification: an AR or AW held, W beats owed, read beats owed,
       write responses owed, a packet open on the stream, or nothing owed. A host abort written while the
       last one is still running.
     - APB, AXI and stream handshakes, and STATUS as the host reads it
   * - ``cg_axi_error``
     - Error response on a read, a bitstream write and a recon write
     - AXI handshakes
   * - ``cg_malformed``
     - Each of the seven malformed-packet causes
     - ``ERR_JOB`` as the host reads it after a malformed packet
   * - ``cover_ring_full_seen``
     - The ring within one burst of full
     - Host ring model
   * - ``cover_chroma_hold_seen``
     - The stream held for 16 cycles at the first chroma beat of a 32x32 record
     - Candidate-stream source

On the data of commit 515ed3d, 231 of the 243 points were hit. The other 12 were nine intra modes at 32x32
(8, 12, 16, 17, 18, 19, 24, 28 and 29) that no natural clip makes win, the carry bin of 16 to 31 bytes, for
which the carry case gives 33, an abort while W beats of an accepted AW are owed and a host abort while a
write response is owed. Four tests aim at them, and a coverage run of these four alone (the first tests of
a ``make coverage`` on commit 8e9e53f) hits all 12:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Points hit
     - Samples
   * - ``top_intra32_modes``
     - ``cu32_x_mode`` 8, 12, 16, 17, 18, 19, 24, 28 and 29
     - 3 to 5 each
   * - ``top_carry_chain_mid``
     - ``carry_run.run16``
     - 1
   * - ``top_abort_owed_beats``
     - ``owed_write_beats.owed``
     - 1
   * - ``top_abort_owed_response`` and ``top_abort_owed_beats``
     - ``cause_by_responses.host_x_owed``
     - 1 in each

``dv/coverage/cover_waivers.txt`` therefore lists no point, and ``make coverage`` fails on any point
that the whole test set leaves unhit.

The points of ``cg_intra_rank`` and ``cg_flat16`` (9 in all) are read from the model's trace. A
candidate's rank is its place in the candidate order, which is the pre-selection order, and the winner is
the candidate whose mode and luma J the decided CU carries. A 16x16 CU is coded when its node's verdict is
whole and the 32x32 node's is not, and a 32x32 CU when its node's verdict is whole. A child ranks planar
and DC first when they are the first two modes of its pre-selection list, in either order. A winner other
than the candidate of lowest luma J breaks the chosen-cost invariant, which the model counts in every
encode, so it is no cover point.

These points are sampled from matched I slices only, so they are hit only while the block follows the
I-slice rule of the format specification, section Candidates and decision. On commit f76a987, coverage
builds of two tests alone (``make test-top_intra_dc8 COVERAGE=1`` and ``make test-top_full_decision
COVERAGE=1``, seed 1, each with its own data) hit all 9 points of both groups:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Test
     - First and second win at 16x16
     - First and second win at 32x32
     - Two candidates, ``cg_flat16``
     - CUs sampled
   * - ``top_intra_dc8``
     - 672 and 307
     - 191 and 82
     - 265
     - 1,252
   * - ``top_full_decision``
     - 373 and 84
     - 62 and 23
     - 92
     - 542

The CI run of commit dffe546 ends with the whole coverage check of ``make coverage`` and passed, so the
whole test set hit every cover point of the plan on that commit, none waived.

Mutants
~~~~~~~

``make mutants`` applies 30 one-line faults to copies of the RTL. A script draws the lines once with
``shuf`` across the units, half of them in control logic, and picks each fault from a fixed list of
operators. The table of old text, new text and the catching test is committed before any run. Each mutant
runs against its test, and a survivor gets a new test or is proved equivalent with eqy or mcy. At most two
survivors may be waived, each with a reason. A unit's share of the mutants joins CI when its own tests first
pass.

The table is ``dv/mutants/mutants.tsv``, drawn by ``make mutants-draw`` (seed 20261220) over the units'
lines outside packages, reset conditions and assertion blocks. Its first line marks the rows as deliberate
test bugs. Each row also names the test that catches it and whether CI runs it. A row leaves the table only
when it does not build or its line is gone, and a note line names it. A later draw
(``make mutants-draw MUTANT_DRAW_COUNT=1``) appends rows with new ids and keeps half of the table in control
logic.

For each row the runner copies the sources, finds the old text at the row's line or, if edits above it
have moved it, at the one line of the same file that holds it, and replaces it with the new text. If the
old text is no longer in the file, or is there more than once, the row is reported as line gone, which is
neither a kill nor a pass and fails the run until the row leaves the table. The copy then runs the test
named in the row's test column, which is the shortest test known to kill it, then the unit's own
testbenches that compile the mutated file, then ``top_partial_ctu``, and stops at the first kill. So a row
whose named test no longer kills it still meets every test that ran before. A kill is a test that fails,
an assertion or the cycle watchdog once the simulator has started. A build error, a test that never starts
and the wall-clock limit (``MUTANT_TIME_LIMIT``, 5,400 s by default) are not kills and fail the run.

Mutant copies compile at ``-O0``, the unit testbenches as in ``make test`` and the top-level testbench
through ``MUTANT_OPTIMIZE``. A fault renumbers most of the C++ that Verilator writes, so the compiler cache
of ``make test`` finds little to reuse: for M14, 48.6 of the 49.8 MB of C++ of the pre-selection
testbench differed from the build without the fault. The copies share the clips and the reference model
library. The rows of the pre-selection core, ``gve_fetch``, ``gve_nbr`` and ``gve_inv``, whose testbenches
are the largest, start first. The rows that need a top-level build start last, when ``make test`` has
built its own testbenches, and take the lock of its top-level builds. The two fetch testbenches run
alone as ``unit_fetch_src`` and ``unit_fetch_cand``, so that a row of the source path does not wait for
the build of the candidate testbench. ``MUTANT_JOBS`` (2 by default)
sets how many rows run at once. Survivors and their reasons are listed in ``dv/mutants/survivors.txt``, and
an unlisted survivor fails the run. A row that did not build, did not start its test or hit the wall-clock
limit runs once more alone after the others, because a compile killed for memory beside other builds gives
no result. Its second outcome stands, and if it again gives no result, the runner prints a ``FAIL mutants``
line with the row, its test and the first error of its log, which the test summary of ``make test`` shows.
Each copy compiles with one job (``MUTANT_BUILD_JOBS``), because with a compile job per processor two
copies of the pre-selection testbench beside other builds ran the shared build machine out of memory. The
pre-selection testbench runs its pictures from one call of its picture task, because Verilator copies a
task with timing controls into the calling coroutine at every call, and ten calls made its largest C++
file 85 MB, which took about 3.7 GB and 20 minutes to compile, against 9.5 MB with one call.

Rows by where they run
^^^^^^^^^^^^^^^^^^^^^^

``make test`` runs all 30 rows (``make test-mutants_units``). The rows of ``gve_cabac``, ``gve_xfm``,
``gve_inv``, the common library, ``gve_nbr``, ``gve_intra`` with its pre-selection core, ``gve_regs``,
``gve_rate``, ``gve_pack`` and ``gve_fetch`` run against the testbenches of their units that compile the
mutated file. ``gve_dec`` has no testbench of its own, so each of its rows gets its own build of the
top-level testbench and runs ``top_partial_ctu``, the shortest top-level test that kills M07 (see Results).
A listed survivor is still applied to a copy, so that
its row is reported as gone if its line has gone, and it is otherwise skipped instead of run again.

``make mutants-top`` runs the rows of ``gve_dec``, ``gve_regs``, ``gve_bin`` and ``gve_pack`` against
``top_partial_ctu`` after their own testbenches, outside CI. ``gve_bin`` has no row left.
``MUTANT_IDS`` restricts a run to the listed rows, for example ``MUTANT_IDS="M07 M17"
dv/mutants/run_mutants.sh``.

``make mutants`` runs every row, listed survivors included, and ``make mutant-eqy MUTANT_ID=<id>`` runs the
equivalence check of one row with eqy (``dv/mutants/mutant.eqy``). The check fails unless every partition
is proved. eqy pairs the registers of both sides by name, so it cannot prove a row that changes a reset
value. For such a row, ``make mutant-seq MUTANT_ID=<id>`` builds a miter of the module and its mutant in
Yosys, with memories mapped to flip-flops and every register of both sides starting from zero, and proves
with ABC that the outputs stay equal under every input sequence, resets included. ``scorr`` first merges
the register pairs that it proves equal by induction. If registers are left, ``pdr`` proves the outputs
equal, and if none are left, ``iprove`` does, because ``pdr`` reports a miter without registers as
undecided. Both sides start from the same power-up state, so the proof does not cover a fault that shows
only from differing power-up contents.

Results
^^^^^^^

The landing CI of commit d3d35db failed in ``make test-mutants_units`` after 803 s, on a row that gave no
result or an unlisted survivor. Its summary printed only ``FAIL mutants``, so the row is not known, which
is why the runner now names each such row. The same step on a clean clone of that commit, run alone under
``taskset -c 0-3`` on the shared build machine, passed in 2,727 s: 27 rows killed and the lines of M16, M17
and M25 found and skipped.

In the ``.ci/run`` of commit 9bdb85e on the build machine, as in the landing CI of commit a470cab,
``make test-mutants_units`` passed with all 30 rows. The runner fails
on any unlisted survivor, lost line, build error or time-out, so the 27 rows that
``dv/mutants/survivors.txt`` does not list were killed there, and the lines of M16, M17 and M25 were found
and skipped. That run's log, which names the test that killed each row, is not quoted here. The table at
the end of this section gives the test that killed each row in the runs described below, which came
before that CI run.

In an earlier ``.ci/run`` of the whole suite on 8 cores, ``make test-mutants_units`` ran its 17 rows two at a
time in 529 s, 12 to 121 s a row. It killed 15 rows, skipped the listed survivor M16, and reported M13 as line
gone, because the row still named a line that an edit had moved. With the row pointed at its line, a run of
``make test-mutants_units`` alone killed M13 with ``unit_nbr``. The results below come from three earlier runs
on the shared build machine, whose load average stayed between 60 and 90 on its 8 cores. ``make mutants-top``
ran the rows of the six units without a testbench three at a time, and M31 ran alone after it was drawn. A row
of these units took 15 to 23 minutes to build and kill when the test failed early. M11 took 66 minutes, and
M09 and M12, whose test ran to its end, 83 and 65 minutes. ``make test-mutants_units`` with ``gve_nbr`` and
``gve_intra`` added was stopped after three rows to leave the machine to the top-level rows. M03 took 186 s
(``unit_xfm_scan``), M04 837 s (``unit_nbr``) and M01 1,425 s (``unit_presel``), two at a time. The other rows
of ``gve_nbr`` and ``gve_intra`` were killed by the same testbenches in the run that first covered them, and
the rows of ``gve_cabac``, ``gve_xfm`` and ``gve_inv`` in the earlier CI runs. These earlier results were not
repeated.

M03 survived before and is now killed by ``unit_xfm_scan``. In ``gve_xfm`` the multiplier writes the
next block's columns in order, and region 0 stays closed until the previous block has been sent, so the
region of M03 is not written early there. The new testbench therefore drives the scan alone, in an order
that its column release allows. M06 and M31 are killed by assertions in ``gve_cabac`` and
``gve_rate_cost`` during ``top_partial_ctu``, M07 by its cycle watchdog and M11 by a bitstream that differs
from the model's.

The rows of ``gve_rate`` (M15, M19, M22 and M31) joined CI with ``unit_rate``. A run of the runner on these
rows alone (``MUTANT_UNITS=rate dv/mutants/run_mutants.sh``), two at a time, killed all four with
``unit_rate`` in 224 s, 105 to 116 s a row. M15 and M22 give rates that differ from the model's, and M31
gives zero rates and then stops the testbench on its cycle watchdog. M19 sets ``valid1_r`` of
``gve_rate_cost`` to one instead of zero on reset and flush, so a stale item of the cost pipeline adds its
cost to the first job after the reset or flush. It survived ``top_partial_ctu`` and
``top_reset_mid_traffic``, which reset only far from a job, and is killed by ``unit_rate``, whose runs each
push a job in the first cycle after a reset or a flush.

M09 and M23, in the candidate parser and buffer of ``gve_fetch``, survived ``top_partial_ctu``, which
sends no candidate packet, and are killed by ``unit_fetch`` in about 70 s each, in a run outside CI with
that test in place of the top-level one. Since ``unit_fetch`` also drives the source path, a run of the
rows of ``gve_fetch`` alone (``MUTANT_UNITS=fetch MUTANT_TOP_TEST=common_skid MUTANT_JOBS=3
dv/mutants/run_mutants.sh``, with a short unit test in place of the top-level one so that no top-level
build is made) killed all five: M06 in 478 s (a CTU offered out of order), M09 in 464 s, M11 in 489 s (source
words that differ from memory), M23 in 473 s and M26 in 464 s, all with ``unit_fetch``, three at a time
on the shared machine in 944 s. M29 is killed by ``unit_regs`` in 42 s. M12 left the table with
its file, when the replay lanes of ``gve_rate`` stopped using the residual engine ``gve_bin_resid``, and
M32 was drawn in its place. M13 left the table with its line, when ``gve_nbr`` stopped keeping flip-flop
copies of the inner block columns and began to read them from the top line RAM. M22 left the table with its
line, when the luma lane began to apply two bins per cycle, and ``make mutants-draw MUTANT_DRAW_COUNT=1``
drew M33 in its place (the write enable of the candidate buffer of ``gve_fetch`` with ``||``). A run of that
row alone (``MUTANT_UNITS=fetch MUTANT_TOP_TEST=common_skid MUTANT_JOBS=1``) killed it with ``unit_fetch`` in
715 s. A row of ``gve_rate`` in the lanes, the walker or the banks also runs against ``unit_rate_lane``, which
compiles those files. ``make mutants-draw MUTANT_DRAW_COUNT=1`` then drew M34 (the hand-over flag of a
reference line walk of ``gve_intra_line`` never set) in the place of M13, and ``unit_intra`` kills it with
its cycle watchdog in 24 s. M16 survives and is proved equivalent, so it is listed in ``dv/mutants/survivors.txt``
but is not a waiver.

The last four rows of ``make mutants-top`` ran one at a time, each with its own top-level build. M21 (the
recon address of ``gve_pack_recon`` with a subtraction) was killed by ``top_partial_ctu`` in 1,911 s, and with
``unit_pack`` in place it is killed by that testbench in 24 to 53 s, so the rows of ``gve_pack`` joined CI.
M22 (the rate update of ``gve_rate_lane`` never valid) was killed by ``top_partial_ctu`` in 1,702 s through a
bitstream and recon that differ from the model. M26 (the read beat count of ``gve_fetch_axi`` with ``||``) was
killed in 77 s by the assertion on read beats with a foreign ID. M25 survived ``unit_pack`` and
``top_partial_ctu`` (890 s). It resets ``pending_job_last_r`` of ``gve_pack_recon`` to one, but that register
is loaded from the beat before any burst reads it, and ``make mutant-seq MUTANT_ID=M25`` proves the mutant
equivalent in 328 s (1,126 s in a later run on the loaded machine, with ``pdr`` after ``scorr``, and 255 s on
commit 648e6fb). Like M16 it is listed but not waived. The same check finds a difference for M21 in frame 9.

M17 survives ``top_partial_ctu`` and is proved equivalent, so no row is waived. Its extra loop pass writes bit
4 of the four-bit ``coded16_r``, past the vector, and Yosys drops that write on the mutant's side, so
``scorr`` merges every register pair of the miter and ``iprove`` proves the outputs equal. The proof took
334 s on ``gve_dec_tree`` (``make mutant-seq MUTANT_ID=M17``), and 11 s on ``gve_dec_seq``, where the line
moved when the decision tree was split into its sequencer and its winner bookkeeping (9 s on commit 648e6fb).
Its eqy check had proved 281 of 282 partitions and had not finished the last one, the multiplier product
register of the cost engine under ``u_choice``, within 3,600 s.

To find the top-level test for the rows of ``gve_dec``, M07 was built once at ``-O0`` (3 min 57 s with
``BUILD_JOBS=2`` on the shared machine) and run against the short top-level tests. ``top_partial_ctu``
killed it in 134 s (cycle watchdog at cycle 69,612), ``top_full_decision`` in 160 s (cycle 54,870),
``top_inter_basic`` in 161 s (cycle 54,473) and ``top_intra_dc8`` in 191 s (cycle 82,885), while
``top_reset_first_cycle`` passed with the mutant in 59 s. Every kill is the watchdog firing 54,000 cycles
after the last progress, so most of each run is the watchdog's wait. Without the mutant, at ``-O2`` and two
at a time, the same tests took 434 s (``top_partial_ctu``), 517 s (``top_full_decision``), 13 s
(``top_inter_basic``) and 1,025 s (``top_intra_dc8``), so a test's own run time does not rank it by the time
it takes to kill.

A run of ``make test-mutants_units BUILD_JOBS=2`` on the shared machine, two rows at a time, started with
the rows of ``gve_dec``. It found the line of M17 and skipped it as a listed survivor, killed M07 with
``top_partial_ctu`` in 447 s (build included), and then killed M03 (76 s), M08 (202 s), M04 (236 s), M06
(315 s), M05 (560 s) and M01 (661 s) with their units' testbenches. It was stopped after 24 minutes, with
22 rows left, so the whole step has not been timed with the rows of ``gve_dec`` in it. A run of the runner
on M29, M21, M16 and M25 alone (``MUTANT_IDS``, CI settings) killed M29 with ``unit_regs`` in 114 s and M21
with ``unit_pack`` in 27 s, and found the lines of the two listed survivors, in 116 s.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Mutants
     - Result
     - Test and run
   * - M01
     - killed
     - ``unit_presel``, ``make test-mutants_units``
   * - M03
     - killed
     - ``unit_xfm_scan``, ``make test-mutants_units``
   * - M04
     - killed
     - ``unit_nbr``, ``make test-mutants_units``
   * - M05, M10, M14, M27
     - killed
     - ``unit_presel``, earlier run of the same rows (M10 on its line before the line moved)
   * - M06, M11, M26
     - killed
     - ``unit_fetch`` (source path), run before the rows joined ``make test-mutants_units``; M06 and M11
       earlier by ``top_partial_ctu`` in ``make mutants-top``
   * - M15, M19, M31
     - killed
     - ``unit_rate``, run of these rows and M22 before they joined ``make test-mutants_units`` (M31 by
       wrong rates, then the cycle watchdog); M15 and M31 were also killed by ``top_partial_ctu`` in
       ``make mutants-top``
   * - M07
     - killed
     - ``top_partial_ctu`` (its cycle watchdog), ``make test-mutants_units`` in 447 s, on the line's place in
       ``gve_dec_tree`` before it moved to ``gve_dec_seq``
   * - M08, M18
     - killed
     - ``unit_nbr``, earlier run of the same rows
   * - M09, M23
     - killed
     - ``unit_fetch``, run outside CI and then in ``make test-mutants_units``
   * - M17
     - survived, proved equivalent
     - ``top_partial_ctu``, ``make mutants-top``; ``make mutant-seq MUTANT_ID=M17`` proves it equivalent on
       ``gve_dec_seq``, in 9 s on commit 648e6fb
   * - M21
     - killed
     - ``unit_pack``, ``make test-mutants_units``, and ``top_partial_ctu``, ``make mutants-top``
   * - M25
     - survived, proved equivalent
     - ``unit_pack`` and ``top_partial_ctu`` in ``make mutants-top``; ``make mutant-seq MUTANT_ID=M25``
       proves it equivalent, in 255 s on commit 648e6fb
   * - M29
     - killed
     - ``unit_regs``, ``make test-mutants_units``, and a run of the row alone in 114 s
   * - M32
     - killed
     - ``unit_presel`` in 134 s, in a run of the row alone before it joined CI
   * - M33
     - killed
     - ``unit_fetch`` in 715 s, in a run of the row alone before it joined CI
   * - M16
     - survived, proved equivalent
     - eqy, ``make mutant-eqy MUTANT_ID=M16``: all 105 partitions of ``gve_xfm_tpose`` proved in 1,468 s, and
       all 100 of the current ``gve_xfm_tpose`` in 1,022 s on commit 648e6fb
   * - M20, M24
     - killed
     - ``unit_inv`` (its cycle watchdog), earlier CI runs
   * - M28
     - killed
     - ``unit_xfm``, earlier CI runs
   * - M30
     - killed
     - ``unit_cabac``, earlier CI runs
   * - M34
     - killed
     - ``unit_intra`` (its cycle watchdog) in 24 s, in a run of the row alone before it joined CI

