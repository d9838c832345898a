Weaverville-CTP test plan
=========================

The block is verified by self-checking simulation at two levels. Three unit
benches drive the link receiver, the tower solver and the sorter on their own,
and the top-level bench drives ``wv_top`` in both builds through eight lane
transmitter models and an APB host. Every run is one line of
``dv/tests.list`` and runs under Verilator and under the event-driven
simulator. Concurrent assertions in bound checker modules run in every run.
Line and branch coverage and the cover points below are measured by ``make
coverage`` on the Verilator runs. The candidate classifier and the
particle-flow correlator have benches of their own, whose runs are lines of the
same list (see Candidate classifier and Particle-flow correlator).

Benches
-------

.. list-table::
   :header-rows: 1

   * - bench
     - device under test
     - reference
   * - ``rx``
     - ``wv_link_rx``
     - receiver model of the unit bench, cycle by cycle from the alignment
       rules
   * - ``solver``
     - ``wv_tower_solver``
     - vectors of the NumPy model (double-precision solve), commit and verdict
       timing from the bench
   * - ``sorter``
     - ``wv_sorter``, at full size and at a small size
     - sorted reference list of the bench
   * - ``top``
     - ``wv_top``, default and stripped builds
     - transaction-level reference model of the frame, the registers and the
       counters

Features and tests
------------------

Tests are named as bench and test. A feature is exercised where its tests
pass and its cover points below are hit.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - feature
     - corner cases
     - tests
   * - lane framing and CRC
     - bit errors in payload, flags, CRC nibble and word index, wrong lane
       ID, valid dropped, gaps, dead lanes
     - rx ``crc_error``, ``framing_error``, ``valid_drop``, ``gap``,
       ``dead_lane``, ``late_gap``, ``false_word0``, ``index_flip_early``,
       ``index_good_crc``, ``skip_zero_index``, ``join_zero_index``, top
       ``crc_seed``, ``align_gaps``, ``late_gap``, ``review_flip``,
       ``review_index``, ``rx_words``, ``rx_zero_index``
   * - deskew and read point
     - every lane at every skew from 0 to 8, lanes 9 cycles early or late,
       read-point lane dies, the read point moving earlier by a skipped tick,
       every lane shifted together by 1 to 14 cycles or to other tick numbers
       (a stretch, or start-up again when more lanes are refused than join)
     - rx ``static_skew``, ``skew_sweep``, ``skew_nine``, ``skew_nine_late``,
       ``read_point_dies``, ``skip_dead_lane``, ``restart_all``, top ``skew``,
       ``align_cases``, ``out_of_range``, ``recovery``, ``review_resync``,
       ``rx_stress``, ``smoke``
   * - start-up
     - largest agreeing set, a lane a tick ahead, bad frames during collect,
       lane enables changing during collect
     - rx ``align_ahead``, ``startup_bad``, ``collect_enable``, top
       ``align_collect_enable``
   * - running alignment
     - slip, relock, rejoin early and late, exactly 8 cycles, several late
       lanes, stretch, strict-majority tick adoption, four against four,
       realign, lane enables
     - rx ``late_rejoin``, ``rejoin_early8``, ``rejoin_exact8``,
       ``several_late``, ``slip_boundary``, ``jump_all``, ``jump_seven``,
       ``majority_tie``, ``lone_rejoin``, ``realign``, ``lane_enable``,
       ``beyond_window``, ``flicker``, ``realign_gap``, top ``realign_restart``,
       ``realign_stretch``, ``rx_burst``, ``rx_shift``, ``rx_realign_storm``,
       ``rx_ready_edge``, ``rx_fill_edge``, ``rx_lone_tick``,
       ``align_late_rejoin``, ``align_several_late``, ``align_exact8``,
       ``align_slip_boundary``, ``align_beyond_window``
   * - read-point lane delayed between frames
     - one idle cycle before word 0 of the read-point lane, which stays one
       cycle later while every other lane has a read delay of 3 or more. The
       lane fails the gap tick and the next, and joins by a stretch of 1 two
       ticks after the gap with no skip and every tick read. With the other
       lanes at skews 0 and 1 the two ticks are read 6 cycles after the last
       word 15 of the lanes that delivered them, and every later tick at the
       read-point lane's word 15
     - rx ``gap_read_point``, ``gap_read_point_wide``
   * - read-point lane delayed inside a frame
     - the same idle cycle after word 0, in mid-frame and before word 15,
       where the lane is still held with a fill of 0
     - rx ``gap_read_point_inside``
   * - read-point lane delayed, with failed frames after the delay
     - the delay of ``gap_read_point``, and the lane's frames of the delayed
       tick and the next fail their CRC. The lane is ready at neither of the
       next two decisions, so the third tick after the delay is skipped. The
       lane is then late by 1 plus the surplus and waits until its run length
       is 16, and joins by a stretch 19 ticks after the delay
     - rx ``gap_read_point_errors``
   * - late lane that fails now and then
     - the read-point lane is late by 1 after a gap and fails a frame every
       10 ticks, from the gap tick, the next or later. It returns at the
       first decision at which a good frame of it is ready, and afterwards
       each failed frame fails its own tick with a CRC error and no slip
     - rx ``gap_flaky``, ``gap_read_point_flaky``
   * - read-point lane lost after another lane falls behind
     - a lane falls behind the read-point lane after a gap and joins by a
       stretch two ticks later, so the loss of the old read-point lane for
       good two ticks after that moves nothing, with the read point on the
       new lane's word 15
     - rx ``gap_lost_read_point``, ``gap_then_lost``
   * - late lane disabled for a while
     - the delay of ``gap_read_point``, and the lane is disabled for three
       ticks before it is judged. The decisions without it skip a tick, and
       it joins by a stretch once its run length, counted while it was
       disabled, is 16, 17 ticks after the delay
     - rx ``gap_enable_toggle``
   * - read-point lane delayed, through the whole block
     - one idle cycle before word 0 of the read-point lane, which stays one
       cycle later while every other lane has a read delay of 3 or more, or
       moves from skew 7 to 8 while the others sit at 0 and 1. Every tick
       number has one output frame and none carries the moved flag, the lane
       fails T and T + 1 and joins by a stretch of 1 at T + 2, counting one
       ``SLIP`` and one ``FRAMING_ERR``. Every frame is checked against the
       last word 15 of the lanes whose words it used: T and T + 1 late by the
       smallest read delay of the other lanes less one, all others at 22
       cycles
     - top ``read_point_gap``, ``read_point_gap_wide``
   * - read-point lane delayed, with CRC errors, through the whole block
     - the wide case, with a CRC error in every tenth frame of the lane from
       T, T + 1, T + 2 or T + 6 on. The lane returns at the first decision
       with a good frame of it, and afterwards each failed frame costs that
       tick only, at 22 cycles from the words used
     - top ``read_point_gap_errors``
   * - read-point lane lost after a second lane gaps
     - two lanes at skew 6 and six at 0 or 1. The second lane gaps, returns
       by a stretch of 1 at T + 2, and becomes the read point, so the loss of
       the first lane four ticks later moves nothing and every frame is at
       22 cycles from the words used
     - top ``read_point_gap_lost``
   * - every lane gapping together
     - every lane at read delay 1 (skews 1, 4 and 7) leaves one idle cycle
       before word 0 of T. No lane is held at the decisions of T and T + 1,
       every lane fails T and T + 1 and joins by a stretch of 1 at T + 2, and
       every tick has a frame, at 22 cycles from the words used from T + 2 on
     - top ``review_gap_all``, rx ``gap_all_lanes``
   * - read-point lane that fails and returns every few ticks
     - the read-point lane at skew 8 and the others at 0 to 4. It sends
       nothing for three ticks, then three good frames at its old phase, for
       102 ticks. The first loss skips T + 3, the lane then waits at every
       decision at which it is ready, fails every tick from T on, and no
       other tick is lost. ``STRETCHES`` counts 1
     - top ``read_point_flaps``, rx ``read_point_flaps``
   * - review cases of the rules with no lane held
     - the gap of every lane while an eighth lane is ready and out of range
       (it is refused, and the seven join by a stretch with no tick lost),
       and every lane silent for two ticks then back one cycle later (no lane
       waits, a stretch of 1, no tick lost)
     - top ``review_gap_refused``, ``review_all_silent``
   * - review cases of late lanes after a loss
     - a read-point lane whose join after a gap finds no word 0 (due, so taken
       back by a second stretch), a read-point lane lost for three ticks that
       then fails every fifth frame (it waits and never returns), a lane
       whose phase alternates by a gap and a dropped word (one skip per
       round), a broken word index in the frame after a gap (T + 3 skipped,
       back after 16 good frames), and an adopted tick number while the
       read-point lane is out for one tick (a skip, back after 16 good frames)
     - top ``review_join_fails``, ``review_noisy_return``,
       ``review_phase_alternates``, ``review_gap_index``, ``review_gap_adopt``
   * - tower solver
     - corners of the input and coefficient ranges, negative solves, clamps,
       saturation, unconfigured towers, showers
     - solver ``solver_corner``, ``solver_random``, ``solver_negative``,
       ``solver_clamp``, ``solver_sat``, ``solver_unconfigured``,
       ``solver_shower``, top ``negative``, ``saturation``, ``unconfigured``,
       ``shower``, ``extremes``
   * - staging and commit
     - commit in every row of a tick and out of run, commit while a commit is
       pending, staging writes held by a pending commit, readback, commits at
       random times among other transfers, commits in the cycles around the
       first row 0 of a run and the end of a run, back-to-back commits that
       each complete in the copy cycle of the one before, from one run into
       the next
     - solver ``solver_commit_idle``, ``solver_commit_run``,
       ``solver_readback``, top ``commit_traffic``, ``commit_pending``,
       ``apb_storm``, ``commit_restart``, ``commit_chain``
   * - lane verdicts
     - towers of a failing lane zeroed, a CRC error on the lane that carries a
       seed, every lane failing
     - solver ``solver_verdict``, top ``crc_seed``, ``saturation``
   * - windows and candidates
     - plateaus of equal windows, the asymmetric tie rule, EM cut, isolation,
       H_T, a saturated tower in a jet, 25 jets in the core, windows at
       25 × 65,535, thresholds at the ends of their fields
     - top ``plateau``, ``thresholds``, ``top8``, ``saturation``, ``random``,
       ``dense_ties``, ``extremes``
   * - sorters
     - an insert at every list position, ties between old and new entries and
       within a row, a full list, empty rows, back-to-back ticks, five maxima
       in a row, equal keys within a row and across rows
     - sorter ``random``, ``ties``, ``empty``, ``all_equal``, ``full``,
       ``consecutive``, ``extremes``, ``reset``, top ``top8``, ``dense_ties``
   * - thresholds
     - a change in every row of a tick, each register alone
     - top ``thresholds``, ``random``
   * - registers and counters
     - register map, reset values, reserved bits, unmapped addresses,
       counter clear in the cycle of an event, counter saturation, transfers
       of every kind at random times with idle cycles between them, the
       aligner state, in-sync mask, epoch and ``COMMIT_PENDING`` read in every
       cycle across start-up, realigns, slips, commits, stretches and skips,
       a realign during a stretch or a skip, counters read in every cycle
       around their events, ``TX_LANE_ID`` and ``LANE_EN`` on either side of
       the cycle that samples them
     - top ``regs``, ``unmapped``, ``counter_clear``, ``clear_events``,
       ``counter_saturation``, ``apb_storm``, ``boundaries``,
       ``status_sweep``, ``counter_sweep``, ``realign_stretch``
   * - spy buffer
     - every source, capture lengths, a read during a capture, re-arm, an
       ``ARM`` next to a word 0 of the stream, eight-frame captures across a
       stretch and a skip of the read point
     - top ``spy``, ``spy_moves``, ``boundaries``
   * - spy re-arm next to a recorded word
     - an ``ARM`` one, two or three cycles after the word that the running
       capture records as entry 71 of eight frames or as entry 31, the last
       of two frames, on the output lane and on an input lane
     - top ``spy_rearm``
   * - reset
     - reset in mid-traffic, traffic and an APB access in the first cycle
       after reset, reset at random cycles with a transfer, a pending commit
       or a capture in flight
     - rx ``reset_traffic``, sorter ``reset``, top ``reset_traffic``,
       ``reset_transfer``, ``reset_random``

