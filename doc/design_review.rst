Design review
=============

The plan of this block was reviewed before design work began, by reviewers who had not written it. They worked
concrete cases through it step by step, recomputed its budgets, and reported only faults they could
demonstrate with a failing case. The plan was then fixed, and the microarchitecture document describes the
fixed design. The tables below keep the result. The test names are those of the verification plan. The last
column gives the state of each case on the sources of commit 9bdb85e, whose RTL and tests are those of commit
d3d35db, unless the row or its section names another run: the unit that holds the fix and the tests that check
it, or the README known issue that keeps the case open. A test said to pass is registered in ``make test`` and
not listed in ``dv/known_issues.txt``, so it passed in the CI run of commit 9bdb85e.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - Inter issue order
     - CU 0 of quadrant 1 is waiting for quadrant 0's regenerated recon, so the scheduler issues the inter
       candidates of CU 0 and CU 1. The CU 1 candidate is held in ``gve_rate`` for CU 0's luma replay, and
       CU 0's intra candidates are stuck behind it in the in-order pipe. Decision never resumes.
     - high
     - Split-path luma enters the pipe in coding order. A quadrant or CTU boundary is crossed only after the
       node has been decided and its regeneration jobs issued.
     - Fixed in the sequencer of ``gve_dec`` (``gve_dec_seq``), which asserts that no inter candidate is issued
       ahead past its quadrant. ``top_inter_latency_sweep`` passes in ``make test`` (CI of commit 9bdb85e). Its
       20 rounds of stream and memory timing run under the cycle watchdog and give the model's bytes
   * - Predictor of an early inter candidate
     - CU 2 is still in the pipe when the inter candidates of CU 3 arrive and are costed. Their MVD cost
       then rests on a predictor that depends on the outcome of CU 2, which is not known yet. Whether CU 3 picks
       inter, and so the bitstream, depends on when the stream delivered the candidates.
     - high
     - Each CU decision hands the following CU's neighbor-dependent fields from ``gve_dec`` to ``gve_rate``,
       which applies them to the candidates it is holding.
     - Fixed in ``gve_dec`` and ``gve_rate`` (the predictor hand-over ``i_mvp_valid`` and ``i_mvp`` of
       ``gve_rate``, with an assertion against a hand-over while a late job is costed).
       ``top_inter_stream_timing`` and ``unit_rate`` pass in ``make test`` (CI of commit 9bdb85e). The fast and
       the throttled stream give the same slice, equal to the model's
   * - Look-ahead across a quadrant
     - The inter candidates that open quadrant 1 go into the pipe while quadrant 0's last CU is running. They
       are costed against the working bank, and a 16x16 regeneration of quadrant 0 restores that bank
       afterwards, so their costs are wrong. Keeping them in ``gve_rate`` until quadrant 0 is decided does not
       help, because quadrant 0's chroma jobs are then stuck behind them.
     - high
     - The pipe never looks ahead across a quadrant or CTU boundary. Cost-only 16x16 and 32x32 jobs are the
       only filler while a boundary is pending.
     - Fixed in ``gve_dec_seq``, whose assertion fails on an inter candidate issued ahead past the quadrant.
       ``top_inter_regen_quadrant`` passes in ``make test`` (CI of commit 9bdb85e)
   * - Job parameters across jobs
     - Job A (intra, QP 22) covers CTUs up to 59, job B (inter, QP 37) starts at 60, and job C follows. With
       CTU 59 in the coder, CTU 60 in decision and C in fetch, the packer takes the QP of B's header from C.
       If an abort comes during CTU 59, B gets no completion record.
     - high
     - A job index travels with every CTU, and its queue entry is released only at completion. Each
       accepted push yields a single completion record, and errors and aborts terminate all jobs in
       flight.
     - Fixed in ``gve_regs`` (``gve_regs_queue``) and in the job index that every CTU carries. The
       ``regs:queue`` proof gives one record per accepted push, in push order. ``top_intra_dc8``,
       ``top_full_decision``, ``top_inter_decision``, ``top_abort_mid_frame``, ``top_axi_error_read`` and
       ``top_axi_error_write`` pass in ``make test`` (CI of commit 9bdb85e)
   * - Recon plane overwritten
     - A full ring or slow AXI writes hold up the recon write-out of CTU n. Meanwhile CTU n+1 is decided and
       its first quadrant lands in the single recon plane over data that was not yet written out. Memory
       then holds a wrong reference frame, and nothing reports it.
     - high
     - The recon leaves the plane one quadrant at a time, and the following CTU may reuse a quadrant once it
       has been read out. Ring space never gates a recon write.
     - Fixed in ``gve_nbr``, which asserts that no recon is written into a quadrant not yet written out, and in
       ``gve_pack``, whose recon writes on ID 1 never wait for ring space. ``top_ring_full``,
       ``top_two_instances``, ``top_ring_full_inter`` and ``top_two_instances_inter`` pass in ``make test`` (CI
       of commit 9bdb85e)
   * - Parser restart mid-packet
     - An abort during the 32x32 chroma hold, a reset or a malformed packet stops the parser mid-packet. It
       restarts expecting a first beat, reads a chroma beat as job tag and CTU address, and may match the
       next job.
     - medium
     - The first beat of a packet carries ``i_cand_tuser``. A parser coming out of a flush, a reset or a bad
       packet skips beats up to the next marked one and checks its tag before accepting the packet.
     - Fixed in the candidate parser of ``gve_fetch`` (``gve_fetch_cand_parse``). ``top_abort_during_hold``,
       ``top_reset_mid_packet``, ``top_malformed_packet`` and ``unit_fetch`` pass in ``make test`` (CI of
       commit 9bdb85e). ``top_malformed_packet`` sends a packet of each of the seven causes and a packet after
       the job's last, and checks the cause that the model's parser finds
   * - Chroma lost in a snapshot
     - The quadrant bank for quadrant 1 is copied while the chroma replay of quadrant 0's last CU is still
       pending. When a 16x16 regeneration in quadrant 1 later restores the working bank from that copy, those
       chroma updates disappear, and every chroma cost to the end of the slice is off.
     - medium
     - Banks are split into luma and chroma halves. A half is copied only after its own last replay, and a
       job is held until the half it needs is ready.
     - Fixed in ``gve_rate_banks``, which asserts that a replay updates only its own lane's half.
       ``top_bank_snapshot_check`` and ``unit_rate`` pass in ``make test`` (CI of commit 9bdb85e).
       ``top_bank_snapshot_check`` runs intra slices only, and ``unit_rate`` compares every rate of its random
       CTUs, with 16x16 and 32x32 regenerations, against the model. In I and P slices under random memory
       and stream timing, ``top_regen_cost_check`` checks that every regenerated 16x16 and 32x32 winner
       costs exactly what its cost-only run cost, which a snapshot overwritten before the regeneration is
       costed breaks. ``make test-top_regen_cost_check`` (seed 5, commit 1e9257b) passes with 358
       regenerations checked
   * - Pre-selection references replaced
     - On noisy intra content at QP 22, pre-selection of CTU n+1 is still running when CTU n is decided. CTU
       n+2 is then fetched into CTU n's source slot, and CTU n's recon goes into the top line, so the left
       column and above-left sample under pre-selection change beneath it.
     - medium
     - Pre-selection latched both when it started a CTU. That fix was itself too late and was replaced by
       the pre-selection case of the second reading.
     - Fixed in ``gve_intra_presel`` by the change of the second reading (microarchitecture document, section
       Intra pre-selection). ``top_slow_fetch_preselect`` passes in ``make test`` (CI of commit 9bdb85e)
   * - Candidate buffer freed in order
     - If candidates are kept in a ring that frees from its tail only, the 32x32 luma (2 KB) finds no room
       until quadrant 3 has been decided. Each CTU then ends with about 890 cycles of almost serial work.
     - medium
     - The candidate buffer is managed as 48 blocks of 64 bytes through a free list, and a candidate's
       blocks return to the list as soon as nothing can read them.
     - Fixed in ``gve_fetch_cand_buf``, with 48 blocks of 8 beats. ``unit_fetch`` passes in ``make test`` (CI
       of commit 9bdb85e), and it checks the frees and that every block is free after each CTU. ``make formal``
       on commit 648e6fb checked ``cand:buf_blocks`` to depth 24 with no failure. ``top_cycles_inter`` is
       bit-exact with two candidates on every CU, but no stall counter of the candidate buffer is built, so the
       tail of each CTU is not measured on its own. ``top_cycles_inter`` misses the cycle target of P frames
       at 256x160 and is a listed known issue, in which the CTU waits several hundred cycles for its last
       32x32 inter candidate
   * - Replay load
     - Dense residuals make a CTU replay as many as 6,771 context bins. A single lane at one bin per cycle,
       doing luma and then chroma, lengthens each 8x8 step until the worst chain is about 5,580 cycles, above
       the budget.
     - high
     - Separate luma and chroma replay lanes that skip bypass bins. The chain is in the cycle budget, with a
       two-bin luma lane and early stop as remedies.
     - Fixed in ``gve_rate``: separate luma and chroma lanes (``gve_rate_lane``), the luma lane at two bins per
       cycle, and the early stop (``gve_dec_stop``). ``top_cycles_qp_sweep`` meets 5,200 cycles per CTU at
       256x160 on 26 of its 28 clip and QP pairs and misses it on binary noise (5,834) and waves (5,246),
       both at QP 22 (commit 9046912), a listed known issue. Its ``+cycle_profile``
       option counts replay lane busy cycles and gate waits
   * - Transpose in one macro
     - Built as one 128x64 single-port macro, a transpose would need two accesses each cycle for the row it
       writes and eight for the column it reads, while the macro gives one.
     - high
     - Each transpose uses eight skewed single-port 64x20 banks, and blocks up to 8x8 go through a
       ping-pong buffer of flip-flops. This brings the SRAM total to 154.25 Kbit.
     - Fixed in ``gve_xfm_tpose``, with eight single-port banks of 64x20 and two flip-flop slots for blocks up
       to 8x8. ``unit_xfm`` and ``unit_inv`` time back-to-back 8x8 blocks at 16 cycles each and pass in
       ``make test`` (CI of commit 9bdb85e). ``make synth SYN_TOP=gve_top``, which fails above 160 Kbit, gave
       154.25 Kbit in 31 macros on commit 83e24f3
   * - Pre-selection load
     - If a parent tries all modes its children kept, a 16x16 CU has up to 14 modes and a 32x32 CU up to 10.
       Together with the idle cycles of the 8x8 refinement rounds, pre-selection takes about 4,990 cycles
       per CTU.
     - low
     - A parent tries planar, DC and its children's two best modes only (10 at most), and the core
       alternates between two CUs.
     - Fixed in ``gve_intra_presel`` (microarchitecture document, section Intra pre-selection). Modes 10 and
       26 were added later (last table), so a 16x16 list holds up to 12 modes and a CTU up to 480 SATD blocks.
       ``unit_presel`` passes in ``make test`` (CI of commit 9bdb85e) and fails when a CTU without stalls
       exceeds the budget of that section, but its content reaches at most 435 blocks. A CTU near 480 blocks
       would exceed the budget by up to about 270 cycles, a known issue found by reasoning. A pre-selection
       counter beside the decision's in ``top_cycles_qp_sweep`` is not built
   * - Buffer read ports
     - Two readers take 8 samples per cycle each from the source buffer, and the candidate buffer has a
       writer and two readers. Neither rate fits a single-port macro that moves one 8-byte word per cycle.
     - medium
     - The RAM table states each buffer's peak accesses per cycle, and each buffer is organized to reach
       them.
     - Fixed in ``gve_fetch``. The candidate buffer is striped over three banks, whose assertions keep the
       writer and each read port in its bank. The source buffer has one macro per CTU slot, fetch writes only
       the slot that no reader uses, and its three read ports (transform, inverse and pre-selection) share
       the other slot round robin, each taking a word of 4 rows of 8 samples and prefetching on its own. ``top_cycles_inter`` is bit-exact with two candidates on every CU. Stall counters per buffer port
       are not built, so the peak rates are not measured

