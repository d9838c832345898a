Weaverville-CTP candidate classifier interface specification
============================================================

The candidate classifier (``wv_bdt_top``) scores the jets and e/γ clusters of
a candidate frame with two forests of boosted decision trees. It takes the
frames of one region on one input lane, in the output format of the
Weaverville-CTP trigger processor, and sends each frame on one output lane
with a result field added to every candidate, a fixed number of cycles later.
It is a block of its own, with its own clock port, reset, APB slave and build,
and any source that sends that format can feed it. Every frame that it starts
is sent. There is no backpressure.

This document gives everything that can be seen at the ports and registers.
The lane framing and the CRC are those of the Weaverville-CTP interface
specification, section Lane framing, and the candidate words are those of its
section Output frame. All widths are in bits, and all values are unsigned
unless stated otherwise.

Clock and ports
---------------

The block runs on one clock, ``clk``, nominally 425 MHz. All inputs are
sampled and all outputs are driven on the rising edge of ``clk``. Every output
is driven from registers, with no combinational path from an input.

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
     - 1
     - the input lane presents a word in this cycle
   * - ``rx_data``
     - in
     - 64
     - input data word
   * - ``rx_sideband``
     - in
     - 4
     - input sideband nibble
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
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB select, enable and write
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

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - range
     - meaning
   * - ``NUM_TREES``
     - 16
     - 1 to 16
     - trees in each of the two forests
   * - ``TREE_DEPTH``
     - 4
     - 1 to 7
     - levels of every tree, so 2^D − 1 nodes and 2^D leaves a tree, where D is
       ``TREE_DEPTH``

``BUILD`` shows both. The latency does not depend on them.

Input frames
------------

A word is on the input pins in cycle t when ``rx_valid`` is high in t. Its word
index is ``rx_data[63:60]``. A frame has 16 slots, one per cycle: the slot of
word k is cycle s + k, where s is the frame's word-0 slot. Cycle c = s + 15 is
the slot of word 15. The words of a frame need not be good, but the slots are
fixed once the frame has started.

Frame start
~~~~~~~~~~~

When no frame is running in cycle t and a word with index k is on the pins, a
frame with word-0 slot s = t − k starts, unless s falls inside the previous
frame, that is unless s is at most the word-15 slot of the frame that started
before it. After reset no frame has started, so the first word taken can
always start one. For k = 0 this is the normal start. For k greater than 0 the
start is back-dated. Words 0 to k − 1 are then missing, and the frame has a
framing error, so a bit error in the index of word 0 costs a flagged frame
instead of a lost one. The word in cycle t is the frame's first word taken,
and t is its first slot f. For a frame that starts on word 0, f equals s.

A word outside a running frame that cannot start a frame is a stray. It is
taken nowhere and counted in ``STRAYS``.

A back-dated start trusts the index of the first word. When the index of a
word 0 is corrupted to k after a gap of k cycles or more, the frame starts k
cycles early, the following words meet the wrong positions and are not taken,
and the last k words of the source frame are strays. With frames back to back
the same word 0 is a stray instead, and word 1 starts the frame at its true
slot.

Running frame
~~~~~~~~~~~~~

A frame is running in the cycles s to s + 15, whatever arrives. In slot s + k
the word on the pins is taken when ``rx_valid`` is high and its index is k.
Otherwise the frame has a framing error and word k is taken as zero (payload
and sideband zero). When the word on the pins in such a slot has index 0, it
is taken as the word 0 of a frame that the source sent early. That frame is
lost, because a second start would overlap the running frame, and the word is
counted in ``LOST_FRAMES``. Its later words usually find no frame that they
can start and are strays. An index error that turns another word of the
running frame into index 0 is counted the same way.

Checks
~~~~~~

Each frame has one outcome, decided in cycle c + 1.

.. list-table::
   :header-rows: 1

   * - frame
     - outcome
     - counted
   * - a slot whose word was not taken
     - framing error
     - ``FRAMING_ERR``
   * - every word taken, CRC fails
     - CRC error
     - ``CRC_ERR``
   * - every word taken, CRC matches, lane ID wrong
     - lane-ID error
     - ``FRAMING_ERR``
   * - every word taken, CRC matches, lane ID equal to ``RX_LANE_ID``
     - good
     -

The CRC is checked over the 16 words taken, against the CRC that their
sideband carries, as the trigger processor's lane framing defines it. The
lane ID is the sideband of word 4, compared with the value that
``RX_LANE_ID`` holds in cycle s + 5. A frame that is not good has an input
error. Tick number and input flags are not checked.

Latency
-------

Word w of the output frame of a frame with word-15 slot c is on ``tx_data`` in
cycle c + L + w, with ``tx_valid`` high, where

   L = 11

