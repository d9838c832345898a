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

Model store
-----------

The model store holds the staging and active copies in registers. A commit is
taken in cycle u as the interface specification defines. When it goes with a
frame whose first slot f is in the input register in u = f + 1, a token starts
down a delay line: the nodes of level l are copied at the end of cycle
f + 5 + l, the leaves at the end of f + 5 + D and the biases at the end of
f + 6 + D, each in the cycle before the frame's first candidate uses them. The
previous frame's last candidate is one stage ahead, so it still reads the old
copy. Otherwise the store counts the cycles since the last frame slot in the
input register and copies everything at once when it reaches D + 8. The epoch
and the configured bit change at the end of u, and the framer takes them for a
frame when its first slot is in stage 2.

Zero results
------------

A frame's input error is known in cycle c + 1, after the jets of the frame have
been scored, so the score unit zeroes only candidates whose valid bit is clear,
and the framer zeroes every result of a frame that has an input error or is
unconfigured.
