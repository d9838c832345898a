Weaverville-CTP interface specification
=======================================

Weaverville-CTP is a trigger processor for one 16 × 16-tower region of a
dual-readout calorimeter. Every tick it receives the scintillation (S) and
Cherenkov (C) sums of 256 towers on eight input lanes, solves each tower for its
transverse energy E and its electromagnetic part F, and sends the eight highest
5 × 5 jets and the eight highest 3 × 3 e/γ clusters of the 10 × 10 core on one
output lane, with region sums. Every tick that the block reads produces exactly
one output frame, at a fixed latency.

This document gives everything that can be seen at the ports and registers.
Rows are φ (0 to 15) and columns are η (0 to 15). The core is rows 3 to 12 and
columns 3 to 12. All widths are in bits, and all values are unsigned unless
stated otherwise.

Clock and ports
---------------

The block runs on one clock, ``clk``, nominally 425 MHz. A tick is 16 cycles.
All inputs are sampled and all outputs are driven on the rising edge of
``clk``. Every output is driven from registers, with no combinational path
from an input. Two outputs pass a few gates after their registers: ``prdata``
of a spy read selects a slice of the RAM output register, and ``pready`` of a
write that can wait for a commit combines the decode with the commit state of
the access cycle.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``rx_valid``
     - in
     - 8
     - bit k: lane k presents a word in this cycle
   * - ``rx_data``
     - in
     - 8 × 64
     - ``rx_data[k]``: data word of lane k
   * - ``rx_sideband``
     - in
     - 8 × 4
     - ``rx_sideband[k]``: sideband nibble of lane k
   * - ``tx_valid``
     - out
     - 1
     - the output lane presents a word
   * - ``tx_data``
     - out
     - 64
     - output data word
   * - ``tx_sideband``
     - out
     - 4
     - output sideband nibble
   * - ``psel``
     - in
     - 1
     - APB select
   * - ``penable``
     - in
     - 1
     - APB enable
   * - ``pwrite``
     - in
     - 1
     - APB write
   * - ``paddr``
     - in
     - 16
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error response

``rx_data`` and ``rx_sideband`` are packed arrays indexed by lane first.

Build options
-------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - effect when 0
   * - ``EG_EN``
     - 1
     - No e/γ windows, candidates or sorter. Output words 8 to 15 carry a zero
       payload. F and the electromagnetic E_T sum stay. ``EG_THR``,
       ``EM_CUT`` and ``ISO_THR`` stay readable and writable but have no
       effect.
   * - ``SPY_EN``
     - 1
     - No spy buffer. ``SPY_CTRL`` and the spy window answer with PSLVERR.

The stripped build has both parameters at 0. ``BUILD`` shows the options.

Lane framing
------------

Input and output lanes use the same framing. A frame is one tick of 16 words,
one word per cycle while ``valid`` is high.

.. list-table::
   :header-rows: 1

   * - field
     - position
     - content
   * - word index
     - ``data[63:60]``
     - 0 to 15. On an input lane it is the row. On the output lane it is the
       word number.
   * - payload
     - ``data[59:0]``
     - Input lane k carries the tower of column 2k in bits 29:0 and the tower
       of column 2k+1 in bits 59:30. A tower is S in its low 15 bits and C in
       its high 15 bits. The output payload is given under Output frame.
   * - tick number
     - sideband of words 0 to 3
     - 16 bits, most significant nibble in word 0
   * - lane ID
     - sideband of word 4
     - k on input lane k, ``TX_LANE_ID`` on the output lane
   * - flags
     - sideband of words 5 to 7
     - 12 bits, most significant nibble in word 5. Input flags are covered by
       the CRC and otherwise ignored. Output flags are given under Output
       frame.
   * - CRC
     - sideband of words 8 to 15
     - 32 bits, most significant nibble in word 8

The CRC is CRC-32 with polynomial 0x04C11DB7, initial value 0xFFFFFFFF, no
reflection of input or output, and no final XOR. The message is the sequence of
16 blocks of 68 bits, one per word in word order. The block of word w is
``{data[63:0], n}``, where n is the sideband nibble for words 0 to 7 and 4'h0
for words 8 to 15. Each block is fed most significant bit first. The CRC value
is the register contents after the last block.

A frame on an input lane is good when its 16 words arrive with word indices 0
to 15 in order, its CRC matches and its lane ID equals the lane number. A
lane's words may have gaps (``rx_valid`` low) between frames. A gap inside a
frame delays the rest of that frame on its lane, and the outcome is given under
Alignment.

Tick timing and latency
-----------------------

The aligner reads row 0 of tick T from the deskew FIFOs in cycle r_T and row k
in cycle r_T + k, as described under Alignment. The cycle t_T of tick T is
r_T + 13. A lane whose word 15 of tick T is read with read delay 1 presents
that word on its pins in cycle t_T. The rules under Moves of the read point
keep the latest lane in sync at read delay 1, so t_T is the cycle in which that
lane presents word 15 of tick T. The exceptions are the ticks from a failure
of the read-point lane up to the move of the read point or the return of the
lane that follows it, ticks without a lane in sync, and lanes with gaps.