Coverage
--------

``make coverage`` builds every bench once per build with Verilator's line and
user coverage, runs every Verilator line of ``dv/tests.list`` on these
builds, merges the data files of all runs and writes the report
``coverage/report.txt`` in the build folder. The RTL files are those of the
file lists of every build (``rtl/wv_default.f``, ``rtl/wv_stripped.f``,
``rtl/wv_classifier.f`` and ``rtl/wv_correlator.f``), including the lists that they name with ``-f``, and
the report gives a total for each list as well as for each file. Lines are
counted from the lcov records of the merged data. A branch is one branch point
(``if``, ``else``, case item or conditional operator arm) of a source line,
counted once over every instance and build. The bar is 90 % of the lines and
90 % of the branches of every RTL file.

The target fails when a run fails (a listed known failure still counts its
coverage), a run leaves no data file, the merge fails, no line or cover point
was measured, a file is under the bar, or a cover point is missed, unless the
file or the point is listed with its reason in
``dv/coverage/known_misses.list``. Exclusions are Verilator ``coverage_off``
lines in ``dv/coverage/exclusions.vlt``, each with its reason. There are
seven, of two kinds. Verilator never counts an ``if`` arm of a function that
ends in a ``return`` (version 5.052), so such an arm reads zero
whether it runs or not. The pointer wrap and the two lap cases of the fill in
``wv_deskew_fifo``, the signed top slice in ``wv_solver_column`` and the arm
of the correlator's link that takes the higher index of a pair are such arms,
and are excluded with their line. Four of them are taken all the time under
traffic (the wrap every nine words, the lap case after every wrap, the top
slice in every product, the link arm at every link to an object of odd index,
which a cover point counts). Whether the third fill case, a read address
ahead of the write address on the same lap, ever runs is not measured. The
target fails when an excluded line no longer holds an ``if``, so that an edit
of these files cannot move an exclusion onto another line unnoticed.

The functions ``rows_after`` and ``layers_needed`` of ``wv_bdt_score`` size
its carry-save tree. They are called by localparams alone, so they run at
elaboration and never in simulation, and their lines would read zero in every
run. Each is excluded as the range of lines from its ``function`` line to its
``endfunction`` line, and the target fails when a range no longer holds
exactly one function.

The files ``wv_pkg.sv``, ``wv_crc_pkg.sv``, ``wv_bdt_pkg.sv``, ``wv_top.sv``
and ``wv_bdt_top.sv`` have no points, because they hold declarations,
functions that are inlined into their callers, instances and continuous
assignments only.

