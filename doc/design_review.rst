Design review findings
======================

The architecture was reviewed before design by engineers who had no part in
it and who worked concrete cases through it. Each finding below was fixed in
the plan or is stated as a limit, and each has the tests that cover it. Test
names are those of ``dv/tests.list``, given as bench and test. The formal
proofs named in two rows are not yet written and are listed in the README's
known issues.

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
       the sorter checker, and the small-size sorter proof (not yet written)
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
       read point later. The read point never moves earlier except at a
       realign, and latency is counted from the lane that sets it.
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
       receiver checker, and the FIFO proof (not yet written)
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