Word 0 of the output frame of tick T is on ``tx_data`` in cycle t_T + 22.
The latency is 22 cycles for every input, skew and seed. The 16 words of a frame
leave in 16 consecutive cycles with ``tx_valid`` high. Frames of consecutive
ticks follow each other with no gap, except after a move of the read point. A
stretch of d cycles leaves a gap of d cycles, and a skip leaves out the frame of
the skipped tick and a further gap of 16 − s cycles.

Cycle numbers elsewhere in this document refer to t_T.

Alignment
---------

Every input lane has a deskew FIFO of nine entries. Each word that arrives with
``rx_valid`` high is written to the next entry in turn, so in cycle c the FIFO
of a lane holds the last nine words that arrived on its pins up to cycle c − 2.
The aligner reads one row per cycle from all FIFOs at one common read point, and
the lanes leave the FIFOs row-aligned. The read delay a of a word is the number
of cycles from its arrival on the pins to its read, less one. The smallest read
delay is 1. A lane without gaps can be read with a read delay of up to 9, which
covers a skew of 8 cycles between lanes.

A lane in sync has a read position in its FIFO. When the lane joins at a row 0
read in cycle r, the read position is its newest word 0 that arrived by cycle
r − 2, and it moves on by one word in every cycle in which a row is read. A read
is in place when the FIFO still holds the word at the read position, that is
when the word has arrived and has not been overwritten. Every entry carries a
lap tag for this check, so a missing, repeated or stale word is never in place.
A read is good when it is in place and its word index equals the row. A gap on a
lane delays its later words, and the lane stays in sync as long as each of them
arrives in time to be read.

The aligner has three states, shown in ``STATUS``.

.. list-table::
   :header-rows: 1

   * - state
     - value
     - meaning
   * - idle
     - 0
     - after reset or a realign, waiting for a good frame on an enabled lane
   * - collect
     - 1
     - taking the lanes that start, until the first row is read
   * - run
     - 2
     - reading one row per cycle, a frame every tick read

In idle and collect no rows are read. The frame of every tick whose 16 rows
were read is sent in t_T + 22, even when the aligner is idle by then, and no
frame is sent for a tick that was not read.

Start-up
~~~~~~~~

A frame is good as defined under Lane framing. Let f be the cycle in which word
15 arrives of the first good frame on a lane that is enabled two cycles later,
counting only frames whose word 15 arrives in cycle i − 2 or later when the
aligner became idle in cycle i. The aligner enters collect in cycle f + 3. Every
lane that has a good frame whose word 15 arrives in one of the cycles f to
f + 15, and that is enabled two cycles after that word 15, takes part with that
frame.

Lanes i and j that take part, with frames of tick numbers N_i and N_j whose word
15 arrived in cycles e_i and e_j, agree when (e_i − e_j) − 16·(N_i − N_j) lies
between −8 and 8, with N_i − N_j taken modulo 2^16 in the range −2^15 to
2^15 − 1. The aligner takes the largest set of lanes that agree pairwise.
Between two sets of equal size it takes the one that holds the lowest-numbered
lane in which they differ. The read-point lane L is the member of the set with
the largest e − 16·N.

The first tick read is tick N_L + 1 + m, for the smallest m ≥ 0 with
e_L + 1 + 16·m ≥ f + 24. Its word 0 is due on the read-point lane in cycle
e_L + 1 + 16·m, and its row 0 is read two cycles later, in cycle r. The aligner
enters run in cycle r, which lies 26 to 41 cycles after f. In cycle r every
member of the set that is enabled in cycle r − 1 joins, when its newest word 0
arrived in one of the cycles r − 10 to r − 2, with the read delay that word has.
Every other lane is out of sync and, when it is enabled in cycle r − 1, searches
during the first tick. With static skew the read-point lane joins with read
delay 1.

Running
~~~~~~~

In run the aligner reads the 16 rows of a tick in 16 consecutive cycles. Row 0
of the next tick read follows row 15 directly, unless the read point moves.
The aligner's tick number increases by one per tick, modulo 2^16, except where
a tick number is adopted and after a skip.

The frame read for a lane is in place when all 16 reads of the lane are in
place and the read of row 15 is good. Its CRC is the check made on the write
side for the word read for row 15, over the words from the newest word with
index 0 before it. Each word enters the block rule of Lane framing by its place
after that word 0, not by its word index, and a word past place 15 enters as
word 15. When the read of row 0 is the only read with word index 0, this is the
CRC of the 16 words read. Otherwise the check covers fewer or more words and
fails, except by a chance of one in 2^32.

Each tick every lane that is in sync at the start of the tick is checked, with
the following outcome.

.. list-table::
   :header-rows: 1

   * - frame read
     - lane
     - counted
   * - not in place
     - fails, slips
     - ``FRAMING_ERR``, ``SLIP``
   * - in place, CRC fails
     - fails
     - ``CRC_ERR``
   * - in place, CRC matches, a read of rows 0 to 14 not good
     - fails, slips
     - ``FRAMING_ERR``, ``SLIP``
   * - in place, CRC matches, wrong tick number
     - fails, slips
     - ``SLIP``
   * - in place, CRC matches, wrong lane ID
     - fails
     - ``FRAMING_ERR``
   * - in place, CRC matches, none of the above
     - passes
     -