The figures below were measured by ``make coverage`` on the 292 Verilator runs
of ``dv/tests.list``, all of which passed. Of these, 223 are runs of the four
benches of the trigger processor in both builds, 4 of the chained bench, 31 of
the classifier's benches and 34 of the correlator's. The table below holds the
trigger processor's files, and the classifier's and the correlator's files are
given under Classifier coverage and Correlator coverage.

.. list-table::
   :header-rows: 1

   * - file
     - lines hit
     - branches hit
     - result
   * - ``wv_align_startup.sv``
     - 82 of 82 (100.0 %)
     - 26 of 26 (100.0 %)
     - meets the bar
   * - ``wv_aligner.sv``
     - 209 of 209 (100.0 %)
     - 60 of 60 (100.0 %)
     - meets the bar
   * - ``wv_cand_builder.sv``
     - 176 of 176 (100.0 %)
     - 24 of 24 (100.0 %)
     - meets the bar
   * - ``wv_coef_bank.sv``
     - 36 of 37 (97.3 %)
     - 10 of 10 (100.0 %)
     - meets the bar
   * - ``wv_counters.sv``
     - 29 of 29 (100.0 %)
     - 8 of 8 (100.0 %)
     - meets the bar
   * - ``wv_crc_pkg.sv``
     - none
     - none
     - no points
   * - ``wv_ctrl.sv``
     - 111 of 111 (100.0 %)
     - 34 of 34 (100.0 %)
     - meets the bar
   * - ``wv_deskew_fifo.sv``
     - 40 of 40 (100.0 %)
     - 18 of 18 (100.0 %)
     - meets the bar
   * - ``wv_framer.sv``
     - 148 of 148 (100.0 %)
     - 24 of 24 (100.0 %)
     - meets the bar
   * - ``wv_lane_rx.sv``
     - 101 of 101 (100.0 %)
     - 52 of 52 (100.0 %)
     - meets the bar
   * - ``wv_link_rx.sv``
     - 9 of 9 (100.0 %)
     - 4 of 4 (100.0 %)
     - meets the bar
   * - ``wv_local_max.sv``
     - 19 of 19 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - ``wv_pkg.sv``
     - none
     - none
     - no points
   * - ``wv_ram_sp.sv``
     - 6 of 6 (100.0 %)
     - 4 of 4 (100.0 %)
     - meets the bar
   * - ``wv_reset_sync.sv``
     - 7 of 7 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - ``wv_solver_column.sv``
     - 64 of 64 (100.0 %)
     - 8 of 8 (100.0 %)
     - meets the bar
   * - ``wv_sorter.sv``
     - 83 of 83 (100.0 %)
     - 20 of 20 (100.0 %)
     - meets the bar
   * - ``wv_spy.sv``
     - 54 of 54 (100.0 %)
     - 18 of 18 (100.0 %)
     - meets the bar
   * - ``wv_tick_vote.sv``
     - 43 of 43 (100.0 %)
     - 14 of 14 (100.0 %)
     - meets the bar
   * - ``wv_top.sv``
     - none
     - none
     - no points
   * - ``wv_tower_solver.sv``
     - 56 of 56 (100.0 %)
     - 10 of 10 (100.0 %)
     - meets the bar
   * - ``wv_verdict_hold.sv``
     - 30 of 30 (100.0 %)
     - 14 of 14 (100.0 %)
     - meets the bar
   * - ``wv_window_engine.sv``
     - 67 of 67 (100.0 %)
     - 12 of 12 (100.0 %)
     - meets the bar
   * - all files of ``rtl/wv_default.f``
     - 1,370 of 1,371 (99.9 %)
     - 364 of 364 (100.0 %)
     - meets the bar

The missed line is the empty ``default`` arm of the staging word decode in
``wv_coef_bank``, which the address decode never reaches, because it refuses
word offset 3. It is left in the count.

Cover points
------------

The cover points are ``cover property`` statements in the bound modules
``dv/checkers/wv_cover_*.sv``. Where a point is needed for every value of an
index (list position, row, lane), it is a covergroup bin sampled from the
bound module, because Verilator merges the cover properties of one generate
loop into one point. The report names a property by its module and label and
a bin by its covergroup, coverpoint and bin. A point counts as hit when any
run of any bench or build hits it. Every missed point is listed with its
reason in ``dv/coverage/known_misses.list``, and the reason is repeated in the
tables below.

Receiver
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``cg_rx_lane_skew`` bins ``lane[k]_x_skew[s]``
     - lane k stays in sync at the decision of a tick with read delay s + 1,
       for every lane and every skew s from 0 to 8
     - hit for every lane and skew
   * - ``cg_rx_lane_event`` bins ``lane[k]_x_crc``, ``_framing``,
       ``_slip``
     - a CRC, framing or slip event on lane k
     - hit for every lane
   * - ``cg_rx_lane_event`` bins ``lane[k]_x_skew``
     - a skew error (refused lane) on lane k
     - hit for every lane
   * - ``cg_rx_lane_event`` bins ``lane[k]_x_rejoin``
     - lane k back in sync after a slip (relock and rejoin)
     - hit for every lane
   * - ``wv_cover_aligner.c_slip``, ``c_early_lane_joins``,
       ``c_late_lane_accepted``, ``c_two_late_lanes_accepted``,
       ``c_late_lane_ends_count``, ``c_lane_refused``
     - the decisions of a tick on its searching and in-sync lanes
     - hit
   * - ``wv_cover_aligner.c_late_lane_back_at_once``,
       ``c_late_lane_back_by_run``, ``c_late_lane_waits``
     - a late lane accepted because it was due at a recent tick, accepted on
       a run length of 16 alone, and a late lane that waits while a lane is
       held
     - hit
   * - ``wv_cover_aligner.c_no_held_lane_joins``, ``c_no_held_stretch``
     - ready lanes that join, and a stretch, at a decision with no lane held
     - hit
   * - ``wv_cover_aligner.c_stretch``, ``c_stretch_longest``, ``c_skip``,
       ``c_restart``
     - the read point moves later (by up to 8 cycles), earlier by a skipped
       tick, or restarts with no lane in sync
     - hit
   * - ``wv_cover_aligner.c_tick_adopted``, ``c_realign_in_run``,
       ``wv_cover_link_rx.c_tick_adopted``, ``c_read_point_stretched``,
       ``c_realign_in_run``, ``c_run_to_idle``, ``c_collect_to_run``
     - tick adoption, a stretched tick record, realign during run and the
       return to start-up
     - hit
   * - ``wv_cover_link_rx.c_realign_in_collect``
     - realign while the aligner collects
     - hit
   * - ``wv_cover_link_rx.c_every_lane_failing``,
       ``c_lane_out_of_sync_in_record``, ``c_lane_disabled_in_run``,
       ``c_all_lanes_out_of_sync_in_run``
     - failing, disabled and out-of-sync lanes in the tick record
     - hit

Solver and verdicts
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``cg_solver_commit_row`` bins ``at[0]`` to ``at[15]``
     - a commit request in each row of a tick while the aligner runs
     - hit for every row
   * - ``wv_cover_tower_solver.c_commit_between_rows``,
       ``c_commit_out_of_run``, ``c_copy_at_last_row``, ``c_copy_out_of_run``,
       ``c_stage_write_in_copy_cycle``, ``c_commit_in_copy_cycle``,
       ``c_epoch_wrap``
     - commit and copy timing, a staging write and a new commit in the copy
       cycle, the epoch wrapping from 255 to 0
     - hit
   * - ``wv_cover_solver_column.c_saturated``,
       ``c_scintillation_below_pedestal``, ``c_cherenkov_below_pedestal``
     - a saturated input and inputs below their pedestals
     - hit
   * - ``wv_cover_solver_column.c_e_negative``, ``c_e_over_range``,
       ``c_f_negative``, ``c_f_above_e``
     - negative solves and both clamps of E and F
     - hit
   * - ``wv_cover_verdict_hold.c_energy_zeroed_by_verdict``,
       ``c_saturation_zeroed_by_verdict``, ``c_all_lanes_failing``
     - towers with energy or saturation zeroed by a lane verdict, as on the
       lane that carries a seed, and a tick with every lane failing
     - hit