Second reading
--------------

A later reading of the fixed plan found five more cases. The microarchitecture document contains their
fixes.

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - Packet of a queued job
     - An intra job runs while an inter job waits in the queue, and the motion-estimation engine sends the
       inter job's first packet early. Its tag belongs to no job in flight, so the parser discards it, and
       the inter job later waits for that CTU's candidates forever.
     - high
     - A first beat whose tag belongs to an allocated entry whose fetch has not started is held with
       ``o_cand_tready`` low. Only packets whose tag matches no allocated entry are discarded.
     - Fixed in ``gve_fetch_cand_parse``. ``top_queued_packet_held`` and ``unit_fetch`` pass in ``make test``
       (CI of commit 9bdb85e). The first beat is held while the job is queued
   * - Reset during AXI traffic
     - A reset arrives during a source read. Beats of the old burst return after reset and are taken as the
       next job's source. A reset during a write burst leaves the burst without its last beats, and the
       interconnect waits for them.
     - high
     - The instance's interconnect port is reset with the block, and it completes or discards the
       instance's outstanding transactions before it accepts new ones. The block keeps no AXI state across
       its reset.
     - Fixed as a rule of the interconnect port (interface specification, section Reset). The block keeps no
       AXI state across its reset, and the ``fetch:axi_rready`` and ``pack:axi_bready`` proofs show RREADY and
       BREADY high outside reset cycles. ``top_reset_mid_traffic``, ``top_reset_mid_read`` and
       ``top_reset_mid_write`` pass in ``make test`` (CI of commit 9bdb85e). Each checks an access in the first
       cycle after the reset and a new job against the model
   * - Pre-selection references under slow fetch
     - With slow reads, CTU n becomes final before CTU n+1 has been fetched. Its bottom row has already
       replaced the top-line sample above its right column, and the fetch of CTU n+2 can reuse its source
       slot, so pre-selection of CTU n+1 latches a wrong left column and corner. The chosen modes then
       depend on memory latency.
     - medium
     - When pre-selection of CTU n ends, it saves CTU n's right source column and the top-line sample above
       it, and pre-selection of CTU n+1 reads only those.
     - Fixed in ``gve_intra_presel``, which copies the right source column and the top-line sample above it
       (microarchitecture document, section Intra pre-selection). ``top_slow_fetch_preselect`` and
       ``top_presel_slow_two`` pass in ``make test`` (CI of commit 9bdb85e)
   * - Bank reset at a slice start
     - The previous slice's last chroma replay is still running when the new slice resets the banks. The
       replay then writes the old slice's chroma updates over the reset chroma half, and the new slice's
       chroma is costed against wrong contexts.
     - medium
     - Each half is reset only after the previous slice's last replay into it has finished or been
       cancelled, and the new slice's jobs that read it wait for the reset.
     - Fixed in ``gve_rate``. ``top_slice_start_reset`` passes in ``make test`` (CI of commit 9bdb85e), and it
       fails if no replay is seen after the next slice's start
   * - Early stop without a cancel
     - An abandoned split path leaves its jobs held in ``gve_rate`` for replays that never come, and the
       in-order pipe blocks behind them. The candidate blocks of the skipped CUs are never freed, and their
       records still arrive and fill the buffer.
     - high
     - A cancel releases the held jobs, whose results ``gve_dec`` drops by tag, and ``gve_fetch`` frees the
       skipped CUs' blocks and drops their later records.
     - Fixed in ``gve_dec_stop`` and ``gve_rate`` (microarchitecture document, section Early stop). The
       results of a stopped quadrant are dropped inside a window that closes when the last of its jobs has
       come back, ``gve_rate`` passes a dropped job's gate and predictor wait inside that window, the slots of
       undecided candidates are returned when it closes, and ``gve_fetch`` frees the blocks of every
       undecided CU through ordinary frees of both candidates. The stop is taken only when no decided CU
       waits for its chroma cost. Assertions in ``gve_dec``, ``gve_dec_stop`` and ``gve_rate`` check the
       drop. With ``+cycle_profile`` at seed 1 and the early 16x16 issue of P slices,
       ``top_full_decision`` takes 432 stops in I slices, ``top_inter_decision`` 49 in I and 637 in P
       slices, ``top_inter_latency_sweep``, ``top_inter_regen_quadrant``, ``top_inter_stream_timing`` and
       ``top_abort_during_hold`` 163, 82, 76 and 20 in P slices, and ``top_cycles_inter`` 746, and all pass
       bit-exact. The dedicated cases came with the last review below (``top_stop_quadrant``,
       ``top_stop_many_inter32`` and ``top_stop_abort``), which count the slots and candidate blocks held
       after the jobs of every stopped CTU

