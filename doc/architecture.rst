Microarchitecture
=================

A job in Givors-VENC is one slice. The block walks the slice's 32x32 coding tree units (CTUs) in raster
order, picks for every CTU the quadtree split and the prediction of each coding unit (CU) that give the
lowest rate-distortion cost, arithmetic-codes that choice and appends the bytes to a circular bitstream
buffer (the ring) in memory. The reconstructed samples go back to memory as well, where they serve as the
motion-estimation engine's reference for the following frame and as the image that the testbench checks
against the decoder.

All logic runs from ``i_clk`` (320 MHz on ASAP7, slow corner) and is reset by the synchronous active-low
``i_rst_n``. APB4, AXI4 and the candidate stream share that clock, so the design has no clock-domain
crossing.

Units
-----

``gve_top`` only instantiates and connects the eleven units listed below. Building blocks that several units
use (FIFOs, skid buffers, RAM wrappers) sit in a common folder. A unit whose logic grows past roughly 600
lines is divided into submodules.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Unit
     - Module
     - Owns
   * - Job and register unit
     - ``gve_regs``
     - APB4 register file, job queue of eight entries, completion FIFO, both interrupts, sequencing of abort
       and errors
   * - Fetch unit
     - ``gve_fetch``
     - source CTU reads over AXI4, source buffer, candidate stream parser, candidate buffer, read ports of
       both buffers
   * - Neighbor store
     - ``gve_nbr``
     - top line, left column, recon plane, reference sample fetch with availability, recon stream to the
       packer
   * - Intra unit
     - ``gve_intra``
     - pre-selection, forward and reconstruction prediction cores, SATD pre-selection, most-probable-mode
       (MPM) derivation
   * - Transform and quantizer
     - ``gve_xfm``
     - residual, forward transform, quantizer, trimming of isolated trailing ones
   * - Inverse path
     - ``gve_inv``
     - dequantizer, inverse transform, reconstruction, sum of squared differences (SSD)
   * - Rate estimator
     - ``gve_rate``
     - cost engine, context banks, luma and chroma replay lanes
   * - Decision controller
     - ``gve_dec``
     - job scheduling, cost comparison, commit, level slots, syntax FIFO
   * - Binarizer
     - ``gve_bin``
     - conversion of committed CU records into bins
   * - Arithmetic coder
     - ``gve_cabac``
     - bin coding, carry handling
   * - Packer
     - ``gve_pack``
     - slice header, byte packing, AXI4 writes of the bitstream and the recon

``gve_dec`` is divided as follows. The split-tree decision (``gve_dec_tree``) only connects its
submodules.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Owns
   * - ``gve_dec_seq``
     - sequencer state machine, position in the tree, record counts, bank and region operations,
       regeneration descriptor, predictor hand-over
   * - ``gve_dec_winner``
     - slots and tags of the 8x8 candidates, 8x8 and regenerated winners, slot releases, candidate frees,
       neighbour state of decided CUs
   * - ``gve_dec_request``
     - job requests of the split path in priority order
   * - ``gve_dec_issue``
     - job issue, slot allocation, result kinds in issue order
   * - ``gve_dec_choice``, ``gve_dec_cost``
     - cost of each result, winners, split comparison, chroma jobs of the winners
   * - ``gve_dec_commit``, ``gve_dec_record``
     - commits to the neighbor store, CU records and their writer
   * - ``gve_dec_mpm``, ``gve_dec_cand``
     - most probable modes and predictors, inter candidates and their frees
   * - ``gve_dec_stop``
     - early stop of a quadrant, drop window, slots of undecided candidates, cancel of skipped CUs
   * - ``gve_dec_slots``, ``gve_dec_sfifo``
     - level slots, syntax FIFO

CTU pipeline
------------

Once the pipeline is full, it works on three CTUs at a time. Decision runs on CTU n. CTU n+1 is read into the
source buffer and goes through intra pre-selection. CTU n-1 leaves the syntax FIFO for binarization, coding
and packing. Nothing stops these three CTUs from coming from three different jobs.

For that reason a job index is attached to each CTU when its fetch starts. It consists of the queue entry
number of the job and two flags for the first and the last CTU of the slice. Fetch, decision, the syntax
FIFO, the coder and the packer pass the index along with the CTU's data. Whenever a unit needs the QP, frame
type, slice range or a buffer address, it looks it up in the queue entry that the index points to, and no
unit holds a private copy of "the current job". The entry is released only after the job's completion record
is written. This lets the packer read the header fields of a job whose last CTU it is packing while a later
job is already in decision.

Jobs that follow each other in the queue add no gap of their own. The fetch unit takes the next job and
locates its first CTU while the job before is still being walked, and it fetches that CTU into the source
slot that the decision frees, as it would the next CTU of the same job. The decision of any CTU but the
first after a reset or flush therefore starts at the edge ``max(C + 3, P + 1)``, where ``C`` is the edge of
the final commit of the CTU before it (``commit_valid`` and ``commit_ready`` with ``commit.kind`` equal to
``COMMIT_CTU_FINAL``) and ``P`` is the edge at which ``pre_done`` (``u_intra`` to ``u_fetch``) is high for
the CTU. The start is the edge of ``ctu_valid`` and ``ctu_ready``. The three cycles after the commit are
the source release, the hand-over of the pre-selection result, which frees the result register for the
next CTU, and the fetch unit's offer of the CTU.

Between the last CTU of one job and the first CTU of the next, both queued before the first job starts,
the gap from the final commit (``commit.ctu.last``) to the start of decision (``ctu.first``) is exactly
3 cycles when the pre-selection of the first CTU has ended by the commit, and longer by the time it still
needs otherwise. Behind a partial CTU, whose decision is short, the pre-selection can end after the
commit. Neither the QP, the picture size nor the memory latency enters the figure directly. They
set only whether the source fetch and the pre-selection of the first CTU, which overlap the decision of the
last CTU of the job before, end in time, as they must between any two CTUs of one job. The first CTU of a
slice resets the context banks after its start, which lengthens its decision and not the gap.

Mode decision
-------------

The candidates costed for one CU depend on its size. A CU of a P slice receives its inter candidates on the
stream, and it may receive none. An I slice is decided as a P slice whose CUs have no inter candidates.

.. list-table::
   :header-rows: 1

   * - CU
     - Intra candidates
     - Inter candidates, P slice
     - Chroma
   * - 8x8
     - 3
     - 0 to 2
     - 4x4, for the luma winner
   * - 16x16
     - 2
     - 0 to 2
     - 8x8, for the luma winner
   * - 32x32
     - 2
     - 0 to 2
     - 16x16, for the luma winner

The intra candidates are the modes kept by pre-selection (``PRESEL_8``, ``PRESEL_16`` and ``PRESEL_32`` in
``gve_pkg``, 3, 2 and 2), in rank order.

Each candidate is sent by ``gve_dec`` into the RDO pipe as a job, and jobs never overtake one another in the
pipe. The predicted block is produced by the intra forward core, or read from the candidate buffer for an
inter candidate. ``gve_xfm`` forms the residual against the source, transforms it and quantizes it. Its
levels feed ``gve_rate``, and also ``gve_dec`` for jobs whose levels are kept, as level groups. ``gve_inv``
reads them from the quantizer's level block in ``gve_xfm`` (section RAMs). In ``gve_inv`` the levels are
dequantized and inverse-transformed, the same prediction is added back (now from
the intra reconstruction core or the candidate buffer), the sum is clipped, and the SSD with the source is
accumulated. ``gve_dec`` writes a job descriptor into a FIFO in front of each pipe unit when it issues the
job, and each unit pops its own. Rate and distortion arrive at ``gve_dec`` tagged and in the order of
issue. ``gve_dec`` combines them into the cost J with the per-QP lambda that the format specification
defines in its section Cost.

What a job keeps depends on its mode.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Mode
     - Jobs
     - What is kept
   * - Store
     - 8x8 luma candidates and the chroma of 8x8 CUs
     - A level slot in ``gve_dec`` receives the levels and a recon slot in the recon plane the samples. The
       luma winner's slots are then part of the split path.
   * - Cost only
     - 16x16 and 32x32 candidates and the chroma of their luma winners
     - The cost and nothing else.
   * - Regenerate
     - a 16x16 or 32x32 winner that beats its split
     - ``gve_dec`` first moves the syntax FIFO's write side back to the node's mark, then reruns the winner
       for luma and chroma. This time the levels are written to the syntax FIFO and the samples to the recon
       plane.

A CU's luma results are ranked by candidate (intra modes in rank order, then inter candidates in stream
order), and each result is compared with the best one so far as it comes back. The lower cost wins, and on
equal cost the lower rank. Inter candidates issued ahead of the CU's decision (section Split-path schedule)
come back before its intra modes, so the first result of a CU is marked when it is issued.

Once the last luma result of a CU is back, ``gve_dec`` issues the chroma job of its luma winner, costed
against the same bank (the working bank at 8x8, the quadrant bank at 16x16, the CTU bank at 32x32). The
winner's full J, its luma J plus this chroma J, is what the split comparison sees.

The chosen-cost invariant is checked by assertions in ``gve_dec_choice``: a winner's luma J is never above
that of another candidate of its CU. Others check that a 16x16 or 32x32 CU has its chroma costed once, and
those of ``gve_dec_request`` that an I-slice 16x16 or 32x32 CU costs its two kept modes and no other job. A
regenerated 16x16 or 32x32 winner must also cost exactly its luma J and its chroma J of the cost-only run,
because both runs are costed against the same snapshot bank. Two more assertions of ``gve_dec_choice``
check this in every test.

There are five level slots and as many recon slots, and each slot has a luma half and a chroma half. The
count is ``DEC_SLOTS`` in ``gve_pkg`` and need not be a power of two: ``SLOT_W`` (3 bits) only has to name
every slot, and the recon plane holds the five recon slots above its split-path words (192 + 5 x 12 = 252
of its 256 words). A luma store job takes the luma half of a free slot, in round-robin order, and the chroma
job of an 8x8 winner takes the chroma half of the slot that holds the winner's luma. ``gve_dec`` does not
issue a luma store job until a luma half is free, nor a chroma job until its chroma half is free. A
candidate returns its slot as soon as a later one of its CU has been costed and one of the two has lost,
or, if an early stop drops it, once the last dropped job has come back (section Early stop). A
winner returns its luma half once its luma commit has been accepted and the luma part of its record is
written, and its chroma half once the same holds for the chroma commit and the chroma part. An 8x8 CU with
two inter candidates has five luma store jobs, one for each luma half, so the candidates of the CU in
decision do not wait for a slot when the CU before it still holds its winner. With four slots they would
wait about 470 cycles per CTU in P slices (verification plan, section Cycle profile of the fifth slot and
the deferred quadrant mark). The inter candidates of the next CU, issued ahead, wait until enough of the
current CU's candidates have lost, but their cost waits for the current CU's decision in any case.

