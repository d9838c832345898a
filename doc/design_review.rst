Design review findings
======================

The architecture was reviewed before design by engineers who had no part in
it and who worked concrete cases through it. Each finding below was fixed in
the plan or is stated as a limit, and each has the tests that cover it. Test
names are those of ``dv/tests.list``, given as bench and test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Pedestals read one stage before the coefficients, so a commit after
       row 15 subtracts old pedestals and multiplies by new coefficients
       under the old epoch.
     - serious
     - All six values of a tower are read in one stage at the solver input
       and travel with the row.
     - top ``commit_traffic`` (rows 14, 15 and 0 around a commit, epochs of
       both frames), solver ``solver_commit_run``
   * - DR-2
     - A register inside the sort merge makes row r+1 merge against a list
       without row r, losing candidates or keeping the previous tick's.
     - serious
     - The merge closes in one cycle. Only the compares among new slots may
       move a stage earlier.
     - sorter ``full``, ``consecutive``, ``ties``, ``random``, top ``top8``,
       the sorter checker, and the small-size sorter proof
   * - DR-3
     - An output CRC that folds one word per cycle covers only words 0 to 7
       when word 8 leaves.
     - serious
     - The CRC is computed from the built frame, two words per cycle,
       starting with word 0.
     - the global-trigger model checks the CRC of every output frame in every
       top-level test
   * - DR-4
     - Staging writes issued while a commit waits are copied with the earlier
       set under one epoch, and a write in the copy cycle has no defined
       outcome.
     - serious
     - Pending bit. Staging writes and a second commit wait with ``pready``
       low. A write in the copy cycle lands in staging only.
     - top ``commit_pending``, solver ``solver_commit_run``,
       ``solver_commit_idle``, the control checker
   * - DR-5
     - A lane that comes back late after a slip never rejoins, and a read
       point set by a lane that dies stays there.
     - serious
     - A late lane within the 8-cycle spread stretches one tick and moves the
       read point later. The plan kept the read point from moving earlier,
       which DR-15 replaced.
     - top ``align_late_rejoin``, ``align_beyond_window``, ``skew``,
       rx ``late_rejoin``, ``beyond_window``, ``read_point_dies``,
       ``static_skew``, ``skew_sweep``
   * - DR-6
     - A dead lane or a gap inside a frame re-reads stale FIFO entries, which
       pass as data with no flag.
     - serious
     - Every FIFO entry keeps its word index, sideband nibble and a lap tag,
       checked on the read side. A stale or missing entry fails the lane and
       counts as a slip.
     - top ``align_gaps``, rx ``valid_drop``, ``gap``, ``dead_lane``, the
       receiver checker, and the FIFO proof
   * - DR-7
     - Start-up waits for all lanes and hangs when one is a tick ahead, a
       jump of every lane loses a frame, and a jump of seven lanes zeroes
       them for good.
     - serious
     - Bounded start-up on the largest agreeing set. Strict-majority tick
       adoption in run, and the cadence never stops.
     - top ``align_cases``, rx ``align_ahead``, ``jump_all``,
       ``jump_seven``, ``majority_tie``
   * - DR-8
     - Clamping the pedestal-subtracted inputs at zero biases E when C is
       below its pedestal.
     - serious
     - The subtracted values stay signed. Only E and F are clamped.
     - top ``negative``, solver ``solver_negative``
   * - DR-9
     - ±1 LSB cannot hold against unquantized coefficients at full scale.
     - serious
     - Accuracy is measured against a double-precision solve with the
       programmed coefficients. The physics bound carries the quantization
       and is stated in the specification.
     - solver ``solver_corner``, ``solver_random``, ``solver_clamp``,
       ``solver_shower``, top ``shower``
   * - DR-10
     - A tick number checked on the write side is compared with the previous
       tick on a lane 8 cycles early, which then slips every tick.
     - minor
     - Tick number and lane ID are checked on the read side.
     - top ``skew`` (every lane at skew 0 to 8, no slip counted), rx
       ``static_skew``, ``skew_sweep``
   * - DR-11
     - A threshold switch at row 0 of the next tick reaches row 12 of the
       previous tick in its last candidate stage.
     - minor
     - Thresholds are sampled whole once per tick, when no row of the
       previous tick is in any candidate stage.
     - top ``thresholds`` (writes in every cycle around the sample point)
   * - DR-12
     - A counter event in the clear cycle is lost or kept at random.
     - minor
     - The event is counted after the clear.
     - top ``counter_clear``, the control checker
   * - DR-13
     - A spy read during capture collides with a capture write on the
       one-port RAM.
     - minor
     - The read answers with PSLVERR.
     - top ``spy``
   * - DR-14
     - Three equal windows at (r, c), (r, c + 2) and (r + 1, c + 1) give two
       maxima under a rule that looks only at neighbours.
     - minor
     - None is possible. A rectangular plateau yields exactly one maximum,
       its top-left window, and other shapes follow the rule.
     - top ``plateau`` (rectangular and irregular plateaus)


