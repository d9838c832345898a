Weaverville-CTP design
======================

The block is one pipeline that carries a row of 16 towers per cycle from the
input lanes to the candidate lists, followed by a framer that sends one frame
per tick. Nothing in it stalls, and no lane has backpressure. The whole block
runs on ``clk`` and is reset by ``rst_n`` through one reset synchronizer.

.. code-block:: text

   rx lanes 0-7 --> wv_link_rx --> wv_tower_solver --> wv_window_engine --> wv_cand_builder --> wv_sorter (jets) --+
   (64 b + 4 b)     deskew, CRC,   16 column banks,    horizontal sums,     local maxima,       wv_sorter (e/g) ---+--> wv_framer --> tx lane
                    aligner,       64 multiplies,      partial-sum chains   cuts, H_T                             |
                    verdicts       verdict hold                                                                   |
        |                ^                                     ^                                                  |
        +-- events --> wv_ctrl (APB, registers, staging, commit, counters) -- thresholds, output lane ID ----------+
                         wv_spy (one aligned input lane or the output lane)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - job
   * - link receiver
     - ``wv_link_rx``, ``wv_lane_rx``, ``wv_deskew_fifo``, ``wv_aligner``,
       ``wv_align_startup``, ``wv_tick_vote``, ``wv_crc_pkg``
     - per-lane CRC and framing, deskew, alignment, verdicts, tick records
   * - tower solver
     - ``wv_tower_solver``, ``wv_coef_bank``, ``wv_solver_column``,
       ``wv_verdict_hold``
     - coefficient banks, commit, E and F, verdict hold
   * - window engine
     - ``wv_window_engine``
     - 5 × 5 and 3 × 3 window sums, core row sums
   * - candidate builder
     - ``wv_cand_builder``, ``wv_local_max``
     - thresholds, EM cut, isolation, local maxima, compaction, H_T
   * - sorters
     - ``wv_sorter``
     - sorted top eight of jets and of e/γ clusters
   * - framer
     - ``wv_framer``
     - region sums, output frame, CRC
   * - control
     - ``wv_ctrl``, ``wv_counters``
     - APB registers, counters, staging and spy access
   * - spy buffer
     - ``wv_spy``
     - capture of up to eight frames
   * - wrappers
     - ``wv_ram_sp``, ``wv_reset_sync``
     - one-port RAM, reset synchronizer
   * - register header
     - ``sw/wv_regs.h``
     - register addresses, fields and reset values for software

``wv_top`` connects the units, and ``wv_pkg`` holds the shared types and
constants.

Pipeline
--------

Cycle numbers are relative to t, the cycle in which the read-point lane
presents word 15 of the tick on its pins. A stretch or a skip of the read point
inserts idle cycles between row 15 of one tick and row 0 of the next, and every
later stage sees the same gap. The rows of one tick are always consecutive.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - t + 1
     - word 15 in the lane's input register, CRC of the frame complete,
       word written to the deskew FIFO
   * - t − 13 + k
     - row k read from the FIFOs at the read point (row 15 at t + 2),
       read-side checks, verdicts of the tick registered with row 15
   * - t − 12 + k
     - row k at the solver's coefficient stage, commit copy with row 15
   * - t − 11 + k to t − 9 + k
     - products, rounded sums, clamps
   * - t − 8 + k to t + 2 + k
     - verdict hold
   * - t + 3 + k
     - row k leaves the hold masked and enters the window engine
   * - t + 6 + r
     - windows of centre r, candidate stage A
   * - t + 7 + r
     - candidate stage B, local maxima and compaction of core row r
   * - t + 8 + r
     - sorter merge of core row r, H_T
   * - t + 21
     - frame built, word 0 into the output register
   * - t + 22
     - word 0 on ``tx_data``

Link receiver
-------------

The link receiver (``wv_link_rx``) takes the eight input lanes, checks their
framing, aligns them on one read point and hands the tower solver one raw row
per cycle, with a tick record at the end of every tick. It holds one lane unit
per lane and one aligner.

Each lane unit (``wv_lane_rx``) contains the input register, the CRC engine,
the write-side frame checker, a tracker of the newest word 0, the run-length
counter, the deskew FIFO (``wv_deskew_fifo``) and the read-side checks. The
aligner (``wv_aligner``) owns the read point. It runs the row counter, judges
the searching lanes, decides joins, stretches and skips, and forms the
verdicts, events and tick record. The start-up selection (``wv_align_startup``)
and the tick-number vote (``wv_tick_vote``) are modules of their own inside it.
The rows and the spy words leave through one output register in
``wv_link_rx``.

Write side
~~~~~~~~~~

The input register takes a word in every cycle in which ``rx_valid`` is high.
Its valid bit is reset, so no word is taken while reset is asserted. The CRC
engine folds one 68-bit block per cycle into the CRC state with a flat parity
tree. The tap table is in ``wv_crc_pkg``, which the framer also uses. A word
with index 0 starts from the initial value. The last seven sideband nibbles are
kept in a shift register, so the check of word 15 compares the folded value
with those nibbles and the nibble of word 15 in the same cycle. The result is
written into the FIFO beside the word.