The tick number of a frame read is wrong when the sideband of the words read for
rows 0 to 3 differs from the aligner's tick number for the tick, after any
adoption. The lane ID is wrong when the sideband of the word read for row 4
differs from the lane number. Several rows can apply to one frame read, and each
counter counts at most one event per lane and tick.

A frame read in place whose CRC fails only fails the tick, whatever its word
indices, tick number and lane ID carry, so a bit error in a frame that arrives in
time costs that tick alone. A bit error in the word index of word 15 is the
exception. The read of row 15 is then not good, the frame read is not in place,
and the lane slips.

A lane shows tick number M when its reads of rows 0 to 3 are good and carry M.
The vote is taken before the CRC of the frame is known, so a frame whose CRC
later fails still takes part with the number it carries. When more than half of
the lanes in sync at the start of the tick show the same M, and M differs from
the aligner's count, the aligner adopts M for this tick. Lanes that show no
tick number still count among the lanes in sync. The frame carries the adopted
flag, and the count continues from M + 1. Only the lanes that disagree with the
adopted number have a wrong tick number.

A lane that slips is out of sync from the end of the tick and for the whole of
the next tick at least. The in-sync mask in ``STATUS`` drops a lane that slips
or is disabled from cycle t_T + 3. It shows a lane that joins, and drops a lane
that leaves sync at a skip, from the cycle after that row 0 is read.

Searching lanes
~~~~~~~~~~~~~~~

A lane searches during tick T when it is enabled in T and was not in sync at the
start of T. It joins only on the evidence of good frames on its pins, judged on
the write side.

The words of a lane are in order when every word with index 1 to 15 follows the
word with the index one lower, and every word 0 follows a word 15, a break or
reset. Any other word is a break. A word 15 that completes a frame in order is
also a break when the frame is not good, that is when its CRC or its lane ID is
wrong. A word 0 that is a break starts a new frame.

The run length of a lane counts its good frames in a row. A good frame whose
word 15 arrives exactly 16 cycles after word 15 of the lane's previous good
frame, and whose tick number is one higher modulo 2^16, adds one, up to 16. Any
other good frame sets the run length to 1, and a break sets it to 0. The run
length counts whether or not the lane is enabled or in sync.

The decision of tick T is made in cycle t_T + 2, in which row 15 of T is read.
Let t' be t of the previous tick read, or t_T − 16 for the first tick after
start-up. At the decision of T a searching lane is ready when its newest good
frame has its word 15 in one of the cycles t' − 1 to t_T − 2, and no break has
arrived on the lane after that word 15 up to cycle t_T − 2. The offset of a
ready lane is

   o = (e − 16·N) − (t_T − 16·T),

where e is the cycle in which word 15 of that frame arrived, N is its tick
number, T is the aligner's tick number of tick T after any adoption, and N − T
is taken modulo 2^16 in the range −2^15 to 2^15 − 1. A ready lane is early when
o lies between −8 and 0, late when o lies between 1 and 8, and out of range
otherwise. A lane whose tick numbers do not follow the aligner's is therefore
out of range.

Moves of the read point
~~~~~~~~~~~~~~~~~~~~~~~

At the decision of tick T a lane is held when it is in sync at the start of T,
is enabled in T + 1 and its reads of rows 0 to 14 were in place, whether or not
it slips at row 15. A lane stays in sync when it is held and does not slip in
T. The held lanes bound the decision, so that the read of row 15 does not enter
it. Only ready lanes enabled in T + 1 are judged, and none at the decision of a
tick with an adopted tick number, because their frames may carry the numbering
from before the adoption. A lane is due at the start of a tick when it is in
sync at that start or is to join at its row 0, as a member of the start-up set
enabled in cycle r − 1 for the first tick read, or as a lane that the decision
before lets join. Only ticks read since the aligner last entered run count for
rule 3. The fill n of a held lane is the number of its words
that were written to the FIFO before cycle t_T + 2 and not read before it, the
word of row 15 included. For a lane without gaps n equals its read delay.

When at least one lane is held, the decision is made as follows.

1. The lateness o of a late lane is allowed when every held lane has n + o ≤ 9
   and every early lane has o − o_e ≤ 8, where o_e is the offset of the early
   lane.
2. Every out-of-range lane, and every late lane whose lateness is not allowed,
   is refused. ``SKEW_ERR`` of the lane counts one, and the lane stays out of
   sync.
3. A late lane whose lateness is allowed is accepted when it was due at the
   start of T or of one of the two ticks read before T, or when the run length
   of the frame that made it ready is 16. Otherwise the lane waits. It stays
   out of sync without a count and is judged again at the next decision.
4. When a late lane is accepted, the read point is stretched by the largest
   accepted lateness d. Row 0 of T + 1 is read in cycle r_T + 16 + d instead
   of r_T + 16, and t_{T+1} is t_T + 16 + d. The accepted lanes and the early
   lanes join at that row 0. The frame of T + 1 carries the stretched flag.