Receiver recovery rules
-----------------------

A second reading of the plan found three cases in the receiver's slip and
rejoin rules. The revised alignment rules that answer them (specification,
Alignment) were then reviewed before their RTL by a reviewer who had no part in
them and got only the requirements and the receiver sections of the
specification. Both sets of findings are below. Two were not taken, for the
reasons given, and stand in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-15
     - Every lane goes out of sync while the cadence runs on and comes back
       with new phases. A FIFO absorbs a lane that returns early, so the read
       point never moves earlier, frames stay late by up to 8 cycles for good,
       and a later lane with legal skew can need more delay than the FIFO
       holds.
     - serious
     - The read point moves earlier by skipping one tick when every held lane
       has surplus delay at three decisions in a row. When no lane is held and
       a lane is ready, start-up runs again on the largest agreeing set.
     - top ``recovery``, ``review_resync``, ``rx_stress``, rx
       ``restart_all``, ``read_point_dies``, ``lone_rejoin``
   * - DR-16
     - Two bit errors in the word indices of one frame make a false word 0.
       The write side relocks on it and the aligner stretches every lane by 8
       cycles for good. A true word 0 from a lane 8 cycles early is
       ambiguous between early and late.
     - serious
     - A searching lane is judged only on a whole good frame, and its tick
       number and arrival give its offset from the read point. Joins and
       skips take only a word 0 in order.
     - top ``review_index``, ``rx_stress``, rx ``false_word0``
   * - DR-17
     - A bit error in a word index on a lane 8 cycles early is found after the
       next frame has started, so the slip also zeroes that good frame, and
       the outcome depends on skew.
     - serious
     - A frame read in place whose CRC fails fails its tick only, whatever
       its word indices and tick number carry.
     - top ``review_flip``, ``rx_stress``, rx ``index_flip_early``,
       ``index_good_crc``
   * - RV-1
     - A skip decided at the first surplus drops a frame when the read-point
       lane fails one tick, and then keeps that lane out for 17 ticks.
     - serious
     - The skip needs surplus at three decisions in a row. A lane that fails
       one tick is ready again at its old phase and blocks the skip.
     - rx ``read_point_dies``, ``slip_boundary``, ``flicker``, top
       ``recovery``
   * - RV-2
     - Re-anchoring on the latest phase alone lets one outlying lane capture
       the read point and shut out seven agreeing lanes.
     - serious
     - No re-anchor. When no lane is held and a lane is ready, start-up takes
       the largest agreeing set, tick numbers included.
     - rx ``restart_all``, ``lone_rejoin``, top ``recovery``
   * - RV-3
     - Lanes that return together with tick numbers one apart find no
       majority after a re-anchor and slip every other tick.
     - serious
     - The fix of RV-2. Only the largest agreeing set joins, and the other
       lanes are out of range.
     - rx ``restart_all``, ``align_ahead``
   * - RV-4
     - A frame whose CRC fails still votes on the tick number, so with one
       lane in sync a corrupted number is adopted for one frame.
     - serious
     - None. The vote runs on rows 4 to 6, long before the CRC is known, and
       waiting for it would put the vote into the decision cycle at 425 MHz.
       The effect is one flagged frame, and the specification states it.
     - ``rx_stress`` (the model follows the stated rule)
   * - RV-5
     - In a tick that adopts a new tick number, searching lanes are judged on
       frames with the old numbering and refused with a skew error.
     - minor
     - No lane is judged at the decision of a tick that adopts.
     - rx ``jump_all``
   * - RV-6
     - A join or skip can take a word whose index was corrupted to 0.
     - minor
     - The newest word 0 is the newest word 0 in order.
     - rx ``false_word0``, top ``review_index``
   * - RV-7
     - A frame made late by a gap costs the lane the next tick too, although
       the transmitter made up the gap.
     - minor
     - None. The receiver cannot tell a gap that is made up from a change of
       phase. The specification states the cost.
     - rx ``gap``, ``late_gap``, top ``late_gap``
   * - RV-8
     - A realign during a stretch or skip leaves the frame of the last tick
       read undefined.
     - minor
     - Every tick whose 16 rows were read is sent in t_T + 22.
     - rx ``realign``, top ``realign``, ``realign_restart``

