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
   * - ``flat``
     - a plain ``color`` source
     - short streams for stream, abort and reset tests

The script makes each clip at the sizes below, three frames each. Sizes that are not multiples of 32
leave partial CTUs at the right or the bottom.

* 8x8, the smallest picture
* 32x64 and 64x96, pictures one and two CTUs wide
* 64x64, 96x64, 72x40 and 200x120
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
       that no burst runs past the buffer it targets.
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
  checks it in the testbench.
* The cost of the chosen candidate of every CU and node is not above the cost of any candidate evaluated
  for it. An assertion in ``gve_dec`` compares the winner with every cost returned for the node.

Tests on rate-estimator state also peek at the context banks by hierarchical reference. At every CTU start
the CTU bank of ``gve_rate`` must equal the coder's contexts at the start of the same CTU and the reference
model's contexts.

Internal events
---------------

A few tests observe handshakes between units of instance 0 through hierarchical references into
``gve_top``. They read only nets of the top level and the two context arrays below.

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
   * - First bin of a CTU
     - ``bin_valid`` and ``bin_ready`` (``u_bin`` to ``u_cabac``), with ``bin.ctu`` and ``bin.ctx_reset``
   * - Rate estimator CTU bank
     - ``u_rate.u_banks.ctu_r``, logged per half (contexts 0 to 57 and 58 to 92) whenever it changes
   * - Coder contexts
     - ``u_cabac.u_ctx.store_r``, sampled at the first bin of every CTU

A job's tag is read from ``job_table`` at the queue index that the event carries.

Rate-distortion check
---------------------

``make rd-check`` encodes every clip of the set (``testsrc2``, ``gradient``, ``noise`` and ``scroll``) at
256x144, three intra frames, at QP 22, 27, 32 and 37, once with the full decision and once with the
exhaustive search. For each clip and QP it sums over the slices

``J = SSD(recon, source) * 2^13 + Lambda[QP] * 32 * 8 * L``

where ``L`` is the slice length in bytes as written (header and payload, without padding). This is the
scale of the format specification's section Cost, with distortion shifted by 13 and the rate in 1/32 bit.
It prints the ratio of the full decision's J to the exhaustive search's J per clip and QP, and their mean,
and fails when the mean exceeds 1.04. The check runs the reference model only. The block's J equals the
model's full-decision J only where the block is bit-exact with the model, which ``top_full_decision``
checks. Its encodes take more than two minutes in all, about half a minute on four cores, so it runs
outside ``make test``.

For P frames the check first codes each clip and QP as an intra frame followed by two P frames with the
default full decision, which gives the reference of each P frame (the recon of the frame before). Then each
of the two P frames is coded alone from that reference, once with the full decision and once with the
exhaustive search. Both take two candidates per CU from the model's motion search against that reference,
so both cost the same inter candidates, which the exhaustive search tries beside all 35 intra modes as the
format specification's section Candidates and decision lists them. Because both searches start from the same
reference, the P ratio measures the decision of the P frame and not the quality of the frame before it.
The full decision of each P frame coded alone must give the slice of the three-frame encode, and the check
fails if either search codes no inter CU in its P frames. The ratio of the P slices is printed per clip and
QP with the inter CU count of each search, and its mean on a line of its own with the same limit. The P
encodes add about as much encoder time again as the intra encodes, and ``make rd-check`` prints the sum.

The exhaustive search runs once per intra clip and per P frame at each QP, and each full-decision variant is
then compared with it on the same inputs. The default decision always runs, because its P references come
from it.
``make rd-check RD_ARGS="--variant children16=3"`` compares the default decision with a variant of the
reference model's candidate lists, and ``RD_ARGS="--size 200x120 --hold-out"`` measures the clips at
another size without judging the target. A variant names, per CU size, the modes kept (``keep``), the
modes taken from each child's list (``children``), each child's best angular mode (``angular``), modes 10
and 26 (``axes``) and ranking by luma plus chroma cost (``rank``). Fields that a variant does not name keep
their default, which is ``keep8=3,keep16=2,keep32=2,children16=2,children32=2``. For each variant the check
also prints, per CTU, the 8x8 SATD blocks of pre-selection (eight core cycles each), the luma and chroma
cost jobs, and the forward transform cycles of those jobs without regenerations.

The full decision of the format specification gives these ratios at 256x144 (``make rd-check``):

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

The mean is 1.0713, above the limit of 1.04, and most of the excess is on gradient. At 200x120, which is not
the target's size, the mean is 1.0596 (``make rd-check RD_ARGS="--size 200x120 --hold-out"``).

On P frames the same check gives these ratios (``make rd-check``):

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

The mean is 1.0253, within the limit. The full decision codes 2,002 inter CUs in these P frames and the
exhaustive search 1,937, none of them on noise. Per CTU the P frames take 89.60 luma cost jobs against 52.00
on intra frames, because every CU adds its two inter candidates.