The frame checker follows the word indices. A frame is complete when words 0
to 15 have arrived in order, and good when its CRC and lane ID also match. The
good-frame event and the tick number from words 0 to 3 go to the start-up
selection and the aligner. A word out of order, or a complete frame that is not
good, raises a break event.

One cycle after a good-frame event the lane unit holds the tick number of that
frame and restarts the age of the newest good frame, which counts up to 63. The
run length (0 to 16) counts on when the new frame ends exactly 16 cycles after
the previous good one (age 15 at the event) and its tick number is one higher.
That tick compare is registered one cycle ahead, from the tick number held
since word 3. A break clears the run length.

The word-0 tracker keeps the FIFO position and the age of the newest word 0
that arrived in order. A flag set by a word 15 or a break, and cleared by any
other word, tells whether a word 0 is in order. A word 0 that follows an
in-order word 0 to 14 is a break and is not taken, so a word index corrupted to
0 never becomes a read position, while the word 0 after it is taken.

Deskew FIFO
~~~~~~~~~~~

Each FIFO has nine entries of 69 bits (data, sideband and the CRC result) and a
lap tag per entry. Words are written in turn, and the write and read pointers
carry a lap bit beside the entry address, which counts 0 to 8.

Nine entries is the smallest depth for read delays 1 to 9. A word with read
delay 9 is read in the cycle in which the ninth word after it is written, and
the register file returns the old entry in that cycle, so the later word may
take the entry. A tenth entry would only add a read delay of 10, which the
specification does not allow.

One lap bit is enough. The writer and the reader each move at most one word
per cycle, so a read leaves the valid window one position at a time, and the
first failing read is exactly one lap off and fails the tag. That read already
fails the lane for the tick. The lap tags are reset to the lap before the first
one, so an entry never written fails its read.

The FIFO also keeps its fill, the words written and not yet read, in a register
for the stretch and skip bounds.

Read side
~~~~~~~~~

In every row cycle each lane reads the entry at its read pointer. At row 0 a
joining lane, and every lane that stays in sync at a skip, reads the entry of
its newest word 0 instead, and the pointer follows from there. Both need that
word 0 to have arrived in r − 10 to r − 2 for a row 0 in cycle r, because one
lap bit cannot tell an entry two laps old from a current one. A lane at a skip
without such a word 0 leaves sync at that row 0. The lane unit accumulates two
flags over rows 0 to 14: a failed lap tag, and a read that is not good (lap tag
or word index). It shifts in the tick number from rows 0 to 3 and checks the
lane ID at row 4. The read of row 15 and its CRC result go straight to the
verdict.

At row 15 the frame read is in place when no lap tag failed and the read of
row 15 is good. A lane slips when its frame read is not in place, or when its
CRC matches and a read of rows 0 to 14 was not good or the vote marked its tick
number wrong. A CRC failure of a frame read in place masks every other check.

Aligner
~~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - what the aligner does
   * - idle
     - waits for a good-frame event of an enabled lane, then enters collect
   * - collect
     - records the first good frame of each lane for 16 cycles, selects the
       set and the read-point lane, and counts down to row 0 of the first tick
   * - run
     - reads one row per cycle, or waits out a stretch or skip between two
       ticks

In run the aligner holds a row counter, a gap counter, the in-sync and enable
masks of the tick, the tick number, a count of decisions in a row with a
surplus, and per lane a fresh flag, a class record and two bits that tell
whether the lane was in sync at row 15 of each of the last two ticks read.

The fresh flag of a lane is set by its good-frame event and cleared by a break
and by the read of row 14. Outside run it is cleared in every cycle except the
one before the first row 0, so the first window starts 17 cycles before t.

While row 14 is read, the aligner classifies every lane from registers. The age
of the newest good frame gives the cycles from its word 15 to the decision (age
+ 2), and three 16-bit compares of its tick number with the aligner's number,
less 0, 1 and 2, give the tick difference. The class record holds early, late
or out of range, the distance (the lateness, or −o for an early lane) and the
run-length flag. A lane is ready when it searches, its fresh flag is set and
the tick did not adopt a number.

The decision is made while row 15 is read. The bounds of a stretch by each
lateness 1 to 8 and of a skip by each surplus 1 to 8 are compares of the fill
registers and the early distances against constants. A late lane whose
lateness is allowed is accepted when one of its two in-sync bits or its
run-length flag is set, and waits otherwise. A waiting lane does not bound the
skip. The bounds use the held lanes (in sync, enabled, no lap failure in rows
0 to 14), which come from registers and the lane enables, so the read of row 15
and its CRC bit reach only the verdicts, the events and the in-sync mask, not
the decision. The largest accepted lateness and the largest allowed surplus
are priority picks over eight bits. A skip also needs the surplus count at 2 from the two
decisions before. The gap counter is loaded with the stretch, or with 16 − s
for a skip, and the next tick number is picked from the count plus 1 or plus 2,
both registered at row 13. With no lane held the same logic judges the ready
lanes against the early lanes alone, and no lane waits. Two 8-bit population
counts then compare the refused lanes with the joining lanes plus the enabled
lanes in sync at the start of the tick, and the aligner goes to idle as after a
realign only when the refused lanes are more. ``SKEW_ERR`` counts every refusal
of a decision that does not go to idle. The joins of the next row 0 are
prepared one cycle ahead in a register, so the FIFO read address never depends
on the decision logic.