5. When no late lane is accepted, the surplus s is the smallest of n − 1 over
   the held lanes and of −o_e over the early lanes. The aligner counts the
   decisions in a row at which s is 1 or more. A decision with a stretch, with
   s equal to 0 or less, or with no lane held sets the count to 0, and so do a
   skip and the start of run. When the count reaches 3 at the decision of T,
   the aligner skips tick T + 1 and the count returns to 0. No rows of T + 1
   are read, and no frame is sent for it. Row 0 of T + 2 is read in cycle
   r_T + 32 − s, and t_{T+2} is t_T + 32 − s, where s is the surplus at the
   decision of T. The aligner's tick number for T + 2 is that of T plus 2. At
   that row 0 every lane that stays in sync moves its read position to its
   newest word 0, as defined below, when that word arrived in one of the cycles r_T + 22 − s to r_T + 30 − s. A lane that stays
   in sync without such a word leaves sync at that row 0 without a count, and
   fails T + 2 as a lane out of sync. The early lanes join at that row 0. The
   frame of T + 2 carries the moved flag.
6. Otherwise the early lanes join at row 0 of T + 1, read in cycle r_T + 16.

When no lane is held, the ready lanes that are enabled in T + 1 are judged
against each other alone. Rule 1 then has only the early lanes to bound a
lateness, and rule 3 accepts every late lane whose lateness is allowed, because
no lane in sync can lose by the stretch. The lanes that join, as early or
accepted lanes, are counted together with the lanes that were in sync at the
start of T and are enabled in T + 1, which failed T and are judged at the next
decision. When at least as many lanes are counted so as are refused, the
decision is made by rules 2 and 4 to 6. The refused lanes count ``SKEW_ERR``,
the others join at row 0 of T + 1, after a stretch when a late lane is
accepted, and rule 5 never skips, because no lane is held. When more lanes are
refused, the aligner returns to idle from cycle t_T + 3, as after a realign
during T, start-up takes the largest agreeing set again, and no ``SKEW_ERR`` is
counted. When no lane is
held and no such lane is ready, the read point stays, every lane fails and all
towers are zero.

The newest word 0 of a lane at a row 0 read in cycle r is the newest word 0 in
order (one that follows a word 15, a break or reset) that arrived by cycle
r − 2, so a word whose index was corrupted to 0 is never taken. A lane that is
to join at that row 0 joins when its newest word 0 arrived in one of the cycles
r − 10 to r − 2, with the read delay that word has. Otherwise it stays out of
sync and searches on. A lane that joins is checked like any other lane in that
tick. ``STRETCHES`` counts every stretch and every skip. When a realign ends
the run with tick T, no decision is made for T.

A lane that is late by d and sends without gaps joins with read delay 1 and
becomes the read-point lane. An early lane joins with read delay 1 − o, plus
the stretch or less the surplus of that decision.

When the read-point lane is lost for good in tick T before its word of row 14
while every other lane in sync has a read delay of 2 or more, and no searching
lane joins at the decisions of T to T + 2, the decision of T + 2 skips tick
T + 3 and the read point moves back onto the latest lane in sync. The frames of
T, T + 1 and T + 2 are then late against the lanes that delivered them, by the
surplus. When only its word 15 of T was missing, the
lane is still held at the decision of T and the skip comes one decision later.
A read-point lane that fails in tick T alone and returns at its old phase is
ready with o equal to 0 at the decision of T + 2, which blocks the skip, so it
costs no frame.

A lane that returns later than before, such as the read-point lane after a gap
that its transmitter cannot make up, is late. When the gap delays its words of
tick T past their read, its frame of T makes it ready at the decision of T + 1,
and when its lateness is allowed it joins by a stretch at row 0 of T + 2. It
fails T and T + 1, and when it was the read-point lane the frames of T and
T + 1 are late against the lanes that delivered them, by the smallest read
delay of the other lanes in sync less one. When its frame of T fails, it is
ready one decision later with its frame of T + 1. A frame of T + 1 that fails
only at its word 15 (its CRC or lane ID) delays nothing, because the break
comes after the decision of T + 1. When the read-point lane is ready at neither
the decision of T + 1 nor that of T + 2, for example when its frames of T and
T + 1 both fail, or when its frame of T + 1 breaks the word order before cycle
t_{T+1} − 2, and every other lane in sync has a read delay of 2 or more, the
decisions of T, T + 1 and T + 2 count as three with surplus. Tick T + 3 is then
skipped as for a lane lost for good. The lane was then due at the start of
none of the ticks that rule 3 looks at, so while a lane is held it joins by a
stretch only at the first decision at which its run length is 16. A lane that
has joined again fails only the ticks whose frames fail, as for any lane in
sync.

When every lane in sync fails a read of rows 0 to 14 of tick T, for example
after a gap common to all lanes at read delay 1, no lane is held at the
decision of T and the read point stays. The lanes whose frames of T are good
are ready at the decision of T + 1 and join at row 0 of T + 2, after a stretch
by the largest lateness when they came back later. Every lane fails T and
T + 1 and no tick is lost.

While a lane is held, a late lane that was due at the start of none of the
ticks of rule 3 joins only with a run length of 16. A lane that is lost until
the read point has moved away from it, and then returns every few ticks,
therefore moves the read point later at most once per 17 ticks. A lane whose
phase alternates, later after a gap and earlier after a broken frame, can
still move it at every gap, and each move back earlier then costs a skip.
Because the run length also counts while a lane is disabled, a lane that is
enabled again is judged on the frames it sent meanwhile, and a late one joins
at once when they were good.