The levels reach the slots through a FIFO of two level groups, which gives the broadcast a registered ready.
Only the groups of a regeneration job wait there, for the replay lane of the rate estimator. Two more
groups saved up to about 70 cycles per CTU on the noisiest intra clip (noise at QP 22, commit a63d5f6
against commit 8a90878), and that clip meets the cycle target with two, so the FIFO keeps two groups.

Split-path schedule
-------------------

``gve_dec`` evaluates the split path of a CTU quadrant by quadrant. The four 8x8 CUs of a quadrant are decided
one after the other in coding order, since intra prediction of each one needs the recon of those already
decided. A 16x16 candidate in quadrant q only needs recon from earlier quadrants and from outside the CTU, and
a 32x32 candidate only needs recon from outside the CTU. After the fourth 8x8 decision of a quadrant,
``gve_dec`` adds up the four 8x8 costs and the cost of the split flag and sets the total against the cheapest
16x16 candidate. If the 16x16 candidate is cheaper, it is regenerated. An early stop (below) takes the same
decision as soon as the CUs decided so far already cost as much. The same test at 32x32 closes the CTU,
after which the CTU is committed.

Whenever several jobs have their inputs ready, the scheduler takes the first one in this list:

#. chroma of a CU already decided
#. regeneration
#. a candidate of the 8x8 CU now in decision, intra modes before inter candidates
#. an inter candidate of the next 8x8 CU of the quadrant, once every luma job of the CU now in decision has
   been issued
#. a 16x16 candidate of the quadrant now in decision
#. a 32x32 candidate

An inter candidate of the next CU issued ahead of the decision is marked ``mvp_late``. It carries its motion
vector in place of a difference, because its predictor depends on the decision before it, and it waits in
``gve_rate`` for that decision's luma replay and predictor hand-over. No cost-only 16x16 or 32x32 job is
issued while such a candidate has not returned its cost, since the chroma job of the CU in decision would
queue behind both and wait for the replay too. Inter candidates that were not issued ahead follow the CU's
intra modes. Inter candidates come last in a CU because they pass through the pipe fastest (no reference fetch and no
prediction core), so the job that waits for a slot delays the decision least. The last intra candidate of
an 8x8 CU waits for the CU's candidate entry, which tells whether it is the CU's last luma job, and so does
the second intra candidate of a 16x16 or 32x32 CU. In an I slice every CU counts as having an entry with no
candidates.

In a P slice a cost-only job would therefore find no gap in the quadrant until its last CU, so the 16x16
candidates of a quadrant are issued as soon as every luma job of its first 8x8 CU has been issued, in I
slices as well. In a P slice the look-ahead candidates of the second CU are held until the last 16x16
candidate has been issued. The 16x16 winner's chroma job goes out as soon as the last 16x16 luma cost is
back, and the look-ahead candidates of the third and fourth CU are held until it has been issued, so that
the winner's full J is known early in the quadrant. A held candidate loses nothing but its head start: at the latest it is issued after the intra
modes of its own CU. The hold takes three flip-flops in the sequencer and leaves ``gve_rate`` unchanged
(``make synth SYN_TOP=gve_dec`` gives 10,763 flip-flops against 10,760 without it). The alternative, in which
``gve_rate`` costs a cost-only job ahead of a waiting look-ahead candidate with that candidate's levels
parked, was neither built nor measured.

In an I slice the 16x16 and 32x32 jobs are all cost-only: two luma jobs per CU and the chroma job of its
winner. The two 16x16 luma jobs of a quadrant take 128 transform cycles and go into the wait of its first
CU, and the winner's chroma job goes as soon as the second luma cost is back, so that the early stop can
skip the quadrant's later CUs. A 32x32 luma job takes 192 transform cycles, more than the wait of any CU,
so only the first one goes into the wait of a quadrant's last CU, normally that of quadrant 0. The second
one follows from that quadrant's decision wait to the start of the next quadrant, and the winner's chroma
job (128 transform cycles) as soon as its luma cost is back. A 32x32 job that has found no such gap,
because its quadrant stopped before its last CU, is issued at the quadrant's close or in the CTU's decision
wait. The verification plan, section Cycle profile of the I-slice rule, gives the other placements that
were measured.

The pipe is in order, so a job stuck in it blocks every job behind it. Three rules prevent a cycle of such
waits. If you change the scheduler, keep all three.

* Split-path luma goes into the pipe in coding order. Until every luma job of one 8x8 CU has been issued, no
  luma job of the next 8x8 CU is issued, and chroma jobs are issued in the order in which their CUs were
  decided.
* The pipe does not look ahead across a quadrant or CTU boundary. Quadrant q+1 gets no job into the pipe
  until quadrant q has its decision and any regeneration jobs have been issued, and CTU n+1 gets none until
  CTU n has its 32x32 decision and regeneration. Only cost-only 16x16 and 32x32 jobs of the current quadrant
  and CTU can be issued while such a boundary is pending.
* No intra candidate of an 8x8 CU goes into the pipe ahead of the chroma job of the CU before it, so that
  the CU's chroma cost, and with it the chroma part of its record, comes back before the next decision.
  Inter candidates of the next CU may go ahead of that chroma job. They wait in ``gve_rate`` only for the
  luma replay and the hand-over, both of which follow from the decision alone, so no wait closes a cycle.