Read-point lane after a gap
---------------------------

Cases found after the receiver was built showed that a late lane waiting for a
run length of 16 did not bound the skip (RG-1), then that such a lane kept
the read point on its old phase for 17 ticks, or for as long as its frames
failed now and then (RG-6), and then that without the run length a lane that
fails and returns every few ticks skips a tick each time (RG-12). Each change
of the rules (specification, Moves of the read point) was reviewed before its
RTL by a reviewer who had no part in it and got only the requirements and the
receiver sections of the specification (RG-2 to RG-5 for the first change,
RG-7 to RG-11 for the second, RG-13 to RG-18 for the third). The findings that
were not taken stand in the README's known issues with their reasons.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RG-1
     - The read-point lane at read delay 1 leaves one idle cycle before word 0
       of tick T and stays one cycle later. It waits as a late lane from T + 1,
       while the held lanes' surplus of 2 counts three decisions, so T + 3 is
       skipped although every lane delivered it, and the lane, then late by 3,
       fails 16 ticks.
     - serious
     - A late lane whose lateness is allowed is accepted at the first decision
       at which it is ready, so it joins at row 0 of T + 2 by a stretch of 1,
       and that decision counts no surplus.
     - top ``read_point_gap``, rx ``gap_read_point``
   * - RG-2
     - In the case of RG-1, a burst also breaks the lane's frames T and T + 1.
       The lane is not ready at the decisions of T + 1 and T + 2, so they
       count with surplus and T + 3 is skipped.
     - serious
     - None. A lane without a good frame gives no phase to trust, and three
       decisions without it are the rule that lets the read point leave a lost
       lane. Keeping a lane in view through failed frames would need a phase
       check on frames that fail. The specification and the README state the
       case.
     - rx ``gap_read_point_errors`` (the model follows the stated rule)
   * - RG-3
     - A late lane that fails a frame every few ticks never reaches a run
       length of 16, so the read point stays late against the lanes in sync
       for as long as that goes on.
     - minor
     - Late lanes no longer wait for a run length (RG-6). After it joins, a
       frame of the lane whose CRC fails costs that tick only.
     - rx ``gap_flaky``, top ``read_point_gap_errors``
   * - RG-4
     - The timing exceptions and the skip after a lost read-point lane did not
       allow for a late lane.
     - minor
     - The exceptions run up to the move of the read point or the return of
       the lane, and the skip after a lost read-point lane needs no lane to
       join at the three decisions.
     - rx ``gap_read_point``, ``read_point_dies``,
       ``gap_lost_read_point``
   * - RG-5
     - A late lane that software disables and enables again every few ticks
       gives a skip and a stretch each time.
     - minor
     - None. Each skip follows three decisions without the lane, as for a lane
       lost for good, and each stretch costs no frame. The README states the
       cost of toggling the enable of the read-point lane.
     - rx ``lane_enable``, ``gap_enable_toggle``
   * - RG-6
     - After the fix of RG-1 the late lane of RG-1 waits 16 decisions, so it
       fails 17 ticks and the read point stays on its old phase. With the
       other lanes at skews 0 and 1 and the read-point lane moving from 7 to
       8, the 17 frames start 28 to 29 cycles after the words used. When one
       frame in ten of the lane fails, it never returns, and a lane that waits
       while the read-point lane is lost keeps 13 frames late.
     - serious
     - A late lane that was due at the start of the tick of the decision or of
       one of the two ticks read before it is accepted at the decision at
       which it is ready, whatever its run length.
     - top ``read_point_gap_wide``, ``read_point_gap_errors``,
       ``read_point_gap_lost``, rx ``gap_read_point_wide``,
       ``gap_read_point_flaky``, ``gap_then_lost``
   * - RG-7
     - Every lane in sync is at read delay 1 (all skews equal), and one idle
       cycle on every lane before word 0 of tick T makes every read of T fail.
       No lane is held at the decisions of T and T + 1, and at T + 1 every
       lane is ready and late by 1, so the aligner returns to idle, and
       start-up first reads T + 4. Ticks T + 2 and T + 3 get no frame, where a
       stretch of 1 would have lost none.
     - serious
     - With no lane held the ready lanes are judged against each other alone,
       so the lanes, late by 1 and in sync at the start of T, are accepted and
       join at row 0 of T + 2 by a stretch of 1, with no tick lost.
     - top ``review_gap_all`` (skews 1, 4 and 7), rx ``gap_all_lanes``
   * - RG-8
     - After a gap before word 0 of T on the read-point lane, a bit error in
       the word index of word 3 of its frame of T + 1 is a break before the
       decision of T + 1, and the frame of T + 1 is not good. The lane is
       ready at neither decision, so T + 3 is skipped.
     - serious
     - None. A break after the good frame leaves the lane's phase unknown,
       and a stretch for it could move the read point onto a lane that does
       not join. The specification now states which failures after a gap
       lead to a skip, and the README lists the case with RG-2.
     - top ``review_gap_index``
   * - RG-9
     - The prose after the rules claimed a skip after a lost read-point lane
       even when a searching lane joins meanwhile, frames late by the surplus
       when the gapped lane is held with a fill of 0, and timing exceptions
       that end only at a skip or a stretch, which a lane returning at its
       old phase never brings.
     - minor
     - The specification states the conditions, the lateness as the smallest
       read delay of the other lanes in sync less one, and exceptions that
       end at the move of the read point or the return of the lane.
     - rx ``gap_read_point_inside``, ``read_point_dies``
   * - RG-10
     - The read-point lane misses tick T and returns at its old phase, and
       every transmitter's tick number jumps at T + 2. No lane is judged at
       the decision of T + 2, which adopts the new number, so it counts the
       third surplus and T + 3 is skipped.
     - minor
     - None. The adoption and the failure of the read-point lane must come
       within two ticks of each other, and the cost is one frame. The README
       states it.
     - top ``review_gap_adopt``
   * - RG-11
     - The frames of the ticks that a gapped read-point lane fails start up to
       7 cycles late against the lanes that delivered them (up to 29 cycles
       from their last word), above the 24 cycles of the requirements.
     - minor
     - None. The lateness shows only after row 0 of T has been read, and the
       read point cannot move back for a tick already started. The README
       lists the miss with its bound.
     - top ``read_point_gap_wide`` (the latency of every frame from the words
       used)
   * - RG-12
     - The read-point lane at skew 8 and the others at 0 to 4. It sends
       nothing for three ticks, then three good frames at its old phase, and
       so on. Its first loss skips a tick, each return is then accepted at once
       by a stretch, and each silence after it skips again, so one tick in six
       gets no frame.
     - serious
     - A late lane that was due at none of the three ticks of rule 3 is
       accepted only with a run length of 16, while a lane is held. The lane
       of a gap is due in the tick it fails, and a lane that returns after a
       skip is not, so it waits and no tick is lost after the first skip.
     - top ``read_point_flaps``, rx ``read_point_flaps``
   * - RG-13
     - The case of RG-7 with an eighth lane that sends good frames whose tick
       numbers are one ahead. The first draft returned to start-up at a
       decision with no lane held whenever a ready lane would be refused, so
       that lane alone cost two ticks.
     - serious
     - With no lane held the aligner returns to idle only when more ready
       lanes are refused than join or were in sync at the start of the tick.
       Otherwise the refused lanes count ``SKEW_ERR``, the others join, and
       the lanes that just failed are judged at the next decision.
     - top ``review_gap_refused``, rx ``restart_all``
   * - RG-14
     - Every lane at read delay 1 sends nothing for two ticks and resumes one
       cycle later. No lane is due at the ticks of rule 3, so under the first
       draft every lane would wait, and the aligner returned to start-up.
     - serious
     - With no lane held no lane waits, because no lane in sync loses by the
       stretch.
     - top ``review_all_silent``
   * - RG-15
     - The read-point lane gaps before T and again before T + 2. It is
       accepted at T + 1 but finds no word 0 to join on at row 0 of T + 2, and
       under the first draft it had lost its claim by the decision of T + 3, so
       it waited and T + 6 was skipped. A start-up member whose word 0 comes
       one cycle too late fails the same way.
     - minor
     - A lane that is to join at a row 0 is due at the start of that tick,
       whether or not the join finds its word 0.
     - top ``review_join_fails``
   * - RG-16
     - A lane that waits for its run length after a skip and fails a frame
       every few ticks starts its run again at every failure, so with one
       frame in five failing it never returns while another lane is held.
     - minor
     - None. A failed frame gives no phase to trust, and holding the run
       through it needs a phase check on frames that fail. The README states
       the cost.
     - top ``review_noisy_return``
   * - RG-17
     - The paragraph on every lane failing T said that no lane is held, which
       is false when the lanes fail only at row 15 or only their CRC, and
       whether the two ticks of rule 3 reach back past a start-up was not
       said.
     - minor
     - The paragraph names a failed read of rows 0 to 14, and only ticks read
       since the aligner last entered run count for rule 3.
     - top ``review_gap_all``, rx ``restart_all``, top ``rx_shift``
   * - RG-18
     - The read-point lane moves one cycle later by a gap and back by a frame
       with a dropped word, every nine ticks. Each gap is taken back at once
       and each return earlier costs a skip, so one tick in nine is lost,
       which the claim of at most one move per 17 ticks did not allow for.
     - minor
     - None. The lane of a gap must be taken back at once, and a lane that
       returns earlier must be left by a skip for the latency to stay fixed.
       The specification states the case and the README lists it.
     - top ``review_phase_alternates``