Look-ahead of the split path
----------------------------

The change that writes the luma part of an 8x8 record at the luma decision and issues the next CU's inter
candidates ahead was reviewed in the same way by a reviewer who had no part in it. The microarchitecture
document contains both fixes.

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - Slots held by look-ahead
     - With four slot pairs, the current CU's winner, its chroma job and two look-ahead inter candidates of
       the next CU hold every pair, so the next CU's intra candidates wait about 50 cycles per CU for slots
       and the saving of the early replay is lost.
     - medium
     - The luma part of the record is written at the luma decision, and a slot has separate luma and chroma
       halves, so the winner's luma half is free once its luma commit is accepted and its luma part written.
       Slots are added only if the chain still waits on them. The chain still waited about 470 cycles per
       CTU, so a fifth slot pair was added, which takes that wait to zero.
     - Fixed in ``gve_dec``, with five slot pairs (``DEC_SLOTS`` in ``gve_pkg``) and separate luma and chroma
       halves. ``top_cycles_inter`` with ``+cycle_profile`` counted no slot wait of the CU's candidates on
       commit b3374ee (verification plan, section Cycle profile). The test itself fails its cycle limit and is
       a listed known issue
   * - Cost-only job behind a look-ahead candidate
     - Look-ahead inter candidates wait in the rate estimator for the current CU's luma replay, and a
       cost-only 16x16 job issued behind them holds the current CU's chroma job back by the length of the
       replay.
     - medium
     - No cost-only job is issued while a look-ahead candidate has not returned its cost, the chroma job is
       issued as soon as the CU is decided, and the predictor hand-over is sent at the luma decision, so the
       waiting jobs depend on nothing behind them.
     - Fixed in ``gve_dec_seq`` and ``gve_dec_request``, whose assertions fail on a cost-only job issued or
       requested behind an inter candidate issued ahead. ``top_inter_regen_quadrant`` passes in ``make test``
       (CI of commit 9bdb85e), and it fails if no candidate is costed ahead while the CU's chroma cost is
       outstanding in a quadrant after a 16x16 regeneration. The rule left the quadrant's cost-only jobs
       waiting about 1,295 cycles per CTU in P slices. The 16x16 jobs of a P-slice quadrant are now issued
       after its first CU's luma jobs and ahead of the look-ahead candidates. With the early stop
       ``top_cycles_inter`` gives 4,541 to 4,835 cycles per CTU at 256x144 but 5,221 to 5,531 at 256x160, and
       it is a listed known issue