for every ``TREE_DEPTH`` from 1 to 7. Every started frame is sent exactly once,
whatever its words, errors and model, and output frames follow each other as
their input frames do, so frames sent back to back leave back to back.
``tx_valid`` is low in every other cycle, and ``tx_data`` and ``tx_sideband``
then carry no meaning.

L is set by the output CRC and the back-dated start. The CRC is sent in words
8 to 15 and covers all 16 words, so it is complete before output word 8
leaves, and a frame that starts on its word 15 is known only in cycle c + 1.
The tree pipeline fits within that for every depth up to 7, with no cycle to
spare at depth 7.

Features
--------

Each candidate is turned into eight unsigned 12-bit features. Words 0 to 7 of a
frame are jets and words 8 to 15 are e/γ clusters, with their fields at the
places of the trigger processor's output frame: a jet word carries J in bits
20:0, row in 24:21, column in 28:25, saturation in bit 29 and valid in bit 30.
An e/γ word carries G in bits 19:0, F3 in 39:20, row in 43:40, column in 47:44,
saturation in bit 48, isolated in bit 49 and valid in bit 50. The region sums
are summary fields 0 to 2, that is bits 54:32 of word 0 (region E_T), bits
54:32 of word 1 (electromagnetic E_T) and bits 57:32 of word 2 (H_T). Every
candidate of a frame sees the sums of its own frame, zero where a word was not
taken.

.. list-table::
   :header-rows: 1

   * - feature
     - jet (word k = 0 to 7)
     - e/γ (word 8 + k)
   * - 0
     - code(J)
     - code(G)
   * - 1
     - column
     - code(F3)
   * - 2
     - row
     - EM fraction
   * - 3
     - saturation
     - isolated
   * - 4
     - k, the rank in the sorted list
     - saturation
   * - 5
     - code(region E_T)
     - column
   * - 6
     - code(electromagnetic E_T)
     - code(region E_T)
   * - 7
     - code(floor(H_T / 8))
     - code(floor(H_T / 8))

Row, column, rank and the flag bits are zero-extended.

The float code of an unsigned value x of up to 23 bits is a 12-bit value with a
4-bit exponent in bits 11:8 and an 8-bit mantissa in bits 7:0. For x below 512
the code is x. Otherwise, with p the position of the leading one of x (9 to
22), the exponent is p − 7 and the mantissa is bits p − 1 to p − 8 of x, so the
lower bits are dropped. The code never decreases as x grows, and code(2^23 − 1)
is 0xFFF.

The EM fraction is min(255, floor(256·F3 / G)) when G is not zero, and 0 when
G is zero.

Trees and scores
----------------

Each class c (0 for jets, 1 for e/γ) has a forest of ``NUM_TREES`` complete
binary trees of depth D and a 16-bit signed bias. Tree t of class c has nodes
n = 0 to 2^D − 2 in heap order (node i of level l is n = 2^l − 1 + i) and
leaves j = 0 to 2^D − 1. A node holds a 3-bit feature index and a 12-bit
threshold, and a leaf holds a 12-bit signed value.

A candidate of class c walks each tree from i = 0 at level 0. At node i of
level l it takes feature x named by the node's index, and goes on to i' = 2i + 1
when x is at least the threshold, else to i' = 2i. After level D − 1, i is the
leaf j. The score S is the bias of the class plus the leaf reached in every
tree of the class, exact, in 18-bit two's complement.