Realign and lane enables
~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.REALIGN`` returns the aligner to idle. Let w be the access
cycle of the write. When a row of tick T is read in cycle w, tick T completes
with its frame and the aligner is idle from cycle t_T + 3. Otherwise, during a
stretch or a skip, in idle or in collect, it is idle from cycle w + 1. Every
lane is then out of sync, the in-sync mask is zero from that cycle, and
start-up begins again.

``LANE_EN`` reaches the aligner one cycle after the access cycle of its write.
In run the aligner samples it in the cycle in which row 15 of tick T is read,
and the value applies from tick T + 1, so a write whose access cycle is
t_T + 1 or earlier applies from tick T + 1. In idle and collect the aligner uses
the value of each cycle. A disabled lane fails every tick and is out of sync. A
lane that is enabled again searches from its first enabled tick and joins as
above.

Lane verdicts
-------------

For every tick read the block forms one verdict bit per lane, set when the lane
fails the tick. A lane fails when it is disabled, out of sync at the start of
the tick, or fails under Running. A lane that joins at the start of a tick is in
sync at its start. The towers of a failing lane (columns 2k and 2k + 1) are zero
for the whole tick: E, F and the saturation flag. The frame is never dropped.
The verdicts appear in the status summary of the frame as the lane-fail mask,
and the lanes not in sync at the start of the tick, disabled lanes included, as
the out-of-sync mask. The lane counters under Counters count at most one event
of each kind per lane and tick.

Tower solver
------------

Every tower has four coefficients and two pedestals, held in a staging copy
written over APB and an active copy used by the datapath.

.. list-table::
   :header-rows: 1

   * - value
     - width
     - format
   * - aS, aC, bS, bC
     - 14
     - unsigned, 13 fraction bits (0 to 2 − 2^-13)
   * - pedestal S, pedestal C
     - 10
     - unsigned integer

For a tower with raw values S_raw and C_raw (15 bits each) the block computes

* s = S_raw − pedestal S and c = C_raw − pedestal C, signed,
* e = aS·s − aC·c and f = bC·c − bS·s, exactly, in units of 2^-13,
* E = clamp(floor((e + 2^12) / 2^13), 0, 65535),
* F = clamp(floor((f + 2^12) / 2^13), 0, E).

E and F are 16 bits. The rounding is to nearest with halves rounded up. Only E
and F are clamped, so noise below a pedestal stays negative in the solve.
Because s is at most 32767 and aS is below 2, aS·s stays below 65531, and E
reaches its upper clamp only through a negative c (C_raw below its pedestal)
with a large aC. The saturation flag of a tower is set when S_raw or C_raw is
32767.

Compared with a double-precision solve of the same integer inputs and the same
programmed coefficients, clamped the same way, E and F are within 0.5 LSB
before clamping, and the target is ±1 LSB.

For a noise-free tower with true E and F, hS and hC, the inputs are
S_raw = round(hS·E + (1 − hS)·F) + pedestal S and the same for C. With
coefficients programmed as the nearest 14-bit values of the exact solution,
each coefficient is within 2^-14 of it and each input within 0.5 of its exact
value. The corrected E and F then satisfy, in LSB,

.. code-block:: text

   abs(E_out − E_true) ≤ 0.5·(aS + aC) + 2^-14·(abs(s) + abs(c)) + 0.5
   abs(F_out − F_true) ≤ 0.5·(bS + bC) + 2^-14·(abs(s) + abs(c)) + 0.5

where s and c are the pedestal-subtracted inputs, and each sum of two
coefficients is taken with the exact or with the programmed values, whichever
gives the larger bound. Because F is clamped to E, F may also differ from
F_true by up to the E bound when that is larger. The bounds hold whatever
E_true, F_true/E_true (fem) and the pedestals are, as long as the result lies
inside the E field.

Until the first commit after reset every tower is zero (E, F and saturation),
and frames show the configured bit clear.

Commit and epoch
~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.COMMIT`` requests a commit, and the request is made in the
access cycle in which the write completes. The commit copies the whole staging
copy to the active copy at the end of one cycle, the copy cycle, increments
the 8-bit coefficient epoch, which wraps, and sets the configured bit.

In run, the copy is made at the end of the cycle in which row 15 of a tick
enters the solver (t_T + 3), so every row of a tick uses one set. A request
made in cycle w ≤ t_T + 2 is copied at t_T + 3, and tick T + 1 is the first
tick to use the new set. A request that is still pending when the aligner
enters run waits for row 15 of the first tick read, so it can stay pending for
more than one tick.

When the aligner is not in run and no row of a tick enters the solver, the
copy is made at the end of the cycle after the request. A request made in cycle
r − 1 is still pending when the aligner enters run in cycle r. A tick whose
last rows still enter the solver after the aligner has left run holds the copy
back until its row 15. A request still pending when a realign during a stretch
or skip ends the run is copied at the end of the cycle after the access cycle
of the realign.

``COMMIT_PENDING`` is set from the cycle after the request up to and including
the copy cycle. ``STATUS`` shows the new epoch and ``CONFIGURED`` from the
cycle after the copy.

A staging write or a ``CTRL`` write with ``COMMIT`` set whose first access
cycle falls while a commit is pending, before the copy cycle, waits with
``pready`` low and completes in the copy cycle. The copy takes the staging
contents from before a write in the copy cycle, so that write lands in staging
only and is carried by the next commit. A commit request that completes in the
copy cycle is treated as made in the cycle after it, and ``COMMIT_PENDING``
stays set in between. Other transfers, including reads of the staging window,
are not held.