Candidates and sorters
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``wv_cover_local_max.c_peak_with_equal_later_neighbour``,
       ``c_equal_pair_in_row``, ``c_equal_pair_in_column``,
       ``c_two_peaks_in_row``
     - plateaus and the asymmetric tie rule of the local maxima
     - hit
   * - ``cg_sorter_insert`` bins ``at[0]`` to ``at[7]``
     - a new entry inserted at each list position (full-size sorters)
     - hit for every position
   * - ``wv_cover_sorter.c_tie_old_new``, ``c_tie_in_row``
     - equal keys between a listed and a new entry, and within one row
     - hit
   * - ``wv_cover_sorter.c_full_list``, ``c_full_list_pushed_out``,
       ``c_full_list_new_dropped``, ``c_empty_row``, ``c_last_row``,
       ``g_full.c_first_row_into_full_list``
     - a full list, an entry pushed out, a new entry dropped, rows without
       candidates, the last row, the first row filling the list
     - hit
   * - ``wv_cover_sorter.g_jet.c_saturated_jet_listed``
     - a jet with a saturated tower in the final list
     - hit

Control, registers and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``cg_top_threshold_row`` bins ``at[0]`` to ``at[15]``
     - a threshold register changes in each row of a tick
     - hit for every row
   * - ``wv_cover_ctrl.c_commit_request_while_pending``,
       ``c_commit_deferred``, ``c_transfer_held``,
       ``c_stage_write_while_pending``
     - a commit request while a commit is pending, and staging writes held
       until the copy
     - hit
   * - ``wv_cover_ctrl.c_error_response``, ``c_read_during_capture``,
       ``c_write_to_spy_window``, ``c_counters_clear``
     - PSLVERR, a spy read during a capture, a write to the spy window, a
       counter clear
     - hit
   * - ``wv_cover_ctrl.c_realign``
     - a realign written over APB
     - hit
   * - ``wv_cover_ctrl.c_spy_source_lane0`` to ``c_spy_source_lane7``,
       ``c_spy_source_tx``
     - a capture of each spy source completes
     - hit
   * - ``wv_cover_ctrl.c_spy_longest_capture``, ``c_spy_rearm_while_busy``,
       ``c_spy_read_after_capture``
     - an eight-frame capture, a re-arm during a capture, a read of a
       finished capture
     - hit
   * - ``wv_cover_counters.c_clear_lane_counts``,
       ``c_clear_with_lane_event``, ``c_clear_with_frame_sent``
     - a clear of counted events, and a clear in the cycle of a lane event or
       of a sent frame
     - hit
   * - ``wv_cover_counters.c_clear_with_adoption``, ``c_clear_with_stretch``
     - a clear in the cycle of an adoption or of a stretch
     - hit
   * - ``wv_cover_counters.c_lane_counter_saturated``,
       ``c_adoptions_saturated``
     - a lane counter and ADOPTIONS at their maximum
     - hit
   * - ``wv_cover_counters.c_stretches_saturated``
     - STRETCHES at its maximum
     - missed, because no test moves the read point 65,535 times
   * - ``wv_cover_counters.c_frames_sent_saturated``
     - FRAMES_SENT at its maximum
     - missed, because 2^32 frames are out of reach of simulation
   * - ``wv_cover_top.c_reset_during_input``, ``c_reset_during_output``,
       ``c_reset_while_pending``
     - reset asserted while lane words arrive, while a frame leaves and while
       a commit is pending
     - hit
   * - ``wv_cover_top.c_reset_during_transfer``
     - reset asserted during an APB transfer
     - hit
   * - ``wv_cover_top.c_input_first_cycle_after_reset``,
       ``c_access_first_cycle_after_reset``
     - lane words and an APB setup in the first cycle after reset
     - hit

Candidate classifier
--------------------

The candidate classifier ``wv_bdt_top`` is verified at three levels: on its
own at the top level, as the tree engine and score unit chained in a unit
bench, and on the output lane of the trigger processor. Its runs are lines of
``dv/tests.list`` with the build ``classifier``, or ``classifier_deep`` for the
top-level bench at three trees of depth 7, which runs under the event-driven
simulator only. The chained bench runs in the trigger processor's ``default``
build, so its Verilator runs count towards the coverage of both blocks.

Classifier benches
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bench
     - device under test
     - reference
   * - ``bdt_top``
     - ``wv_bdt_top`` at 16 trees of depth 4, and at 3 trees of depth 7
     - transaction-level reference model of the output frames, the registers
       and the counters, written from the interface specification
   * - ``bdt_engine``
     - ``wv_bdt_engine`` followed by ``wv_bdt_score``, at 16 trees of depth
       4, 2 of depth 1, 1 of depth 2, 7 of depth 5 and 16 of depth 7
     - reference arithmetic of the bench for the tree walk, the leaf sum, the
       pass bit, the shift and the saturation
   * - ``chain``
     - ``wv_top`` driving ``wv_bdt_top`` through its output lane, with a
       trained forest checked against the trainer's own results
     - the trigger processor's reference model for its frames, and the
       classifier's reference model and a second model of the bench for the
       classifier's frames

Classifier features and tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - feature
     - corner cases
     - tests
   * - frame start
     - a start on word 0, starts back-dated by one word, by several words and
       to word 15, a start back-dated to the cycle after a word-15 slot and a
       stray one index past it, corrupted indices of word 0 and word 1 after
       gaps of several lengths, lone words, runs of words with index 15
     - bdt_top ``back_dated``, ``errors``, ``random``
   * - running frame and outcome
     - holes, gaps and wrong indices, a word 0 in every slot of a running
       frame, CRC, framing and lane-ID errors, every fault kind between good
       frames
     - bdt_top ``errors``, ``back_dated``, ``counters``
   * - features
     - float codes at 0, at powers of two and their neighbours and at full
       scale, EM fractions around their steps, F3 equal to or above G, a G of
       zero
     - bdt_top ``features``
   * - trees and scores
     - every leaf reached, features equal to thresholds, leaves and biases at
       the ends of their ranges at every shift, scores around the saturation
       bounds of every shift, scores at, above and below positive and
       negative pass thresholds, the classes alternating every cycle, every
       part of a class's model and settings
     - bdt_engine ``random``, ``thresholds``, ``extremes``, ``shift``,
       ``pass``, ``interleave``, bdt_top ``classes``, ``random``
   * - model, commit and epoch
     - commits at every offset around a frame's first slot, with back-dated
       frames, after a lone frame up to well past its score stage, the first
       commit after reset, held staging writes and commits, the longest wait,
       256 commits, a new model copied level by level
     - bdt_top ``commit_boundary``, ``commit_drain``, ``commit_held``,
       ``regs``, bdt_engine ``model_change``, chain ``reload``
   * - thresholds, shifts and lane IDs
     - writes in the cycles around those in which a frame takes them, the
       score unit's settings changing every cycle
     - bdt_top ``thresholds``, bdt_engine ``shadow``, chain ``reload``
   * - registers and counters
     - register header, reset values, reserved bits, read-only registers, the
       PSLVERR map with the model window bounds, staging read-back, every
       counter read around its event, a clear in the cycle before, of and
       after each event, ``STRAYS`` saturated
     - bdt_top ``regs``, ``counters``
   * - unconfigured frames
     - frames before the first commit, and after a reset until the next one
     - bdt_top ``unconfigured``, ``reset_traffic``
   * - reset
     - reset in every input slot and output word of a frame and under
       traffic, transfers open across reset and one held by a pending commit,
       rx words and a transfer in the first cycle after reset, commits right
       after reset, resets in the middle of frames of the unit bench
     - bdt_top ``reset_mid``, ``reset_traffic``, bdt_engine ``reset``
   * - chained blocks
     - showers from the trigger processor scored by a trained forest,
       commits and threshold writes around the first slots of frames under
       traffic
     - chain ``showers``, ``reload``