Candidate classifier
--------------------

The classifier's plan was reviewed in the same way before its RTL, and the
changes made while it was specified (the latency, the commit cut-off at a
frame's first slot and the zeroing of results in the framer) were reviewed
again by a reviewer new to it. Test names are those of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-C1
     - H_T is 26 bits, and a 12-bit float code with a 4-bit exponent reaches
       only 2^23, so a large H_T wraps to a small code or saturates silently.
     - serious
     - Energies up to 23 bits are coded directly, and H_T after a right shift
       by 3.
     - bdt_top ``features`` (every power of two and full scale of each coded
       field), the feature unit's checker
   * - DR-C2
     - A commit copied at once after the last candidate has left the tree
       levels but not the score stage gives it old leaves with a new bias
       under the old epoch.
     - minor
     - The copy is made at once only when no frame slot is anywhere from the
       input register to the score stage.
     - bdt_top ``commit_drain``, the model store's checker, the
       ``bdt_commit`` proof
   * - DR-C3
     - A first commit three cycles before a frame's word 0 reaches its first
       candidate by the staggered copy while an arrival rule calls the frame
       unconfigured.
     - minor
     - One rule for every commit: it applies to every frame whose first slot
       is its access cycle or later. Epoch and configured bit travel with the
       frame.
     - bdt_top ``commit_boundary``, ``unconfigured``, the ``bdt_commit``
       proof
   * - DR-C4
     - One bit error in the index of word 0 loses the whole frame.
     - minor
     - A word with index k outside a running frame starts a frame back-dated
       by k cycles unless that start falls inside the previous frame. A word 0
       inside a running frame is a framing error, and its frame is counted as
       lost.
     - bdt_top ``back_dated``, ``errors``
   * - DR-C5
     - Jets and e/γ clusters are in the tree levels in the same cycle, so one
       class select for the engine scores jets with e/γ nodes.
     - minor
     - Each candidate carries its class bit through every stage, and each
       stage selects that class's nodes.
     - bdt_top ``classes``, bdt_engine tests at three sizes, the engine's
       checker
   * - DR-C6
     - L grows with the tree depth, so a large depth breaks the latency
       budget and the model size.
     - minor
     - TREE_DEPTH is at most 7, and L is 11 for every depth from 1 to 7.
     - every bdt_top test (the port checker's fixed latency), bdt_engine at
       depths 1, 4 and 7, the ``bdt_latency`` proof at depths 1 and 7
   * - RC-1
     - A commit written just after a frame's first slot, with the next frame
       due in the last cycle before an at-once copy, holds APB writes for
       2D + 29 cycles, longer than the bound first stated.
     - minor
     - The specification states the bound 2D + 29.
     - bdt_top ``commit_held``, the model store's checker
   * - RC-2
     - A word 0 whose index is corrupted to k after a gap of k or more cycles
       starts a frame k cycles early, and the rest of the frame is misplaced.
     - minor
     - None. Confirming a start with the next word would cost a cycle and
       another rule. The specification states the outcome, which is a
       flagged frame and strays.
     - bdt_top ``back_dated``
   * - RC-3
     - The tail of a frame cut by reset can start a back-dated frame, and an
       output frame on the pins is cut short, while the specification said
       that a frame cut by reset is not sent.
     - minor
     - The specification states both outcomes.
     - bdt_top ``reset_mid``, ``reset_traffic``
   * - RC-4
     - Whether the slots of frames cut by reset delay an at-once copy after
       reset was not defined.
     - minor
     - Reset ends every frame, and its slots no longer count.
     - bdt_top ``reset_mid``
   * - RC-5
     - A word of a running frame whose index is corrupted to 0 is counted as
       a lost frame although none was lost.
     - minor
     - The specification defines ``LOST_FRAMES`` as counting such words.
     - bdt_top ``back_dated``, ``counters``

Particle-flow correlator
------------------------

The correlator's plan was reviewed before design in the same way, and the
specification's changes to the plan had one fresh review before its RTL
settled (RP-1 to RP-6). Test names are bench and test of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-P1
     - At W = 8 with both lanes back to back, the finalizer reads tick T's
       objects after the active copy holds T + 1, so a jet of J = 400 with 100
       of linked tracks gets T + 1's energy and position.
     - serious
     - The finalizer loads its own copy of the objects, the sums and the
       settings at the hand-off. Four ticks are live at once.
     - pf_top ``objects_switch`` at W = 0, 8 and 15, pf_core ``switch``, the
       finalizer's checker
   * - DR-P2
     - A pion of pT 200 links to a π0 cluster of G = 20 inside a jet of
       J = 220, is sent as an electron, and the jet's residual is 200, so the
       output carries 400 for a deposit of 220.
     - serious
     - The jet subtracts max(G, linked pT) of each cluster in its window, and
       a track linked to a cluster is an electron only when
       pT ≤ G + (G >> ELE_TOL_SHIFT).
     - pf_top ``double_count`` (the case, its mirror and the E/p edge),
       pf_core ``electron``
   * - DR-P3
     - A bit error on the link into the classifier is flagged with flag bit 5
       and re-sent with a fresh CRC, and the correlator sends a saturated
       neutral with no flag.
     - serious
     - Calo flag bit 5 is a calo input error, flag bit 0 is forwarded.
     - pf_top ``lane_errors``, pf_chain_bdt ``classifier_error``
   * - DR-P4
     - Reset after half a pass leaves its sums in the accumulators, so the
       first frame after reset has a residual too low with no flag.
     - serious
     - The first track of each tick loads the accumulators instead of adding
       to them.
     - pf_top ``reset_phase`` (reset in every phase of a pass, from random
       initial state), pf_core ``first_loads``
   * - DR-P5
     - Eight tracks of pT 1023 at ΔR² = 1 wrap a 23-bit α code, and four
       fraction bits hold 1/3 as 0.3125.
     - minor
     - α is 32 bits with 8 fraction bits, coded by an 8-bit float code of all
       32 bits.
     - pf_core ``alpha_accuracy`` (NumPy double-precision sums), pf_top
       ``full_scale``
   * - DR-P6
     - J = 1,000,000 less three clusters of 700,000 in a 21-bit subtract gives
       a saturated neutral instead of 0.
     - minor
     - Residuals are signed and 25 bits wide before the clamp.
     - pf_top ``full_scale``, pf_chain ``puppi_off``
   * - DR-P7
     - A 10 × 10 square in series with the table product does not fit the
       clock.
     - minor
     - pT² is formed once per track in the association stage.
     - ``make synth``
   * - RP-1
     - Sixteen PV tracks of pT 6 at ΔR² = 137 give α = 4.125 against an exact
       4.204, an error above both 1 % and 1/16, because 16 truncated terms use
       up the whole absolute margin.
     - serious
     - Each term keeps two guard bits and the sum is 34 bits, so α lies
       within 0.56 % plus 5 LSB of the exact sum.
     - pf_core ``alpha_accuracy`` (the case, and every sum of 16 equal terms
       of pT 1 to 64 at every ΔR²)
   * - RP-2
     - A bad track frame at the edge shared by two 17-cycle windows flags a
       tick that used its own good frame.
     - minor
     - The track-error flag is set only on a pass that found no frame.
     - pf_top ``review_flags``, ``lane_errors``
   * - RP-3
     - A calo frame whose tick number was hit by a bit error reads the next
       tick's track frame, which that tick then reads again, so 16 charged
       candidates are sent twice.
     - minor
     - A pass of a calo frame with an input error reads no slot, and a frame
       is read by one pass at most.
     - pf_top ``review_flags``, ``lane_errors``
   * - RP-4
     - A selection and the start of a write in one cycle, and a start on word
       15, each gave STATUS two values.
     - minor
     - The specification orders both.
     - pf_top ``review_status``, the front's checker
   * - RP-5
     - The slot status type was packed in the reverse order of the STATUS
       bits.
     - minor
     - Reordered.
     - pf_top ``review_status``, ``regs``
   * - RP-6
     - The window section and the counter table read differently on when a
       late frame counts as unused.
     - minor
     - Reworded.
     - pf_top ``review_flags``