Every frame carries the epoch and the configured bit of the set that its tick
used.

Windows
-------

For a centre (r, c) with r and c from 2 to 13:

* J(r, c) is the sum of E over the 5 × 5 towers with rows r − 2 to r + 2 and
  columns c − 2 to c + 2 (21 bits),
* G(r, c) is the sum of E over the 3 × 3 towers around (r, c) (20 bits),
* F3(r, c) is the sum of F over the same 3 × 3 towers (20 bits),
* the window's saturation flag is the OR of the saturation flags of its towers
  (5 × 5 for a jet, 3 × 3 for an e/γ cluster).

All sums are exact. A saturated tower contributes its clamped E and F. Windows
never span two ticks.

Candidates
----------

A core window is one with r and c from 3 to 12. A core window (r, c) is a jet
when

* J(r, c) ≥ ``JET_THR``, and
* J(r, c) is greater than J of each earlier neighbour, (r − 1, c − 1),
  (r − 1, c), (r − 1, c + 1) and (r, c − 1), and at least equal to J of each
  later neighbour, (r, c + 1), (r + 1, c − 1), (r + 1, c) and (r + 1, c + 1).

A core window is an e/γ cluster when G is a local maximum by the same rule,
G(r, c) ≥ ``EG_THR``, and 256·F3(r, c) ≥ ``EM_CUT``·G(r, c). The cluster's
isolation flag is set when J(r, c) − G(r, c) ≤ ``ISO_THR``.

A plateau of equal sums whose windows form a rectangle yields exactly one
maximum, its top-left window. A plateau of another shape follows the rule
window by window and can yield more than one maximum. For example, three equal
windows at (r, c), (r, c + 2) and (r + 1, c + 1), with lower windows around
them, make both (r, c) and (r, c + 2) maxima.

H_T is the sum of J over every jet with J ≥ ``HT_THR``, not only the eight
sent. It is 26 bits.

Sort order
~~~~~~~~~~

Jets and e/γ clusters are each sorted by value (J or G) descending, then by
lower row, then by lower column. The frame carries the first eight of each
list. Unused places are zero, with the valid bit clear.

Thresholds
~~~~~~~~~~

``JET_THR``, ``EG_THR``, ``EM_CUT``, ``ISO_THR`` and ``HT_THR`` are sampled
together, whole, in cycle t_T + 8 and used for every candidate of tick T. A
write that completes on APB in cycle w ≤ t_T + 7 applies from tick T, and a
later write from tick T + 1.

Region sums
-----------

Region E_T is the sum of E and electromagnetic E_T the sum of F over the 100
core towers, after the towers of failing lanes are zeroed. Both are exact and
23 bits wide. Neither saturates.

Output frame
------------

The output lane uses the framing above with the word number as the word index.
Words 0 to 7 carry the jets in sorted order and words 8 to 15 the e/γ clusters.
While ``tx_valid`` is low, ``tx_data`` and ``tx_sideband`` carry no meaning.

Jet word k (k = 0 to 7):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 20:0
     - J
   * - 24:21
     - row
   * - 28:25
     - column
   * - 29
     - saturation
   * - 30
     - valid
   * - 31
     - zero
   * - 59:32
     - summary field k

Summary fields:

.. list-table::
   :header-rows: 1

   * - word
     - bits of the summary field
     - content
   * - 0
     - 22:0
     - region E_T
   * - 1
     - 22:0
     - electromagnetic E_T
   * - 2
     - 25:0
     - H_T
   * - 3
     - 7:0
     - lane-fail mask
   * - 3
     - 15:8
     - out-of-sync mask at the start of the tick
   * - 3
     - 23:16
     - coefficient epoch
   * - 3
     - 24
     - configured
   * - 3
     - 25
     - tick number adopted
   * - 3
     - 26
     - read point stretched before this tick
   * - 3
     - 27
     - read point moved earlier before this tick, the tick before skipped
   * - 4 to 7
     - all
     - zero

Unused bits of a summary field are zero.

e/γ word 8 + k (k = 0 to 7):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - G
   * - 39:20
     - F3
   * - 43:40
     - row
   * - 47:44
     - column
   * - 48
     - saturation
   * - 49
     - isolated
   * - 50
     - valid
   * - 59:51
     - zero

In the build with ``EG_EN`` = 0 the payload of words 8 to 15 is zero.

Output sideband: the tick number of the frame (the aligner's, adopted or
counted), ``TX_LANE_ID`` and the output flags. The frame of tick T is built in
cycle t_T + 21 with the ``TX_LANE_ID`` value of that cycle, which goes into
word 4 and the CRC. A write that completes on APB in cycle w ≤ t_T + 20
applies from the frame of tick T, and a later write from tick T + 1.

.. list-table::
   :header-rows: 1

   * - flag bit
     - meaning
   * - 0
     - lane error, some lane failed the tick
   * - 1
     - tick number adopted
   * - 2
     - read point stretched before this tick
   * - 3
     - unconfigured, no commit since reset
   * - 4
     - read point moved earlier before this tick, the tick before skipped
   * - 11:5
     - zero

Registers
---------