The pass bit is set when S is at least the class's pass threshold
(``JET_PASS_THR`` or ``EG_PASS_THR``, 18-bit two's complement). The 8-bit
score is S shifted right arithmetically by the class's ``JET_SHIFT`` or
``EG_SHIFT`` and then saturated to −128 to 127. The result field of a
candidate is 9 bits: the pass bit in bit 8 and the 8-bit score in bits 7:0,
two's complement.

A frame is scored when it has no input error and its model is configured (see
Model, commit and epoch). In a scored frame, a candidate whose valid bit is set
gets its result, and a candidate whose valid bit is clear gets a zero result.
Every result of a frame that is not scored is zero.

Output frame
------------

The output frame is the frame as taken, with these changes:

* the word index of word w is w,
* e/γ word 8 + k carries the result of candidate 8 + k in bits 59:51,
* the summary field (bits 59:32) of jet word 4 + m, for m = 0 to 3, is
  replaced: the result of jet 2m in bits 8:0, the result of jet 2m + 1 in bits
  17:9, and, in word 4 only, the frame's model epoch in bits 25:18, with every
  other bit zero,
* the sideband of word 4 is the value that ``TX_LANE_ID`` holds in cycle
  c + 2,
* the flags (sideband of words 5 to 7) keep bits 4:0 as taken, carry the input
  error in bit 5 and unconfigured in bit 6, and are zero in bits 11:7,
* the CRC (sideband of words 8 to 15) is computed afresh over the 16 output
  words by the rule of the lane framing.

The tick number in the sideband of words 0 to 3 and every other payload bit
are sent as taken, and a word that was not taken is sent with a zero payload.
A CRC failure after the classifier therefore always means a fault after it.

Model, commit and epoch
-----------------------

The model is the nodes and leaves of both forests and the two biases. It is
held twice: a staging copy written through the model window and the bias
registers, and an active copy used for scoring. Neither copy is reset. Writing
1 to ``CTRL.COMMIT`` copies staging to active, increments the 8-bit epoch
(modulo 256) and sets the configured bit. Reset clears the epoch and the
configured bit.

Every frame is scored with one model throughout. A commit whose write has its
access cycle w applies to every frame whose first slot f is w or later, and to
no frame with f before w. The first frame after reset to which a commit applies
is the first configured frame. A frame's model epoch is the epoch after the last
commit that applies to it, and 0 before the first one. A frame that no commit
applies to is unconfigured: every result is zero and flag bit 6 is set.

The commit is taken in the first cycle u from w + 1 on in which either

* u − 1 is the first slot f of a frame (the copy then goes with that frame), or
* no frame has a slot, counted from its first slot, in cycles u − D − 8 to
  u − 1 (the copy is made at once).

The epoch and ``STATUS.CONFIGURED`` change at the end of cycle u. The copy ends
in cycle e, which is f + D + 6 when it goes with a frame and u when it is made
at once. ``STATUS.COMMIT_PENDING`` is set in the cycles w + 1 to e.

While ``COMMIT_PENDING`` is set, a write to the model window, to ``JET_BIAS``
or ``EG_BIAS``, or to ``CTRL`` with ``COMMIT`` set waits with ``pready`` low
and completes in cycle e + 1. Reads, including reads of the staging copy, and
every other transfer are not held. A transfer that completes with PSLVERR is
never held. So a staging write never changes the copy in
progress, and a second commit applies from the frames after its own completion.
A held transfer completes at most 2D + 29 cycles after w.

The pass thresholds and score shifts are not part of the model. A frame uses
the values that the four registers hold in cycle f + D + 7, so a write whose
access cycle is f + D + 6 or earlier applies to it.

Registers
---------

Registers are 32 bits at word-aligned byte addresses. An access to an address
that is not listed, or with ``paddr[1:0]`` not zero, completes with PSLVERR,
writes nothing and reads zero. A write to a read-only register, a counter
included, completes without error and changes nothing. A write transfer returns
zero read data. Reserved bits read zero and ignore writes. Every transfer
completes with no wait state, except the waits of a pending commit and a
transfer that spans reset.

An APB write takes effect at the end of its access cycle, the cycle in which
``psel``, ``penable`` and ``pready`` are high. A read returns the value that
the register holds during the setup cycle, so an update made at the end of the
setup cycle is not seen.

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
     - 0x57420100
     - identification
   * - 0x0004
     - ``BUILD``
     - RO
     - see fields
     - bits 4:0 ``NUM_TREES``, bits 10:8 ``TREE_DEPTH``, bits 23:16 L (11)
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``COMMIT`` and bit 1 ``COUNT_CLEAR`` act when written 1 and read 0
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - bits 7:0 epoch, bit 8 ``COMMIT_PENDING``, bit 9 ``CONFIGURED``
   * - 0x0010
     - ``RX_LANE_ID``
     - RW
     - 0x8
     - bits 3:0, lane ID expected in input word 4
   * - 0x0014
     - ``TX_LANE_ID``
     - RW
     - 0x9
     - bits 3:0, lane ID sent in output word 4
   * - 0x0020
     - ``JET_PASS_THR``
     - RW
     - 0
     - bits 17:0, two's complement
   * - 0x0024
     - ``EG_PASS_THR``
     - RW
     - 0
     - bits 17:0, two's complement
   * - 0x0028
     - ``JET_SHIFT``
     - RW
     - 0
     - bits 3:0
   * - 0x002C
     - ``EG_SHIFT``
     - RW
     - 0
     - bits 3:0
   * - 0x0030
     - ``JET_BIAS``
     - RW
     - none
     - staging jet bias, bits 15:0, two's complement
   * - 0x0034
     - ``EG_BIAS``
     - RW
     - none
     - staging e/γ bias, bits 15:0, two's complement
   * - 0x0040
     - ``FRAMES_IN``
     - RO
     - 0
     - 32-bit counter of started frames
   * - 0x0044
     - ``FRAMES_OUT``
     - RO
     - 0
     - 32-bit counter of sent frames
   * - 0x0048
     - ``CRC_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x004C
     - ``FRAMING_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x0050
     - ``STRAYS``
     - RO
     - 0
     - bits 15:0
   * - 0x0054
     - ``LOST_FRAMES``
     - RO
     - 0
     - bits 15:0
   * - 0x0058
     - ``JET_PASSES``
     - RO
     - 0
     - 32-bit counter of jet results with the pass bit set
   * - 0x005C
     - ``EG_PASSES``
     - RO
     - 0
     - 32-bit counter of e/γ results with the pass bit set
   * - 0x4000 + 0x4000c + 0x400t + 4n
     - ``NODE[c][t][n]``
     - RW
     - none
     - staging node n of tree t of class c, threshold in bits 11:0, feature
       index in bits 14:12
   * - 0x4200 + 0x4000c + 0x400t + 4j
     - ``LEAF[c][t][j]``
     - RW
     - none
     - staging leaf j of tree t of class c, bits 11:0, two's complement

The model window answers with PSLVERR for a tree t of ``NUM_TREES`` or more,
a node n of 2^D − 1 or more, or a leaf j of 2^D or more. Reads of the model
window and of the bias registers return the staging copy.

Counters
~~~~~~~~

All counters saturate at their largest value. They count at the end of these
cycles.

.. list-table::
   :header-rows: 1

   * - counter
     - counts one for
     - cycle
   * - ``FRAMES_IN``
     - each started frame
     - f + 1
   * - ``FRAMES_OUT``
     - each sent frame
     - c + L, output word 0 on ``tx_data``
   * - ``CRC_ERR``
     - each frame with a CRC error
     - c + 1
   * - ``FRAMING_ERR``
     - each frame with a framing or lane-ID error
     - c + 1
   * - ``STRAYS``
     - each stray word on the pins in cycle t
     - t + 1
   * - ``LOST_FRAMES``
     - each word with index 0 on the pins in cycle t inside a running frame,
       outside its word-0 slot
     - t + 1
   * - ``JET_PASSES``, ``EG_PASSES``
     - each result of the class with the pass bit set, added by frame
     - c + L + 15, output word 15 on ``tx_data``

Writing 1 to ``CTRL.COUNT_CLEAR`` clears every counter at the end of the access
cycle. An event counted at the end of that same cycle is counted after the
clear, so the counter then holds the count of that cycle.

Reset
-----

``rst_n`` asserts asynchronously. Its release is synchronized to ``clk``, and
the block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. While reset is asserted or being released, no rx word is taken,
``pready`` is low and ``tx_valid`` is low. The first cycle after the block has
left reset is handled normally. An rx word in it is taken, and a transfer whose
setup cycle it is completes in the next cycle. A transfer that is still open
when the block leaves reset takes that first cycle as its setup cycle, so it
completes in the second cycle after the block has left reset.

Reset clears every register to its reset value, the counters, the epoch, the
configured bit, a pending commit and the threshold and shift copies in use.
Reset ends every frame. The frame receiver starts as after power-up, with no
frame running or started, and the slots of frames before reset no longer count
for an at-once copy. Frames in the pipeline are not sent, and an output frame
on the pins stops with ``tx_valid`` low. Words of a frame cut by reset that
arrive after reset are taken as Frame start describes, so the frame's tail can
start a back-dated frame with a framing error. The staging and active models and the
frame hold are data and keep or lose their contents. The block has one clock
domain, so there is no partial reset.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
     - section
   * - commit and a frame in the pipeline
     - every candidate of the frame is scored by one model and carries its
       epoch
     - Model, commit and epoch
   * - commit and a frame whose first slot is its access cycle
     - the commit applies to that frame
     - Model, commit and epoch
   * - staging write or second commit while a commit is pending
     - waits with ``pready`` low until the cycle after the copy ends
     - Model, commit and epoch
   * - pass threshold or shift write and a frame
     - applies when its access cycle is f + D + 6 or earlier
     - Model, commit and epoch
   * - ``RX_LANE_ID`` write and a frame
     - applies when its access cycle is s + 4 or earlier
     - Checks
   * - ``TX_LANE_ID`` write and a frame
     - applies when its access cycle is c + 1 or earlier
     - Output frame
   * - word 0 inside a running frame
     - framing error of the running frame, the early frame is lost
     - Running frame
   * - back-dated start inside the previous frame
     - the word is a stray
     - Frame start
   * - register update and a read
     - the read returns the value of its setup cycle
     - Registers
   * - counter event and clear in one cycle
     - cleared, then counted
     - Counters
   * - APB transfer that spans reset
     - held with ``pready`` low, completes in the second cycle after reset
     - Reset
   * - APB setup cycle or rx word in the first cycle after reset
     - handled normally
     - Reset
   * - reset during a frame
     - the frame is not sent, or is cut short on the pins, and its tail after
       reset can start a back-dated frame
     - Reset