The hold of look-ahead candidates adds no wait to these rules. The jobs it waits for (the 16x16 candidates
and the 16x16 winner's chroma) wait only for the quadrant bank and for frees that have already left
``gve_dec``, and nothing behind them in the pipe is older than they are.

Candidate data that a job reads may still be on the stream, and the stream may be waiting for room that
the frees of earlier CUs make. ``gve_fetch`` applies a free only after the jobs pushed before it, so
``gve_dec`` sends such frees ahead of the job. A quadrant starts, and a chroma job of an inter winner is
issued, only once every free has left ``gve_dec``. In a P slice the last 32x32 luma candidate is issued only
once the 8x8 CUs of the last quadrant are decided or stopped, from that quadrant's ``ST_QUAD_WAIT`` or
``ST_QUAD_DRAIN`` on, so that the quadrant's decision and regeneration overlap the 32x32 costs. Its luma is
already in the buffer, because the 32x32 entry is offered after the record's last luma beat. Its result
names the winner, whose chroma (8 blocks) stays on the stream until then. From that point every free that
the chroma may need follows from events that wait for no later job: the CTU holds at most 46 of the 48
blocks (two 32x32 luma sections, the last quadrant's two 16x16 candidates and its last 8x8 winner) once
the cancels of a stopped quadrant have been applied, and the losing 32x32 candidate is freed at the 32x32
decision itself. The rule adds no flip-flop (``make synth SYN_TOP=gve_dec`` gives 10,949 before and after,
and 10,166.5 um2 of cells against 10,135.7).

An 8x8 winner is committed to the neighbor store in two parts. The luma commit goes out at the decision,
since the winner's luma recon is already in its slot, and the chroma commit in the cycle after the CU's
chroma job has been pushed. The first candidate of the next 8x8 CU waits until the store has accepted both.
The store then lets the next CU's luma fetches pass as soon as the luma copy is done, while its chroma
fetches wait for the chroma recon (section Neighbor store). A regenerated winner is committed whole in the
cycle after its chroma job has been pushed.

``gve_dec`` keeps the pre-selected modes of a CTU on the pre-selection port (``i_presel``) for the whole
decision of the CTU, and takes them when it releases the CTU's source slot. Most probable modes and split
flag context increments come from the decided CUs of the CTU, which ``gve_dec`` keeps per 8x8 block, and from
one neighbor query for each 8x8 block along the CTU's top row and left column, made when the CTU starts.

The motion vector predictor of a CU comes from the same per-block state and neighbor queries, with the
motion vector of each inter winner added to it. An inter candidate issued after the decision of the CU
before it carries ``mvd = mv - mvp``. In the cycle after each 8x8 decision that has a next CU in its
quadrant, ``gve_dec`` sends that CU's predictor to ``gve_rate`` (``o_mvp_valid`` and ``o_mvp``), and the
candidates it issued ahead are costed with it. At each CTU start ``gve_dec`` also sends a hand-over for
``zidx`` 0 with a zero predictor, which no late job uses, so that the hand-over of a CU position in an
earlier CTU can never match. An inter candidate thus gets the same cost whether the stream delivers it
early or late.

Early stop
~~~~~~~~~~

No cost is negative, so a quadrant's split path has lost as soon as the full J (luma and chroma) of its
decided 8x8 CUs plus the split flag's cost is greater than or equal to the 16x16 winner's full J plus the
unsplit flag's cost. That is the final comparison's own rule (the split wins only when strictly cheaper), so
the 16x16 winner would take the quadrant anyway. ``gve_dec`` then stops the quadrant and regenerates the
winner at once. The decision and the bitstream stay exactly those of a quadrant that is decided to the end,
and the reference model has no equivalent of the stop. The stop is taken in I and P slices.

``gve_dec_choice`` makes the test in every cycle, registered, on the quadrant's running sum of 8x8 costs. It
holds only while the quadrant is coded at 16x16, the 16x16 winner's chroma cost is back, no decided 8x8 CU
waits for its chroma cost and at least one 8x8 CU of the quadrant is undecided. ``gve_dec_stop`` takes the
stop while the sequencer is in ``ST_CU_START``, ``ST_CU_ISSUE`` or ``ST_CU_WAIT``, and the sequencer goes
straight to ``ST_QUAD_DRAIN`` as if the quadrant had closed with its regeneration. A stop therefore never
meets a CU whose luma part is written and whose chroma part is not, and every record in the syntax FIFO
belongs to a whole CU when the rollback removes it.

The jobs of the split path that are in the pipe at the stop (the candidates of the CU in decision and the
inter candidates of the next CU issued ahead) are dropped:

* Results come back in issue order, and after a stop no split-path job is issued until every one in flight
  has come back. ``gve_dec_stop`` counts the 8x8 luma and chroma jobs in flight and holds a drop window open
  from the stop until that count is zero. Every 8x8 result inside the window is popped at once, and it
  writes no cost, no record part, no commit and no free.
* The luma halves taken by undecided candidates are the allocated luma halves of ``gve_dec_issue`` less
  those held by decided winners. ``gve_dec_commit`` already follows each winner's luma half from its
  decision to its release (the pending luma commit, the commit register, and the committed and written
  masks), and ``gve_dec_stop`` derives the mask from both without a register of its own. Because a dropped
  job still writes its levels and its recon into its slot pair, the whole mask is released in the cycle in
  which the window closes.
* ``gve_rate`` sees the registered window on ``i_drop``. While it is open, every store job at the head of
  its queue passes its gate and its predictor wait, and its rate is thrown away. Without that, an inter
  candidate issued ahead would wait for a luma replay and a hand-over that the stop has cancelled, and its
  levels would block those of the regeneration.
* ``ST_QUAD_DRAIN`` waits for the window to close, so the working bank is restored for the regeneration only
  after the last dropped job has passed ``gve_rate``.
* In P slices, every CU of the quadrant from the one in decision on is cancelled with a candidate free of
  both bits (section Candidate ports of decision). ``gve_fetch`` applies it after the dropped jobs have read
  their blocks, frees the blocks that have arrived and drops the sections still to come.

The quadrant's remaining 8x8 CUs are never issued. The testbench reads these nets of ``gve_dec``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Net
     - Meaning
   * - ``quad_stop``
     - One-cycle pulse when a quadrant stops
   * - ``quad_stop_skipped``
     - Valid with ``quad_stop``, the number of the quadrant's 8x8 CUs that no job reached (0 to 3). A CU
       whose inter candidates went ahead counts as reached.

Assertions check that a dropped result makes no decision and no record, that no split-path job is issued
inside the window, that the restore waits for the window, that no undecided candidate holds a slot when a
quadrant ends, and that every slot is free at the final commit of a CTU.

The stop cost 18 flip-flops in ``gve_dec`` when it was built (10,760 before and 10,778 after, ``make synth
SYN_TOP=gve_dec``): the registered test, the drop window and its count of jobs in flight, a register of
undecided slots and the cancel mask with its quadrant. Deriving the undecided slots instead takes 5 of them
away (10,954 flip-flops and 10,176.9 um2 of cells before, 10,949 and 10,135.7 um2 after). ``gve_rate``
gains no storage. The stop reaches the pipe only through registers and a few gates, and ``make synth-timing
SYN_TOP=gve_dec`` on the netlist of the first build gave a worst setup slack of 322 ps, on the lambda
multiply of ``gve_dec_cost``. The stop saves up to about 570 cycles per CTU
on intra clips and 240 to 650 on the P slices of ``make test-top_cycles_inter``, which still take more than
5,200 at 256x160 (verification plan, section Cycle profile of the early stop).

Prediction cores
----------------

The forward and the reconstruction cores of ``gve_intra`` each keep one reference line of at most
4 × 32 + 1 samples (left column, above-left corner and above row). A core fetches the references of a block
from ``gve_nbr`` and then walks the line at 8 samples per cycle, substituting the unavailable samples. The
walk starts as soon as the left column and the corner are in, so it overlaps the arrival of the above row.
Availability is kept as one flag per group of 4 samples, because the neighbor store decides it per 8x8 luma
block, which covers 4 chroma samples. An assertion checks every reference beat for a group whose flags
differ.

Consecutive intra luma jobs of the same CU (same CTU, position and size) reuse the line, whether their modes
smooth the references or not, and the next block enters the predictor with the last row of the previous one,
so the 8x8 candidates of a CU follow one another at 8 cycles each. A job of another CTU drops the kept line,
and every fetch replaces it.

The predictor has three stages. The first computes the angular steps of a beat and the lowest reference
index that its lanes read. It multiplies the mode's angle once, for the first lane, and adds a constant
multiple of the angle for each later lane. The lane that reads lowest is known from the mode and the block
size (the last lane of a row under a negative horizontal angle, the first lane of the second row of a 4x4
beat under a negative vertical angle, and the first lane otherwise). The second stage reads the samples,
and the third weights them into the output register with two multipliers a lane. The planar sum is taken
as N(a+b+1) + (x+1)(T-a) + (y+1)(L-b) and the angular sum as 32a + f(b-a) + 16, so the angular modes use
one of the two planar multipliers. The stages move together whenever that register is free, so a stalled
consumer holds the pipeline instead of filling a queue. The line is free for the next fetch as soon as the
second stage has read the samples of a block's last beat. Apart from the line, a core holds its job queue,
the skid buffer of the reference beats, the predictor's stage registers and the output register.

The second stage sees the line through the mode's orientation: the main side is the above row for vertical
modes and planar, and the left column for horizontal modes. It lays out the main line from index -32 to 74,
with the corner at index 0, the main side above it and, below it, the cross-side samples that the mode's
inverse angle projects there. Each index below 0 is a fixed choice among the eight inverse angles, narrowed
to the angles whose blocks reach that far, because a mode of a shallow angle never reads far below index 0
(a mode of angle -2 reads index -1 at most). A shifter cuts a window of 11 samples
out of it at the beat's lowest index, and every lane picks its two samples from the window, which holds one
more sample on each side for the filter. Samples past the end of the line (index 2N for a block of size N)
repeat its last sample.

Smoothing is computed where the samples are read, so the core keeps no smoothed copy of the line. The
window's samples of the main side are filtered from their neighbours in the window, the corner from the
first sample of each side, and each of the first 32 cross-side samples, which projection and planar read,
from its two neighbours on the line. The planar edge samples are filtered when the block is accepted.
The main line, the window and its smoothing are built by ``gve_intra_window``, which the pre-selection
core uses too.

The request for the next block goes out while the current block is still being predicted, provided that
the whole reply fits in the 6 beats held by the neighbor store's output queue and the core's skid buffer.
That covers 8x8 luma and chroma blocks up to 8x8. A larger reply is requested only once the line is free,
because a core that cannot take beats must not hold the neighbor store's reference port.

Intra pre-selection
-------------------

Pre-selection has its own prediction core and works one CTU ahead of decision. Its reference samples are
source samples within the CTU and across its left edge, and top-line recon samples across its upper edge. A
mode is scored by its 8x8 Hadamard SATD, to which a fixed estimate of the mode's bits, scaled by a SATD
lambda, is added. The search per CU size is:

* 8x8: planar, DC and one angular mode in four, then refinement steps of two and one around the best angle.
  That is 15 modes, and the best 3 are kept.
* 16x16: planar, DC, modes 10 and 26, and the first two kept modes of each of the four 8x8 children, without
  repeats (12 modes at most). The best 2 are kept.
* 32x32: as for 16x16 with the two kept modes of each 16x16 child, evaluated on a grid subsampled 2:1.
  The best 2 are kept.

Modes are ranked by cost, then by mode number. The rule is the same in I and P slices, so pre-selection does
not need the slice type. Because modes 10 and 26 are always in the list, a 16x16 or 32x32 CU ranks at least
four distinct modes, even where every child keeps planar and DC first, as on flat or single-color content.
``presel_t`` carries the kept modes of every CU in rank order.

Two CUs are interleaved on the core, so a refinement round that waits for its SATD does not leave the core
idle.

At the end of pre-selection of CTU n, the unit copies the rightmost source column of CTU n and the top-line
sample above that column into a small register store. Pre-selection of CTU n+1 reads its left references and
its above-left corner from that store and from nowhere else. Because CTU n cannot be final until its own
pre-selection is over, neither its source slot nor that top-line sample has been replaced at the time of the
copy, and the outcome is the same for any memory latency. For the first CTU of a row the copy is not used,
since its left neighbors are outside the picture.

If the CTU above or above-right is not final yet, pre-selection of a CTU is held back. Only pictures one or
two CTUs wide can run into this. MPMs are derived later, during decision, from neighbors that have been
decided.

``gve_fetch`` offers each filled source slot to pre-selection in fetch order and passes a CTU on to decision
only once pre-selection has signalled that it is done with it. This is what makes a CTU unable to become
final before its own pre-selection is over, whatever decision does with the result.

The core (``gve_intra_presel``) has two reference lines. Line 0 holds the 129 references of any CU and line 1
those of an 8x8 CU, each with its DC value. The 8x8 CUs are loaded in z-order into either free line, so two
of them are in flight at a time. A 16x16 CU becomes due once every 8x8 CU of the next quadrant has been taken
for loading. The 16x16 CU of quadrant 2 is due after the first two 8x8 CUs of quadrant 3 instead, and that of
quadrant 3 after the last 8x8 CU. The 32x32 CU becomes due once every other CU has been taken, and the copy of
the right source column comes last. A due CU takes line 0 as soon as it is free, and line 1 is left to the
following 8x8 CUs meanwhile, so the load of a larger CU and its first modes overlap 8x8 work. A line is
loaded as soon as the last beat of its previous CU has read it, and the results of that CU may still be on
their way. Modes are issued one 8x8 block at a time. The core stays on one CU while it has modes to issue in
its current round and otherwise turns to the other CU. The 8x8 blocks of a 16x16 mode and of a subsampled
32x32 mode go in raster order.

A 16x16 or 32x32 CU is issued in two rounds. The first round (planar, DC and mode 10) needs only the line and
goes as soon as the line is loaded. The second round (mode 26 and the first two kept modes of each child)
waits until every child is final. Mode 26 is held back to the second round so that this round is never empty
and always carries the last mode of the CU. The CU reads its list from constants and its children's kept modes
in the working ``presel_t``, which do not change until the CTU is handed over, so the core keeps only a mask
of the modes still to issue and, for an 8x8 CU, the two modes of its refinement round. A repeated mode is
masked when the second round is prepared. The order of evaluation does not change the kept modes, because a
CU ranks its modes by cost and then by mode number.

Every source read of pre-selection is a request for one of four beat layouts, which the pre-selection read
port of ``gve_fetch`` serves at one beat per cycle:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Form
     - Beats
     - Contents
   * - raster
     - 8
     - an 8x8 block, one row per beat
   * - sub
     - 8
     - the even rows and even columns of a 16x16 area, one row per beat
   * - column
     - 1
     - the last column of an 8-wide word column over 8 rows, top down
   * - row
     - 1
     - the last row of a 4-row strip over 8 columns

Left references inside the CTU are column beats and above references inside the CTU are row beats. The
above row of a CU on the CTU's top row is requested from ``gve_nbr``, and the core replaces the corner
sample that the store returns for a CU at the CTU's left edge with its saved corner.

The prediction pipe of pre-selection reads the line of a beat's slot the way the prediction cores read
theirs. Its first stage computes the reference index of each lane with one multiplication of the angle per
beat. The second takes the lowest index of the beat from a known lane (the last one under modes 11 to 17,
the first one otherwise) and each lane's offset from it. The third lays out the main line, cuts a window out
of it and smooths the samples that it reads, and the fourth weights each lane's pair as the prediction
cores do into a value register, from which the beat enters the queue. The lanes of a subsampled 32x32 beat
are two samples apart, so the window holds 18 samples instead of 11 and a lane's offset has 4 bits. The
line keeps no smoothed copy, and after substitution its load only takes the DC value.

The flip-flop storage of pre-selection is the two reference lines (1,296 bits),
the SATD accumulators (64 values of 15 bits), the saved column and corner, the working and output
``presel_t`` (two times 376 bits), and an 8-beat prediction queue. Each of the two CU slots also holds a
12-bit mask of the modes still to issue, its three kept modes with their costs and the two modes of an 8x8
refinement round. ``make synth SYN_TOP=gve_intra_presel`` gives 5,473 flip-flops and 10,122.5 um2 of cell
area (83,210 cells, commit 9fd35c8).

The core issues one row of 8 samples per cycle, so an 8x8 SATD block takes 8 cycles, and a 16x16 mode or a
subsampled 32x32 mode is four blocks. The worst case of a CTU is 16 x 15 + 4 x 12 x 4 + 12 x 4 = 480 blocks,
so the budget of pre-selection is 3,840 cycles per CTU with a source port that never stalls. Repeated modes
keep the usual count far lower. Pre-selection runs one CTU ahead of decision, and it stays off the chain of
the CTU period as long as it takes less than the decision's 5,200 cycles. The unit test fails when a CTU
without source stalls takes more cycles than the budget.

Beyond its 8 cycles per block, the core idles for about 170 to 250 cycles per CTU, and the unit test prints
these cycles for every CTU. They were not traced cycle by cycle. Single-color content, whose larger CUs have
few modes, idles for 252 cycles beside 288 blocks, so most of them are expected in the chain of 8x8 CUs, where
a refinement round waits for the SATD of the round before it and a line waits for its next load while the
other CU in flight has too little work left to cover the wait. The rest are the load of the first CU, the
load of the 32x32 CU, which line 0 takes only after the last 16x16 CU has issued its last block, and the
drain of the last mode, which no order of the CUs can hide. A CTU of the worst case therefore exceeds the
budget, by 167 cycles at 480 blocks, and stays well below 5,200. This is a known issue of ``make
test-unit_presel_worst``.

``make test-unit_presel`` measures these figures on 128x64 pictures (eight CTUs) at QP 22 with a source port
that never stalls, and ``make test-unit_presel_worst`` on the two lower CTUs of a 96x64 picture whose content
fills every 16x16 and 32x32 list (seed 1, commit 1e9257b):

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Content
     - Blocks per CTU, mean
     - Blocks per CTU, most
     - Cycles per CTU, mean
     - Cycles per CTU, most
   * - random samples
     - 345.2
     - 359
     - 2,958.2
     - 3,049
   * - gradient with noise
     - 410.0
     - 433
     - 3,462.2
     - 3,654
   * - checkerboard
     - 324.8
     - 330
     - 2,768.0
     - 2,823
   * - flat (one color, noise of one level)
     - 323.9
     - 334
     - 2,783.9
     - 2,874
   * - single color
     - 288.0
     - 288
     - 2,556.0
     - 2,556
   * - worst case
     - 480
     - 480
     - 4,007
     - 4,007

The core is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Module
     - Contents
   * - ``gve_intra_presel``
     - CTU start and hand-over, the working and output ``presel_t``, the source request port and the routing
       of returning beats
   * - ``gve_intra_presel_load``
     - CU order, reference requests to ``gve_fetch`` and ``gve_nbr``, the saved column and corner, and the two
       reference lines (``gve_intra_presel_line``)
   * - ``gve_intra_presel_sched``
     - the two CU slots, their kept lists and refinement rounds, the mode lists of 16x16 and 32x32 CUs, and
       the issue of 8x8 blocks
   * - ``gve_intra_presel_pred``
     - the prediction pipe and its queue, with the reference window of the prediction cores
       (``gve_intra_window``) at its 18-sample width
   * - ``gve_intra_presel_satd``
     - the Hadamard transform, SATD accumulators and mode cost

Rate estimator
--------------

Apart from the coder's own contexts, three banks of contexts live in ``gve_rate``. A candidate is costed
against the bank whose contents match what the coder will hold if the candidate is chosen.

.. list-table::
   :header-rows: 1

   * - Bank
     - Contents
     - Costs
   * - CTU bank
     - contexts as of the CTU start
     - 32x32 candidates
   * - Quadrant bank
     - contexts as of the start of the current quadrant
     - 16x16 candidates
   * - Working bank
     - contexts following the split path
     - 8x8 candidates

No probability changes while a candidate is being costed. The cost engine takes two cycles per 4x4
coefficient group, and gets fractional bit costs from a constant table addressed by probability.

A 16x16 or 32x32 luma candidate is costed with ``split_cu_flag = 0`` of its node in its rate, from the same
bank, and its result also carries the rate of ``split_cu_flag = 1``. The job's gate names the flag's context
increment. ``gve_dec`` thus sets the split alternative (the four CU costs plus lambda times that rate) against
the candidate's cost and its chroma cost without reading a bank itself.

The luma and the chroma syntax of a CU use disjoint halves of the context set (format specification, section
Contexts), so each bank is split into a luma half and a chroma half. The luma lane applies a record's luma
syntax to the luma half of the working bank, and the chroma lane applies its chroma syntax to the chroma
half. ``gve_dec`` writes the record of an 8x8 CU in two parts, and the replay port names the part of each
beat (``i_replay_part``).

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Part
     - Written
     - Replayed
   * - Luma
     - at the 8x8 decision: header, then the luma level groups
     - by the luma lane only
   * - Chroma
     - once the chroma cost is back: the header again, with the chroma coded-block flags, then the Cb and Cr
       level groups
     - by the chroma lane only
   * - Whole
     - a regenerated 16x16 or 32x32 CU
     - header by both lanes, each level group by the lane of its component

A lane counts the records it has replayed, so each 8x8 CU counts once in each half. A lane walks only the context-coded bins of a
record. The luma lane applies up to two bins per cycle and the chroma lane one. Header flags that are not
coded and every bypass bin (last position suffixes, signs and remainders) take no cycle. A lane holds one
level group, and as soon as its last bin is walked the next group fills the remaining slot of the same
cycle, so group boundaries cost no cycle. The first two bins of a group are never level flags, so the lane
walks them from the group beat itself while the levels of the group are put in coding order. The lanes
and the binarizer take the order and the contexts of the residual bins from one step function of the
binarizer package (``resid_step``), so the replay cannot drift from the bins that are coded.

The two bins of a luma cycle go to the working bank as two update slots. Each slot reads its context, and
the second slot reads the first slot's result instead when both name the same context, as the coder's
same-context forwarding does. Two dependent probability updates are therefore on one path in that cycle,
from the lane's output register through the context select and both adaptations to the bank register. A
luma candidate is held only until the previous CU in coding order has finished its luma replay, and a chroma
job only until that CU's chroma replay is done.

An inter luma job that ``gve_dec`` issues with ``mvp_late`` set is costed with ``mvd = mv - mvp`` instead of
its own ``mvd`` field. ``gve_rate`` keeps only the last hand-over on ``i_mvp`` (job index, CTU address,
``zidx`` and predictor), and a late job whose CTU and ``zidx`` do not match it waits at the head of the
queue until the hand-over arrives. The hand-over for a CU is sent at the decision of the CU before it, so in
normal operation it is in place before the job's gate opens, and it cannot be replaced before the job is
costed, because the next hand-over needs this CU's own decision. While ``gve_dec`` drops the jobs of a
stopped quadrant (``i_drop``, section Early stop), a store job passes both its gate and this wait, and its
rate is thrown away.

The banks follow these rules:

* Before a 16x16 winner is replayed after its regeneration, the working bank is restored from the quadrant
  bank. For a 32x32 winner it is restored from the CTU bank.
* A half of the quadrant bank is copied from the working bank as soon as the last replay of the previous
  quadrant into that half is done. The CTU bank is refreshed in the same way, half by half, when a CTU
  starts.
* A job that costs against a snapshot is held until the half it reads has been copied.
* A regenerated record is written when its regeneration starts, before its jobs are costed. Each lane holds
  it after its header until the regeneration job of its half has frozen its bank. Without the hold, a record
  with no level groups in a half is done at once, and the next quadrant's snapshot can overwrite the
  quadrant bank before the job has read it. ``gve_rate`` counts the frozen regeneration jobs that wait for
  their records in two bits per half.
* A job that costs against the working bank finds exactly the records before its CU replayed into its
  half. The luma part of a CU is written at the decision and its chroma part before the luma part of the
  next CU, because the CU's chroma job is issued before the next CU's intra candidates.
* When a slice starts, a half of the banks returns to the initial contexts only after the previous slice's
  last replay into that half has finished or has been cancelled. Jobs of the new slice that read that half
  are held until it has been reset.
* ``gve_cabac`` resets its own contexts as it begins to code the first CTU of a slice.

The cost engine costs the bins of a group in two halves, one per cycle, and counts every bypass bin without
a table. The length of a level remainder follows from its quotient by the Rice parameter alone: a quotient
``q`` below 3 gives ``q + 1 + r`` bins, and a larger one ``2 * bitlength(q - 2) + 2 + r``, which equals the
length of the binarizer's codeword. The Rice parameters are found one stage ahead of the lengths. The
table address of every context is formed once from the frozen bank, as the high bits of its probability
and a flag for a zero low byte, and each lane selects the address of its bin's context. For a bin of value
0 the lane complements the address and adds one when the low byte is zero, which gives the address of 32768
minus the probability.

Apart from the banks, ``gve_rate`` keeps these flip-flop buffers in front of its engines. The cycle figures
below come from ``make test-top_cycles_qp_sweep`` (I frames) and ``make test-top_cycles_inter`` (P frames),
run on a copy of the RTL in which one FIFO at a time accepts fewer entries.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - Buffer
     - Entries
     - Bits each
     - Reason
   * - Job FIFO
     - 4
     - 106
     - ``gve_dec`` issues only as far ahead of the cost engine as the FIFO holds, and the rest of the pipe
       idles behind it. Three entries cost 87 to 104 cycles per CTU in decision on scroll P frames at QP 22
       to 32 (5,362 against 5,258 at QP 22), and two entries 737 on scroll at QP 22.
   * - Gate FIFO
     - 4
     - 16
     - A gate is pushed and popped with its job, so the FIFO holds as many entries as the job FIFO. When both
       are full, a bank operation waits for the next job to leave, which costs no cycle in the tests.
   * - Luma and chroma operation FIFOs
     - 3 each
     - 16
     - A CTU starts with a CTU and a quadrant snapshot, which wait for the replay of the CTU before. Two
       entries cost up to 110 cycles per CTU in decision (noise I frames at QP 22, 4,829 against 4,719),
       most likely because the two snapshots fill the FIFO and so hold back the first jobs of the CTU. Three
       entries lose no cycle.
   * - Level FIFO
     - 2
     - 211
     - The engine takes a group every second cycle and the FIFO passes a push and a pop in the same cycle,
       so two entries, the least that the FIFO allows, keep the scan at the engine's rate. A group is kept
       without its job tag, because only the cost engine's order check reads it. The stored type
       (``level_body_t``) names every field of ``level_group_t`` but the tag and is filled field by field,
       so a reordered ``level_group_t`` loses no bit. An elaboration check in ``gve_rate`` fails if
       ``level_body_t`` is not exactly the tag narrower than ``level_group_t``, which catches a field added
       to one type only. Simulation keeps the tags in a FIFO of their own, and synthesis passes a zero tag.
   * - Luma and chroma beat FIFOs
     - 4 each
     - 51
     - The record writer sends beats faster than a lane walks their bins. Three entries cost up to 73 cycles
       per CTU in decision (noise I frames at QP 22, 4,792 against 4,719), and two entries up to 146.

``gve_dec`` pushes a job only while the job FIFO and all three bank FIFOs have room, so these depths must not
close a cycle of waits in the in-order pipe. A queued job waits only for its own levels, for the records
and the predictor hand-over that the decisions on jobs ahead of it produce (section Split-path schedule),
and for bank operations pushed before it, because a pending operation holds back every job. A full job or gate FIFO therefore drains without a new
push. A bank operation is applied once its lane has replayed the records before it. The operations at the
start of a CTU and before a regeneration are issued only after every earlier record has been written, so
they drain without a new job as well. Only the snapshot at the start of quadrants 1 to 3 can wait for a job
that is not yet issued, the chroma job of the last CU of the quadrant before. No operation follows that
snapshot before this chroma job, because the next one needs the new quadrant's decision or a drained pipe,
and the quadrant's first intra candidate is issued only after that chroma job. At most one queued operation
thus waits for an unissued job, and any depth of two or more leaves room to push it.

With these depths ``make synth SYN_TOP=gve_rate`` gives 8,702 flip-flops and 10,712.4 um2 of cell area, of
which 3,171.9 um2 are sequential (commit 78e34b3). The gate FIFO holds 51 flip-flops, each operation FIFO
39 and the level FIFO 422. The hold of regenerated records takes 8 flip-flops, the two counts of frozen
regeneration jobs and the CU size that each lane keeps of its header.

A beat FIFO keeps only what a lane walks. A level is kept as its magnitude saturated at 3, which gives the
same significance and greater-than flags, and the motion vector difference of a header as its nonzero and
above-one flag per component. A header beat travels in the low bits of the group fields.

Syntax FIFO and coding back end
-------------------------------

The syntax FIFO sits in ``gve_dec``. It stores CU records, whose 12-bit levels are grouped by coefficient
group. While a CTU is in decision its records are tentative. ``gve_dec`` marks the FIFO position at the
start of the CTU and of each quadrant, and a regeneration rewinds the write side to the mark of its node. A
final 32x32 decision commits the CTU, and only committed records are visible to ``gve_bin``. A quadrant is
marked only after the last record of the quadrant before it has been written, so a rewind never reaches into
it. The decision does not wait for that mark: the quadrant's first CU is issued and costed at once, the mark
is made as soon as the record writer has no record left, and only the first 8x8 decision of the quadrant,
which writes the quadrant's first record, waits for it. A regeneration and the end of the CTU wait for the
mark as well. Before, the quadrant start waited for the last chroma part of the quadrant before it to be
written and replayed, about 220 cycles per CTU in P slices. The luma part of an 8x8 record is written at
the decision with both chroma coded-block flags clear. Its
chroma part rewrites the header in place with the chroma flags, without moving the write pointer, and then
appends the chroma level groups, so the binarizer reads the usual record. The record of a regenerated winner is written header first, with the coded block flags of its cost-only
run, and its level groups then pass from the level broadcast straight into the FIFO. The FIFO is
large enough for the largest possible CTU, so decision can complete a CTU even when the coder has stopped.

The two marks always lie between the commit and write positions. A CTU rollback takes the quadrant mark
back to the CTU mark, and a commit moves both marks to the new commit position. A rollback that comes
without a new mark therefore removes the beats written since the last mark, rollback or commit, and never
brings back beats that were rolled back or committed. ``gve_dec_sfifo`` asserts the order of the marks in
every cycle.

Each beat takes one 192-bit word of the FIFO's register-file macros, holding either the 16 levels of a
group or a CU header. The fields that all groups of a block share (coded size, last position and the
index of the block's first group) are stored once, in the header word next to the header. The read side
rebuilds every other group field from the order of the record, so the writes must keep that order:

* A record is its header, followed by the groups of its coded blocks in the order luma, Cb, Cr.
* A block runs from the group that holds its last position down to group 0. Only its first group has
  ``first`` set, only group 0 has ``last`` set, and no group is empty.
* A mark, rollback or commit falls between records, never inside a block and never between the two parts
  of an 8x8 record.

``gve_dec_sfifo`` asserts this order on every write. ``gve_dec_record`` writes no empty group: it passes
over the empty groups of a regenerated CU's level stream and asserts that every group it reads from a slot
is coded. The header of the record being written stays in
flip-flops, because the first group of each block adds that block's fields to it. It is written to its
word when the next record opens or a region operation arrives. Neither cycle writes a group, so the one
write port is free for it. A chroma part of an 8x8 CU therefore rewrites the held header and not the RAM.
On the read side, the block fields of the record being read are kept in flip-flops and the group index is
counted down, so a read still takes one cycle and the binarizer receives the same beats.

A group in the FIFO has no job tag and no empty flag (``syntax_group_t``). Its job is over once its
record is written, and a record holds no empty block, so ``gve_dec`` drops both fields as it writes the
group, and neither ``gve_bin`` nor the replay lanes of ``gve_rate`` can read a rebuilt value.

The replay copy of the writes is a two-beat FIFO in front of the rate estimator's lanes. It carries a
header in the bits of the group fields.

Per cycle, ``gve_bin`` emits either one context-coded bin or as many as four bypass bins, each with its
context index. It holds no neighbor state, because decision stores every neighbor-dependent value in the
record. It takes the next syntax beat in the cycle that emits the last bin of the current one, skips
uncoded elements without a cycle of their own, and selects each coefficient remainder one codeword ahead
of its emission, so a bin leaves in every cycle while syntax waits. Its syntax ready is driven from a
register. A beat that arrives while the current one still has bins goes into a hold of one beat, which
keeps only the header or the level group that the beat carries, and the ready is low while the hold is full
and while the unit is in reset. The engine takes the held beat before the port, so the hold costs no cycle.
``gve_cabac`` sustains one
context-coded bin per cycle, with the updated context forwarded when the next bin uses the same context,
and codes up to four bypass bins per cycle. The LPS range is computed by a small multiplier from the range
and the probability, and renormalization brings the range back into its bounds after each bin. A counter of
practically unlimited width tracks pending 0xFF bytes, and a resolved run reaches the packer as one byte
value with a repeat count.

``gve_pack`` takes the slice header fields from the job's queue entry, assembles 64-bit words and writes them
as bursts into the ring as long as the ring has room below the host read pointer.

Neighbor store
--------------

For the CTU row above the one in decision, the top line keeps the last recon row (1920 luma and 1920 chroma
samples) and, per 8 luma columns, depth, prediction type and either intra mode or motion vector. The left
column keeps the same kind of state for the rightmost edge of the CTU to the left. The recon plane contains
the split-path recon of the CTU being decided and the 8x8 recon slots.

The split path is built from commits. The luma commit of an 8x8 winner copies the luma of its recon slot
into the split path, and its chroma commit the chroma. A regeneration writes its recon straight into the split path, over the
recon of the node's 8x8 CUs (a 16x16 regeneration over its quadrant, a 32x32 regeneration over the whole
CTU), and its commit only records the node's information. Store jobs that lose write only their slot, and
cost-only jobs write nothing. Every commit apart from a chroma commit also records depth, prediction type,
intra mode and motion vector for each 8x8 block that the CU covers.

On request, the store returns the left, above-left and above reference samples of a block of any size, luma
or chroma, each with an availability bit. A sample is unavailable outside the picture or the slice, past the
edge of a partial CTU, or when it has not been reconstructed yet in coding order. A neighbour query returns,
for a CU of any size, the availability, prediction type, depth, intra mode and motion vector of the CUs at
``(x0 - 1, y0)`` and ``(x0, y0 - 1)``.

Commits are applied one at a time in the order in which they are accepted. A CU commit first waits until the
recon of the job named by its tag has been written. The following rules keep reads and writes in coding
order:

* A reference request or neighbour query is held while the oldest commit not yet applied belongs to an
  earlier CTU, or to a node that ends before the requested CU in z-order. Requests for the node itself or
  for an earlier CU are served at once, so a regeneration's own fetches never wait for its commit.
* A luma reference request is not held by a chroma commit that is the only commit not yet applied. The luma
  commit of the same CU was accepted before it and has been applied.
* The recon of a job is written only once every commit accepted before the job, or in the same cycle, has
  been applied. A slot that a commit has freed can therefore be reused at once, because the new job's recon
  waits until the copy is done. For the same reason a regeneration lands on top of the slot copies of its node.

``gve_dec`` must keep to these rules, or the store reads stale recon or stops:

* A commit's tag names the last job that writes the recon it copies or covers (the winning candidate for
  the luma commit of an 8x8 winner, its chroma job for the chroma commit, the chroma job of a regeneration),
  and that job was pushed in an earlier cycle than the commit.
* Commits are pushed in coding order, and the CTU's final commit after every CU commit of the CTU.
* The commit of a node is accepted before any job or query of a later CU that needs its recon or its
  information is pushed. Inter candidates, which fetch no references, may go ahead.
* A regeneration is pushed after the commits of the 8x8 CUs of its node have been accepted.
* A recon slot is free for a new store job from the cycle after the chroma commit that names it is accepted.

.. list-table::
   :header-rows: 1
   :widths: 20 15 11 18 8 14 14

   * - Commit
     - ``kind``
     - ``size``
     - ``zidx``
     - ``from_slot``
     - ``part``
     - ``tag``
   * - 8x8 winner, luma
     - ``COMMIT_CU``
     - ``CU_8``
     - its 8x8 block
     - 1
     - ``COMMIT_PART_LUMA``
     - the winning candidate
   * - 8x8 winner, chroma
     - ``COMMIT_CU``
     - ``CU_8``
     - its 8x8 block
     - 1
     - ``COMMIT_PART_CHROMA``
     - its chroma job
   * - Regenerated node
     - ``COMMIT_CU``
     - ``CU_16``, ``CU_32``
     - first 8x8 block of the node
     - 0
     - ``COMMIT_PART_BOTH``
     - the regeneration's chroma job
   * - CTU final
     - ``COMMIT_CTU_FINAL``
     - any
     - any
     - 0
     - ``COMMIT_PART_BOTH``
     - any

The left references of a block inside the CTU are the right column of the 8x8 block to its left. The store
keeps the right columns of the three inner block columns in 24 spare words of the top line RAM, one word for
every 8 rows of a luma or chroma column. It builds each word from the split-path writes of the recon plane:
flip-flops hold the rows written so far, and the word is written with its eighth luma row, or with each
4-row half of a chroma word. The lower half of a chroma word is still stale after its first write, and
nothing reads it before the block below writes it. A left beat inside the CTU is one read of the top line
RAM, like a beat of the above row, and a chroma beat that starts halfway down a word is rotated. Column
words take the top line RAM ahead of reference reads. A commit uses that RAM only while a CTU is final, when
no split-path write is in progress.

The right column of the CTU and the left column (the right column of the CTU before it) stay in flip-flops,
32 luma and 2 x 16 chroma samples each, 1,024 flip-flops in all. They are kept there for these reasons:

* Both columns are in use for most of the CTU. The right column is written from the second quadrant on, and
  the left column is read until the last 32x32 candidate and a 32x32 regeneration have fetched their
  references, just before the CTU is final. In RAM they would need 16 words at once.
* The top line RAM has 8 spare words (the column words of the fourth block column) and the recon plane 4
  (252 of its 256 words are used), so 16 words do not fit without a larger macro.
* With the right column alone in the 8 spare words, the left column would have to be loaded from them by 8
  reads of the top line RAM while the CTU is final. That would save about 360 flip-flops (the right column
  less the staging of one more block column), but it adds column writes that take the top line RAM ahead of
  reference reads, and it was not built.

When a CTU is final, the store saves the top-line sample above the CTU's rightmost column (the next CTU's
above-left sample) before anything else. It then writes the CTU's last row to the top line, copies its last
column to the left column in one cycle, and sends the recon to the packer quadrant by quadrant. A single CTU
fits in the plane, so the next CTU may overwrite a quadrant only once the write-out has read it. Recon writes
are never held back by a full ring.