Registers are 32 bits at word-aligned byte addresses. An access to an address
that is not listed, or with ``paddr[1:0]`` not zero, completes with PSLVERR,
writes nothing and reads zero. A write to a read-only register, the counters
and the spy window included, completes without error and changes nothing. A
write transfer returns zero read data. Reserved bits read zero. Every transfer
completes with no wait state, except the waits of a pending commit and a
transfer that spans reset.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x57560100
     - identification
   * - 0x0004
     - ``BUILD``
     - RO
     - see fields
     - bit 0 ``EG_EN``, bit 1 ``SPY_EN``, bits 15:8 latency (22)
   * - 0x0008
     - ``CTRL``
     - RW
     - 0x000000FF
     - bits 7:0 ``LANE_EN``; bit 8 ``REALIGN``, bit 9 ``COMMIT`` and bit 10
       ``COUNT_CLEAR`` act when written 1 and read 0
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - bits 1:0 aligner state, bits 15:8 in-sync mask, bits 23:16 epoch,
       bit 24 ``COMMIT_PENDING``, bit 25 ``CONFIGURED``
   * - 0x0010
     - ``TX_LANE_ID``
     - RW
     - 0x8
     - bits 3:0, lane ID sent on the output lane
   * - 0x0020
     - ``JET_THR``
     - RW
     - 1024
     - bits 20:0
   * - 0x0024
     - ``EG_THR``
     - RW
     - 512
     - bits 19:0
   * - 0x0028
     - ``EM_CUT``
     - RW
     - 192
     - bits 7:0, t of the EM cut
   * - 0x002C
     - ``ISO_THR``
     - RW
     - 256
     - bits 20:0
   * - 0x0030
     - ``HT_THR``
     - RW
     - 1024
     - bits 20:0
   * - 0x0040
     - ``FRAMES_SENT``
     - RO
     - 0
     - 32-bit counter of output frames
   * - 0x0044
     - ``ADOPTIONS``
     - RO
     - 0
     - bits 15:0, ticks with an adopted tick number
   * - 0x0048
     - ``STRETCHES``
     - RO
     - 0
     - bits 15:0, moves of the read point
   * - 0x0050
     - ``SPY_CTRL``
     - RW
     - 0
     - bits 3:0 ``SOURCE``, bits 6:4 ``FRAMES`` (number of frames less one),
       bit 8 ``ARM`` acts when written 1 and reads 0, bit 16 ``BUSY`` (RO),
       bit 17 ``DONE`` (RO)
   * - 0x0100 + 16k
     - ``CRC_ERR[k]``
     - RO
     - 0
     - bits 15:0
   * - 0x0104 + 16k
     - ``FRAMING_ERR[k]``
     - RO
     - 0
     - bits 15:0
   * - 0x0108 + 16k
     - ``SLIP[k]``
     - RO
     - 0
     - bits 15:0
   * - 0x010C + 16k
     - ``SKEW_ERR[k]``
     - RO
     - 0
     - bits 15:0
   * - 0x1000 + 256c + 16r
     - ``COEF_A[r][c]``
     - RW
     - none
     - staging aS in bits 13:0, aC in bits 29:16
   * - 0x1004 + 256c + 16r
     - ``COEF_B[r][c]``
     - RW
     - none
     - staging bS in bits 13:0, bC in bits 29:16
   * - 0x1008 + 256c + 16r
     - ``PEDESTAL[r][c]``
     - RW
     - none
     - staging pedestal S in bits 9:0, pedestal C in bits 25:16
   * - 0x2000 + 16e
     - ``SPY_LO[e]``
     - RO
     - none
     - spy entry e, data bits 31:0
   * - 0x2004 + 16e
     - ``SPY_HI[e]``
     - RO
     - none
     - spy entry e, data bits 63:32
   * - 0x2008 + 16e
     - ``SPY_SB[e]``
     - RO
     - none
     - spy entry e, sideband nibble in bits 3:0

k is the lane (0 to 7), r the row and c the column of a tower (0 to 15), and e
a spy entry (0 to 127). The staging copy and the spy buffer are not reset.
Their words at offset 0xC answer with PSLVERR at once, also while a commit is
pending.

An APB write takes effect at the end of its access cycle, the cycle in which
``psel``, ``penable`` and ``pready`` are high. A read returns the value that
the register holds during the setup cycle, so an update made at the end of the
setup cycle is not seen.

Counters
~~~~~~~~

All counters saturate at their largest value. The events of tick T are
counted at the end of cycle t_T + 3: its lane events, its adoption, and a
stretch or skip made at its decision. ``FRAMES_SENT`` counts at the end of the
cycle in which word 0 of a frame is on ``tx_data``.

Writing 1 to ``CTRL.COUNT_CLEAR`` clears every counter at the end of the access
cycle. An event counted at the end of that same cycle is counted after the
clear, so the counter reads 1.

.. list-table::
   :header-rows: 1

   * - counter
     - counts one for
   * - ``CRC_ERR[k]``
     - each tick in which lane k is checked, its frame read is in place and
       its CRC fails
   * - ``FRAMING_ERR[k]``
     - each tick in which lane k is checked and its frame read is not in
       place, or is in place with a matching CRC and has a read of rows 0 to
       14 that is not good or a wrong lane ID
   * - ``SLIP[k]``
     - each tick in which lane k is checked and slips
   * - ``SKEW_ERR[k]``
     - each decision at which lane k is refused
   * - ``FRAMES_SENT``
     - each output frame
   * - ``ADOPTIONS``
     - each tick with an adopted tick number
   * - ``STRETCHES``
     - each stretch and each skip of the read point

