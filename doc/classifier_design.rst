Weaverville-CTP candidate classifier design
===========================================

The classifier is one pipeline that moves one frame slot per cycle from the
input register to the framer, with the model store and control beside it. This
document describes the units and their timing. What is seen at the ports is
given in the candidate classifier interface specification.

Pipeline
--------

Candidate k of a frame with word-0 slot s is in stage X in cycle s + k + X.
D is ``TREE_DEPTH``.

.. list-table::
   :header-rows: 1

   * - stage X
     - unit
     - work
   * - 1
     - frame receiver
     - input register, frame start, index, lane-ID and CRC checks
   * - 2 to 5
     - feature unit
     - EM-fraction divider, float codes, region sums taken in stage 4
   * - 6 to 5 + D
     - tree engine
     - one tree level per stage in every tree slot
   * - 6 + D
     - score unit
     - leaf select
   * - 7 + D
     - score unit
     - carry-save sum of the leaves and the bias
   * - 8 + D
     - score unit
     - final add, pass compare, shift and saturation
   * - 9 + D
     - framer
     - result taken into the frame hold

The framer runs the output CRC over word w in cycle s + w + 17 and sends word w
in cycle s + w + 26, so L = 11.

Interfaces between units
------------------------

Signals are named source, destination and meaning, with the stage as suffix:
``x1`` for the input register, ``l0`` for tree level 0, ``lf`` for the leaf
stage and ``res`` for the result register. The types are in ``wv_bdt_pkg``.

* ``rx_slot_x1`` is the input register: whether the cycle is a slot of a
  running frame, whether it is the frame's first slot, the slot's position and
  the payload and sideband as taken (zero when not taken).
* ``rx_features_sums`` holds the region sums of the frame whose candidates are
  in stage 4. It is loaded at the end of the cycle in which position 2 is in
  the input register, or, for a frame whose first slot is position 3 or later,
  at the end of the cycle in which that slot is in the input register. The
  previous frame's candidate 15 is in stage 4 in that cycle at the latest and
  still reads the old value, so one register carries the sums of each frame
  with its candidates.
* ``rx_framer_end_x1`` gives the frame's outcome in the cycle in which
  position 15 is in the input register (c + 1).
* ``features_engine_tag_l0`` and ``features_engine_values_l0`` are registers
  presented in stage 6. The tag carries the class bit (position bit 3), the
  candidate's valid bit (its own valid bit and the slot's in-frame bit) and the
  first-slot bit through every later stage.
* ``engine_score_path_lf`` is the leaf index of every tree slot in stage 6 + D.
* ``score_framer_result_res`` is the result in stage 9 + D, zero for a
  candidate whose valid bit is clear.

Frame receiver
--------------

The receiver tracks frames on the pins with a running flag, the expected
position and a bound on how far a start may be back-dated. The bound is 0
after each word-15 slot and grows by one a cycle, up to 15, and reset sets it
to 15. A valid word with index k outside a frame starts one when k is at most
the bound, and is a stray otherwise. Inside a frame a word that does not carry
the expected index is not taken, and one with index 0 is an early frame.

The input register loads every cycle, with the payload and sideband of a word
not taken forced to zero. The input CRC runs one 68-bit step a cycle on the
input register, and the received CRC nibbles are kept in a short history, so
the frame's outcome is formed from the input register in cycle c + 1. The
lane ID is compared while word 4 is in the input register. The region sums of
words 0 and 1 wait in two staging registers and move to ``rx_features_sums``
with H_T when position 2 is in the input register.

Feature unit
------------

Five register stages lead from the input register to the features. The
EM-fraction divider takes the first of them to form 3G and the starting
remainder, and then produces two quotient bits a stage by comparing four
times the remainder against G, 2G and 3G in parallel. When F3 is at least G
the starting remainder is G itself, which gives the digit 3 in every step and
so 255 with no saturation flag, and a G of zero is cleared at the last stage.
The divider registers load only for valid e/γ clusters. The float code is a
leading-one search and a shift. One 12-bit field carries code(J) of a jet or
code(F3) of an e/γ cluster, code(G) is formed at the last stage from the
divider's copy of G, and the region sums are coded in stage 4 and held one
stage.