Chroma-aware pre-selection
--------------------------

The plan for a wider 32x32 search and a chroma term in pre-selection was reviewed in the same way. Its
measures were first measured on the reference model (verification plan, section Rate-distortion check).
None reaches the rate-distortion target within the requirements, and the one that comes closest does worse
than the present decision on the hold-out clips, so none was built. The rows stay here for a later design
that takes them up.

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - Pre-selection load with the wider search
     - Taking every mode the children kept at 16x16 and 32x32 together with the coarse-to-fine 32x32 search
       and the chroma shortlist reaches 596 SATD blocks, about 4,770 cycles before stalls, so pre-selection
       of the next CTU outlasts the decision of the current one and sets the period.
     - high
     - At most 10 modes at 16x16 and 19 at 32x32, at most 516 blocks per CTU, and an average below the
       decision time of a CTU.
     - Not built, because no variant within the requirements reaches the rate-distortion target (README, Known
       issues). ``make rd-check`` reports the SATD blocks per CTU of every variant, mean and worst case
   * - Late chroma round of pre-selection
     - Pre-selection of the next CTU runs past the current CTU's final decision on flat content at QP 37.
       Its 32x32 chroma round then reads the above-left Cb and Cr samples and the left CTU's chroma source
       column after the commit and the next fetch have replaced them, so the kept modes depend on memory
       timing.
     - high
     - Pre-selection latches the left CTU's right column and the above-left sample of luma, Cb and Cr when
       it starts a CTU.
     - Not built. Pre-selection is luma only, so the case cannot arise in the block, and its left column and
       above-left luma sample come from the copy of the second reading. ``top_presel_slow_two`` passes in
       ``make test`` (CI of commit 9bdb85e)
   * - Chroma estimate against inter candidates
     - In a P slice an intra candidate ranked by luma J plus its chroma estimate loses to an inter candidate
       ranked by luma J alone although its real cost is lower.
     - medium
     - Intra candidates are ranked among themselves with the estimate, and the best of them is compared
       with the inter candidates by luma J alone.
     - Not built. The model's variant ``estimate`` follows this rule, and the P-frame figures of
       ``make rd-check`` include it