Spy buffer
----------

The spy buffer records up to eight consecutive frames of one stream into 128
entries of 68 bits. ``SPY_CTRL.SOURCE`` selects the stream. Sources 0 to 7 are
the aligned words of input lanes 0 to 7, each row presented in the cycle after
it is read at the read point (row k of tick T in cycle t_T − 12 + k). Source 8
is the output lane, each word presented while it is on ``tx_data``. Sources 9
to 15 select no stream.

A ``SPY_CTRL`` write with ``ARM`` set sets ``BUSY``, clears ``DONE`` and starts
a capture with the ``SOURCE`` and ``FRAMES`` written with it. The capture
starts with the first word 0 that the stream presents after the access cycle of
that write and records 16·(``FRAMES`` + 1) words into entries 0 onwards. For
sources 0 to 7, the word read for row 0 is a word 0. ``BUSY`` clears and
``DONE`` sets at the end of the cycle after the last word is presented. Entry e
holds the e-th word captured, its data and its sideband nibble. A source that
selects no stream records nothing and leaves ``BUSY`` set until the next
``ARM``.

A ``SPY_CTRL`` write without ``ARM`` changes the register and its read-back but
not a capture in progress. A write with ``ARM`` while ``BUSY`` is set restarts
the capture from entry 0. A word presented in the cycle before the access cycle
of an ``ARM`` is still recorded by the capture that was running, because the
write takes effect at the end of its access cycle. A word presented in the
access cycle itself is recorded by neither capture. A read of the spy window
whose setup cycle has ``BUSY`` set answers with PSLVERR. A read after ``DONE``
returns the captured words. The words recorded for a lane that is disabled or
out of sync carry no meaning. Entries past the last captured word hold older
contents.

Reset
-----

``rst_n`` asserts asynchronously. Its release is synchronized to ``clk``, and
the block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. While reset is asserted or being released, no rx word is taken,
``pready`` is low and ``tx_valid`` is low. The first cycle after the block has
left reset is handled normally. An rx word in it is taken, and a transfer whose
setup cycle it is completes in the next cycle. A transfer that is still open
when the block leaves reset takes that first cycle as its setup cycle, so it
completes in the second cycle after the block has left reset, and a read
returns the value of that first cycle.

Reset clears every register to its reset value, the aligner (to idle), every
lane to out of sync, the counters, the epoch and the configured bit, the
threshold copies, the sorters and the framer. The staging and active
coefficient copies, the FIFOs, the hold and the spy buffer are data and keep or
lose their contents. After reset no frame is sent until the aligner starts, and
the first frame follows the start-up alignment. The block has one clock
domain, so there is no partial reset.

Where requests meet
-------------------

Each outcome is given with its timing in the section named.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
     - section
   * - commit request and a tick in progress
     - every row of the tick uses one set
     - Commit and epoch
   * - commit request pending when the aligner enters run, one made in the
       cycle before included
     - copied with row 15 of the first tick read
     - Commit and epoch
   * - staging write and commit copy in one cycle
     - the write lands in staging only
     - Commit and epoch
   * - staging write or commit request while a commit is pending
     - waits with ``pready`` low until the copy cycle, except at offset 0xC,
       which answers with PSLVERR at once
     - Commit and epoch, Registers
   * - commit request completing in the copy cycle
     - treated as made in the next cycle
     - Commit and epoch
   * - threshold write and the threshold sample of a tick
     - the write applies from the next tick sampled
     - Thresholds
   * - ``TX_LANE_ID`` write and a frame
     - the write applies from the next frame built
     - Output frame
   * - register update and a read
     - the read returns the value of its setup cycle
     - Registers
   * - counter event and clear in one cycle
     - cleared, then counted (reads 1)
     - Counters
   * - spy capture and a spy read
     - the read answers with PSLVERR when its setup cycle has ``BUSY`` set
     - Spy buffer
   * - spy capture and a write to the spy window
     - completes without error and changes nothing
     - Registers
   * - spy capture and a ``SPY_CTRL`` write without ``ARM``
     - the register changes, the capture does not
     - Spy buffer
   * - ``ARM`` during a capture
     - the capture restarts with the source and length written
     - Spy buffer
   * - ``ARM`` and a word 0 in its access cycle
     - that word 0 is not recorded
     - Spy buffer
   * - ``ARM`` in the cycle after a recorded word
     - that word is recorded in its entry
     - Spy buffer
   * - APB transfer that spans reset
     - held with ``pready`` low, completes in the second cycle after reset
     - Reset
   * - APB setup cycle or rx word in the first cycle after reset
     - handled normally
     - Reset
   * - lane enable change and a tick
     - in run, applied from the tick after the row 15 read that samples it
     - Realign and lane enables
   * - realign and a tick in progress
     - the tick completes with its frame, then the aligner returns to idle
     - Realign and lane enables
   * - realign during a stretch or a skip, in idle or in collect
     - idle from the next cycle, and during a stretch or skip a pending
       commit is copied at the end of that cycle
     - Realign and lane enables, Commit and epoch