Start-up selection
~~~~~~~~~~~~~~~~~~

The record of each lane holds the tick number of its frame and the offset of
its word 15 from the first good frame (0 to 15). For every lane i the window of
lanes that lie 0 to 8 cycles after it in extrapolated time is formed from 28
tick-number compares, 56 compares against the tick number less one, and the
offsets. The largest window, with ties broken toward the lowest lane, and its
latest member are found by two three-level tournaments. The results are ready
21 cycles after the first good-frame event, and the first row 0 is read 24 to
39 cycles after it.

Tick-number vote
~~~~~~~~~~~~~~~~

The vote runs while rows 4 to 6 are read. Row 4 compares the 28 pairs of lane
tick numbers and the number of each lane with the count. Row 5 counts the
agreeing lanes that show a number and marks a strict majority of the lanes in
sync. Row 6 selects the adopted number and the tick-number failure of each
lane. All results are registered long before row 15. The vote does not wait
for the CRC of row 15, so a frame whose CRC fails still votes.

Receiver cycles
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - receiver
   * - t
     - word 15 of the read-point lane on the pins
   * - t + 1
     - word 15 in the input register, CRC compared, written into the FIFO
   * - t − 13 + k
     - row k read from the FIFOs and checked
   * - t − 9
     - pairwise tick-number compares (row 4)
   * - t − 7
     - adopted number and tick-number failures registered (row 6)
   * - t + 1
     - row 14 read, searching lanes classified, fresh flags cleared
   * - t + 2
     - row 15 read, verdicts, events and the decision, joins of the next
       row 0 prepared
   * - t − 12 + k
     - ``rx_solver_row`` and the spy words hold row k
   * - t + 3
     - ``rx_solver_rec_valid``, the tick record and the event pulses

Receiver checks
~~~~~~~~~~~~~~~

A bound checker gives every written word a sequence number and follows the
read position of each lane. It asserts that a read that passes the read-side
checks is the next word the lane wrote, that a lane in sync never has more than
nine words outstanding, and that a lane passes a tick only when its 16 words
were written one after another. The row-0 read of a lane in sync that does not
join is judged a cycle later, when the in-sync mask shows whether the lane left
sync at a skip. The checker also asserts one record per tick with row 15,
consecutive rows within a tick, a next tick within 15 cycles, a row 0 spacing
other than 16 only after an announced stretch or skip, a skip spacing of 24
cycles or more, a tick number that counts on by one (two after a skip) unless
adopted, a slip for every lap error of a lane in sync, no slip or framing event
with a CRC event, and a refused lane out of sync.

Tower solver
------------

The tower solver (``wv_tower_solver``) turns each row of raw S and C sums into
E, F and a saturation flag for 16 towers, one row per cycle. It contains 16
column banks of coefficients, 16 column datapaths and the verdict hold, which
delays the solved rows until the lane verdicts of their tick are known.

Column banks
~~~~~~~~~~~~

Each column bank (``wv_coef_bank``) holds the 16 towers of one column, each
with aS, aC, bS, bC (14 bits) and the two pedestals (10 bits), once as staging
and once as active. Both copies are registers and are not reset. A staging
write from control updates one register word (A, B or pedestal) of one tower
at the end of the access cycle. The staging read-back is combinational from the
staging registers and is registered by control in the APB setup cycle.

The active copy is read in one stage, the coefficient stage, where the six
values of every tower of row k are taken together with the raw row and carried
down the datapath with it. A row can therefore never mix two coefficient sets.

Commit
~~~~~~

A commit request sets the pending bit, which is visible from the next cycle.
The copy of all staging registers to the active registers is made in one
cycle, at the end of a cycle in which the pending bit is set and either

* row 15 is in the coefficient stage (cycle t + 3 of its tick), or
* the aligner is not in run and no row is in the coefficient stage.

The second condition gives the copy at the end of the cycle after the request
when the aligner is idle or collecting. A row still in the coefficient stage
out of run holds the copy back until row 15, so a tick that is being read when
the aligner leaves run keeps one set. The copy takes the staging contents from
before a write in the same cycle, so that write lands in staging only.

The copy clears the pending bit, increments the 8-bit epoch, which wraps, and
sets the configured bit. Both are reset. A commit request in the copy cycle
sets the pending bit again.

``solver_ctrl_copy`` is high in the copy cycle. Control completes a held
write on it, so the write lands in the copy cycle itself. The copy cannot be
predicted a cycle ahead out of run, because the aligner can enter run in the
cycle after a request and so move the copy to row 15 of the first tick.

The epoch and configured bit of the set in use are taken when row 0 of a tick
passes the coefficient stage. They complete the tick record when the receiver
delivers it with row 15.

Datapath
~~~~~~~~