RAMs
----

Any array above 4,096 bits is a one-port macro without write masks behind the RAM wrapper, apart from the
syntax FIFO, which uses a register file of one read and one write port. The transposes use small macros
behind the same wrapper, and everything smaller is built from flip-flops. The wrapper tiles an array over
as many macros of the named shape as its depth and width need. The peak column states how many accesses per
cycle a buffer has to serve. Each buffer is organized (banked, with prefetch) so that one-port macros reach
that rate.

.. list-table::
   :header-rows: 1
   :widths: 16 7 31 16 22 8

   * - RAM
     - Unit
     - Contents
     - Peak accesses
     - Macros
     - Kbit
   * - Source buffer
     - fetch
     - luma and chroma of two CTUs, one slot of 64 words of 256 bits (4 rows of 8 samples) per CTU
     - 3 read ports of 8 samples per cycle, shared round robin, fetch writes to the other slot
     - 2 x ``fakeram7_64x256``
     - 32
   * - Candidate buffer
     - fetch
     - 48 blocks of 64 bytes, allocated from a free list, striped over three banks
     - 1 write, 2 reads, each in its own bank
     - 3 x ``fakeram7_128x64``
     - 24
   * - Top line samples
     - nbr
     - last recon row of the CTU row above (240 luma and 240 chroma words of 8 samples), right columns of
       the inner 8x8 blocks of the CTU
     - low
     - 2 x ``fakeram_256x64`` (512 x 64)
     - 32
   * - Top line information
     - nbr
     - depth, type, mode or motion vector for every 8 columns, 240 words of 25 bits
     - low
     - 4 x ``fakeram7_64x25``
     - 6.25
   * - Recon plane
     - nbr
     - split-path recon of one CTU, 8x8 recon slots
     - 1 write, 1 read
     - 1 x ``fakeram_256x64``
     - 16
   * - Forward transpose
     - xfm
     - 16-bit intermediates in eight 64x20 banks
     - 8 samples each way
     - 8 x ``fakeram_64x20``
     - 10
   * - Inverse transpose
     - inv
     - 16-bit intermediates in eight 64x20 banks
     - 8 samples each way
     - 8 x ``fakeram_64x20``
     - 10
   * - Syntax FIFO
     - dec
     - CU records, 128 words of 192 bits (16 levels of 12 bits or a header)
     - 1 write, 1 read
     - 3 x ``fakeregfile_128x64``
     - 24
   * - Total
     -
     -
     -
     - 31
     - 154.25