Early 16x16 issue and early stop
--------------------------------

The 16x16 jobs of a quadrant are issued early, and a quadrant's split path stops as soon as it cannot win.
A reviewer who had no part in this change read it against the requirements, together with a rule of three
intra candidates at 16x16 and 32x32 in I slices that has since been replaced by the requirements' two. The
microarchitecture document contains the fixes, and the states below are those of commit 6eaaf2c at seed 1
unless a row names another.

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - Jobs in flight at a stop
     - A quadrant stops after CU 0's chroma cost while CU 1's three candidates are in the pipe. Decided,
       they leave the record of a CU that does not exist behind the rollback. Ignored, they never free their
       three slot pairs, and the next quadrant waits forever. In P slices the blocks of CU 1's inter
       candidates are never freed, and after a few stops the 32x32 record cannot enter.
     - high
     - Every issued job of the stopped split path that has not returned is dropped. It frees its slot pair
       when it leaves the pipe and writes no record part and no cost. The working bank is restored only
       after the last dropped job has passed ``gve_rate``, and the blocks of skipped entries are freed once
       the entry has arrived and its last job, if any, has returned.
     - Fixed. ``top_stop_quadrant`` (I and P slices, random stream and memory timing) passes with 36 stops,
       each with two or more slots held, and ``top_stop_many_inter32`` with stops in P slices before the
       32x32 inter records. Both check every slice against the model, every slot free at each final commit
       and every block free after the jobs. ``top_stop_quadrant`` skips 13 8x8 CUs, but whether a skipped CU
       had its entry still on the stream is not counted, so that case may be untested
   * - Chroma of the 16x16 winner in P slices
     - The stop compares full J, so it needs the 16x16 winner's chroma cost. As a cost-only job it may not
       follow the waiting look-ahead candidates of CU 2 and CU 3, so it returns only after CU 3, and the stop
       never skips a CU.
     - medium
     - The winner's chroma job is issued before the look-ahead candidates of the quadrant's third CU.
     - Fixed. ``top_cycles_inter`` with ``+cycle_profile`` prints the stopped quadrants and the skipped 8x8
       CUs of each slice. P slices take about 2 to 3 stops and 0.05 to 0.7 skipped CUs per CTU
   * - Two modes on flat content
     - On flat content every 8x8 child keeps planar and DC first, so the 16x16 list holds planar and DC only,
       and three candidates cannot be kept.
     - medium
     - The 16x16 and 32x32 lists always hold modes 10 and 26 as well, so at least four distinct modes are
       ranked. Pre-selection grows to at most 480 SATD blocks.
     - Fixed in ``gve_intra_presel``, and with two kept modes the case no longer arises. ``top_flat_intra``
       codes flat and single-colour I frames at QP 22, 27, 32 and 37, bit-exact with the model, and fails
       unless every 8x8 list ranks planar and DC first. It prints the fewest modes of a 16x16 list. It
       passes in ``make test-top_flat_intra``, and ``unit_presel`` checks that every 16x16 and 32x32 CU of
       its flat pictures keeps two distinct modes
   * - I-slice cost-only work
     - The three-candidate rule added 5 luma and 10 chroma jobs per CTU, about 960 transform cycles each way.
       The 32x32 jobs are longer than any gap of the 8x8 chain, so each delays the next CU's candidates in the
       in-order pipe, and the I-slice chain on noise at QP 22 grows by hundreds of cycles.
     - medium
     - I slices keep two candidates at 16x16 and 32x32 and cost the winner's chroma only. The 16x16 jobs go
       right after the luma candidates of the quadrant's first CU, the first 32x32 job into the wait of a
       quadrant's last CU and the second at the quadrant's close.
     - Fixed. ``top_cycles_qp_sweep`` measures every clip at QP 22, 27, 32 and 37, and with
       ``+cycle_profile`` it prints the profile of each slice, with its stops. It meets 5,200 cycles per CTU
       at 256x160 on 26 of 28 clip and QP pairs (3,872 to 5,834, worst binary noise at QP 22)
   * - Stop on equal costs
     - If the stop fired on equal costs while the final comparison let the split win ties, the block and
       the model would decide differently.
     - low
     - The stop uses the final comparison's own rule, in which the split wins only when strictly cheaper.
     - Fixed. ``top_stop_equal_cost`` codes a picture on which the split side equals the unsplit cost
       exactly at the stop point and passes, bit-exact with the model, with a stop in that CTU (16 stops in
       its 4 CTUs)