Each column datapath (``wv_solver_column``) has four register stages. Every
register loads only when the row in the stage before it is valid. The row
valid bit and row number travel beside the columns in reset registers.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle of row k
     - logic
     - registered result
   * - coefficient
     - t − 12 + k
     - active bank read, s = S_raw − pedestal S and c = C_raw − pedestal C
       (16-bit signed), saturation flag
     - s, c, saturation, aS, aC, bS, bC
   * - product
     - t − 11 + k
     - s and c cut into two 8-bit slices (the upper one signed), each
       coefficient into two 7-bit slices, and the slice products combined into
       four differences for e (s_q·aS_r − c_q·aC_r) and four for f
       (c_q·bC_r − s_q·bS_r)
     - eight 17-bit signed slice differences
   * - sum
     - t − 10 + k
     - the four slice differences of e shifted by 8q + 7r, plus 2^12, in 31
       bits, and the same for f, arithmetic shift right by 13
     - two 18-bit signed quotients
   * - clamp
     - t − 9 + k
     - E to 0 … 65535, F to 0 … E
     - E, F, saturation
   * - hold
     - t − 8 + k to t + 2 + k
     - 11-row shift
     - the row in the next hold register
   * - exit
     - t + 3 + k
     - mask of failing lanes
     - none, ``hold_engine_row`` is combinational from the last hold register

The products are exact. s lies between −1023 and 32767, so every product fits
30 signed bits, and e and f fit 31 bits. Adding 2^12 and shifting right by 13
bits gives floor((e + 2^12) / 2^13), the one rounding of the solve, with no
divide. E is clamped first, and F is then clamped to the clamped E. The
products are cut into slices so that the product stage holds only 8-bit by 7-bit
products and 17-bit differences, and the sum stage one 31-bit add of four
terms.

Verdict hold
~~~~~~~~~~~~

The verdict of tick T arrives from the receiver in cycle t + 3, together with
row 15 at the coefficient stage. Row 0 must leave the hold in that same cycle,
so the delay from the coefficient stage to the exit is 15 cycles, of which the
datapath takes 4 and the hold 11.

The hold is a plain shift structure of 11 rows of 16 towers (E, F and
saturation, 33 bits each). Its data registers load only when the row before
them is valid and are not reset. Only the valid bits and row numbers are reset.

The receiver holds its record register from the cycle after row 15 is read
until the next tick's row 15, so its lane-fail mask is valid at the exit for
all 16 rows of the tick. The hold masks with it directly, and the tower of
column c leaves as zero (E, F and the saturation flag) when lane c/2 has failed.
Nothing else sits between the hold registers and the window engine's adders,
which keeps the record select and the row valid off that path. Towers of an
unconfigured tick are zeroed as they enter the hold, from a configured bit that
travels with each row from the coefficient stage. Towers of an idle cycle carry
no meaning, and the window engine ignores them.

A record register loads the complete tick record (receiver fields, epoch and
configured bit) when ``rx_solver_rec_valid`` is high. In that cycle the
register still holds the previous tick, so the record for row 0 is taken
straight from the receiver, and rows 1 to 15 use the register.
``hold_engine_rec`` shows the record of the tick whose row is at the exit, from
t + 3 until row 0 of the next tick leaves.

Solver checks
~~~~~~~~~~~~~

The bound checker of the solver asserts that every commit request gives one
copy, that a copy is made only with row 15 at the coefficient stage or out of
run with no row there, and that a pending commit is applied before a 16th row
passes the coefficient stage. It asserts that the
epoch steps by one per copy, that the exit delay is 15 cycles for every row,
that every row leaves with the epoch of the set it read, and that failing
lanes and unconfigured ticks show zero towers.

Back end
--------

The back end turns the masked tower rows that leave the verdict hold into the
output frame. It is built from the window engine (``wv_window_engine``), the
candidate builder (``wv_cand_builder``, with two instances of
``wv_local_max``), two sorters (``wv_sorter``, one for jets and one for e/γ
clusters) and the framer (``wv_framer``). Every unit takes one row per cycle,
and none of them stalls.

Window engine
~~~~~~~~~~~~~

The engine takes the structure of the streaming block matcher in the thesis
chapter "Descrizione dell'architettura del sistema" (system architecture of a
video stabilizer), section "Calcolo dei vettori di moto". Its row buffer holds
partial sums of the windows in progress, never towers, and every arriving row
updates all the windows it touches. The block matcher shares one adder among
many windows in the gap between samples. At one row per cycle there is no such
gap here, so every column has its own chain. Row k is on ``hold_engine_row``
in cycle t + 3 + k, already masked by the hold.

For each centre column c (2 to 13) the three middle towers are first reduced
to carry-save form (a sum and a carry word). The 5-wide sum adds the outer two
towers to that pair and the 3-wide sum uses the pair as it is, so the 3-wide
sum is shared as the inner part of the 5-wide one. Each column keeps a chain
of partial sums that covers one to four rows for the 5 × 5 jet windows and one
to two rows for the 3 × 3 windows (E and F separately). In every valid cycle
each chain register takes the register before it plus the new horizontal
terms, and the last add completes one window. Each chain add is one
carry-save tree followed by one carry-propagate adder of at most 21 bits. A
saturation chain of OR gates runs beside each sum chain.

The jet window of centre r completes with row r + 2 and the 3 × 3 windows with
row r + 1. The 3 × 3 results wait one row in a register, so all three sums of
centre r appear together in cycle t + 6 + r on ``engine_cand_windows``. The
window row is valid for input rows 4 to 15 only (centres 2 to 13). The first
chain register is loaded, not added to, at every row, so a window never
includes a row of the previous tick.