The 31 macros hold 154.25 Kbit (157,952 bits), under the specification's limit of 160 Kbit. The top line
information uses 240 of the 256 words of its four macros.

In each cycle a transpose either writes a row of 8 samples or reads a column of 8. The banks are skewed, with
a sample at (row, column) placed in bank (row + column) mod 8, so a row and a column each hit all eight banks
once. Blocks of 8x8 and smaller skip the macros and use a ping-pong buffer of flip-flops, which runs
back-to-back 8x8 blocks at 16 cycles per block.

Larger blocks use the banks, and the same flip-flop buffers take the rows that would otherwise keep the
datapath waiting for a bank. This is how back-to-back 16x16 and 32x32 blocks reach 64 and 192 cycles in both
units (measured by ``make test-unit_xfm`` and ``make test-unit_inv``).

* In ``gve_xfm`` a 16x16 block takes one half of the banks, so the next block can run its first pass into
  the other half before the columns of the first are read. A 32x32 block keeps its first four rows of
  intermediates in a flip-flop slot and its other rows in both halves. The next 32x32 block runs its first
  four rows while the last rows of the current one are on their way to the banks, and takes the banks at its
  fifth row, once the current block's columns have been read. The column FIFO ahead of the datapath has five
  entries. With four, the bank writes that trail a switch from rows to columns cost one cycle per 16x16
  block.