Classifier proofs
~~~~~~~~~~~~~~~~~

``make formal`` runs three proof files of the classifier, each at small sizes
and unbounded. Every property is also a concurrent assertion of
``wv_bdt_formal_props_checker``, bound into ``wv_bdt_top`` in every run of
``bdt_top`` at full size.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - sizes (trees, depth) and engine
   * - ``bdt_latency``
     - every started frame's words leave in order exactly 11 cycles after its
       word-15 slot, none lost, duplicated or overlapped, with back-dated
       starts, strays and resets free
     - (1, 1) and (2, 7), ABC PDR
   * - ``bdt_hold``
     - a freely chosen slot's forwarded bits arrive in its output word 26
       cycles later, or zero where the word was not taken
     - (1, 1) and (2, 2), k-induction
   * - ``bdt_commit``
     - every node level, the leaves and the biases read by a candidate of a
       configured frame carry the epoch of the frame and equal the staging
       copy of its commit; the frame's word 4 carries that epoch, and an
       unconfigured frame sends zero results and flag bit 6
     - (1, 1) and (2, 2), k-induction

The CRC, the result values and parts of the framer that a property does not
read are left free in the hold and commit proofs. The harnesses read internal
signals of the receiver, the model store and control to help the induction,
so a rename there needs the harness changed too.

Classifier coverage
~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make coverage`` on the same 255 runs.
The classifier's RTL is exercised by the 31 runs of ``bdt_top`` and
``bdt_engine``, by the 4 Verilator runs of ``chain`` and by the Verilator run
of ``pf_chain_bdt``. The packages of the list are in the trigger processor's
table.

.. list-table::
   :header-rows: 1

   * - file
     - lines hit
     - branches hit
     - result
   * - ``wv_bdt_counters.sv``
     - 26 of 26 (100.0 %)
     - 11 of 12 (91.7 %)
     - meets the bar
   * - ``wv_bdt_ctrl.sv``
     - 81 of 81 (100.0 %)
     - 28 of 28 (100.0 %)
     - meets the bar
   * - ``wv_bdt_em_divider.sv``
     - 49 of 49 (100.0 %)
     - 12 of 12 (100.0 %)
     - meets the bar
   * - ``wv_bdt_engine.sv``
     - 35 of 35 (100.0 %)
     - 4 of 4 (100.0 %)
     - meets the bar
   * - ``wv_bdt_features.sv``
     - 61 of 61 (100.0 %)
     - 22 of 22 (100.0 %)
     - meets the bar
   * - ``wv_bdt_float_code.sv``
     - 5 of 5 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - ``wv_bdt_frame_rx.sv``
     - 69 of 69 (100.0 %)
     - 32 of 32 (100.0 %)
     - meets the bar
   * - ``wv_bdt_framer.sv``
     - 121 of 121 (100.0 %)
     - 54 of 54 (100.0 %)
     - meets the bar
   * - ``wv_bdt_model_store.sv``
     - 64 of 64 (100.0 %)
     - 22 of 22 (100.0 %)
     - meets the bar
   * - ``wv_bdt_pkg.sv``
     - none
     - none
     - no points
   * - ``wv_bdt_score.sv``
     - 65 of 65 (100.0 %)
     - 14 of 14 (100.0 %)
     - meets the bar
   * - ``wv_bdt_top.sv``
     - none
     - none
     - no points
   * - ``wv_bdt_tree_slot.sv``
     - 3 of 3 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - ``wv_reset_sync.sv``
     - 7 of 7 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - all files of ``rtl/wv_classifier.f``
     - 586 of 586 (100.0 %)
     - 205 of 206 (99.5 %)
     - meets the bar

The missed branch is the saturating arm of the pass counters in
``wv_bdt_counters``, which is taken only when a frame's passes would carry a
counter past 2^32 − 1. No simulation reaches that count, and the branch is
left in the count.

Classifier cover points
~~~~~~~~~~~~~~~~~~~~~~~