The engine also sums E and F over the ten core towers of every row and passes
the two row sums to the framer with the row number, in cycle t + 4 + k. With
``EG_EN`` = 0 the G and F3 chains are not built and their outputs are zero.

Candidate builder
~~~~~~~~~~~~~~~~~

The builder works on the window row of centre r in two stages.

Stage A (cycle t + 6 + r) compares every core window with the thresholds: J
with ``JET_THR`` and ``HT_THR``, G with ``EG_THR``, the EM cut
256·F3 ≥ t·G as an exact 28-bit compare (the product t·G stays in carry-save
form and only the sign of the difference is resolved), and the isolation J ≤ G + ``ISO_THR``
in 22 bits. The horizontal neighbour compares of the row are made here as well.
The thresholds are taken from ``ctrl_cand_thresholds`` into the builder's own
register at the end of cycle t + 8, when centre row 2 is in stage A. No core
row of the previous tick is then left in either stage, so every candidate of a
tick uses one set.

Stage B (cycle t + 7 + r) holds row r while the engine presents row r + 1. The
vertical compares between the two rows are made once. Their results serve row
r as compares with its later neighbours in this cycle, and are registered for
row r + 1, where they are the compares with its earlier neighbours. Each
unordered pair of neighbouring windows is therefore compared exactly once
(11 horizontal and 32 vertical compares per row and per sum). A window is a
maximum when it is strictly greater than its four earlier neighbours and at
least equal to its four later ones. Two neighbouring windows can never both be
maxima, so the maxima of a core row are compacted into five slots by column
pair, (3, 4), (5, 6), (7, 8), (9, 10) and (11, 12), with a 2:1 select per
pair.

The slots of core row r are registered and presented to both sorters in cycle
t + 8 + r, with a first-row strobe for row 3 and a last-row strobe for row 12.
In the same cycle the builder adds the J of every jet slot that passed
``HT_THR`` into H_T, which therefore covers every jet of the tick, sent or
not. The five slots and the running total are added in carry-save form and
resolved by a carry-select add. No two maxima touch, so at most 25 jets fit in the core and H_T fits 26
bits.

Sorters
~~~~~~~

A sorter merges up to ``NUM_INPUTS`` new slots into a list of ``LIST_LENGTH``
entries in one cycle. It is parameterized in slot type, list length, inputs
per cycle and key width, and both instances use a list of 8 and 5 inputs, with
a key of 21 bits for jets and 20 bits for e/γ clusters. A jet slot
(``jet_cand_t``) holds the value, row, column and saturation flag. An e/γ slot
(``cand_t``) adds the isolation flag and F3, which only the e/γ words of the
frame carry. The merge is a closed loop,
because the list after row r is the old list of row r + 1 in the next cycle.

Each old entry is compared with each new slot (40 compares) and the new slots
among themselves (10 compares), each a prefix tree over the key. The place of
an old entry at place i is i plus the number of new slots that beat it. The
list is sorted with its valid entries first, so the number of old entries that
beat a new slot is read where the old entries' wins end, and its place is that
number plus the new slots ahead of it. Both counts are kept one-hot, and place
k of the new list selects the one valid entry whose place is k. An old entry wins a
tie against a new slot, and a lower slot wins against a higher one. The rows
arrive in order and the slots are in column order, so this is exactly the
specified order of value, then row, then column. The list is dropped at the
first core row, and empty places carry zeros, so unused words of the frame are
zero.

The list of row 12 is in the
register in cycle t + 21 and stays there until the merge of core row 3 of the
next tick.

Framer
~~~~~~

The framer accumulates region E_T and electromagnetic E_T from the row sums of
core rows 3 to 12 (23 bits each, no saturation). It keeps its own copy of the
tick record, taken from ``hold_engine_rec`` when the sums of row 12 arrive
(cycle t + 16), because the hold moves on to the next tick before the lists
are final.

In cycle t + 21, when the jet sorter reports its final list, the framer builds
the 16 words from the two lists, the three sums and the record. Word 0 goes
into the output register, and words 1 to 15 go into the frame store together
with the tick number, ``TX_LANE_ID`` and the output flags. In the same cycle
the CRC register takes the blocks of words 0 and 1, and in each of the next
seven cycles two more blocks from the store, so the CRC covers all 16 words
when word 8 is loaded into the output register. Word 0 is on the pins in cycle
t + 22, with ``framer_ctrl_frame_sent`` high for that cycle, and words 1 to 15
follow in consecutive cycles. ``tx_valid`` is low during reset and between
frames, and the data and sideband outputs keep the last word while it is low.