The variants below were measured with the same target. Pre-selection blocks and cost jobs are per CTU,
averaged over the clips at 256x144, where the bottom CTU row is partial. The row in bold is the current
decision. The requirements allow at most 2 kept candidates at 16x16 and 32x32 and chroma costed for the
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
   * - ``children16=1,children32=1`` (previous release)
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
* ``gve_pack``: eight jobs per round, each a slice of byte runs (single bytes, runs of pending 0xFF bytes, long
  zero runs) and the recon of one to three CTUs sent quadrant by quadrant, on pictures with partial CTUs and
  4-sample chroma segments. The testbench builds each slice's header from the job table as the format
  specification lays it out and expects the ring to hold the slices back to back with their padding. A
  memory model with random AW and W ready and B responses in random order between the two IDs checks
  every burst as it is written: the next ring position for the bitstream, recon bursts inside one picture
  row and 4 KB, the strobes, the data, W beats in AW order with no gap but ``WREADY`` after the first, at
  most four bursts per ID, ``o_ring_wrptr`` after each response and the space left below the host read
  pointer. The host reads the ring behind the write pointer at random. Each completion must come in order
  with its length and offset and only after every byte of its slice and its recon has been answered. In a
  full round the host stops reading until the ring is full and the recon of the last two jobs has been
  written behind it, and the last recon beat of two jobs waits until their slice has been taken. One round
  is cut short by a SLVERR or DECERR on a recon burst, which must be reported on ``o_err_write_*`` with its
  job, response and burst address, followed by a stop, the drain of every open burst, ``o_idle`` and a
  flush. Another is cut short by a reset. Each is followed by a round that must start at the right ring
  offset. The run fails if no recon row is cut at 4 KB, the ring never wraps or no two-beat recon burst
  is seen.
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
  The internal ports have no cycle-exact specification, so the model waits eight cycles after a
  completion report and after the flush of an abort before it compares the records, and it stands in for
  the fetch unit and packer as units that report idle some random cycles after ``o_stop``.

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

The block has one reset input, and its interconnect port is reset with it. The reset tests assert
``i_rst_n`` in the middle of an APB access, a read burst, a write burst and a stream packet. With two
instances, one instance is reset while the other keeps encoding. An abort and an AXI error each flush the
block in the middle of traffic as well. In the first cycle after each reset or flush ends, the testbench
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
* cancel after an early stop

Tests
-----

``make test`` runs the unit tests and the ten-minute top-level set on fixed seeds. The status column shows
whether a test has landed.