Tree engine
-----------

Each of the ``NUM_TREES`` tree slots is a chain of D stages with one path
register a level. The stage of level l selects the class's 2^l nodes of that
level, the node by the path so far, the feature by the node's index, and
compares. Features and tag are held once for all slots, one copy a level, and
go only as far as the last level needs them. Nodes are read from the active
copy during the stage and never registered in the engine, because the model
store copies each level in the cycle before a new frame reaches it. The widest
fan-out is the class bit of the last level, which steers the node select of
every slot.

Score unit
----------

The leaf stage selects each tree's leaf by class and path. The sum stage adds
the leaves and the class bias in a carry-save tree. Each operand enters with
its sign bit inverted, which adds 2^(w−1) to it, and one constant row takes
the total back off, so no operand is sign-extended. The last stage makes the
exact 18-bit final add, the pass compare, the arithmetic shift and the
saturation. The pass thresholds and shifts are kept in a shadow that loads
the live register values when a frame's first tag is in the sum stage.

Model store
-----------

The model store holds the staging and active copies in registers, neither of
them reset. A commit is taken in cycle u as the interface specification
defines. When it goes with a frame whose first slot f is in the input register
in u = f + 1, a token starts down a delay line: the nodes of level l are copied
at the end of cycle f + 5 + l, the leaves at the end of f + 5 + D and the
biases at the end of f + 6 + D, each in the cycle before the frame's first
candidate uses them. The previous frame's last candidate is one stage ahead,
so it still reads the old copy. Otherwise the store counts the cycles since
the last frame slot in the input register, and copies everything at once when
the count reaches D + 8. Reset sets the count to that value. The epoch and the
configured bit change at the end of u, and the framer takes them for a frame
when its first slot is in stage 2.

The staging read for APB selects the tree first, then the class, the index and
the kind, and control registers it into ``prdata`` at the end of the setup
cycle.

Control
-------

Control follows the trigger processor's APB rules. Its address decode steers
the staging read mux by address bits alone, without a full-address compare in
front of it, because that compare would sit on the longest read path. A write
to the model window or a bias register, or a ``CTRL`` write with ``COMMIT``
set, waits while the store is busy. The eight counters sit in their own
module. Their events are one-cycle pulses counted at the end of the cycle in
which they are high, and a clear in the same cycle is applied first.

Framer
------

The framer forms output word w in its CRC stage in cycle s + w + 17 and runs
it through the CRC there, one step a cycle, then moves it down an 8-stage line
to the output register. Payload bits 50:0 of every word wait in a 16-stage
shift line without enable. The bits that only some words carry (payload bits
59:51 of words 0 to 3, the tick nibbles and the forwarded flag bits) are kept
by position instead. The next frame writes a position no earlier than the end
of the cycle in which this frame's word of that position is in the CRC stage.
Words before a back-dated first slot are zeroed by position in the CRC stage,
because the hold is not reset. When word 15 is in the CRC stage, words 8 to 14
are in the first seven stages of the line, so the CRC nibbles are written into
them on their way out.

Results are written into registers by candidate position as they arrive.
e/γ candidates 4 to 7 share the registers of jets 3 to 6: for every depth from
1 to 7 the jet is read in the CRC stage no later than the cycle in which the
e/γ result arrives, and the e/γ result is read before the next frame's jet
result arrives. A change to the result stage must recheck this.

Zero results
------------

A frame's input error is known in cycle c + 1, after the jets of the frame have
been scored, so the score unit zeroes only candidates whose valid bit is clear,
and the framer zeroes every result of a frame that has an input error or is
unconfigured. The pass counts are taken from the words leaving for the output
lane, after this zeroing.

Timing and area
---------------

``make synth`` of the classifier build at the default sizes gives 0.0168 mm²
of standard-cell area in 115,182 cells, 30,153 of them registers, and a worst
setup slack of +165.3 ps at an ideal clock. Most of the area is the two model
copies. The outcome of a frame is combinational from the input register
through the CRC step, and it drives the error counters directly as an enable.