The cover points are ``cover property`` statements in the modules
``dv/checkers/wv_cover_bdt_*.sv``, each bound to the unit of its name. The
``bdt_top`` bench reads all of them, and ``bdt_engine`` reads those of the
tree engine and the score unit, which are then bound at all five of its
sizes. The chained bench reads none of them. No point of the classifier is
missed, so none is listed in ``dv/coverage/known_misses.list``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``wv_cover_bdt_frame_rx.c_start_word0``, ``c_start_right_after_frame``
     - a frame starts on word 0, also in the cycle after a word-15 slot
     - hit
   * - ``wv_cover_bdt_frame_rx.c_back_dated_by_one``,
       ``c_back_dated_inner``, ``c_back_dated_to_last_word``
     - a start back-dated by one word, by 2 to 14 words, and to word 15
     - hit
   * - ``wv_cover_bdt_frame_rx.c_back_dated_at_bound``,
       ``c_stray_one_past_bound``
     - a start back-dated exactly to the cycle after the previous word-15
       slot, and a stray whose index is one more
     - hit
   * - ``wv_cover_bdt_frame_rx.c_stray``, ``c_lost_frame``,
       ``c_lost_frame_in_last_slot``
     - a stray, and a word 0 inside a running frame, also in its last slot
     - hit
   * - ``wv_cover_bdt_frame_rx.c_gap_in_frame``, ``c_wrong_index_in_frame``
     - ``rx_valid`` low, and an index other than the expected one or 0, in a
       slot of a running frame
     - hit
   * - ``wv_cover_bdt_frame_rx.c_good_frame``, ``c_crc_error``,
       ``c_framing_error``, ``c_lane_id_error``
     - each outcome of a frame
     - hit
   * - ``wv_cover_bdt_frame_rx.c_sums_zeroed``
     - a frame whose first slot is after word 2, so that its region sums are
       zero
     - hit
   * - ``wv_cover_bdt_features.c_em_fraction_saturated``,
       ``c_em_fraction_f3_equal_g``
     - an EM fraction saturated by F3 above G, and by F3 equal to G
     - hit
   * - ``wv_cover_bdt_features.c_em_fraction_g_zero``,
       ``c_em_fraction_g_zero_f3_set``
     - a G of zero, also with F3 not zero
     - hit
   * - ``wv_cover_bdt_features.c_code_linear_top``, ``c_code_first_step``,
       ``c_region_et_code_full``
     - a candidate value of 511 and of 512 at the float code, and a region
       E_T coded 0xFFF
     - hit
   * - ``wv_cover_bdt_engine.c_root_at_threshold``,
       ``c_root_full_scale_at_threshold``
     - a feature equal to the threshold at the root of tree 0, also with both
       at 0xFFF
     - hit
   * - ``wv_cover_bdt_engine.c_invalid_candidate``
     - a slot of a frame whose candidate is not valid enters the tree levels
     - hit
   * - ``wv_cover_bdt_score.c_saturated_high``, ``c_saturated_low``
     - the shifted score saturated at 127 and at −128
     - hit
   * - ``wv_cover_bdt_score.c_score_top_fits``, ``c_score_bottom_fits``,
       ``c_shift_largest``
     - a shifted score of exactly 127 and of exactly −128, and a shift of 15
     - hit
   * - ``wv_cover_bdt_score.c_pass_at_equality``, ``c_fail_one_below``
     - a score equal to the pass threshold, and one below it
     - hit
   * - ``wv_cover_bdt_score.c_shadow_load``
     - the shadow loads new thresholds or shifts at a frame's first tag
     - hit
   * - ``wv_cover_bdt_model_store.c_commit_with_frame``,
       ``c_commit_with_frame_at_access``, ``c_commit_with_back_dated_frame``
     - a commit taken with a frame, with one whose first slot is the
       commit's access cycle, and with a back-dated frame
     - hit
   * - ``wv_cover_bdt_model_store.c_commit_at_once``,
       ``c_commit_at_once_next_cycle``, ``c_commit_at_once_after_wait``
     - a commit taken at once, in the cycle after its write and after
       frames kept it waiting
     - hit
   * - ``wv_cover_bdt_model_store.c_epoch_wrap``
     - the epoch wraps from 255 to 0
     - hit
   * - ``wv_cover_bdt_model_store.c_frame_during_copy``
     - a frame's first slot while a copy with the previous frame runs down
       the levels
     - hit
   * - ``wv_cover_bdt_model_store.c_second_commit_after_copy``,
       ``c_staging_write_after_copy``
     - a held commit and a held staging write land in the cycle after the
       copy
     - hit
   * - ``wv_cover_bdt_ctrl.c_transfer_held``, ``c_staging_write_held``,
       ``c_second_commit_held``, ``c_held_transfer_completes``
     - transfers held by a pending commit, and their completion
     - hit
   * - ``wv_cover_bdt_ctrl.c_read_while_pending``,
       ``c_staging_read_while_pending``, ``c_error_write_while_pending``
     - transfers that are not held while a commit is pending
     - hit
   * - ``wv_cover_bdt_ctrl.c_error_response``, ``c_misaligned``,
       ``c_model_range_error``, ``c_write_to_read_only``
     - PSLVERR, an unaligned address, a model window word out of range, and
       a write to a read-only register
     - hit
   * - ``wv_cover_bdt_ctrl.c_commit_with_clear``
     - one ``CTRL`` write that commits and clears the counters
     - hit
   * - ``wv_cover_bdt_counters.c_clear_with_frame_in``,
       ``c_clear_with_frame_out``, ``c_clear_with_crc_error``,
       ``c_clear_with_framing_error``, ``c_clear_with_stray``,
       ``c_clear_with_lost_frame``, ``c_clear_with_jet_passes``,
       ``c_clear_with_eg_passes``
     - a clear in the cycle of each counter's event
     - hit
   * - ``wv_cover_bdt_counters.c_strays_saturated``
     - ``STRAYS`` at its maximum
     - hit
   * - ``wv_cover_bdt_framer.c_scored_frame``, ``c_error_frame``,
       ``c_unconfigured_frame``
     - a frame sent scored, with an input error, and unconfigured
     - hit
   * - ``wv_cover_bdt_framer.c_back_dated_frame``,
       ``c_last_word_only_frame``
     - a frame sent with words missing before its first slot, also one that
       started on word 15
     - hit
   * - ``wv_cover_bdt_framer.c_frames_back_to_back``,
       ``c_every_result_passes``
     - output frames back to back, and a frame in which all 16 results pass
     - hit
   * - ``wv_cover_bdt_top.c_reset_during_input``, ``c_reset_during_output``,
       ``c_reset_during_transfer``, ``c_reset_while_pending``
     - reset asserted while rx words arrive, while a frame leaves, during an
       APB transfer and while a commit is pending
     - hit
   * - ``wv_cover_bdt_top.c_input_first_cycle_after_reset``,
       ``c_access_first_cycle_after_reset``
     - an rx word and an APB setup in the first cycle after reset
     - hit

Particle-flow correlator
------------------------

The particle-flow correlator ``wv_pf_top`` is verified at three levels: on its
own at the top level, as the pass core in a unit bench, and behind the trigger
processor, with and without the candidate classifier between them. Its runs
are lines of ``dv/tests.list`` with the build ``correlator``, or
``correlator_w0`` and ``correlator_w15`` for the top-level bench at the
shortest and longest track wait. The chained benches run in the build
``correlator`` with the other blocks' units added, so their Verilator runs
count towards the coverage of every block that they hold.

Correlator benches
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bench
     - device under test
     - reference
   * - ``pf_top``
     - ``wv_pf_top`` at W = 8, 0 and 15
     - transaction-level reference model of the output frames, the registers
       and the counters, written from the interface specification
   * - ``pf_core``
     - ``wv_pf_pass_core``, driven at its ports as the front drives it
     - reference of the bench for association, linking, charged candidates
       and the PUPPI sum, with INV(m) from its formula, and the α vectors of
       the NumPy model with their accuracy rule
   * - ``pf_chain``
     - ``wv_top`` in its default build driving the calo lane of
       ``wv_pf_top``, with track frames of generated collisions
     - the reference models of both blocks, and the bench's own linking and
       double-precision residuals
   * - ``pf_chain_bdt``
     - ``wv_top``, ``wv_bdt_top`` and ``wv_pf_top`` in a chain, with bit
       errors on the link into the classifier
     - the reference models of all three blocks

Correlator features and tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - feature
     - corner cases
     - tests
   * - input frames
     - on either lane, CRC errors, missing words, wrong indices and lane IDs,
       early frames, strays, starts back-dated to every word, junk between
       frames, calo flag bits 0 and 5 alone and together, a classifier frame
       with flag bit 5
     - pf_top ``lane_errors``, ``counters``, ``random``, pf_chain_bdt
       ``classifier_error``
   * - track slots and window
     - a track frame ending at every offset from one cycle past the early edge
       to two past the late edge, steady and changing skew, lone frames up to
       40 cycles early, drops from back-dated starts, both slots matching,
       unused frames, a slot selected in the cycle in which the next frame
       starts over it, ``STATUS`` in every cycle around these
     - pf_top ``window``, ``review_status``, ``review_flags``, ``counters``
   * - pass flags
     - track frame missing, a bad track frame at each edge of the range that
       sets flag bit 3 and one cycle outside it, dropped frames in that range,
       no vertex, a calo input error with a good track frame left for a later
       pass, a second pass with the tick of a frame already read
     - pf_top ``lane_errors``, ``review_flags``, ``limits``
   * - association and linking
     - ΔR² on both sides of every radius, ties between two e/γ clusters and
       between two jets, a cluster beating a nearer jet, z0 at DZ_MAX and one
       beyond, quality at QUALITY_MIN and one below, fakes at TRACK_PT_MAX and
       one above, invalid objects
     - pf_core ``distances``, ``ties``, ``vertex``, ``full_scale``,
       ``invalid_objects``, ``random``, pf_top ``random``
   * - charged candidates
     - every type, the electron tolerance at its edge and one above for every
       shift, pT of 16,383 and above
     - pf_core ``electron``, ``full_scale``, pf_top ``double_count``,
       ``full_scale``
   * - PUPPI sum
     - every mantissa and exponent of the term, α of zero and at full scale,
       sums of 16 equal terms against the accuracy rule
     - pf_core ``alpha_accuracy``, ``full_scale``, pf_top ``full_scale``
   * - neutral candidates and weights
     - negative residuals, eight clusters in a jet's window, weights clamped
       at 0 and at 256, PUPPI off, neutral pT of 16,382 to 16,384, pT at
       OUT_PT_MIN
     - pf_top ``full_scale``, ``objects_switch``, ``double_count``,
       ``limits``, pf_chain ``events``, ``puppi_off``
   * - settings of a pass
     - every setting written with an access cycle from c + W − 3 to c + W + 3,
       the lane IDs from s + 1 to s + 7, passes back to back whose settings
       differ in every field
     - pf_top ``settings_cutoff``, ``objects_switch``, pf_core ``switch``
   * - track wait
     - W of 0 and of 15
     - pf_top ``objects_switch`` and ``limits`` in the builds
       ``correlator_w0`` and ``correlator_w15``
   * - registers and counters
     - register header, reset values, masks, read-only registers, PSLVERR, a
       clear in the cycle before, of and after each counter's event, a clear
       with ``PUPPI_EN`` set and clear, ``TRACK_LOST`` saturated
     - pf_top ``regs``, ``counters``, ``limits``
   * - reset
     - reset in every cycle from p − 16 to p + 39 of a pass under traffic,
       transfers open across reset and in the first cycle after it, resets of
       the pass core from the pass start to past the hand-off
     - pf_top ``reset_phase``, pf_core ``first_loads``
   * - chained blocks
     - collisions from the trigger processor, tick numbers that wrap, the
       classifier between the blocks with bit errors on its input
     - pf_chain ``events``, ``puppi_off``, pf_chain_bdt ``classifier_error``