.. list-table::
   :header-rows: 1
   :widths: 28 60 12

   * - Test
     - Checks
     - Status
   * - ``top_intra_dc8``
     - Intra frames of every clip at 64x64, 96x64, 72x40 and 200x120 with the full decision, as a full queue
       of jobs with changing QP and slice range, through coder and packer. The bytes equal the reference
       encoder's, and the C decoder decodes them. The name is kept from the first release, which coded
       every CU as 8x8 DC.
     - landed, passes
   * - ``top_intra_full``
     - Intra frames of every clip at QP 22, 27, 32 and 37 with the full decision.
     - planned
   * - ``top_full_decision``
     - Intra frames of every clip at 8x8, 32x64, 64x96, 72x40, 200x120 and 256x144 with the full decision,
       cut into slices that start in the middle of a CTU row, as a queue of jobs with changing QP. The bytes
       equal the model's full decision, and the C decoder rebuilds the recon in memory from the block's
       bytes.
     - landed
   * - ``top_inter_basic``
     - An intra frame of scroll at 72x40 followed by two P frames, two candidates per CU, back-to-back
       stream. The bytes equal the model's and decode to the recon.
     - landed, passes
   * - ``top_inter_decision``
     - P frames of scroll and testsrc2 at 8x8, 32x64, 64x96, 72x40, 200x120 and 256x144, the second one
       cut into slices that start mid-row, mixed with intra jobs in one queue of changing QP. testsrc2 sends
       0 to 2 candidates per record, drawn from the seed. The stream timing is drawn from the seed. The bytes
       equal the model's and the C decoder rebuilds the recon in memory.
     - landed, passes
   * - ``top_partial_ctu``
     - Sizes 8x8, 40x24 and 72x40 in intra and inter frames. Implicit splits, no records for CUs outside
       the picture, unavailable samples past the edge.
     - landed for 72x40 and 200x120 intra frames, passes
   * - ``top_narrow_picture``
     - Sizes 32x64 and 64x96, where pre-selection waits for the CTU above or above-right.
     - planned
   * - ``top_slice_start``
     - Several slices per frame, some starting mid-row. Contexts reset at every slice and no neighbor is
       used across a slice edge.
     - planned
   * - ``top_back_to_back_jobs``
     - Consecutive jobs that differ in QP, frame type and slice range, with the queue kept full. Each slice
       header carries its own job's fields.
     - planned
   * - ``top_push_refused``
     - A push to a full queue and pushes with invalid parameters are refused, with the sticky status bit
       and the error interrupt, and get no completion record.
     - planned
   * - ``top_coder_rate``
     - The noise clip at 200x120 and QP 22 as one slice, with a ring that never fills and a memory that
       never stalls. From the first bin offered to ``gve_cabac`` to the last bin it takes, the test counts
       context bins, the cycles in which the coder holds a context bin, and the cycles in which ``gve_bin``
       has syntax and the coder is ready but no bin is offered. It prints the context bins per cycle. It
       fails if the coder holds a context bin when the packer has not held back its output in that cycle
       or the one before, or if ``gve_bin`` idles with syntax waiting in more than two cycles per refill
       of the syntax FIFO after it ran empty. The bytes must equal the model's and decode to the recon.
     - landed, passes
   * - ``top_carry_chain``
     - The ``carry`` input, with the QP that the search chose for the decision mode in use. The model's
       coder must resolve a run of at least 16 pending 0xFF bytes with a carry in this slice, and the
       block's bytes must equal the model's and decode to the recon. The test prints the longest run.
     - landed, passes
   * - ``top_ring_full``
     - A small ring whose read pointer the host holds. The pipeline stalls back to the stream, nothing is
       lost after release, and the reference frame in memory matches the decoder.
     - landed for intra frames, passes
   * - ``top_ring_full_inter``
     - A 4 KB ring that the host holds for 120,000 cycles and then releases slowly, while a P job of noise
       at 200x120 and QP 22 runs. Its slice is about four times the ring. An intra job and a P job of
       scroll follow in the queue. The test fails unless the ring fills and a beat inside a packet waits
       while the ring is held. The bytes match the model, and the reference frames match the decoder.
     - landed, fails: P slices differ from the model, because ``gve_dec`` has no inter path
   * - ``top_two_instances``
     - Two instances on one memory model with heavy write backpressure. Both streams and both reference
       frames match.
     - landed for intra frames, passes
   * - ``top_two_instances_inter``
     - As ``top_two_instances``, with a queue of intra and P jobs on each instance: an intra frame, a P
       frame, an intra frame of another clip and a second P frame. Instance 0 codes scroll at 72x40 with a
       back-to-back stream and its last P frame in two slices, and instance 1 codes testsrc2 at 96x64 with
       random gaps in its stream. The candidates come from the model's motion search. Both streams match
       the model, and both reference frames match the decoder.
     - landed, fails: P slices differ from the model, because ``gve_dec`` has no inter path
   * - ``top_abort_mid_frame``
     - A host abort in mid-frame with a full queue of eight intra jobs, two of them in flight. In one round
       ``CTRL.ENABLE`` is cleared before the abort, so the queued jobs are known exactly, and in the other it
       stays 1. One record per push in push order with the ``OK``, ``ABORTED`` and ``DISCARDED`` codes, a
       push during the abort refused with ``PUSH_ABORT``, the status and interrupt bits, the block idle, and
       a clean job afterwards that matches the model and the decoder.
     - landed, passes
   * - ``top_axi_error_read``
     - SLVERR on a luma read and DECERR on a Cr read of the second of eight jobs. The failing job reports
       ``READ_ERROR``, the others ``OK``, ``ABORTED`` or ``DISCARDED``, with ``ERR_STATUS``, ``ERR_JOB``,
       ``ERR_ADDR`` (the failing burst's address from the memory model) and the error interrupt checked, and
       a clean job afterwards.
     - landed, passes
   * - ``top_axi_error_write``
     - As ``top_axi_error_read``, with SLVERR on a recon write and DECERR on a bitstream write inside the
       second job's slice.
     - landed, passes
   * - ``top_abort_during_hold``
     - An abort while the stream has waited 16 cycles at the first chroma beat of a 32x32 record, then a P
       job on flat content. The rest of the held packet stays on the stream and must be dropped.
     - landed, passes
   * - ``top_malformed_packet``
     - A packet with the tag of an I job and one with an unknown tag are dropped without an error. Then
       packet 1 of a P job carries each of the seven malformed causes in turn, and one round sends a packet
       after the job's last. Each round checks ``ERR_STATUS``, ``ERR_JOB`` with the cause, the
       ``MALFORMED`` record and the interrupts, and the model's parser must find the same cause in the
       corrupted packet. A good job follows, so the parser resynchronizes on the next first beat.
     - landed, passes
   * - ``top_reset_first_cycle``
     - Registers read in the first cycle after reset ends, after several resets, then a job encodes
       bit-exactly.
     - landed, passes
   * - ``top_reset_mid_traffic``
     - A reset with a job in flight, with the memory port reset with the block, then a new job encodes
       bit-exactly.
     - landed, passes
   * - ``top_reset_mid_packet``
     - A reset after the block has taken 30 beats of a packet. The rest of the packet is offered in the
       first cycle after the reset, when ``STATUS`` is read as well. An intra job and a P job follow and
       must match the model.
     - landed, passes
   * - ``top_reset_mid_apb``
     - A reset during an APB access and an APB access in the first cycle after reset.
     - planned
   * - ``top_reset_mid_read``
     - A reset right after R beat 1, 2 or 3 of a four-beat source read of the noise clip at QP 22, under
       random memory timing. The memory port holds the rest of the burst until the reset and then drops
       it. In the first cycle after the reset an APB read returns the reset value of ``STATUS`` and a
       stream beat is offered. No AXI transaction is left open, and the next job's bytes equal the model's
       and decode to its recon, so no late beat of the old burst reached it.
     - landed, passes
   * - ``top_reset_mid_write``
     - As ``top_reset_mid_read``, with the reset after W beat 1, 2 and 8 of 16-beat bitstream bursts and
       after W beat 1 of a two-beat recon burst. The next job's writes are complete and correct.
     - landed, passes
   * - ``top_reset_one_of_two``
     - One of two instances is reset mid-traffic. The other instance's output is unchanged.
     - planned
   * - ``top_reset_random``
     - Resets, aborts and error responses at random points under full traffic on fixed seeds, each followed
       by an access in the first cycle and a checked job.
     - planned
   * - ``top_random_traffic``
     - Random clips, sizes, QPs, slices and memory and stream profiles on fixed seeds.
     - planned
   * - ``top_inter_latency_sweep``
     - P frames of scroll at 64x64, where 16x16 wins in some quadrants, under each of the five stream
       timings and four memory profiles (zero stall, random, write heavy, slow reads), with the watchdog
       armed. The test fails if 16x16 never beats its split in the model.
     - landed, passes
   * - ``top_inter_stream_timing``
     - The same P job of testsrc2 at 200x120 with a back-to-back stream and zero-stall memory, then with a
       throttled stream and random memory. Both runs give the model's bytes. The test prints the cycles
       the block waited on the stream in each run.
     - landed, passes (the throttled run waited 65,413 cycles on the stream, seed 1)
   * - ``top_inter_regen_quadrant``
     - As ``top_inter_stream_timing`` on scroll, where 16x16 beats its split after its four 8x8 decisions in
       quadrants 0 to 2. The test fails if the model shows no such node.
     - landed, passes
   * - ``top_bank_snapshot_check``
     - At every CTU start, the CTU bank equals the coder's contexts and the model's contexts, which the
       model exports through DPI. It runs intra slices of three clips, some starting mid-row. Inter content
       with 16x16 and 32x32 regenerations waits for inter in the RTL.
     - landed for intra frames, passes
   * - ``top_slow_fetch_preselect``
     - The noise clip as an intra frame at QP 22 with reads of 120 to 400 cycles, so that decision of CTU n
       ends before CTU n+1 is fetched. The bytes equal the model's, and the test fails if that wait is
       never seen.
     - landed, passes
   * - ``top_presel_slow_two``
     - Noise and flat intra frames at 256x144 and 200x120, at QP 22 and 37, on two instances that share
       the memory model, each with the slow reads of ``top_slow_fetch_preselect``. Each instance codes the
       four pictures in its own order. Pre-selection of CTU n+1 then runs past the final decision of CTU
       n, on noise at QP 22 and on flat content at QP 37, so its latched left column and above-left
       samples of luma, Cb and Cr decide the kept modes. Both streams equal the model's and decode to the
       recon in memory.
     - landed, not yet run to its end
   * - ``top_abort_repeat_two``
     - Two instances on one memory with random timing. Instance 0 fills its queue, freezes it with
       ``CTRL.ENABLE`` at 0 once two jobs are in flight and aborts, then writes ``CTRL.ABORT`` again
       while ``STATUS.ABORTING`` reads 1, and a third time once records are being written if the host sees
       that step. Every push gets exactly one record with an allowed status, the registers after the abort
       are those of a single abort, and a following job matches the model. Instance 1 keeps encoding
       throughout, and its slices match the model.
     - landed, passes
   * - ``top_queued_packet_held``
     - With ``CTRL.ENABLE`` at 0 an intra job and a P job are queued, and the P job's first beat must
       wait 3,000 cycles untaken. Then the jobs run, and a second round queues a P job behind a running
       intra job. No packet is lost, and the P jobs match the model.
     - landed, passes
   * - ``top_slice_start_reset``
     - Back-to-back slices of one to four CTUs on noise at QP 22, so that a slice's first CTU starts
       decision while replays of the previous slice still run. The bytes equal the model's, and the test
       fails if no replay is seen after the next slice's start.
     - landed, passes
   * - ``top_early_stop_cancel``
     - Early stop enabled on inter content with early wins of the unsplit node. No hang, no leaked candidate
       block, and the same bytes as with early stop off. It can run only once early stop is built.
     - planned
   * - ``top_cycles_qp_sweep``
     - Cycles per CTU of every clip at 256x144, at QP 22, 27, 32 and 37 separately, with AXI ready in every
       cycle, reads at the memory model's minimum latency and a ring that never fills. The figure is the
       span from the start of decision of a slice's first CTU to the commit of its last, over the CTU
       count, printed beside the whole slice from push to record. The limit is 5,200 for each clip and QP.
       With ``+cycle_profile`` the test also prints, per slice, the sequencer's cycles by state, issue to
       result latencies and gate waits by job kind, replay lane busy cycles and regenerations.
       ``+sweep_clip`` and ``+sweep_qp`` restrict the run to one clip or QP.
     - landed, fails on noise only: the worst figure is 7,080 (noise, QP 22)
   * - ``top_cycles_inter``
     - Cycles per CTU of P frames of scroll and testsrc2 at 256x144 with two candidates on every CU, at QP
       22, 27, 32 and 37, measured as in ``top_cycles_qp_sweep``. The limit is 5,200. The pre-selection
       counter and the stall counters of the buffer ports are not built.
     - landed, fails: P slices match the model, but the worst figure is 5,953 (scroll, QP 32)
   * - ``make rd-check``
     - The rate-distortion check described above, outside ``make test``. The limit is a mean ratio of 1.04
       on each frame type.
     - landed, fails on I frames: the mean ratio on the model is 1.0713, above the limit. P frames give 1.0253
   * - ``unit_xfm``
     - The ``gve_xfm`` testbench, including back-to-back 8x8 blocks at 16 cycles each.
     - landed, passes
   * - ``unit_xfm_scan``
     - The level scan of ``gve_xfm`` alone. Two 16x16 blocks follow each other while the output is held on
       each group from 15 down to 2 in turn, and the second block writes every region of four columns by
       eight rows as soon as the scan opens it. Every group is compared with a diagonal scan written in the
       testbench, and no region may be open while one of its groups is unsent.
     - landed, passes
   * - ``unit_inv``
     - The ``gve_inv`` testbench.
     - landed, passes
   * - ``unit_cabac``
     - The ``gve_cabac`` testbench. It measures the sustained context bin rate and checks the range after
       every bin.
     - landed, passes
   * - ``unit_cabac_ff_carry``
     - Bin sequences that leave runs of tens of thousands of pending 0xFF bytes before a carry, compared
       with the model's bytes.
     - landed, passes
   * - ``unit_intra``
     - The forward and reconstruction core of ``gve_intra`` against the reference model's substitution and
       prediction. Random CU sizes, positions, modes, chroma jobs and inter jobs run under random stalls
       on every port, and a CU is revisited after a job of another CTU. A second phase without stalls
       checks that the three 8x8 candidates of a CU are 8 cycles apart.
     - landed, passes
   * - ``unit_bin``
     - The ``gve_bin`` testbench against the model's binarization, with its bins per cycle without
       backpressure.
     - landed, passes
   * - ``unit_regs``
     - The ``gve_regs`` testbench against a model of the register map, the job queue and the abort
       sequence.
     - landed, passes
   * - ``unit_regs_push_range``
     - Pushes with WIDTH or HEIGHT of 2056 and 4088, refused by their size check, must not also fail the
       RANGE check.
     - landed, passes
   * - ``unit_fetch``
     - Two testbenches. The first drives the candidate path of ``gve_fetch`` (parser, buffer and read
       ports) against the testbench's own model of the packet layout. Cases: packets sent early in bursts,
       late with gaps and backpressure on every output, stray tags, an I job's tag and a finished job's
       tag, a queued job's first beat held until the job starts, the 32x32 chroma hold, frees in three
       orders per CU with skipped quadrants, frees held back until the full buffer stops the stream, every
       malformed cause with an abort and a following packet, CTUs released before, during and after their
       packets by a decision that takes no entries (with releases that meet the start of a block of the
       same table, and a job that ends before its last packet), and a packet cut by a reset and by a host
       abort. It checks each candidate entry, every read port beat, that every block is free after each
       CTU, and that each malformed packet is reported in the cycle that accepts its failing beat. The
       second drives the source walk, the AXI read port and the source buffer of ``gve_fetch`` with six
       jobs (whole and partial CTUs, slices that start mid-row, one CTU of 8x8 samples, and strides that
       split row segments at 4 KB boundaries) from a memory model with random AR backpressure, latencies
       and gaps in the read data, and an error response on about one burst in 40. It checks every AR
       against the picture rows and the 4 KB rule, each CTU offered to decision in order, every source
       word of each filled slot against memory, and that each error response is reported with its job and
       burst address in the cycle that accepts its beat.
     - landed, passes
   * - ``unit_nbr``
     - The ``gve_nbr`` testbench: a picture of three by two CTUs, partial at the right and bottom, in two
       slices, decided by a script of store, cost-only and regeneration jobs with 16x16 and 32x32
       regenerations, against the testbench's model of the decided picture. An 8x8 winner is committed in
       two parts, luma at its decision and chroma after its chroma job, as ``gve_dec`` does. It checks
       every reference beat and its availability, every neighbour answer (availability, prediction type,
       depth, intra mode and motion vector) and every written-out sample. Neighbour answers across the
       left and top CTU edges must include CUs of each depth and an inter CU with a motion vector on each
       edge. In the second 8x8 CU of quadrants 1 and 3 an inter candidate wins, its chroma needs no references
       either, and the next CU's inter candidate reuses its slot at once with its recon ready, so the
       recon reaches the store while the luma copy out of that slot runs. A monitor fails the test if a
       job pushed after a slot commit writes the words that the commit copies before the copy has ended,
       and the test fails if no recon was held back that way.
     - landed, passes
   * - ``unit_rate``
     - The ``gve_rate`` testbench, which plays the part of ``gve_dec``. It issues the candidates of random
       CTUs as decision does: 8x8, 16x16 and 32x32 luma jobs, intra and inter, with their chroma jobs, the
       gates, snapshots, restores and slice resets of the bank channel, 16x16 and 32x32 regenerations, and
       each CU's record to the replay once its chroma cost is back. Most inter jobs of odd 8x8 CUs are
       issued with ``mvp_late`` and a wrong ``mvd``, some ahead of the previous CU's record, and their
       hand-over comes either at the previous CU's decision or up to 200 cycles after that record. The
       level, replay and result ports stall at random. Every result is compared with the rate that the
       reference model's bins give on its copy of the banks. Runs start with a job in the first cycle after
       a reset or a flush, three of them are cut by the next flush or reset with jobs in flight, and one
       passes 256 records so the record count wraps.
     - landed, passes
   * - ``unit_rate_inter_ahead``
     - As ``unit_rate``, but the inter candidates of the next 8x8 CU are issued before the current CU's
       decision, which the scheduler's priority list allows. The next CU's job waits at the head of the
       in-order rate queue for the current CU's luma replay, and the current CU's chroma job, without
       whose cost the record is never written, is behind it.
     - landed, fails: the run stops on the watchdog with the late job of CU 1 waiting for record 0
   * - ``unit_pack``
     - The ``gve_pack`` testbench against the slices, ring positions and recon bytes that it draws, with
       a ring stall, an abort and a reset described above.
     - landed, passes
   * - ``xfm_scipy_check``
     - The matrix and block checks against SciPy described above.
     - landed, passes
   * - ``synth_sram_total``
     - ``make synth`` reports the macro bits per instance. The limit is the specification's 160 Kbit.
     - planned

Later CI targets
----------------

These targets join CI once every unit runs at the top level. Coverage has been run as described below, and
the others have not been run yet.

Coverage
~~~~~~~~

Every simulation build of ``make test`` is a coverage build (Verilator ``--coverage-line --coverage-user``),
and each test writes its own data file to ``build/coverage/data``. A complete ``make test`` marks the data as
belonging to the current sources, and ``make coverage`` then merges it with ``verilator_coverage``, exports it
in lcov form and sums the line and branch points of the files under ``rtl/`` per unit folder, so CI gets
coverage without a second run. When no complete data exists for the current sources, ``make coverage`` runs
the simulated tests itself. ``COVERAGE=0`` builds without coverage, and the mutant runner uses it for its
copies.

The target is the requirements' figure: 90 % of the lines and 90 % of the branches of the shipped RTL,
summed over all units. The per-unit figures are printed but have no target of their own. Testbench files
carry no line or branch points (``dv/coverage/testbench.vlt``), because they are not shipped. The exclusions
below are listed in ``dv/coverage/exclusions.txt``, each with its reason, and no other point is left out.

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
     - 99.2 % (7,030 of 7,084)
   * - Branches of the RTL
     - 90 %
     - 98.8 % (2,299 of 2,328)

The figures come from the script of ``make coverage`` on the sources of commit 515ed3d, over the data of
every unit test and every top-level test except ``top_cycles_qp_sweep``, which was stopped before it ended,
and ``top_presel_slow_two``, whose first run stopped at a clip frame that does not exist. The tests were run by
hand outside ``make test``. A line is counted once over all tests and instances, and so is a branch.
Branches are Verilator's if, else and conditional points. Per unit, in lines and then branches:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - ``bin``
     - 100.0 % (340 of 340)
     - 98.1 % (106 of 108)
   * - ``cabac``
     - 99.6 % (234 of 235)
     - 100.0 % (80 of 80)
   * - ``common``
     - 100.0 % (86 of 86)
     - 100.0 % (42 of 42)
   * - ``dec``
     - 99.4 % (894 of 899)
     - 97.2 % (375 of 386)
   * - ``fetch``
     - 99.5 % (1,094 of 1,100)
     - 100.0 % (348 of 348)
   * - ``intra``
     - 98.3 % (1,124 of 1,144)
     - 98.5 % (325 of 330)
   * - ``inv``
     - 96.3 % (492 of 511)
     - 95.3 % (141 of 148)
   * - ``nbr``
     - 100.0 % (690 of 690)
     - 100.0 % (226 of 226)
   * - ``pack``
     - 100.0 % (369 of 369)
     - 100.0 % (112 of 112)
   * - ``rate``
     - 99.7 % (584 of 586)
     - 98.1 % (202 of 206)
   * - ``regs``
     - 99.7 % (350 of 351)
     - 100.0 % (62 of 62)
   * - ``xfm``
     - 100.0 % (773 of 773)
     - 100.0 % (280 of 280)

Coverage costs simulation time. On ``unit_rate``, ``unit_bin`` and ``unit_xfm`` the simulator's own CPU time
grew from 0.87 s, 5.68 s and 2.02 s without coverage to 1.46 s, 9.24 s and 3.49 s with it (1.6 to 1.7 times),
measured on the same commit with ``COVERAGE=0`` in a separate build folder. The top-level tests, whose model
and testbench code carries no coverage points, were not measured without coverage.

Cover points
~~~~~~~~~~~~

The cover points are covergroups and cover properties in ``dv/tb/gve_tb_cover.svh``. Decision outcomes are
taken from the reference model's trace of the same job, and they are sampled only once the scoreboard has
found the block's slice equal to the model's byte for byte, so every sample is also an outcome of the block.
Port events are counted from the handshakes of the instance's own interfaces. ``get_coverage()`` returns 0
in Verilator, so ``make coverage`` reads each bin's count from the merged data and fails on any bin or cover
property that was not hit, unless ``dv/coverage/cover_waivers.txt`` lists it with its reason.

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

On the same data, 231 of the 243 points are hit, and 12 are waived because no test reaches them yet. Nine are
intra modes at 32x32 (8, 12, 16, 17, 18, 19, 24, 28 and 29) that no clip makes win. The carry bin of 16 to 31
bytes has no input, because the carry case gives 33. No abort lands while W beats of an accepted AW are
owed, nor a host abort while a write response is owed. Each needs a new input or test.

Formal
~~~~~~

``make formal`` runs SymbiYosys at small sizes on the properties that simulation is most likely to miss: one
completion record per accepted push, exclusive ownership of candidate blocks and slots, tag order through
the RDO pipe, no read of uncommitted records by the binarizer, and the abort sequence ending within a bound
once memory answers. A bounded proof states its depth. Each property is also written as a concurrent
assertion and runs in Verilator.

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
neither a kill nor a pass and fails the run until the row leaves the table. The copy then runs the unit's
own testbenches that compile the mutated file, then ``top_partial_ctu``, and stops at the first kill. A
kill is a test that fails, an assertion or the cycle watchdog once the simulator has started. A build
error, a test that never starts and the wall-clock limit (``MUTANT_TIME_LIMIT``, 5,400 s by default) are
not kills and fail the run. Mutant builds compile Verilator's C++ at ``-O0`` (``MUTANT_OPTIMIZE``) to
shorten the builds, and share the clips and the reference model library. ``MUTANT_JOBS`` (2 by default)
sets how many rows run at once. Survivors and their reasons are listed in ``dv/mutants/survivors.txt``, and
an unlisted survivor fails the run.

Rows by where they run
^^^^^^^^^^^^^^^^^^^^^^

``make test`` runs the rows of ``gve_cabac``, ``gve_xfm``, ``gve_inv``, the common library, ``gve_nbr``,
``gve_intra`` with its pre-selection core, ``gve_regs``, ``gve_rate`` and ``gve_pack`` (``make
test-mutants_units``), except the listed survivors. These units have testbenches of their own that pass, and
each of their rows except M16 and M25 is killed by one of them.

The rows of ``gve_dec`` and ``gve_bin`` run outside CI, with ``make mutants-top``, which also runs the rows
of ``gve_regs`` and ``gve_pack``. ``gve_dec`` has no testbench of its own, so each of its rows needs its own
build of the whole top-level testbench for ``top_partial_ctu``, and ``gve_bin`` has no row left. Such builds
would take CI well past its half hour, so these rows stay out of it until ``gve_dec`` has a testbench that
reaches them. ``unit_fetch`` compiles the candidate path and the source path of ``gve_fetch``, so the rows
of ``gve_fetch`` run in CI against it.

``make mutants`` runs every row, listed survivors included, and ``make mutant-eqy MUTANT_ID=<id>`` runs the
equivalence check of one row with eqy (``dv/mutants/mutant.eqy``). The check fails unless every partition
is proved. eqy pairs the registers of both sides by name, so it cannot prove a row that changes a reset
value. For such a row, ``make mutant-seq MUTANT_ID=<id>`` builds a miter of the module and its mutant in
Yosys, with memories mapped to flip-flops and every register of both sides starting from zero, and proves
with ABC (``scorr``, then ``pdr``) that the outputs stay equal under every input sequence, resets included.
Both sides start from the same power-up state, so the proof does not cover a fault that shows only from
differing power-up contents.

Results
^^^^^^^

In a ``.ci/run`` of the whole suite on 8 cores, ``make test-mutants_units`` ran its 17 rows two at a time
in 529 s, 12 to 121 s a row. It killed 15 rows, skipped the listed survivor M16, and reported M13 as line
gone, because the row still named a line that an edit had moved. With the row pointed at its line, a run
of ``make test-mutants_units`` alone killed M13 with ``unit_nbr``. The results below come from three
earlier runs on the shared build machine, whose load average stayed between 60 and 90 on its 8 cores. ``make mutants-top`` ran the rows of the six units without a testbench three at a
time, and M31 ran alone after it was drawn. A row of these units took 15 to 23 minutes to build and kill
when the test failed early. M11 took 66 minutes, and M09 and M12, whose test ran to its end, 83 and 65
minutes. ``make test-mutants_units`` with ``gve_nbr`` and ``gve_intra`` added was stopped after three rows
to leave the machine to the top-level rows. M03 took 186 s (``unit_xfm_scan``),
M04 837 s (``unit_nbr``) and M01 1,425 s (``unit_presel``), two at a time. The other rows of ``gve_nbr``
and ``gve_intra`` were killed by the same testbenches in the run that first covered them, and the rows of
``gve_cabac``, ``gve_xfm`` and ``gve_inv`` in the earlier CI runs. These earlier results were not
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
M32 was drawn in its place. M16 survives and is proved equivalent, so it is listed in
``dv/mutants/survivors.txt`` but is not a waiver.

The last four rows of ``make mutants-top`` ran one at a time, each with its own top-level build. M21
(the recon address of ``gve_pack_recon`` with a subtraction) was killed by ``top_partial_ctu`` in 1,911 s,
and with ``unit_pack`` in place it is killed by that testbench in 24 to 53 s, so the rows of ``gve_pack``
joined CI. M22 (the rate update of ``gve_rate_lane`` never valid) was killed by ``top_partial_ctu`` in
1,702 s through a bitstream and recon that differ from the model. M26 (the read beat count of
``gve_fetch_axi`` with ``||``) was killed in 77 s by the assertion on read beats with a foreign ID. M25
survived ``unit_pack`` and ``top_partial_ctu`` (890 s). It resets ``pending_job_last_r`` of
``gve_pack_recon`` to one, but that register is loaded from the beat before any burst reads it, and
``make mutant-seq MUTANT_ID=M25`` proves the mutant equivalent in 328 s. Like M16 it is listed but not
waived. The same check finds a difference for M21 in frame 9.

M17 survives and is the one waiver. Its extra loop pass writes bit 4 of the
four-bit ``coded16_r`` of ``gve_dec_tree``, past the vector, so it is expected to be equivalent like M16.
Its eqy check proved 281 of 282 partitions and did not finish the last one, the multiplier product
register of the cost engine under ``u_choice``, within its limit, so it is not proved.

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
   * - M15, M19, M22, M31
     - killed
     - ``unit_rate``, run of the four rows before they joined ``make test-mutants_units`` (M31 by
       wrong rates, then the cycle watchdog); M15 and M31 were also killed by ``top_partial_ctu`` in
       ``make mutants-top``
   * - M07
     - killed
     - ``top_partial_ctu`` (its cycle watchdog), ``make mutants-top``
   * - M08, M13, M18
     - killed
     - ``unit_nbr``, earlier run of the same rows
   * - M09, M23
     - killed
     - ``unit_fetch``, run outside CI and then in ``make test-mutants_units``
   * - M17
     - survived, waived
     - ``top_partial_ctu``, ``make mutants-top``; expected equivalent, ``make mutant-eqy MUTANT_ID=M17``
       did not finish
   * - M21
     - killed
     - ``unit_pack``, ``make test-mutants_units``, and ``top_partial_ctu``, ``make mutants-top``
   * - M25
     - survived, proved equivalent
     - ``unit_pack`` and ``top_partial_ctu`` in ``make mutants-top``; ``make mutant-seq MUTANT_ID=M25``
       proves it equivalent in 328 s
   * - M29
     - killed
     - ``unit_regs``, ``make test-mutants_units``
   * - M32
     - killed
     - ``unit_presel`` in 134 s, in a run of the row alone before it joined CI
   * - M16
     - survived, proved equivalent
     - eqy, ``make mutant-eqy MUTANT_ID=M16``: all 105 partitions of ``gve_xfm_tpose`` proved in 1,468 s
   * - M20, M24
     - killed
     - ``unit_inv`` (its cycle watchdog), earlier CI runs
   * - M28
     - killed
     - ``unit_xfm``, earlier CI runs
   * - M30
     - killed
     - ``unit_cabac``, earlier CI runs