* In ``gve_inv`` the first pass of a 16x16 or 32x32 block runs phase by phase over all columns, so the rows
  that the second pass needs first are written early. The last eight cycles of the first pass (last phase,
  columns 8 to 15) write one of the two 8x8 flip-flop buffers instead of the banks. The second pass then
  starts on the next cycle without a bank conflict, and reaches those rows only after their writes are
  over.
* The second pass of ``gve_inv`` computes each row from both ends at once (samples n and N - 1 - n), so a
  reorder buffer of 12 beats of 8 residuals puts the row back in raster order for the reconstruction. A
  row's beats are reserved when its first phase is issued, five cycles before the datapath writes them, so
  the buffer covers the datapath's latency as well as the reordering. With 11 beats, back-to-back 32x32
  blocks take 202 cycles each instead of 192 (``make test-unit_inv``).
* The scheduler of ``gve_inv`` marks the first pass of an 8x8 or 4x4 block written one cycle after its last
  write. Marked on time, the second pass of a 4x4 block becomes ready in the cycle in which the next block's
  first pass can start, the second pass wins, and back-to-back 4x4 blocks settle at 5 cycles each instead
  of 4.

Both transform datapaths add the products of an output in the cycle that forms them, as one sum that
synthesis reduces in one carry-save tree with a single carry-propagate adder, and only the sum is
registered. In ``gve_xfm`` the line assembler folds each line into the sums and the differences of
mirrored samples, and then folds the sums once more into a symmetric part (entries 0 to 7) and an
antisymmetric part (entries 8 to 15). The rows of outputs 4j are symmetric and those of outputs 4j + 2
antisymmetric, so an even lane needs only half the terms of an odd one. Each odd lane adds eight products
of the differences and the rounding offset, and each even lane four products of its part of the second
fold, so the eight lanes hold 48 multipliers instead of 64 at the same 8 samples per cycle. The next stage
adds the first half of a 32-point line, shifts and clips, and writes the transpose or the quantizer
directly, so the datapath is two cycles deep. The quantizer adds its rounding offset in the same sum as the
scaled magnitude and keeps only the bits above the smallest shift.

In ``gve_inv`` each of the four outputs adds the eight products of the even inputs and those of the odd
inputs in the same way, and the butterfly, shift and clip follow in the next stage, so this datapath is two
cycles deep as well. The dequantizer multiplies each level by a scale of 40 to 72. The format then shifts
the product left by QP / 6 + 4 and right by log2(N) + 3 with rounding. The dequantizer instead shifts it
left by QP / 6 + 5 - log2(N), which is never negative, and then right by a constant 4 with rounding. The
result is the same, because both forms divide the same product by the same power of two with the same
rounding offset once the common factor 2^(log2(N) - 1) is cancelled, so one barrel shifter per sample
replaces a left and a right one.

The quantizer's level block holds the levels of one 16x16 block or of four smaller blocks, one in each 8x8
quarter. The scan sends them to ``gve_rate`` and ``gve_dec`` as level groups, and ``gve_inv`` reads them
from the same block, a column of 16 levels per cycle, in the first pass of its inverse transform, so
``gve_inv`` has no level store of its own. A block is offered to ``gve_inv`` once the scan has found its
last position, and levels past that position read as zero. A quarter is free again once the scan has sent
its block and ``gve_inv`` has read it, so a smaller block waits for its quarter while a 16x16 block is held.

The second pass of a 16x16 or 32x32 block in ``gve_xfm`` may start writing the level block while the
previous block is still held. It reads the columns from the first one up and computes outputs 8 to 15 of
each column before outputs 0 to 7. Each half column of a group of four columns waits until the scan has
sent every coefficient group in it and ``gve_inv`` has read those columns in the last phase of its first
pass, which also runs from the first column up. The table gives the lowest of these groups in diagonal
order.

.. list-table::
   :header-rows: 1

   * - Columns
     - Rows 8 to 15
     - Rows 0 to 7
   * - 12 to 15
     - 14
     - 9
   * - 8 to 11
     - 11
     - 5
   * - 4 to 7
     - 7
     - 2
   * - 0 to 3
     - 3
     - 0

The main flip-flop storage is the four context banks (93 contexts of 17 bits each, about 6.3 Kbit in all), the
level slots (about 5.9 Kbit, five slots of the 96 levels of an 8x8 CU's luma and chroma, with the fields
shared by the groups of a block kept once per block), the quantizer's level block (3 Kbit, shared by
``gve_xfm`` and ``gve_inv``), the job queue and the reference lines of the two intra prediction cores (129
samples each, about 1 Kbit per core).

In ``gve_xfm`` and ``gve_inv`` the flip-flops outside that list and outside the 8x8 ping-pong buffers are
the registers in the table below. Each is kept for the reason given, and the bits are those of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Register
     - Bits
     - Reason
   * - Column FIFO of ``gve_xfm_tpose``, 5 beats of 8 coefficients and their line fields
     - 800
     - With four entries, the bank writes that trail a switch from rows to columns cost one cycle per
       16x16 block.
   * - Held beats of the row and column line assemblers, 3 beats each
     - 216 and 384
     - A 32-point line arrives in four beats while the datapath spends four cycles on the line before it,
       so the first three beats of the next line wait here.
   * - Folded line of the row and column line assemblers
     - 365 and 589
     - The datapath reads the folded line in every phase of the line, while the next line is assembled.
       The second fold adds one bit to each of the 16 entries of the even half.
   * - Registers of ``gve_xfm_scan`` other than the level block
     - about 510
     - The level group leaves the unit for ``gve_rate`` and ``gve_dec`` from a register, which holds it
       while either stalls. The flags and last positions of the 16 groups are registered once per block,
       so the trimmed last position is found in a cycle of its own.
   * - Stage registers of ``gve_xfm_mac`` and ``gve_xfm_quant``
     - about 1,060
     - The sums of the lanes, the first half of each 32-point line, the clipped results and the two stages
       of the quantizer, with their line fields.
   * - Operand fetch of ``gve_inv_front``
     - 1,022
     - A row of a large block comes from the banks in two halves on consecutive cycles, so the first half
       waits a cycle (128 bits) and the fetch is three stages deep. A level column passes the same three
       stages (levels 256, dequantizer products 304, operand vector 256, operation records 78), so both
       passes leave the fetch with the same latency.
   * - Stage registers of ``gve_inv_dp``
     - 404
     - The even and odd sums of the four outputs (224), the clipped outputs (128) and two operation
       records.
   * - Reorder buffer of ``gve_inv_rob``
     - 888
     - 12 beats of 8 residuals and their fill flags, the fewest that keep 192 cycles per 32x32 block.

