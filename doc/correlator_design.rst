Weaverville-CTP particle-flow correlator design
===============================================

The correlator is two frame receivers, a front that holds the frames of both
lanes and starts one pass per calo frame, a pass pipeline that takes one track
per cycle through association, sixteen pair units and the link, a finalizer
that runs one arithmetic element over the sixteen objects in the gap between
passes, and a framer. Control sits beside them. This document describes the
units and their timing. What is seen at the ports is given in the correlator
interface specification.

Schedule
--------

Let c be the word-15 slot of a calo frame, W the parameter ``TRACK_WAIT`` and
p = c + W + 1 the start of its pass. Track j of the pass is in each unit in
the cycles below. Passes of calo frames sent back to back follow every 16
cycles, so two ticks are in the pass pipeline at once, and four ticks are
live in the block: one arriving, one complete in its slots, one in the pass
and one in the finalizer.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - work
   * - c + 1
     - calo slots
     - outcome of the calo frame, objects of the frame from c + 2
   * - p + j
     - front
     - selection in p, word j of the selected track slot read
   * - p + 1 + j
     - pass core
     - track j on the reader's output register
   * - p + 6 + j
     - pass core
     - fake decision, accumulators loaded or added
   * - p + 7 + j
     - framer
     - charged candidate j taken
   * - p + 22
     - finalizer
     - hand-off of the accumulators, objects and settings
   * - p + 37 + w
     - framer
     - output word w on the pins, so L = W + 38

Interfaces between units
------------------------

Signals are named source, destination and meaning. The suffix ``r<k>`` marks
a signal that carries track j of a pass in cycle p + k + j, or the hand-off
in p + 22. The types are in ``wv_pf_pkg``. The two frame receivers are the
classifier's, unchanged, and their outputs are described in the candidate
classifier design.

Front
-----