Correlator coverage
~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make coverage`` on the same 255 runs.
The correlator's RTL is exercised by the 34 Verilator runs of ``pf_top``,
``pf_core`` and ``pf_chain``. ``pf_chain_bdt`` runs in the event-driven
simulator only, because its Verilator build with coverage takes about half an
hour. The frame receiver and the
reset synchronizer that it shares with the classifier are in the classifier's
table, and the shared packages in the trigger processor's. The total of the
list counts them all.

.. list-table::
   :header-rows: 1

   * - file
     - lines hit
     - branches hit
     - result
   * - ``wv_pf_assoc.sv``
     - 20 of 20 (100.0 %)
     - 8 of 8 (100.0 %)
     - meets the bar
   * - ``wv_pf_calo_slots.sv``
     - 59 of 59 (100.0 %)
     - 26 of 26 (100.0 %)
     - meets the bar
   * - ``wv_pf_counters.sv``
     - 23 of 23 (100.0 %)
     - 6 of 6 (100.0 %)
     - meets the bar
   * - ``wv_pf_ctrl.sv``
     - 157 of 157 (100.0 %)
     - 49 of 50 (98.0 %)
     - meets the bar
   * - ``wv_pf_finalizer.sv``
     - 143 of 143 (100.0 %)
     - 68 of 68 (100.0 %)
     - meets the bar
   * - ``wv_pf_float_code.sv``
     - 5 of 5 (100.0 %)
     - 2 of 2 (100.0 %)
     - meets the bar
   * - ``wv_pf_framer.sv``
     - 76 of 76 (100.0 %)
     - 36 of 36 (100.0 %)
     - meets the bar
   * - ``wv_pf_front.sv``
     - none
     - none
     - no points
   * - ``wv_pf_inverse_table.sv``
     - 130 of 130 (100.0 %)
     - none
     - meets the bar
   * - ``wv_pf_link.sv``
     - 75 of 75 (100.0 %)
     - 28 of 28 (100.0 %)
     - meets the bar
   * - ``wv_pf_pair_unit.sv``
     - 25 of 25 (100.0 %)
     - 12 of 12 (100.0 %)
     - meets the bar
   * - ``wv_pf_pass_core.sv``
     - 54 of 54 (100.0 %)
     - 22 of 22 (100.0 %)
     - meets the bar
   * - ``wv_pf_pass_reader.sv``
     - 67 of 67 (100.0 %)
     - 28 of 28 (100.0 %)
     - meets the bar
   * - ``wv_pf_pkg.sv``
     - none
     - none
     - no points
   * - ``wv_pf_top.sv``
     - none
     - none
     - no points
   * - ``wv_pf_track_slots.sv``
     - 38 of 38 (100.0 %)
     - 16 of 16 (100.0 %)
     - meets the bar
   * - all files of ``rtl/wv_correlator.f``
     - 948 of 948 (100.0 %)
     - 335 of 336 (99.7 %)
     - meets the bar

The missed branch is the arm of the transfer handshake in ``wv_pf_ctrl`` that
holds a transfer when ``psel`` stays high without ``penable`` in the cycle
after its setup cycle. The APB protocol forbids that sequence and the
requester of the bench never makes it, so the branch is left in the count.
The case items of ``wv_pf_inverse_table`` are line points and not branches,
and each of its 128 entries is met. The files ``wv_pf_pkg.sv``, ``wv_pf_front.sv`` and ``wv_pf_top.sv`` have no
points, because they hold declarations, instances and continuous assignments
only.

The arm of the function ``nearer`` in ``wv_pf_link`` that returns the higher
index is the seventh exclusion (see Coverage). The cover point
``wv_cover_pf_link.c_link_to_odd_index`` counts the links that it decides.
The correlator's coverage builds also waive one Verilator warning in
``dv/coverage/exclusions.vlt``. Their line counters sit in the continuous
assignments of the finalizer's cluster adder tree, so Verilator no longer
splits the levels of the tree and reports a combinational loop (UNOPTFLAT)
that the plain build does not see.

Correlator cover points
~~~~~~~~~~~~~~~~~~~~~~~