Back-end cycles
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - operation
   * - t + 3 + k
     - window engine
     - row k: horizontal sums and chain adds, registered
   * - t + 4 + k
     - window engine
     - core row sums of row k to the framer
   * - t + 6 + r
     - window engine
     - windows of centre r (r = 2 to 13) visible
   * - t + 6 + r
     - candidate builder
     - stage A of row r: threshold compares, EM cut, isolation, horizontal
       compares
   * - t + 8
     - candidate builder
     - thresholds sampled at the end of the cycle
   * - t + 7 + r
     - candidate builder
     - stage B of row r: vertical compares, local maxima, pair compaction
   * - t + 8 + r
     - sorters, candidate builder
     - merge of the slots of core row r (list dropped at r = 3), H_T
       accumulation
   * - t + 16
     - framer
     - tick record taken from the hold
   * - t + 21
     - framer
     - final lists, frame built, word 0 into the output register, CRC of
       words 0 and 1
   * - t + 22 to t + 28
     - framer
     - CRC of words 2 to 15, two a cycle
   * - t + 22 to t + 37
     - framer
     - words 0 to 15 on the pins

Back-end widths
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
   * - 3-wide E or F sum
     - 18
   * - 5-wide E sum
     - 19
   * - jet partial sums, one to four rows
     - 19, 20, 20, 21
   * - J
     - 21
   * - G, F3
     - 20
   * - core row sum of E or F
     - 20
   * - EM cut operands (256·F3, t·G)
     - 28
   * - isolation compare (J, G + ``ISO_THR``)
     - 22
   * - region E_T, electromagnetic E_T
     - 23
   * - H_T
     - 26

Control
-------

Control (``wv_ctrl``) is the APB slave of the block. It holds the software
registers and the counters, forwards staging accesses to the solver and spy
reads to the spy buffer, and passes the write pulses of ``CTRL`` and
``SPY_CTRL`` to the units that act on them. The counters are a module of their
own (``wv_counters``) inside control.

Transfer timing
~~~~~~~~~~~~~~~

Every transfer is decoded in its setup cycle. ``pready``, ``pslverr`` and the
read data are registered at the end of that cycle, so a transfer completes in
its first access cycle unless it must wait for a commit. For a write that can
wait, ``pready`` is formed in the access cycle from the registered decode and
the commit state of that cycle.

.. list-table::
   :header-rows: 1

   * - cycle
     - control
   * - setup (s)
     - address decoded, error found, read data selected and registered.
       A staging read drives ``ctrl_solver_stage_read_tower`` and
       ``ctrl_solver_stage_read_word`` and registers
       ``solver_ctrl_stage_rdata``. A spy read pulses ``ctrl_spy_read``.
   * - access (s + 1)
     - write strobes from the registered decode with ``pwdata``. The pulses
       ``ctrl_rx_realign``, ``ctrl_solver_commit``, ``ctrl_solver_stage_write``
       and ``ctrl_spy_arm`` are combinational in this cycle. A spy read takes
       ``prdata`` straight from the RAM output.

The spy read path is the one exception to registered read data. The RAM read is
issued in the setup cycle and its output register holds the entry in the
access cycle, where a registered select picks the 32-bit slice. ``prdata`` is
therefore a mux of two register outputs.

An access cycle whose setup cycle control has not seen, which is the case for a
transfer that spans reset, is taken as a setup cycle. Such a transfer completes
in the second cycle after the block leaves reset and returns the register value
of the first.

Waits for a commit
~~~~~~~~~~~~~~~~~~

A staging write, or a ``CTRL`` write with ``COMMIT`` set, is marked in its
setup cycle. In each of its access cycles it gets ``pready`` when no commit is
pending (``STATUS.COMMIT_PENDING`` clear) or when the cycle is the copy cycle
(``solver_ctrl_copy`` high), so it waits exactly while a commit is pending
before the copy cycle and completes in the copy cycle. The path from the
solver's pending bit and the receiver's row registers to ``pready`` is a few
gates long. Reads, including staging reads, and all other writes never wait.

A commit request that completes in the copy cycle finds the pending bit still
set, and the solver must not receive a request then. Control registers the
request and pulses ``ctrl_solver_commit`` in the next cycle, when the pending
bit has fallen. ``STATUS.COMMIT_PENDING`` is the OR of the pending bit of the
solver and this one-cycle deferral, so software sees the commit pending from
the cycle after its transfer. A staging write whose setup falls in the deferral
cycle is handled like any other. Commit requests sent back to back can be
deferred one after another, out of run as well, each completing in the copy
cycle of the one before.

Address decode
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - addresses
     - decode
     - error when
   * - single registers
     - full compare of ``paddr``
     - ``SPY_CTRL`` in the build without the spy buffer
   * - 0x0100 to 0x017F
     - lane ``paddr[6:4]``, counter ``paddr[3:2]``
     - never
   * - 0x1000 to 0x1FFF
     - column ``paddr[11:8]``, row ``paddr[7:4]``, word ``paddr[3:2]``
     - word 3
   * - 0x2000 to 0x27FF
     - entry ``paddr[10:4]``, word ``paddr[3:2]``
     - word 3, a read while ``BUSY`` is set, or the build without the spy
       buffer

Every other address, and every address with ``paddr[1:0]`` not zero, answers
with PSLVERR. An error transfer writes nothing, pulses nothing and reads zero.
Writes to read-only registers, the counters and the spy window complete
without error and change nothing. The thresholds ``EG_THR``, ``EM_CUT`` and
``ISO_THR`` stay readable and writable in the build without the e/γ path.

Registers and pulses
~~~~~~~~~~~~~~~~~~~~