Candidate stream
----------------

Inter frames send one packet per CTU on the stream, in the layout given in the interface specification,
section Candidate stream. The order of the records inside a packet is what the hardware relies on: each
quadrant sends its 16x16 record and then its four 8x8 records, and the 32x32 record ends the packet. Blocks
of 64 bytes are taken from the candidate buffer's free list as data arrives and are returned as soon as
nothing can read them any more:

* a candidate that loses, at the decision of its CU
* an 8x8 winner, once its chroma job has read it
* a 16x16 or 32x32 inter winner, at the decision of its node, or after the regeneration if it wins there
* every candidate of the CUs that an early stop leaves undecided, after the stop

Blocks freed in quadrant 3 make room for the 32x32 record before the CTU is decided. The chroma of the 32x32
record is treated differently. ``gve_fetch`` stops the stream (``o_cand_tready`` low) at the first 32x32
chroma beat and waits for ``gve_dec`` to name the 32x32 luma winner. It then keeps the chroma of that
candidate and throws away the chroma of the others. The buffer never needs more than 3 KB this way, and
``gve_dec`` can name the winner from data that has already been accepted.

At the first beat of a packet, the parser looks up the job tag in the queue:

* The tag names an inter job in flight. The packet is checked and accepted.
* The tag names an allocated entry whose job has not started to fetch. The parser keeps ``o_cand_tready``
  low at this beat until that fetch starts, so packets of a queued job are never lost.
* The tag names no allocated entry, or an intra job. The parser throws the whole packet away.

Following a flush, a reset or a malformed packet, the parser ignores every beat until it sees one with
``i_cand_tuser`` set. A packet starts only when one of the buffer's two CTU tables is free, and a table is
freed when ``gve_dec`` releases the CTU's source slot. Any block of the CTU still held at that point is
returned, including a block that the writer takes in the same cycle, and a 32x32 chroma hold of the CTU
ends with its chroma dropped.

A decision that does not wait for the entries of a CTU can release the CTU before its packet has started.
Such a packet must not take a table, because no release would ever free it. The parser therefore counts
the CTUs of P jobs that are released while no table holds them. Releases and packets both follow fetch
order, so while the count is not zero the packet at the head belongs to a released CTU. That packet is
checked like any other, but it takes no table, stores no beat, offers no entry and is not held at its
32x32 chroma. If a P job ends while the parser still expects packets from it, the job leaves the head
and its released CTUs leave the count.

Candidate ports of decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gve_dec`` learns the candidates of each CU, frees their blocks and names the 32x32 luma winner through
three ports of ``gve_fetch``. Their types are in ``gve_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Ports
     - Type
     - Use
   * - ``o_cu_cand_valid``, ``o_cu_cand``, ``i_cu_cand_ready``
     - ``cu_cand_t``
     - One entry per record of a packet, in the order of the records: job index, CTU address, CU size,
       first 8x8 block of the CU in z-order (``zidx``), ``COUNT``, the motion vector of each candidate
       below ``COUNT`` (zero above it), and ``ctu_last`` on the packet's last record
   * - ``i_cand_free_valid``, ``i_cand_free``, ``o_cand_free_ready``
     - ``cand_free_t``
     - Frees the luma and chroma blocks of the candidates set in ``cands`` of one CU
   * - ``i_cand_winner_valid``, ``i_cand_winner``
     - ``cand_winner_t``
     - Names the luma winner of a CTU's 32x32 CU, with ``inter`` low for an intra winner. A one-cycle
       pulse, taken in every cycle.

An entry is offered once the record's last luma beat has been accepted, or with its header when
``COUNT`` is 0, so every inter job that ``gve_dec`` pushes for it finds its luma in the buffer or a few
cycles from it. The entry queue holds two entries, and the stream is held while it is full. ``gve_dec``
should therefore take each entry as it comes and keep the entries of the CTU (21 at most) until it has
decided their CUs. CUs that lie partly outside the picture have no record and no entry.

``gve_dec`` takes an entry whose job and CTU address are those of the CTU in decision, and leaves an entry of
the next CTU in the queue until that CTU starts. It keeps the count and both motion vectors of each entry
in a table of 21 places found by size and ``zidx``, where a count of 3 marks an entry that has not arrived.
In a P slice a CU is decided only once its entry is in, so every entry of a CTU is taken before the CTU
ends.

The table holds all 21 entries (672 flip-flops of motion vectors, 42 of counts) for the whole CTU, although
a decision reads at most four of them: the 8x8 CU in decision, the next 8x8 CU whose inter candidates go
ahead, the quadrant's 16x16 CU and the 32x32 CU. It is kept at full size because a smaller table would
have to refuse entries that arrive ahead of their CUs. The entry queue of ``gve_fetch`` holds two entries,
so a refused entry soon stops the candidate stream, and with it the luma of the following records on
their way into the candidate buffer. A window of five places (two 8x8 CUs, the 16x16 CUs of this and the
next quadrant, and the 32x32 CU) would save about 500 flip-flops. Its effect on the cycles per
CTU of inter frames (``make test-top_cycles_inter``) has not been measured, so it has not been adopted.

``gve_dec`` sends the frees as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Blocks
     - Free request
   * - Losing inter candidates of a CU
     - At the CU's decision
   * - 8x8 inter winner
     - After its chroma job has been pushed
   * - 16x16 or 32x32 inter winner
     - At the node's decision if the split wins, or after its regeneration's chroma job has been pushed
   * - Candidates of every CU of a stopped quadrant from the CU in decision on
     - After the stop, with both bits of ``cands`` set, one CU at a time

``gve_dec`` holds one free of each of the first three rows until the port takes it, and takes them one at a
time in the order of the rows. The event that raises a free of a row waits while that row's free is still
held, so a free may leave a few cycles after its event, which never lets a job read a freed block. The
32x32 luma winner is named in the cycle after the last 32x32 luma result is taken, which is at least one
cycle before its chroma job can be pushed. The cancel of a stopped quadrant holds a mask of its CUs and
sends their frees after the frees of the other rows, and the next quadrant starts only once it is empty.

A free takes effect once both candidate read ports have finished every job that was pushed before it or in
the same cycle, so a free may follow the job that reads the blocks for the last time at once. A free of a
candidate whose luma or chroma has not arrived yet drops that data as it comes, which is how the records
of skipped CUs are dropped. A free that meets a luma or chroma section while it is being written keeps the
blocks written so far, drops the rest of the section and returns the blocks once the section's last beat
has passed. A free of blocks that are already free, or of a candidate at or above ``COUNT``, changes
nothing.

The read ports that feed ``gve_xfm`` and ``gve_inv`` find a candidate from the job's CTU, size, ``zidx``,
``cand`` and ``chroma`` fields. A luma job reads N x N / 8 beats, and a chroma job reads the Cb beats and
then the Cr beats, with ``last`` on the final beat of each. A job waits until its section has been
written, and an intra job passes without a read. ``gve_dec`` must therefore never push an inter job for a
candidate it has freed, or a 32x32 chroma job for a candidate it has not named.

Flow control
------------

Units talk to each other through valid/ready handshakes and drive their outputs from registers.
``o_cand_tready`` is the parser's ready register gated by the stop of ``gve_regs``, because the interface
specification requires it to be low from the first cycle of an abort. The stop is a register too, so the
gate is the only logic on that path. A stall at
the ring travels back towards the source one stage at a time: the packer stops, then the coder and the
binarizer, then the syntax FIFO fills and decision stops. Fetch stops once both source slots are occupied
and the candidate buffer is full, and the stream is then held. No data is lost along the way. To keep one
stalled consumer from stopping another, no unit keeps a shared resource while it waits. That is why the
three prediction cores are kept apart and each read port of a buffer prefetches on its own.

On AXI4, every read uses ID 0 and the data returns in order. Bitstream writes use ID 0, and recon writes ID 1.
The packer sends an AW only after the full data of that burst is in its buffer, so a stall can never leave a
burst with only part of its data written.

Errors, abort and reset
-----------------------

The completion FIFO receives exactly one record for each job that was accepted into the queue. A push is
refused when the queue is full or the job's parameters are invalid. The refusal sets a sticky status bit and
raises the error interrupt. Lack of space in the ring only stalls the block and is never reported as an
error.

An AXI error response and a malformed stream packet both start the abort sequence, which ends all jobs in
flight. ``gve_fetch`` reports a read error response and a malformed packet from a register in the cycle
after the edge that accepts the failing beat, and ``gve_pack`` reports a write error response in the
cycle after its B handshake, so every error starts the abort one edge after the failing transfer.
``gve_fetch`` drops a read error report that falls in a flush cycle. The abort sequence never puts one
there, because the drain ends no earlier than the cycle after the last read beat. The
parser takes no stream beat after a malformed one. The status written for the job that ran into the error
names the error. Every other job in flight
is reported as aborted, and every job still in the queue as discarded. The codes are listed in the interface
specification, section Status codes. An abort requested by the host runs the same sequence:

#. Stop new AXI requests and stop accepting stream beats.
#. Wait until every outstanding read beat and write response has arrived.
#. Pulse the flush that sends every unit back to idle.
#. Write the completion records.

No AXI state survives a reset of the block, and a reset may cut a read or write burst short. When you
integrate the block, reset the instance's port on the interconnect together with it. That port must
complete or discard the instance's outstanding transactions before it accepts new ones. While the block is
in reset, none of its ports accepts a transfer (interface specification, section Reset).

Job and register unit
---------------------