The front (``wv_pf_front``) holds the frames of both lanes and starts one pass
per calo frame. It contains the calo slots (``wv_pf_calo_slots``), the track
slots (``wv_pf_track_slots``) and the pass reader (``wv_pf_pass_reader``).
Both slot units are written from the input register of their frame receiver,
one word a cycle, so a word of a frame with word-0 slot s reaches them at the
end of cycle s + k + 1. The pass reader starts the pass of a calo frame in
p = c + W + 1, selects a track slot in p and reads word j of it in p + j.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - work
   * - s + k + 1
     - calo slots, track slots
     - word k written into the fill slot or the track slot of its frame
   * - f + 1
     - track slots
     - start of a track frame: write or drop, turn, unused and dropped events
   * - s + 16
     - track slots
     - outcome of a track frame written, slot complete from s + 17
   * - c + 1
     - calo slots
     - calo outcome, calo input error, frame moved to the shown slot
   * - c + 2 to c' + 1
     - calo slots
     - objects of the frame on ``front_core_objects`` (c' the next calo
       frame's word-15 slot)
   * - p
     - pass reader
     - selection, settings sampled, header formed, pass events
   * - p + j
     - pass reader
     - word j of the selected slot read
   * - p + 1 + j
     - pass reader
     - track j on ``front_core_track_r1``

Signals between the three units are named as in the rest of the block, with
``calo``, ``slots`` and ``reader`` for the calo slots, the track slots and the
pass reader. The suffix ``r0`` marks the cycle p + j in which word j is read.

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``calo_reader_tick``, ``calo_reader_lane_error``, ``calo_reader_error``
     - tick number, flag bit 0 and calo input error of the calo frame whose
       outcome is known by this cycle, that cycle included
   * - ``reader_slots_busy_r0``
     - a pass reads a track slot in this cycle (p to p + 15 of a pass that
       matched)
   * - ``reader_slots_select_r0``
     - a pass selects a slot in this cycle (p of a pass that matched)
   * - ``reader_slots_slot_r0``, ``reader_slots_word_r0``
     - slot and word read in this cycle
   * - ``slots_reader_track_r0``, ``slots_reader_vertex_r0``
     - the word and vertex at the read address, combinational
   * - ``slots_reader_tick``
     - the tick number of each track slot

Calo slots
~~~~~~~~~~

A calo frame is written word by word into the fill slot, jets from words 0 to
7 and e/γ clusters from words 8 to 14, with their valid bits, the tick
nibbles of words 0 to 3, flag bit 0 from word 7 and flag bit 5 from word 6. At
the outcome, in c + 1, the whole frame moves to the shown slot, word 15 (e/γ
cluster 7) straight from the input register. The valid bits are stored in the
shown slot with the calo input error applied, so ``front_core_objects`` is a
plain register output. The shown slot holds the frame from c + 2 until the
next outcome c' + 1, which covers p + 1 for every W from 0 to 15 although the
next frame fills its slot from c + 2 at the earliest.

The fill and shown pair replaces two slots written in turn. It has the same
register count but needs no slot select on the 16 objects at the output.

A back-dated start skips words 0 to k − 1, which count as zero. The tick
nibbles and flag bit 0 of skipped words are cleared at the first slot, and a
frame that starts on its word 15 has them cleared on the way to the shown slot
as well. Objects of skipped words keep older contents, since the frame has a
framing error and every object is shown invalid. Fields of an invalid object
carry no meaning. Flag bit 5 is held once, because it is read only at the
outcome of the frame being filled.

The calo input error is the outcome not good, or good with flag bit 5.
``front_ctrl_calo_events.upstream_error`` is a good outcome with flag bit 5,
in c + 1. Reset clears the shown valid bits, so no object is valid before the
first calo frame after reset.

The header fields go to the pass reader from the shown slot, except in the
cycle of an outcome, when they come from the fill slot and the outcome. A
pass starts in that cycle only at W = 0, and at W ≥ 1 the next outcome comes
after the pass start.

Track slots
~~~~~~~~~~~

Each of the two track slots holds 16 tracks (bits 42:0 of each word), the
vertex (bits 53:43 of word 0), the tick number and its status: the state
(empty, being written, complete), the good bit of the outcome and the read
mark (``used``), which is set when a pass selects the slot. The status and the
turn are the ``STATUS`` fields.

In cycle f + 1 of a track frame the slot is chosen by the turn. The frame is
dropped when that slot is under read and the pass has not yet read the word
that the frame writes first. In f + 1 the pass reads word d, so p = f + 1 − d
and s = f − k with k the first position, and the rule s < p − 1 is d < k. A
frame that is not dropped sets its slot to being written, clears the good bit
and the read mark and moves the turn. Its later words are written while the
slot that is not next in turn is being written, so a dropped frame writes
nothing without a flag of its own. The outcome in s + 16 sets the slot
complete and its good bit.

Two updates of one slot can fall in the same cycle f + 1. They are resolved
as follows.

.. list-table::
   :header-rows: 1

   * - in cycle f + 1
     - status from f + 2
   * - a pass selects the slot that a frame starting on word 0 in s = p − 1
       writes
     - being written, good bit and read mark clear
   * - a frame starts on its word 15, so f + 1 = s + 16 is also its outcome
     - complete, good bit from the outcome, read mark clear

In the first case the pass reads the old frame, and the new one is written
behind it. The start wins over the selection because the read mark belongs to
the frame being written over. A selection never meets a start on word 15 in
one slot, because such a start is dropped (d = 0 < k = 15).

A frame that starts over a complete, good slot without a read mark, which no
pass selects in the same cycle, raises ``front_ctrl_slot_events.unused``.
``front_ctrl_slot_events.dropped`` marks a dropped frame. Both are in f + 1.

A word written behind a pass reaches the slot at the end of s + k + 1, and the
pass reads it in p + k, so with s ≥ p − 1 every read precedes the write of the
same word. The read port is a combinational select of one of 32 words by slot
and word number, with the vertex of the slot beside it.

Pass reader
~~~~~~~~~~~

The pass start comes W cycles after the calo outcome. A 4-bit count is loaded
with W − 1 at the outcome and the pass starts when it reaches zero. At W = 0
the outcome itself starts the pass. Only one pass can wait at a time, because
outcomes are at least 16 cycles apart.

In p a slot matches when it is complete, good and without a read mark, and
its tick number equals the calo frame's, so a frame is read by one pass at
most. When both match, the slot that is not next in turn is read, which is the
slot written last. The pass of a calo frame with a calo input error matches
no slot, because its tick number cannot be trusted. It holds no slot, so no
frame is dropped against it and both frames stay for later passes, and it
reads zeros as a pass without a match does.

A 4-bit word count runs from 0 in p to 15 in p + 15 and is zero between
passes, which are at least 16 cycles apart, so it also marks the pass as
running. The slot and the match are held from p for the rest of the pass.

.. list-table::
   :header-rows: 1

   * - output
     - loaded
     - contents
   * - ``front_core_track_r1``
     - every read cycle p + j
     - valid, first for j = 0, index j, bits 42:0 of word j, zero without a
       match
   * - ``front_core_vertex``
     - p
     - vertex of the selected slot, zero without a match
   * - ``front_core_cfg``
     - p
     - ``ctrl_front_cfg``
   * - ``front_framer_start_r1``, ``front_framer_header_r1``
     - p
     - tick, ``OUT_LANE_ID`` and the flags below

.. list-table::
   :header-rows: 1

   * - header flag
     - set when
   * - ``lane_error``
     - flag bit 0 of the calo frame is set
   * - ``calo_error``
     - the calo frame has a calo input error
   * - ``track_missing``
     - the calo frame has no calo input error and no slot matched
   * - ``track_error``
     - ``track_missing`` is set and a track outcome that was not good fell in
       p − 17 to p − 1
   * - ``no_vertex``
     - a slot matched and its vertex valid bit is clear

``front_ctrl_pass_events`` is combinational in p and carries the
``track_missing`` and ``no_vertex`` flags of the pass, so a pass of a calo
input error raises neither.

The track input error window covers track outcomes in cycles p − 17 to p − 1,
which is a word-15 slot from p − 18 to p − 2. It counts the receiver's
outcomes, not the slots, so dropped frames are included. A 5-bit count holds
the cycles since the last track outcome that was not good, starts at 1 after
such an outcome and stops at 18, the value after reset. The window is open
when the count is 17 or less in p.

Reset clears the waiting pass, the word count, the slot states, the turn and
the shown valid bits. Slot contents are data and are not cleared.

Storage and timing
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - registers
     - contents
   * - calo slots
     - 951
     - fill slot 461, shown slot 490
   * - track slots
     - 1,439
     - two slots of 16 × 43 track bits, 11 vertex bits and 16 tick bits,
       status 8, turn 1
   * - pass reader
     - 288
     - settings 186, track output 49, header 26, vertex 11, counts and pass
       state 16 (11 at W = 0, which has no wait count)

The longest paths are in p. The selection compares two 16-bit tick numbers
and drives the read address, the drop and unused decisions of a track frame
starting in the same cycle, and the 32-to-1 read select into the track output
register. The calo input error gates the match after the compare and does
not reach the read address. It does reach the busy and select strobes, and
through them the drop, unused and read-mark decisions. At W = 0 it comes from
the calo outcome of the same cycle, which ends in the receiver's CRC compare,
so these decisions follow that compare by a few gates.

Pass core
---------

The pass core takes one track a cycle from the pass reader and works it
against the 16 objects of its pass. It consists of the association stage
(``wv_pf_assoc``), 16 pair units (``wv_pf_pair_unit``), one for each object,
the link (``wv_pf_link``) and the stage copies of objects and settings, all
inside ``wv_pf_pass_core``. Every track of every pass takes the same path, so
the core has no state machine and no stall.

Stages
~~~~~~

Track j of the pass that starts in cycle p is in stage n in cycle p + n + j.
Stage 1 is the pass reader's output register ``front_core_track_r1``.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - 1
     - association
     - used, PV, pT above ``TRACK_PT_MAX``, min(pT, 1023)²
   * - 2
     - pair units
     - ΔR² of each object: two 7-bit differences, two 6-bit squares, one add
   * - 3
     - pair units
     - link-candidate compare, PUPPI window, leading-one normalization, INV(m)
   * - 3
     - link
     - first two levels of the nearest search in each group
   * - 4
     - pair units
     - both halves of pT² × INV(m), registered apart
   * - 4
     - link
     - last level of the search, link, fake and keep decisions
   * - 5
     - pair units
     - sum of the two partial products, two guard bits, shift by e, term dropped
       for pile-up, fakes and cycles without a track
   * - 5
     - link
     - linked object, selection of the linked cluster's G
   * - 6
     - pair units
     - 34-bit add of the term into the sum
   * - 6
     - link
     - linked-pT add, electron test, charged candidate
   * - 7
     - link
     - charged candidate on ``core_framer_charged_r7``

The fake strobe ``core_ctrl_fake_r6`` is a register loaded at the end of
stage 5. The accumulators are written at the end of stage 6, so after track
15 they hold the pass's sums in p + 22, which is the cycle of
``core_final_handoff_r22``. The strobe is track 15 in stage 6, registered.

Signals between the units
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``assoc_core_*_r2``
     - registered association results and track fields of stage 2
   * - ``pair_link_dr2_r3``
     - ΔR² of each object, registered
   * - ``pair_link_candidate_r3``
     - object valid and ΔR² ≤ ``R_EM2`` (e/γ) or ``R_HAD2`` (jets)
   * - ``link_pair_keep_r5``
     - a track is in stage 5, and it is PV and not a fake, registered
   * - ``pair_core_alpha_r7``
     - α of one object, the sum without its two guard bits

The pass core also carries the valid and first bits, the track index and pT²
down the stages. The pair units take pT² and the first bit of stage 6, and
the link takes the valid bits, the first bit and the index.

Stage copies
~~~~~~~~~~~~

With passes back to back the stages hold tracks of two passes at once. Each
stage that reads objects or settings therefore keeps its own copy, which is
loaded at the end of the cycle in which the first track of a pass is in the
stage before. The previous pass's last track is one stage ahead and still
reads the old copy. The association stage reads ``front_core_vertex`` and
``front_core_cfg`` directly, because the front holds them from p + 1 to the
next pass start.

.. list-table::
   :header-rows: 1

   * - copy
     - contents
     - bits
     - loaded at the end of
     - source
   * - ``objects_r2``
     - the 16 objects
     - 480
     - p + 1
     - ``front_core_objects``
   * - stage 3
     - object valid bits, ``RMIN2``, ``R0_2``, ``R_EM2``, ``R_HAD2``
     - 68
     - p + 2
     - ``objects_r2``, ``front_core_cfg``
   * - ``energy_r5``
     - G of the 8 clusters
     - 160
     - p + 4
     - ``objects_r2``
   * - ``ele_tol_shift_r6``
     - ``ELE_TOL_SHIFT``
     - 5
     - p + 5
     - ``front_core_cfg``
   * - hand-off
     - the 16 objects and the whole ``pass_cfg_t``
     - 666
     - p + 6
     - ``objects_r2``, ``front_core_cfg``

The hand-off copy drives ``core_final_objects_r22`` and
``core_final_cfg_r22``. With passes back to back the next pass reloads it at
the end of p + 22, so it still holds this pass in the hand-off cycle, when
``objects_r2`` already holds the next pass.

Association
~~~~~~~~~~~

A track is used when its valid bit is set and its quality is at least
``QUALITY_MIN``. The vertex test takes the exact 11-bit difference of z0 and
vertex z and compares its magnitude with ``DZ_MAX``. A track that is not used
is never PV. The compare of pT with ``TRACK_PT_MAX`` and the 10 × 10 square of
the saturated pT are made here, so that the square is never in series with the
table product.

Pair unit
~~~~~~~~~

The object sits at (4·column + 2, 4·row + 2). ΔR² is registered in stage 3,
where it feeds the link-candidate compare and the PUPPI window (object valid,
ΔR² ≥ 1, ``RMIN2`` ≤ ΔR² ≤ ``R0_2``). The leading one is brought to bit 12 by
shifts of 8, 4, 2 and 1, which give e, and bits 11:5 of the result are m −
128, the index of the INV table. The table (``wv_pf_inverse_table``) is
generated by ``scripts/wv_pf_inverse_table.py`` and holds 128 values of 8
bits. Its output is forced to zero outside the window, so no window bit is
carried further.

Stage 4 multiplies the table value by the low and the high 10 bits of pT²
apart and registers both 18-bit partial products. Stage 5 adds them into the
28-bit product, appends the two guard bits and shifts right by e, which gives
the 30-bit term in units of 2^−10. The term register is loaded with zero when
the keep bit is clear. Stage 6 adds the term into the 34-bit sum, and the
first track of a pass loads the sum with its term instead, so the sum has
neither a clear nor a reset. α on ``pair_core_alpha_r7`` is bits 33:2 of the
sum.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - stage
     - contents
   * - ``pair_link_dr2_r3``
     - 13
     - 3
     - ΔR²
   * - ``exponent_r4``, ``exponent_r5``
     - 4
     - 4, 5
     - e
   * - ``inverse_r4``
     - 8
     - 4
     - INV(m), zero outside the window
   * - ``partial_low_r5``, ``partial_high_r5``
     - 18
     - 5
     - INV(m) times bits 9:0 and bits 19:10 of pT²
   * - ``term_r6``
     - 30
     - 6
     - term, zero when the keep bit is clear
   * - ``sum_r7``
     - 34
     - 7
     - sum of the terms of the pass so far

The keep bit is clear in every cycle without a track in stage 5, so the term
is zero between tracks and the sum holds without an enable. The pair unit's
registers therefore load in every cycle. This keeps the track valid bit and its
fan-out out of the carry chains, and saves the hold multiplexers. The select
between load and add is placed behind the adder, so the first bit, which
drives 544 sum bits, runs in parallel with the carry chain.

Link
~~~~

The nearest search runs over the e/γ clusters and the jets apart, 8 objects of
13-bit ΔR² each, in a tree of three levels. A node passes on its upper input
only when that input is a candidate and its ΔR² is strictly smaller, so ties go
to the lower index. Two levels are in stage 3 and the last in stage 4. Whether
a group has a candidate is the OR of the found bits of its two last nodes, so
the link, fake and keep decisions are made in stage 4 and registered, and the
keep bit reaches the 16 pair units from a register. A track links to the
nearest e/γ cluster when there is one, else to the nearest jet, and an unused
track links to nothing. An unlinked used track with pT above ``TRACK_PT_MAX``
is a fake. Its candidate is empty and its terms are dropped from α.

Stage 5 selects the G of the linked cluster from ``energy_r5``. Stage 6 forms
G + (G >> ``ELE_TOL_SHIFT``) in 21 bits and compares pT with it. The type is
charged pile-up for a used track that is not PV, electron for a PV track
linked to a cluster that passes this test, and charged hadron otherwise. An
unused track or a fake gives 30 zero bits. The 16 linked-pT registers of 20
bits are loaded by the first track and added to otherwise.

Reset
~~~~~

Reset clears the valid and first bits of every stage, the keep bit, the fake
strobe, the charged valid bit and the hand-off strobe. The stage copies, the
pipeline data and the accumulators are not reset. A pass cut by reset leaves
stale sums, which the first track of the next pass loads over. The term
registers are zero from the first clock edge after reset, because the keep bit
is clear then.

Timing and area
~~~~~~~~~~~~~~~

Synthesis builds the adders as ripple chains, about 55 ps a bit at the slow
corner, so the split of the product and the place of the load select are set
by the length of the carry chains. The figures below are at an ideal clock,
with wires estimated by fan-out.

.. list-table::
   :header-rows: 1

   * - synthesis
     - cells
     - registers
     - area
     - worst setup slack of the pass core
   * - pass core alone
     - 25,237
     - 4,146
     - 3,463 µm²
     - +352 ps, 34-bit sum add in stage 6
   * - whole correlator
     - 48,999
     - 10,883
     - 7,233 µm²
     - +302 ps, 34-bit sum add in stage 6

The partial products of stage 4 follow with +373 ps alone and +381 ps in the
whole correlator. The 16 pair units take about half of the registers, and the
stage copies and the hand-off copy about a third.

Checkers
~~~~~~~~

``wv_pf_pass_core_checker`` checks one charged candidate 6 cycles after every
track, the hand-off 21 cycles after each first track with the objects and
settings of the pass start, the fake strobe against the track's pT, the
candidate fields and the pile-up type, the stage copies at the arrival of each
first track and their stability otherwise, and known outputs while valid.
``wv_pf_pair_unit_checker`` recomputes ΔR² and each term from the
specification's formulas, with INV(m) by division and the guard bits as a
factor of 4, keeps its own exact sums, loaded by each first track, and compares
α with its sum divided by 4 after every track. It also checks that α holds in
cycles without a track. The pass core checker checks that the keep bit is clear
in those cycles. ``wv_pf_link_checker`` checks the nearest search against a
plain scan, the electron test, and that each track adds its pT to the linked
sums at most once.

Neutral finalizer
-----------------

The finalizer (``wv_pf_finalizer``) turns the linked-pT sums and α sums of a
pass into the eight neutral hadrons and eight photons of its output frame. It
runs one arithmetic element over the 16 objects, one object per cycle, in the
order jets 0 to 7 and then e/γ clusters 0 to 7. Object i enters stage 1 in
cycle p + 23 + i and leaves on ``final_framer_*`` in p + 28 + i.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - description
   * - ``final_framer_valid``
     - 1
     - object ``final_framer_index`` is on the outputs, in p + 28 + i
   * - ``final_framer_index``
     - 4
     - object i, 0 to 7 for jets and 8 to 15 for e/γ clusters
   * - ``final_framer_candidate``
     - 30
     - the neutral candidate of the object, zero when it is empty

Copy of the pass
~~~~~~~~~~~~~~~~

The core's hand-off is valid in p + 22 only, and the core's own registers
hold the next pass from then on. The finalizer therefore loads its own copy at
the end of p + 22. The sums and the jets sit in chains that shift by one entry
every cycle, so the head of each chain holds the object in stage 1 and no read
multiplexer is needed. The clusters stay in place, because every jet reads all
eight of them. Each cluster keeps peak = max(G, linked pT) in place of G. The
jet sum needs the peak, and the cluster's own residual is peak − linked pT,
which is never negative and equals max(G − linked pT, 0).

.. list-table::
   :header-rows: 1

   * - register
     - size
     - contents
   * - ``copy_sums``
     - 16 × 52
     - linked pT and α of every object, shifting chain
   * - ``copy_jets``
     - 8 × 30
     - valid, row, column and J of every jet, shifting chain
   * - ``copy_eg``
     - 8 × 29
     - valid, row, column and peak of every cluster, loaded at the hand-off
   * - ``copy_cfg``
     - 96
     - ``PUPPI_EN``, both α zeros and slopes, the three pT thresholds

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - window
     - p + 22 + i
     - the clusters inside ±2 rows and ±2 columns of jet i, from the hand-off
       ports for jet 0 and from the second chain entry for the others
   * - 1
     - p + 23 + i
     - sum of the peaks of the covered valid clusters in a balanced adder tree
       (23 bits), energy − linked pT (22 bits, signed), the float code of α and
       max(code − Z, 0)
   * - 2
     - p + 24 + i
     - r = difference − sum, signed on 25 bits and exact for eight clusters,
       R = max(r, 0), and the weight min(256, max(code − Z, 0) · S >> 4), or
       256 with ``PUPPI_EN`` clear
   * - 3
     - p + 25 + i
     - R ≥ ``NEUTRAL_PT_MIN`` or ``PHOTON_PT_MIN`` with the valid bit, and the
       products of R with the two base-16 digits of the weight
   * - 4
     - p + 26 + i
     - the weighted pT, floor(R · w / 256), from the two products
   * - 5
     - p + 27 + i
     - weighted pT ≥ ``OUT_PT_MIN``, saturation to 14 bits and the candidate
       fields (type 4 or 5, η = 4·column + 2, φ = 4·row + 2, charge 0)

The window compare runs one cycle ahead of stage 1 and leaves an 8-bit mask
register, so that stage 1 holds the adder tree alone. The float code is
``wv_pf_float_code``, a priority encoder on bits 3 to 31 of α. A weight of
256 is taken as a high digit of 16 with a low digit of 0, so R · w needs a
21 × 4 and a 21 × 5 multiplier and no bypass.

The valid bits of the stages and the object counter are reset. The data
registers are not, and load in every cycle.

Settings of a pass
~~~~~~~~~~~~~~~~~~

The next hand-off overwrites ``copy_cfg`` at the end of p + 38, while the
clusters of the pass are in stages 2 to 5 until p + 42. Stage 1 reads both α
zeros from the copy, and the jets read their slope and threshold there too.
The settings read after p + 38 are taken into small holds when object 0
enters the stage that reads them.

.. list-table::
   :header-rows: 1

   * - hold
     - loaded at the end of
     - read by
   * - ``PUPPI_EN``, ``SLOPE_PHOTON``
     - p + 23
     - stage 2, p + 24 to p + 39
   * - ``PHOTON_PT_MIN``
     - p + 24
     - stage 3, clusters in p + 33 to p + 40
   * - ``OUT_PT_MIN``
     - p + 26
     - stage 5, p + 27 to p + 42

Output framer
-------------

The framer (``wv_pf_framer``) forms the 16 output words, computes the CRC over
them and sends word w in p + 37 + w. All words run down one hold line of 16
registers of 60 payload bits. The register at depth d holds, in cycle t, the
word that is on ``tx_data`` in cycle t + d. Depth 0 is the output register. A
word is written at the depth that its send cycle gives, and since no two words
are sent in the same cycle, no write ever meets a word already in the line,
whatever the spacing of the passes. Each depth carries a reset valid bit, and
depths 0 to 13 carry the sideband nibble.

Schedule
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - candidates arrive
     - written into the line
     - depth
     - in the CRC
     - sent
   * - w = 0 to 7 (charged)
     - p + 7 + 2w, p + 8 + 2w
     - end of p + 23 + w
     - 13
     - p + 29 + w
     - p + 37 + w
   * - 8 + n, n = 0 to 7 (neutral)
     - p + 28 + 2n, p + 29 + 2n
     - end of p + 29 + 2n
     - 15 − n
     - p + 37 + n
     - p + 45 + n

The charged candidates are kept by track index in a store of 16 × 30 bits.
Word w reads tracks 2w and 2w + 1 in p + 23 + w, and the next pass writes
track j at the end of p + 23 + j at the earliest, so every read sees this
pass. Loading starts in the cycle after track 15 arrives. The even neutral
candidate waits in one 30-bit register for its odd partner. The first neutral
word is the only word written at depth 15.

The CRC reads the line at depth 8, one word a cycle from p + 29 to p + 44, so
consecutive frames never overlap in it and one CRC register suffices. The
block of word w is {w, payload, nibble}, with the nibble zero for words 8 to
15. In p + 44 word 15 is in the CRC and words 8 to 14 are at depths 1 to 7, so
the eight CRC nibbles are written into words 8 to 15 as they move down. Word 8
reaches the output register with the most significant nibble and is sent in
p + 45.

Header
~~~~~~

The header of a pass (tick, ``OUT_LANE_ID`` and flags) arrives with
``front_framer_start_r1`` in p + 1 and is written into one of two entries in
turn. The charged words read it in p + 23 to p + 30 and carry their sideband
nibble down the line: the tick in words 0 to 3, the lane ID in word 4 and the
flags in words 5 to 7, most significant nibble first. The next pass but one
writes the same entry in p + 33 at the earliest. Each entry has a pending bit,
set by the start pulse and cleared when the charged words of its pass are
written. Charged candidates without a pending start write no frame.

The word index on ``tx_data[63:60]`` and the index in the CRC come from two
4-bit counters, which count the valid words at depth 0 and depth 8 and restart
at 0 after a cycle without a word. ``framer_ctrl_frame_out`` is the valid
word with index 0.

Reset
~~~~~

Reset clears the valid bits of the line, the loading state, the header turns
and pending bits and the index counters. A frame on the pins stops at once, and
a pass that started before reset writes nothing after it, because its start
is no longer pending and the core and the finalizer lose their valid bits too.
The stores, the line's data and the CRC register are not reset.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - register
     - bits
   * - finalizer
     - copy of the pass
     - 1,400
   * - finalizer
     - window mask, settings holds, stages and outputs
     - 299
   * - framer
     - hold line, payload, sideband and valid
     - 1,032
   * - framer
     - charged store and even neutral candidate
     - 510
   * - framer
     - headers, CRC register, counters and control
     - 98

Synthesis at the slow corner, at an ideal clock with wire loads by fan-out,
gives 960 µm² and a worst setup slack of +418 ps for the finalizer (the
stage-3 products) and 820 µm² and +901 ps for the framer. The window compare
runs a cycle ahead and the product is split over two stages for timing. The
synthesis maps sums and products to carry chains, and either step in a single
stage leaves under 60 ps of slack.

Control
-------

Control (``wv_pf_ctrl``) is the APB slave, the setting registers and the
counters (``wv_pf_counters``). It follows the classifier's APB rules without
the model window and the commit waits, so every transfer completes in the
cycle after its setup cycle.

APB transfers
~~~~~~~~~~~~~

A transfer is taken in the first cycle in which ``psel`` is high and no
transfer is open, whatever ``penable`` shows. In that cycle, the setup cycle,
one case statement on the whole of ``paddr`` gives the read value, a one-hot
write select and whether the address is listed. An unaligned address matches
no register, so it takes the same arm as an unlisted one. At the end of the
setup cycle the read value (zero for a write or an unlisted address), the
write select (zero for a read) and ``pslverr`` are registered, and ``pready``
rises from the same flop. The access cycle therefore returns the value of the
setup cycle. A write takes ``pwdata`` of the access cycle at its end, through
the registered select.

.. list-table::
   :header-rows: 1

   * - cycle
     - control
   * - setup
     - address decode, read mux, transfer taken
   * - access
     - ``pready`` high, ``prdata`` and ``pslverr`` from flops, write and
       ``COUNT_CLEAR`` at the end of the cycle

Reset clears the open-transfer flop, so ``pready`` is low in reset. A
transfer whose access phase is held across reset is taken again in the first
cycle after reset, which it uses as its setup cycle, and completes in the
second.

Registers
~~~~~~~~~

The pass settings (``CTRL.PUPPI_EN``, ``OUT_LANE_ID`` and ``DZ_MAX`` to
``SLOPE_NEUTRAL``) are held in one ``pass_cfg_t`` register that drives
``ctrl_front_cfg``. The front samples it at each pass start, so a write whose
access cycle is p − 1 or earlier applies to the pass starting in p. The two
receiver lane IDs are registers of their own on ``ctrl_calo_lane_id`` and
``ctrl_track_lane_id``. Every one of these is reset to the value of the
register table. ``ID`` and ``BUILD`` are constants, with W in bits 3:0 and
L = W + 38 in bits 23:16 of ``BUILD``. ``STATUS`` is a read mux over
``front_ctrl_slot_status`` and ``front_ctrl_turn`` with no storage.

A ``CTRL`` write always writes ``PUPPI_EN`` from bit 0, so software that
clears the counters without turning PUPPI off writes 0x3.

Counters
~~~~~~~~

There are 17 saturating up-counters, three frame counters and
``FAKE_TRACKS`` of 32 bits and thirteen event counters of 16 bits. Each takes
a one-cycle event at the end of its cycle.

.. list-table::
   :header-rows: 1

   * - counters
     - event
   * - ``CALO_FRAMES_IN``, ``CALO_CRC_ERR``, ``CALO_FRAMING_ERR``,
       ``CALO_STRAYS``, ``CALO_LOST``
     - ``calo_rx_events`` (``frame_in``, ``crc_error``, ``framing_error``,
       ``stray``, ``lost``)
   * - ``TRACK_FRAMES_IN``, ``TRACK_CRC_ERR``, ``TRACK_FRAMING_ERR``,
       ``TRACK_STRAYS``, ``TRACK_LOST``
     - ``track_rx_events``, the same fields
   * - ``FRAMES_OUT``
     - ``framer_ctrl_frame_out``
   * - ``CALO_UPSTREAM_ERR``
     - ``front_ctrl_calo_events.upstream_error``
   * - ``TRACK_MISSING``, ``NO_VERTEX``
     - ``front_ctrl_pass_events.missing``, ``.no_vertex``
   * - ``TRACK_DROPPED``, ``TRACK_UNUSED``
     - ``front_ctrl_slot_events.dropped``, ``.unused``
   * - ``FAKE_TRACKS``
     - ``core_ctrl_fake_r6``

A ``CTRL`` write with ``COUNT_CLEAR`` set loads every counter with the event
of the access cycle, zero or one, so an event of that cycle is counted after
the clear. Saturation holds a counter whose bits are all one.

Timing and area
~~~~~~~~~~~~~~~

The longest path runs from ``pwrite`` and ``pwdata`` of the access cycle
through the clear select into the counter flops. Synthesis of control alone at
the slow corner gives 408 µm² of standard-cell area in 2,645 cells, 583 of
them registers, with 980 ps of setup slack at 2,353 ps. Of the registers, 336
are counters, 186 the pass settings and 8 the lane IDs. The read value is
registered in the setup cycle, because a read must return the value of that
cycle, and the 32 data flops are not reset.