``LANE_EN``, ``TX_LANE_ID``, the five thresholds and the source and length
fields of ``SPY_CTRL`` are registers with reset values and drive their
outputs directly. The candidate builder samples ``ctrl_cand_thresholds`` as a
whole at its own tick boundary, so control needs no shadow copy. ``REALIGN``,
``COMMIT``, ``COUNT_CLEAR`` and ``ARM`` are pulses in the access cycle and read
zero. ``BUILD`` is built from the parameters and ``wv_pkg::LATENCY``.
``STATUS`` is read from the receiver and solver outputs in the setup cycle.

Counters
~~~~~~~~

Every counter saturates at its largest value. ``COUNT_CLEAR`` loads every
counter with its event of the same cycle, so an event in the clear cycle reads
1 afterwards.

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - event
   * - ``CRC_ERR[k]``
     - 16
     - ``rx_ctrl_lane_events[k].crc``
   * - ``FRAMING_ERR[k]``
     - 16
     - ``rx_ctrl_lane_events[k].framing``
   * - ``SLIP[k]``
     - 16
     - ``rx_ctrl_lane_events[k].slip``
   * - ``SKEW_ERR[k]``
     - 16
     - ``rx_ctrl_lane_events[k].skew``
   * - ``FRAMES_SENT``
     - 32
     - ``framer_ctrl_frame_sent``
   * - ``ADOPTIONS``
     - 16
     - ``rx_ctrl_adopt``
   * - ``STRETCHES``
     - 16
     - ``rx_ctrl_stretch``

Control checks
~~~~~~~~~~~~~~

``dv/checkers/wv_ctrl_checker.sv`` is bound to every instance of ``wv_ctrl``.

.. list-table::
   :header-rows: 1

   * - property
     - rule
   * - ``a_ready_low_in_reset``
     - ``pready`` low in every reset cycle after the first sampled edge
   * - ``a_ready_only_in_access``, ``a_error_only_with_ready``
     - ``pready`` only in an access cycle, ``pslverr`` only with ``pready``
   * - ``a_read_no_wait``
     - a read completes in its first access cycle
   * - ``a_write_waits_only_for_commit``
     - a write with no commit pending or requested completes in its first
       access cycle
   * - ``a_wait_only_before_copy``
     - a transfer waits only while a commit is pending and the cycle is not
       the copy cycle
   * - ``a_wait_bounded``
     - no transfer waits 64 cycles
   * - ``a_error_reads_zero``
     - an error read returns zero
   * - ``a_commit_not_pending``
     - no commit pulse while the solver shows a commit pending
   * - ``a_stage_write_in_access``, ``a_stage_write_pending_in_copy``
     - a staging write only in a completing write, and while a commit is
       pending only in the copy cycle
   * - ``a_commit_request_pending_in_copy``
     - a commit request completes while a commit is pending only in the copy
       cycle
   * - ``a_spy_read_idle``
     - no spy RAM read while a capture runs
   * - ``a_*_no_wrap``, ``a_*_step``, ``a_*_clear``
     - every counter steps by at most one, holds at its largest value, and
       reads at most 1 after a clear

Spy buffer
----------

The spy buffer (``wv_spy``) records one stream into a 128 × 68-bit RAM. The
stream is one of the aligned input lanes (``rx_spy_words[k]``, frame start at
``rx_spy_row`` = 0) or the output lane (``tx_data`` and ``tx_sideband``, frame
start at word index 0). A source of 9 or more selects no stream. The unit is
built only when ``SPY_EN`` = 1.

Capture
~~~~~~~

``ctrl_spy_arm`` sets ``BUSY``, clears ``DONE`` and resets the write address.
The source and frame count are taken from the register in the cycle after the
arm, when the register holds the value written with ``ARM``, and are held until
the next arm. A ``SPY_CTRL`` write without ``ARM`` during a capture changes the
register but not the capture. A source of 9 or more leaves ``BUSY`` set until
the next arm.

.. list-table::
   :header-rows: 1

   * - cycle
     - spy buffer
   * - a
     - ``ctrl_spy_arm``, and the stream word of this cycle is dropped
   * - c
     - selected stream word registered (stage 1)
   * - c + 1
     - written to the RAM when the capture is running or the word starts a
       frame. The write of entry 16·(f + 1) − 1, where f is the frames
       field, clears ``BUSY`` and sets ``DONE``.

The first word recorded is therefore a frame start that is on the stream in a
cycle after the arm cycle. ``ARM`` during a capture restarts it from entry 0.
Entries past the last word written keep older contents.

RAM port
~~~~~~~~

The RAM has one port. A capture write uses it while ``BUSY`` is set, and
control refuses spy reads in that time, so the two never meet. The spy buffer
still gives the write priority and ignores ``ctrl_spy_read`` while ``BUSY`` is
set. ``spy_ctrl_rdata`` is the RAM output, valid in the cycle after
``ctrl_spy_read``.

Wrappers
--------

RAM wrapper
~~~~~~~~~~~

``wv_ram_sp`` is a one-port RAM of ``DEPTH`` words of ``WIDTH`` bits with a
registered read. A cycle with ``enable`` and ``write_enable`` writes ``wdata``,
and a cycle with ``enable`` alone loads ``rdata`` with the addressed word in the
next cycle. ``rdata`` is undefined after a write cycle and holds its value
while ``enable`` is low. There is no write mask and no reset.