The cover points are ``cover property`` statements in the modules
``dv/checkers/wv_cover_pf_*.sv``, each bound to the unit of its name, and
those of ``wv_cover_pf_top`` read the receivers' slots and events from the
top. The ``pf_top`` and ``pf_chain`` benches read all of them, and ``pf_core``
reads those of the link and the pass core. ``pf_chain_bdt`` reads none. The
two points that no simulation can reach are listed with their reason in
``dv/coverage/known_misses.list``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - cover point
     - event
     - result
   * - ``wv_cover_pf_top.c_calo_good_frame``, ``c_calo_crc_error``,
       ``c_calo_framing_error``, ``c_calo_lane_id_error``, and the same four
       with ``c_track_``
     - each outcome of a frame on each lane
     - hit
   * - ``wv_cover_pf_top.c_calo_missing_word``, ``c_track_missing_word``
     - a slot of a running frame without a word
     - hit
   * - ``wv_cover_pf_top.c_calo_index_error``, ``c_track_index_error``
     - a word in a running frame whose index is neither the expected one nor 0
     - hit
   * - ``wv_cover_pf_top.c_calo_lost_frame``, ``c_track_lost_frame``
     - a word 0 inside a running frame, which starts early
     - hit
   * - ``wv_cover_pf_top.c_calo_stray``, ``c_track_stray``
     - a word that can start no frame
     - hit
   * - ``wv_cover_pf_top.c_calo_back_dated``, ``c_track_back_dated``
     - a frame that starts back-dated
     - hit
   * - ``wv_cover_pf_calo_slots.c_lane_error_flag``,
       ``c_upstream_error_flag``, ``c_both_flags``
     - a good calo frame with flag bit 0, with flag bit 5, and with both
     - hit
   * - ``wv_cover_pf_calo_slots.c_frame_on_last_word``,
       ``wv_cover_pf_track_slots.c_start_on_last_word``
     - a calo frame and a written track frame that start on their word 15
     - hit
   * - ``wv_cover_pf_top.c_calo_lane_id_at_cutoff``,
       ``c_calo_lane_id_after_cutoff``, and the same two with ``c_track_``
     - a lane-ID register changed by a write whose access cycle is s + 4 of a
       frame, and s + 5
     - hit
   * - ``wv_cover_pf_front.c_window_late_edge``
     - a pass reads a frame whose slot became complete in its start cycle, so
       the frame ended in p − 2 (e = c + W − 1)
     - hit
   * - ``wv_cover_pf_front.c_window_past_late_edge``
     - the good frame of the pass's tick ends in p − 1 (e = c + W) and is still
       being written, so the pass finds no frame
     - hit
   * - ``wv_cover_pf_front.c_window_early_edge``
     - the next frame into the slot under read starts in s = p − 1, so each
       word that it writes lands right after the read of that word (with
       frames back to back the frame read ended in e = c + W − 17)
     - hit
   * - ``wv_cover_pf_front.c_window_past_early_edge``
     - that frame starts in s = p − 2 and writes over the frame of the pass's
       tick in the cycle before the pass, which then finds no frame
       (e = c + W − 18)
     - hit
   * - ``wv_cover_pf_track_slots.c_dropped``, ``c_dropped_one_word_early``
     - a frame dropped from the slot under read, also one that starts in
       s = p − 2
     - hit
   * - ``wv_cover_pf_track_slots.c_written_behind_read``,
       ``c_back_dated_behind_read``
     - words written to the slot under read after their reads, also from a
       back-dated start
     - hit
   * - ``wv_cover_pf_track_slots.c_unused``, ``c_selected_as_written_over``
     - a good frame that no pass read written over, and a frame that a pass
       selects in the cycle in which the next frame starts over it
     - hit
   * - ``wv_cover_pf_track_slots.c_both_slots_waiting``,
       ``wv_cover_pf_pass_reader.c_both_slots_match``
     - both slots complete, good and unread, and both matching a pass
     - hit
   * - ``wv_cover_pf_pass_reader.c_track_frame_missing``, ``c_no_vertex``
     - a pass without a frame, and one that reads a frame without a vertex
     - hit
   * - ``wv_cover_pf_pass_reader.c_calo_error_pass``,
       ``c_calo_error_pass_with_match``, ``c_lane_error_pass``
     - a pass of a calo frame with an input error, also while a slot matches
       its tick, and a pass of a good frame with flag bit 0
     - hit
   * - ``wv_cover_pf_pass_reader.c_track_error_early_edge``,
       ``c_track_error_past_early_edge``, ``c_track_error_late_edge``,
       ``c_track_error_past_late_edge``
     - a pass without a frame after a bad track frame that ended in p − 18,
       p − 19, p − 2 and p − 1
     - hit
   * - ``wv_cover_pf_pass_reader.c_setting_at_cutoff``,
       ``c_setting_after_cutoff``
     - a setting changed by a write whose access cycle is c + W, and
       c + W + 1
     - hit
   * - ``wv_cover_pf_link.c_tie_two_clusters``, ``c_tie_two_jets``
     - a used track at the same smallest ΔR² from two e/γ clusters, and from
       two jets with no cluster in reach
     - hit
   * - ``wv_cover_pf_link.c_link_to_odd_index``
     - a link to an object of odd index, won by the higher index of a pair
     - hit
   * - ``wv_cover_pf_link.c_charged_empty``, ``c_charged_hadron``,
       ``c_electron``, ``c_charged_pile_up``, ``c_fake``
     - each charged candidate type, and a fake track
     - hit
   * - ``wv_cover_pf_link.c_electron_at_limit``, ``c_hadron_above_limit``
     - a PV track linked to a cluster with pT at the electron limit, and one
       above it
     - hit
   * - ``wv_cover_pf_link.c_charged_pt_top``, ``c_charged_pt_saturated``
     - a charged candidate of pT 16,383, and one saturated to it
     - hit
   * - ``wv_cover_pf_finalizer.c_neutral_hadron``, ``c_photon``,
       ``c_neutral_empty``, ``c_neutral_below_out_pt_min``
     - each neutral candidate type, and a neutral emptied by OUT_PT_MIN
     - hit
   * - ``wv_cover_pf_finalizer.c_weight_clamped_zero``,
       ``c_weight_clamped_full``, ``c_weight_exactly_full``,
       ``c_weight_fraction``
     - a PUPPI weight clamped at 0 by a code of α below its zero, clamped at
       256, exactly 256 from the slope, and between 0 and 256
     - hit
   * - ``wv_cover_pf_finalizer.c_residual_negative``,
       ``c_every_cluster_in_jet_window``
     - a residual below zero, and a jet with all eight clusters in its window
     - hit
   * - ``wv_cover_pf_finalizer.c_neutral_pt_top``, ``c_neutral_pt_saturated``
     - a neutral candidate of weighted pT 16,383, and one saturated to it
     - hit
   * - ``wv_cover_pf_pass_core.c_passes_back_to_back``, ``c_pass_after_gap``
     - passes 16 cycles apart, and a pass after idle cycles
     - hit
   * - ``wv_cover_pf_framer.c_frames_back_to_back``,
       ``c_two_headers_pending``
     - output frames back to back, and the header of the next pass taken
       before the charged words of the last
     - hit
   * - ``wv_cover_pf_ctrl.c_error_response``, ``c_unaligned``,
       ``c_unlisted``, ``c_write_to_read_only``
     - PSLVERR, an unaligned and an unlisted address, and a write to a
       read-only register
     - hit
   * - ``wv_cover_pf_ctrl.c_clear_with_puppi_on``, ``c_clear_with_puppi_off``,
       ``c_transfers_back_to_back``
     - a ``CTRL`` write that clears the counters with ``PUPPI_EN`` set and
       with it clear, and transfers without an idle cycle between them
     - hit
   * - ``wv_cover_pf_counters.c_clear_with_frame_count``,
       ``c_clear_with_event_count``, ``c_clear_with_fake_track``
     - a clear in the cycle of an event of a frame counter, of a 16-bit
       counter and of ``FAKE_TRACKS``
     - hit
   * - ``wv_cover_pf_counters.c_event_count_saturated``
     - an event of a 16-bit counter at its maximum
     - hit
   * - ``wv_cover_pf_counters.c_frame_count_saturated``
     - a frame counted by a 32-bit frame counter at its maximum
     - missed, because the counters count at most one frame in 16 cycles,
       so saturation takes 2^36 cycles
   * - ``wv_cover_pf_counters.c_fake_tracks_saturated``
     - a fake track counted by ``FAKE_TRACKS`` at its maximum
     - missed, because at most one fake a cycle is counted, so saturation
       takes 2^32 cycles
   * - ``wv_cover_pf_top.c_reset_during_calo_input``,
       ``c_reset_during_track_input``, ``c_reset_during_output``,
       ``c_reset_during_transfer``, ``wv_cover_pf_pass_reader.c_reset_during_pass``,
       ``wv_cover_pf_pass_core.c_reset_during_tracks``,
       ``c_reset_at_handoff``
     - reset asserted while words arrive on either lane, while a frame
       leaves, during an APB transfer, while a pass reads its tracks, with
       tracks in the pass core's stages and in its hand-off cycle
     - hit
   * - ``wv_cover_pf_top.c_input_first_cycle_after_reset``,
       ``c_access_first_cycle_after_reset``
     - words on both lanes and an APB setup in the first cycle after reset
     - hit