``gve_regs`` holds the registers of the interface specification, the eight queue entries and the
completion FIFO, and runs the abort sequence. The other units see it through the ports below. Every output
of the unit comes from a register, so no output depends on an input in the same cycle. In this section an
edge is a rising edge of ``i_clk`` that samples ``i_rst_n`` high, and a cycle's edge is the edge that ends
it. An event "at" an edge takes effect in the cycle that follows it.

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - Ports
     - Peer
     - Use
   * - ``o_job_table``, ``o_job_valid``
     - all units
     - The queue entries, read through a CTU's job index
   * - ``o_start_valid``, ``o_start_job``, ``i_start_ready``
     - ``gve_fetch``
     - Offers the oldest queued job
   * - ``i_done_valid``, ``i_done_job``, ``i_done_status``, ``i_done_length``, ``i_done_offset``
     - ``gve_pack``
     - Completion report of one job, a one-cycle pulse without a ready
   * - ``i_err_read_*``, ``i_err_stream_*``, ``i_err_write_*``
     - ``gve_fetch``, ``gve_pack``
     - Error reports, one-cycle pulses without a ready
   * - ``o_stop``
     - ``gve_fetch``, ``gve_pack``
     - High while an abort is in progress
   * - ``i_fetch_idle``, ``i_pack_idle``
     - ``gve_fetch``, ``gve_pack``
     - High while the unit has no AXI transaction or stream transfer outstanding or presented
   * - ``o_flush``
     - all units
     - A one-cycle pulse that returns every unit to idle
   * - ``o_ring_base``, ``o_ring_size``, ``o_ring_rdptr``, ``o_ring_restart``, ``i_ring_wrptr``
     - ``gve_pack``
     - Ring registers, and the restart of the packer's write position

Entries and starts
~~~~~~~~~~~~~~~~~~

An accepted push writes its entry at the access edge of the write to ``JOB_PUSH``. From the next cycle the
entry's bit of ``o_job_valid`` is high and its contents stay unchanged until the edge that writes the job's
completion record, after which the bit is low.

``o_start_valid`` is high in exactly those cycles in which ``CTRL.ENABLE`` is 1, ``o_stop`` is low and at
least one allocated job has not started. ``o_start_job`` then names the entry of the oldest such job. The job
starts at an edge where ``o_start_valid`` and ``i_start_ready`` are both high, and it is in flight from the
next cycle, when ``o_start_job`` names the next queued job. ``i_start_ready`` may depend on
``o_start_valid``. The offer is withdrawn without a start when ``CTRL.ENABLE`` is cleared or an abort starts.
A job pushed at an edge can therefore start at the next edge.

Completion reports and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gve_pack`` reports each job once, after the job has started, and in push order. The report names the
job's entry and carries its status, its slice length and the ring offset of its first byte. The unit takes
a report at an edge where ``i_done_valid`` is high, ``o_stop`` is low and no abort starts. A report at
another edge is dropped, and the abort sequence then writes the job's record.

Records are written to the completion FIFO in push order, at most one per edge, always for the oldest
allocated job. While no abort is in progress, that job's record is written at the edge of the first cycle
after its report was taken in which the FIFO holds fewer than 8 records. A pop at an edge makes room only
from the next cycle. The record holds the reported status unchanged, and it holds
the length and offset only when the status is ``OK`` (both are zero otherwise). The edge that writes a
record frees the job's entry and sets ``INT_STATUS.DONE``, and the record is visible in ``CPL_INFO`` from the
next cycle. Reports taken at consecutive edges therefore give records at consecutive edges, each one edge
after its report.

Abort sequence
~~~~~~~~~~~~~~

Cycles are counted from the cycle whose edge starts the abort, which is cycle 0. An abort starts at the
access edge of a write of 1 to ``CTRL.ABORT``, or at an edge where an error input is valid, in either case
only while ``o_stop`` is low. A start at that edge still happens, a push at that edge is still checked as
usual, and a record that is due at that edge is still written.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cycle
     - Behavior
   * - 1 onwards
     - ``o_stop`` and ``STATUS.ABORTING`` are high, ``o_start_valid`` is low, pushes are refused,
       completion reports are dropped and no record is written until the flush
   * - first cycle d >= 1 in which ``i_fetch_idle`` and ``i_pack_idle`` are both high
     - The drain ends at its edge. The idle inputs of cycle 0 are not used.
   * - d + 1
     - ``o_flush`` is high for this one cycle, and every unit is idle after its edge. If no entry is
       allocated, this is the last cycle with ``o_stop`` high.
   * - d + 2 onwards
     - The edge of each cycle in which the FIFO holds fewer than 8 records writes one record, oldest job
       first. The cycle whose edge writes the last record is the last cycle with ``o_stop`` high.

The record of the job named by the error that started the abort carries that error's code. Every other job
whose completion report was taken before cycle 0's edge keeps the reported status, length and offset. The
remaining jobs that started at or before cycle 0's edge are ``ABORTED``, and those that never started are
``DISCARDED``. When several errors arrive at the edge that starts the abort, the chosen one is the write
error, then the read error, then the malformed packet. An error during an abort only
sets its sticky bit and ``INT_STATUS.ERROR``, and an abort request during an abort is ignored.

An AXI error report names a job in flight whose completion report has not been taken. A malformed packet
can also name a completed job whose record waits for room in the FIFO, and that job then receives
``MALFORMED`` with length and offset zero.
``gve_fetch`` and ``gve_pack`` hold their idle outputs low while a transaction of theirs is outstanding or
presented. A transaction that either unit loads at cycle 0's edge is first presented in cycle 1, and no
transaction is first presented after cycle 1. ``gve_pack`` starts no burst in the flush cycle either, whatever
``o_stop`` is then.

Ring registers and reset
~~~~~~~~~~~~~~~~~~~~~~~~

``o_ring_base``, ``o_ring_size`` and ``o_ring_rdptr`` always show the values that ``RING_BASE``,
``RING_SIZE`` and ``RING_RPTR`` hold in the same cycle. A write of ``RING_BASE`` or ``RING_SIZE`` that is not
refused raises ``o_ring_restart`` for the one cycle after its access edge, and ``gve_pack`` sets its write
position and ``RING_WPTR`` to zero at the edge that ends that cycle. Because APB access edges are at least
three cycles apart, no read can see the old ``RING_WPTR`` after such a write.

In every reset cycle ``o_apb_pready``, ``o_start_valid``, ``o_stop``, ``o_flush``, ``o_ring_restart`` and
both interrupt outputs are low, and the completion reports and error inputs change nothing.

Cycle budget
------------

Averaged over a slice at QP 22 to 37 with no memory stalls, the decision of a CTU must take no more than
5,200 cycles. The table lists the work of one CTU in the worst case, of an inter frame unless the row says
otherwise. Transform figures include both passes at 8 samples per cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Resource
     - Work per CTU
     - Cycles
   * - Forward transform, luma candidates
     - 80 of 8x8, 16 of 16x16, 4 of 32x32
     - 3,072
   * - Forward transform, chroma of winners
     - 21 CUs
     - 384
   * - Forward transform, regenerations
     - up to four 16x16 and one 32x32
     - 704
   * - Inverse transform
     - same jobs as forward
     - 4,160
   * - Pre-selection core
     - 15, 12 and 12 modes per CU, 480 SATD blocks (section Intra pre-selection)
     - 3,840
   * - Forward core, reconstruction core
     - intra candidates, chroma, regenerations
     - 1,472 each
   * - Luma replay lane
     - context bins of all luma records written, two per cycle
     - 2,000 dense, much less at QP 22 to 37
   * - Chroma replay lane
     - context bins of all chroma records written
     - 2,700 dense
   * - Coder
     - bin beats of the committed CTU, each a context bin, up to four bypass bins or a terminate bin
     - 1 per beat

On most content no single resource exceeds the budget. The coder is the exception on content whose every
sample is 0 or 255. At QP 22 such a picture of 256x160 takes 5,911 bin beats per CTU (``make
test-top_coder_rate TB_PLUSARGS="+coder_clip=binary +coder_width=256 +coder_height=160"``, commit
a8dc06b), so at one beat per cycle the coder alone exceeds 5,200 cycles.

The CTU period is otherwise set by the chain of dependent steps. Within a quadrant the four 8x8 CUs run
one after the other, and each adds 48 cycles of intra candidates, less than 80 cycles from first prediction sample to cost, and whatever remains of its luma replay after the 40 or so
cycles until the next CU's first candidate arrives at ``gve_rate``. A quadrant then adds its decision and,
if 16x16 wins, a regeneration followed by its luma replay. At the end of the CTU, the 32x32 decision and a
possible regeneration come on top. An 8x8 CU with inter candidates adds them to its chain, and cost-only
16x16 and 32x32 jobs fill the gaps. With the dense residuals of low QP the chain is longer than the period, so the target is stated for
QP 22 to 37 only.

The luma part of a record is written and replayed at the luma decision, not after the chroma cost, and in a
P slice the next CU's inter candidates are costed as soon as that replay is done, so neither the chroma job
nor the inter candidates of the next CU add to the chain. The luma replay lane applies two context bins per
cycle. With both, I slices stay within the period on most content at QP 22 to 37, but not on binary noise
or smooth waves at QP 22 (section Split-path schedule). In P slices the wait of the next CU's
intra candidates for a free luma half and for room in the pipe behind the candidates issued ahead stays on
the chain. The verification plan, section Cycle profile, gives the measured split. A fifth level and recon
slot pair and the deferred quadrant mark take the slot wait and the mark wait off the 8x8 chain (about 130
cycles per CTU), but the 16x16 costs of a quadrant and the last 32x32 candidate of a P slice then remain on
it.

Issuing a quadrant's 16x16 candidates right after its first CU halves the quadrant's wait for its 16x16
costs, but in P slices the 16x16 jobs then delay the second CU's candidates in the pipe. The early stop
(section Early stop) then takes about 300 to 650 cycles per CTU off P slices. Issuing the last 32x32
candidate of a P slice from the last quadrant's decision wait takes another 46 to 130 cycles per CTU off P
slices. The target is judged at 256x160, where every CTU is of full height. There P slices take 5,100 to
5,440 cycles per CTU (``make test-top_cycles_inter``, commit 6eaaf2c), above 5,200 in every slice but
testsrc2 at QP 37, and I slices 3,872 to 5,834 (``make test-top_cycles_qp_sweep``, commit 9046912), above
5,200 on binary noise (every sample 0 or 255, 5,834) and smooth waves (5,246), both at QP 22. At 256x144
they take 4,485 to 4,784 and 3,358 to 5,244.

What remains in P slices is mostly the in-order pipe. The job FIFOs of ``gve_rate`` and ``gve_inv`` hold
four jobs each, and the inter candidates issued ahead fill them while they wait for the decision's luma
replay, so a decided CU's chroma job, and behind it the next CU's first candidate, waits about 67 to 87
cycles after each decision. The CTU of a P slice still waits about 720 to 990 cycles per CTU for its 32x32
costs. In I slices, binary noise at QP 22 never stops early and keeps the luma replay lane busy 3,341
cycles per CTU, so the 8x8 CU chain averages 303 cycles per CU. Smooth waves at QP 22 regenerate 3.73
quadrants per CTU, and their 8x8 issue waits 1,132 cycles per CTU for room in the pipe. On the noise clip
every quadrant regenerates its 16x16 winner without an early stop, and the quadrants wait 687 cycles per
CTU for their decisions, by reasoning mostly the first one behind the 32x32 luma jobs (verification plan,
section Cycle profile of the I-slice rule).