Without the define ``WV_SYNTH_MACROS`` the wrapper is a behavioural array. With
it, an array of more than 4,096 bits is built from ``fakeram7_128x64`` macros
of the ASAP7 platform, one per 64 bits of width, and the remaining low bits
are kept in a register array. A depth other than 128 with more than 4,096 bits
stops elaboration. The spy array maps to one macro for the data bits (67:4)
and a 128 × 4 register array for the sideband.

The simulation model of the macro, ``dv/models/wv_fakeram7_128x64.sv``, has the
macro's own module and pin names (``clk``, ``ce_in``, ``we_in``, ``addr_in``,
``wd_in``, ``rd_out``). It belongs to the testbench, not to the RTL lists. The
elaboration check reads it as a black box, and synthesis never reads it,
because the macro comes from its Liberty file.

Reset synchronizer
~~~~~~~~~~~~~~~~~~

``wv_reset_sync`` is two flops reset asynchronously by ``rst_n``, the first
loading 1 and the second loading the first. ``rst_sync_n`` falls with
``rst_n`` and rises on the second rising edge of ``clk`` after ``rst_n``
rises. Every unit takes ``rst_sync_n`` as its ``rst_n``.

Register header
---------------

``sw/wv_regs.h`` gives every register address (``WV_ID`` to ``WV_SPY_CTRL``,
and ``WV_CRC_ERR(k)``, ``WV_COEF_A(r, c)``, ``WV_SPY_LO(e)`` and the like for
the arrays), every field as a ``_SHIFT`` and ``_MASK`` pair, and every reset
value as ``_RESET``. ``BUILD`` has one reset value per build. Every value is a
plain unsigned integer literal or an expression of other ``WV_`` macros.

Storage
-------

Storage is in flip-flops, except the spy data bits, which synthesis places in
one RAM macro. Data storage is not reset, and the reset column names what is.

.. list-table::
   :header-rows: 1

   * - unit
     - storage
     - bits
     - reset
   * - link receiver
     - deskew FIFOs, 8 × 9 × 69
     - 4,968
     - no
   * - link receiver
     - lap tags, 8 × 9
     - 72
     - yes
   * - link receiver
     - input registers, 8 × 69
     - 552
     - valid bit only
   * - link receiver
     - CRC state, nibble history and word place, 8 × 64
     - 512
     - place only
   * - link receiver
     - tick numbers of the write and read sides and of the newest good frame,
       8 × 48
     - 384
     - no
   * - link receiver
     - newest good frame age, run length, break and tick-compare flags, 8 × 13
     - 104
     - all but the compare flag
   * - link receiver
     - output register, 8 × 68 with row and valid
     - about 550
     - valid bit only
   * - link receiver
     - start-up records and selection
     - about 390
     - lock bits only
   * - link receiver
     - pointers, ages, aligner, lane classes and vote state
     - about 590
     - control state
   * - tower solver
     - staging copy, 256 × 68
     - 17,408
     - no
   * - tower solver
     - active copy, 256 × 68
     - 17,408
     - no
   * - tower solver
     - datapath registers, 16 × 296
     - 4,736
     - no
   * - tower solver
     - verdict hold, 11 × 16 × 33
     - 5,808
     - no
   * - tower solver
     - row valid and number, record, epoch, configured bit, pending bit
     - 137
     - yes
   * - window engine
     - partial-sum and saturation chains, 3 × 3 alignment row, core row sums
     - about 3,200 (1,300 with ``EG_EN`` = 0)
     - valid bits only
   * - candidate builder
     - thresholds, stage A row and flags, kept compares, slots, H_T
     - about 1,400 (600 with ``EG_EN`` = 0)
     - valid bits and thresholds
   * - sorters
     - jet list 8 × 31, e/γ list 8 × 51
     - about 660 (250 with ``EG_EN`` = 0)
     - valid bits only
   * - framer
     - region sums, tick record, frame store, CRC, output register
     - about 900 (500 with ``EG_EN`` = 0)
     - valid bits and word counter
   * - control
     - software registers (``LANE_EN``, ``TX_LANE_ID``, thresholds, spy
       source and length)
     - 110
     - yes
   * - control
     - lane counters 32 × 16, ``FRAMES_SENT`` 32, ``ADOPTIONS`` and
       ``STRETCHES`` 2 × 16
     - 576
     - yes
   * - spy buffer
     - 128 × 68 RAM, one 128 × 64 macro and a 128 × 4 register array
     - 8,704
     - no

Budgets
-------

The latency from word 15 of the read-point lane on the pins to word 0 on
``tx_data`` is 22 cycles, against 24 allowed. The last row of a tick sets it.
Row 15 is read at t + 2, leaves the verdict hold at t + 18, completes the
candidates of core row 12 at t + 19 and is merged into the lists at t + 20,
and the frame is built at t + 21.

The area targets are 0.12 mm² of standard-cell area for the default build and
0.08 mm² for the stripped build. The figures reported by ``make synth`` for
both builds are given in the README.