Two I-slice candidates at 16x16 and 32x32
-----------------------------------------

I slices keep two intra candidates at 16x16 and 32x32, rank them by luma cost and cost the chroma of
the winner only, as P slices do, so the decision of an I slice is that of a P slice with no inter
candidates. A reviewer who had no part in this change read it against the requirements, with the
documents only. It found no case that makes a decision or the bitstream wrong. The cases below are open,
and each names the run that would show its effect.

.. list-table::
   :header-rows: 1
   :widths: 12 34 8 26 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - State
   * - 32x32 jobs after early stops
     - On gradient at QP 32 or 37 the 16x16 costs return early, so quadrants 0 to 2 can each stop before
       the wait of their last 8x8 CU. No such wait then occurs before quadrant 3, and both 32x32 luma jobs
       and the 32x32 chroma job are issued at quadrant 3's close or in the CTU's decision wait, which the
       CTU then waits for, as it does in P slices.
     - medium
     - Issue each 32x32 luma job at the first 8x8 wait, stopped-quadrant drain or quadrant close after the
       CTU start, one job per gap, so that a stop cannot remove its slot.
     - Open. Not measured apart. ``top_cycles_qp_sweep`` with ``+cycle_profile`` gives the CTU wait per clip
   * - 32x32 chroma inside an 8x8 CU's issue
     - The second 32x32 luma cost can return while an 8x8 CU of quadrant 1 is still issuing its
       candidates. The winner's chroma job has the highest issue priority, so it enters between that CU's
       candidates and delays the rest of the CU by up to 128 transform cycles, although nothing needs the
       32x32 chroma cost before the CTU's decision.
     - low
     - Issue the 32x32 winner's chroma job in the wait of the 8x8 CU in decision, after its luma jobs and
       before its chroma job.
     - Open. Not measured apart
   * - I-slice cycle target
     - Per full I CTU the transform work falls to 1,664 luma, 384 chroma and 704 regeneration cycles
       (2,752 each way), far below the period, so the dependency chain of the decision sets the period.
       Noise and binary noise never stop early. Binary noise at QP 22 takes the longest, and there the
       coder alone needs 5,911 bin beats per CTU.
     - medium
     - None in the plan. The figure is measured and judged as ``top_cycles_qp_sweep.cycles``.
     - See the README's cycle rows, which give the measured figures of this decision
   * - Modes 10 and 26 at 16x16
     - With two kept modes, planar and DC alone give two distinct modes on flat content, so the stated
       reason for adding modes 10 and 26 to the 16x16 and 32x32 lists is gone. They cost 31 SATD blocks
       per CTU on the tuning clips (309.2 against 278.2) and raise the worst case to 480 blocks, which
       ``unit_presel_worst.cycles`` misses.
     - low
     - Measure the judged sets of ``make rd-check`` with ``axes16=0,axes32=0`` and drop the two modes if the
       ratio is not worse.
     - Open. Not measured on the judged sets
