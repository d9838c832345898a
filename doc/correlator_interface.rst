Weaverville-CTP particle-flow correlator interface specification
================================================================

The particle-flow and pile-up correlator (``wv_pf_top``) takes, for one
region, the candidate frame of each tick on a calo lane and the track frame of
the same tick on a track lane. It links tracks to the jets and e/γ clusters of
the candidate frame, removes pile-up, charged by vertex and neutral by a PUPPI
weight, and sends one frame of particle candidates per calo frame on one
output lane, a fixed number of cycles after the calo frame. It is a block of
its own, with its own clock port, reset, APB slave and build. Any source that
sends the trigger processor's output format can feed the calo lane, the
candidate classifier included. There is no backpressure.

This document gives everything that can be seen at the ports and registers.
The lane framing and the CRC are those of the Weaverville-CTP interface
specification, section Lane framing. All widths are in bits, and all values
are unsigned unless stated otherwise. In formulas, floor division and shifts
are exact on unbounded integers unless a width is given.

Clock and ports
---------------

The block runs on one clock, ``clk``, nominally 425 MHz. All inputs are
sampled and all outputs are driven on the rising edge of ``clk``.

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
   * - ``calo_rx_valid``
     - in
     - 1
     - the calo lane presents a word in this cycle
   * - ``calo_rx_data``
     - in
     - 64
     - calo lane data word
   * - ``calo_rx_sideband``
     - in
     - 4
     - calo lane sideband nibble
   * - ``track_rx_valid``
     - in
     - 1
     - the track lane presents a word in this cycle
   * - ``track_rx_data``
     - in
     - 64
     - track lane data word
   * - ``track_rx_sideband``
     - in
     - 4
     - track lane sideband nibble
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
   * - ``TRACK_WAIT``
     - 8
     - 0 to 15
     - W, the cycles that a pass waits for the track frame after the calo
       frame's word 15

``BUILD`` shows W and the latency L.

Input frames
------------

Each input lane has its own frame receiver, which follows the frame rules of
the Weaverville-CTP candidate classifier interface specification, sections
Frame start, Running frame and Checks, unchanged. In short, a frame has 16
slots, one per cycle, from its word-0 slot s to its word-15 slot s + 15. It
starts on a word 0, or back-dated on a later word k when no frame is running,
with s = t − k. Its first slot f is the cycle of its first word taken. A slot
whose word is missing or has the wrong index gives a framing error, and a word
0 inside a running frame is counted as a lost frame. A word that can start no
frame is a stray. Each frame has one outcome (good, CRC error, framing error
or lane-ID error), decided in cycle s + 16. The lane ID, the sideband of word
4, is compared with the value that ``CALO_LANE_ID`` or ``TRACK_LANE_ID`` holds
in cycle s + 5. A word that was not taken counts as zero, payload and
sideband.

The tick number of a frame is the 16 bits that the sideband of its words 0 to
3 carries, and its flags are the 12 bits of words 5 to 7, most significant
nibble first, as taken.

Calo frames
~~~~~~~~~~~

The calo lane carries the trigger processor's output frame, section Output
frame of its interface specification. Word k (k = 0 to 7) carries jet k: J in
bits 20:0, row in 24:21, column in 28:25 and valid in bit 30. Word 8 + k
carries e/γ cluster k: G in bits 19:0, row in 43:40, column in 47:44 and valid
in bit 50. Every other payload bit is ignored. Rows and columns are tower
indices. Object i is jet i for i = 0 to 7 and e/γ cluster i − 8 for i = 8 to
15. Its energy E_i is J or G, and its position in quarter-tower units is

   η_i = 4·column + 2,  φ_i = 4·row + 2.

A calo frame has a calo input error when its outcome is not good, or when it
is good and its flag bit 5 is set (an upstream input error, which the
candidate classifier sets on a frame that it received bad). A calo frame with
a calo input error has every object invalid. Otherwise object i is valid when
its valid bit is set. An object that is not valid takes part in nothing.

Let c_T be the word-15 slot of the calo frame of tick T, and T its tick number.
Every calo frame that the calo receiver starts is a tick of its own and gives
exactly one output frame, whatever its outcome.

Track frames
~~~~~~~~~~~~

Word k of a track frame carries track k (k = 0 to 15). Tracks may be in any
order, and an invalid track may sit between valid ones.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - pT, in the calorimeter's E_T LSB
   * - 21:16
     - η, quarter-tower units (0 to 63)
   * - 27:22
     - φ, quarter-tower units (0 to 63)
   * - 37:28
     - z0, two's complement
   * - 40:38
     - quality
   * - 41
     - charge
   * - 42
     - valid
   * - 52:43
     - vertex z, two's complement, word 0 only
   * - 53
     - vertex valid, word 0 only
   * - 59:54
     - ignored

Bits 53:43 of words 1 to 15 are ignored. Tracks of the whole region, halo
included, are sent. The tick numbers of the two lanes must count alike.

Schedule and latency
--------------------

The calo lane is the timing master. The pass of tick T starts in cycle

   p_T = c_T + W + 1

and reads track k of its track frame in cycle p_T + k. Passes of calo frames
sent back to back follow each other every 16 cycles.

Word w of the output frame of tick T is on ``tx_data`` in cycle c_T + L + w,
with ``tx_valid`` high, where

   L = W + 38.

L is the same for every input, error, setting and reset that does not cut the
frame. Output frames follow each other as their calo frames do, so calo frames
sent back to back give output frames back to back. ``tx_valid`` is low in
every other cycle, and ``tx_data`` and ``tx_sideband`` then carry no meaning.
L is set by the output CRC. The CRC is sent in words 8 to 15 and covers all 16
words, so word 8 leaves only after the last photon of the frame is known.

Track slots
-----------

The track receiver writes each started track frame into one of two track
slots, in turn, word by word, with its tick number, its vertex (bits 53:43 of
word 0) and its outcome. A frame is written to the slot that was not written
last. After reset the first frame is written to slot 0.

A slot is empty after reset. It is being written from cycle f + 2 of a frame
written to it, when the frame's first word has reached it, and complete from
cycle s + 17, the cycle after the frame's outcome is decided. A complete slot
keeps its frame until the next frame written to it.

Pass selection
~~~~~~~~~~~~~~

At its start p_T, the pass of tick T looks at both slots in cycle p_T. A slot
matches when it is complete, its outcome is good, its tick number equals T and
no pass has read it yet. When one slot matches, the pass reads its 16 tracks
and its vertex, and the frame is used. When both match, the pass reads the
slot written last. When none matches, the pass reads 16 invalid tracks and no
vertex, the output frame is flagged with track frame missing, and
``TRACK_MISSING`` counts the pass.

The pass of a calo frame with a calo input error selects no slot, because the
tick number of such a frame cannot be trusted. It reads 16 invalid tracks and
no vertex, and its output frame carries flag bit 1 but not bits 2 to 4.
``TRACK_MISSING`` and ``NO_VERTEX`` do not count it. A frame read by one pass
is never read again, so no track frame gives charged candidates twice.

A slot is under read in the cycles p_T to p_T + 15 of the pass that reads it.

Writes over a slot under read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A track frame is written word by word: its word k reaches its slot at the end
of cycle s + k + 1, and a pass reads word k in cycle p + k. Its words reach a
slot under read after the reads of the same words when s ≥ p − 1, so such a
frame is written behind the pass and every word read is the old frame's.

A track frame is dropped when the slot that it would be written to is under
read in cycle f + 1 and s < p − 1, where p is the start of the pass reading the
slot. Only a back-dated start can meet this, because a frame whose slot is
being written by cycle p is not complete and so is not read. A dropped frame
writes nothing, the turn of the slots does not move, and ``TRACK_DROPPED``
counts it in cycle f + 1. Its outcome is still decided and counted.

A frame written to a slot that holds a complete, good frame that no pass has
read, and that no pass selects in cycle f + 1, writes over that frame, which
is counted in ``TRACK_UNUSED`` in cycle f + 1.

The window
~~~~~~~~~~

Tick T's track frame is used when it is complete by p_T and still in its slot,
that is, when its word-15 slot e_T is p_T − 2 or earlier and no later frame was
written to its slot before cycle p_T − 1 (s of that frame). With track frames
back to back, so that the frame of tick T + 2 starts 32 cycles after the frame
of tick T, this holds exactly when

   c_T + W − 17 ≤ e_T ≤ c_T + W − 1,

a window of 17 cycles. The two slots suffice at both edges.

* At the late edge, e_T = c_T + W − 1, the outcome is decided in p_T − 1 and
  the slot is complete in p_T. Tick T + 1's frame goes to the other slot. Tick
  T + 2's frame starts in s = p_T + 15 and reaches the slot at the end of cycle
  p_T + 16, after the read of word 15.
* At the early edge, e_T = c_T + W − 17, tick T + 2's frame starts in
  s = p_T − 1 and writes word k at the end of cycle p_T + k, the cycle in which
  the pass reads word k of tick T, so every read still sees tick T. One cycle
  earlier the slot would be being written at p_T, tick T's frame would be lost
  and counted unused, and the pass would find no match.

A frame that ends later than the window is used by no pass of its tick. It is
counted unused if it is written over before any pass reads it. A later pass
that carries its tick number can still read it.

Association and linking
-----------------------

The pass takes vertex z and vertex valid of the frame it reads. For each track
j of the pass:

* it is used when its valid bit is set and its quality is QUALITY_MIN or more,
* a used track is from the primary vertex (PV) when vertex valid is clear, or
  when \|z0 − vertex z\| ≤ DZ_MAX, with z0 and vertex z as 10-bit two's
  complement values and the difference exact, and otherwise it is pile-up,
* for every valid object i, ΔR²_ij = (η_j − η_i)² + (φ_j − φ_i)², exact
  (0 to 7,688).

A used track links to the valid e/γ cluster with the smallest ΔR² among those
with ΔR² ≤ R_EM2. When there is none, it links to the valid jet with the
smallest ΔR² among those with ΔR² ≤ R_HAD2. Ties go to the lower index. A
used track that links to nothing is unlinked. An unlinked used track with
pT > TRACK_PT_MAX is a fake, and ``FAKE_TRACKS`` counts it in cycle
p_T + j + 6.

The linked pT of object i is the exact sum of the pT of the used tracks linked
to it, PV and pile-up alike.

Charged candidates
~~~~~~~~~~~~~~~~~~

Track j of a pass gives candidate j of the charged part of the output frame.

.. list-table::
   :header-rows: 1

   * - track
     - candidate
   * - not used, or fake
     - empty
   * - pile-up
     - charged pile-up (type 3)
   * - PV, linked to e/γ cluster k, pT ≤ G_k + floor(G_k / 2^ELE_TOL_SHIFT)
     - electron (type 2)
   * - any other PV track
     - charged hadron (type 1)

A charged candidate carries min(pT, 16,383), the track's η and φ, and its
charge. An empty candidate is 30 zero bits.

PUPPI sum
~~~~~~~~~

For each valid object i, the pass forms

   α_i = Σ term(min(pT_j, 1023), ΔR²_ij)

over the tracks j that are PV and not fakes with RMIN2 ≤ ΔR²_ij ≤ R0_2 and
ΔR²_ij ≥ 1. α is a 32-bit value in units of 2^−8. With d = ΔR²_ij and
p = min(pT_j, 1023):

* e is the position of the leading one of d (0 to 12),
* m = floor(d · 2^7 / 2^e), an 8-bit mantissa from 128 to 255, exact for d
  below 256 and truncated above,
* t = INV(m), with INV(m) = round(2^15 / (m + 0.5)) for m = 128 to 255 (values
  128 to 255, never halfway),
* term(p, d) = floor(p² · t · 4 / 2^e), in units of 2^−10.

The terms are summed exactly in 34 bits, and α is the sum divided by 4 and
rounded down. The sum never overflows. At full scale, 16 tracks at d = 1, it is
16 · 1023² · 255 · 4. The table keeps t / 2^e within 0.56 % of 256 / d for
every d from 1 to 7,688, and the two guard bits keep the truncation of 16
terms and of the final division under 5 LSB, so α lies within 1 % or 1/16 of
the exact sum, whichever is larger.

Neutral candidates
------------------

Once the last track of a pass has been taken, each valid object gives a
residual, from the linked pT and the objects of the same tick:

* e/γ cluster k: r = G_k − linked pT of cluster k,
* jet k: r = J_k − linked pT of jet k − Σ max(G_m, linked pT of cluster m), over
  every valid e/γ cluster m with \|row_m − row_k\| ≤ 2 and
  \|column_m − column_k\| ≤ 2.

r is exact and signed, and the residual is R = max(r, 0). Jet k is a neutral
hadron when it is valid and R ≥ NEUTRAL_PT_MIN. e/γ cluster k is a photon
when it is valid and R ≥ PHOTON_PT_MIN.

The code of α (an 8-bit monotone float code) is α for α below 8. Otherwise,
with q the position of the leading one of α (3 to 31), it is
8·(q − 2) + (floor(α / 2^(q − 3)) mod 8), which is at most 239.

The weight is w = 256 when ``CTRL.PUPPI_EN`` is clear. Otherwise

   w = min(256, floor(max(code(α) − Z, 0) · S / 16)),

with Z and S equal to ALPHA_ZERO_NEUTRAL and SLOPE_NEUTRAL for a neutral
hadron, and ALPHA_ZERO_PHOTON and SLOPE_PHOTON for a photon. The weighted pT
is floor(R · w / 256). A neutral hadron or photon whose weighted pT is below
OUT_PT_MIN is empty, as is an object that is neither. A neutral candidate
carries min(weighted pT, 16,383), the object's η_i and φ_i, type 4 (neutral
hadron) or 5 (photon), and charge 0.

Output frame
------------

The output lane uses the lane framing with the word number as the word index.
Each payload carries two candidates of 30 bits, candidate 2n in bits 29:0 and
candidate 2n + 1 in bits 59:30.

.. list-table::
   :header-rows: 1

   * - words
     - candidates
   * - 0 to 7
     - charged candidates of tracks 0 to 15 (word w: tracks 2w and 2w + 1)
   * - 8 to 11
     - neutral hadrons of jets 0 to 7 (word 8 + n: jets 2n and 2n + 1)
   * - 12 to 15
     - photons of e/γ clusters 0 to 7 (word 12 + n: clusters 2n and 2n + 1)

.. list-table::
   :header-rows: 1

   * - bits of a candidate
     - field
   * - 13:0
     - pT, weighted for neutrals, saturated
   * - 19:14
     - η, quarter-tower units
   * - 25:20
     - φ, quarter-tower units
   * - 28:26
     - type: 0 empty, 1 charged hadron, 2 electron, 3 charged pile-up,
       4 neutral hadron, 5 photon
   * - 29
     - charge, zero for neutrals

The sideband carries the calo frame's tick number in words 0 to 3, the pass's
``OUT_LANE_ID`` in word 4, the flags in words 5 to 7 and a CRC over the 16
output words, computed afresh by the rule of the lane framing, in words 8 to
15.

.. list-table::
   :header-rows: 1

   * - flag bit
     - meaning
   * - 0
     - lane error, flag bit 0 of the calo frame as taken
   * - 1
     - calo input error
   * - 2
     - track frame missing, no slot matched at the pass start
   * - 3
     - track input error, bit 2 is set and a track frame whose outcome is not
       good has its word-15 slot in cycles p_T − 18 to p_T − 2, dropped frames
       included
   * - 4
     - no vertex, the frame read has vertex valid clear
   * - 11:5
     - zero

A calo frame with a calo input error therefore gives neither neutral nor
charged candidates, and a missing track frame gives no charged candidates.
With vertex valid clear every used track counts as PV.
``NO_VERTEX`` counts each pass that reads a frame with vertex valid clear, in
cycle p_T.

Settings of a pass
------------------

The pass of tick T uses one set of settings throughout: the values that
``CTRL.PUPPI_EN``, ``OUT_LANE_ID`` and the registers ``DZ_MAX`` to
``SLOPE_NEUTRAL`` hold in cycle p_T. A write whose access cycle is c_T + W or
earlier applies to tick T, and a later write applies from the next tick.

Registers
---------

Registers are 32 bits at word-aligned byte addresses. An access to an address
that is not listed, or with ``paddr[1:0]`` not zero, completes with PSLVERR,
writes nothing and reads zero. A write to a read-only register, a counter
included, completes without error and changes nothing. A write transfer
returns zero read data. Reserved bits read zero and ignore writes. Every
transfer completes with no wait state, except a transfer that spans reset.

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
     - 0x57500100
     - identification
   * - 0x0004
     - ``BUILD``
     - RO
     - see fields
     - bits 3:0 W, bits 23:16 L
   * - 0x0008
     - ``CTRL``
     - RW
     - 0x1
     - bit 0 ``PUPPI_EN``; bit 1 ``COUNT_CLEAR`` acts when written 1 and
       reads 0
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - track slot 0 in bits 3:0 and slot 1 in bits 7:4 (state in bits 1:0 of
       each: 0 empty, 1 being written, 2 complete; bit 2 complete and good;
       bit 3 read by a pass), bit 8 the slot that the next frame is written to
   * - 0x0010
     - ``CALO_LANE_ID``
     - RW
     - 0x8
     - bits 3:0, lane ID expected in calo word 4
   * - 0x0014
     - ``TRACK_LANE_ID``
     - RW
     - 0xA
     - bits 3:0, lane ID expected in track word 4
   * - 0x0018
     - ``OUT_LANE_ID``
     - RW
     - 0xB
     - bits 3:0, lane ID sent in output word 4
   * - 0x0020
     - ``DZ_MAX``
     - RW
     - 32
     - bits 9:0
   * - 0x0024
     - ``QUALITY_MIN``
     - RW
     - 1
     - bits 2:0
   * - 0x0028
     - ``R_EM2``
     - RW
     - 4
     - bits 12:0, quarter-tower units squared
   * - 0x002C
     - ``R_HAD2``
     - RW
     - 64
     - bits 12:0
   * - 0x0030
     - ``R0_2``
     - RW
     - 144
     - bits 12:0
   * - 0x0034
     - ``RMIN2``
     - RW
     - 1
     - bits 12:0
   * - 0x0038
     - ``TRACK_PT_MAX``
     - RW
     - 0xFFFF
     - bits 15:0
   * - 0x003C
     - ``ELE_TOL_SHIFT``
     - RW
     - 2
     - bits 4:0
   * - 0x0040
     - ``PHOTON_PT_MIN``
     - RW
     - 1
     - bits 20:0
   * - 0x0044
     - ``NEUTRAL_PT_MIN``
     - RW
     - 1
     - bits 20:0
   * - 0x0048
     - ``OUT_PT_MIN``
     - RW
     - 1
     - bits 20:0
   * - 0x004C
     - ``ALPHA_ZERO_PHOTON``
     - RW
     - 64
     - bits 7:0
   * - 0x0050
     - ``SLOPE_PHOTON``
     - RW
     - 64
     - bits 7:0
   * - 0x0054
     - ``ALPHA_ZERO_NEUTRAL``
     - RW
     - 64
     - bits 7:0
   * - 0x0058
     - ``SLOPE_NEUTRAL``
     - RW
     - 64
     - bits 7:0
   * - 0x0080
     - ``CALO_FRAMES_IN``
     - RO
     - 0
     - 32-bit counter
   * - 0x0084
     - ``TRACK_FRAMES_IN``
     - RO
     - 0
     - 32-bit counter
   * - 0x0088
     - ``FRAMES_OUT``
     - RO
     - 0
     - 32-bit counter
   * - 0x008C
     - ``CALO_CRC_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x0090
     - ``CALO_FRAMING_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x0094
     - ``CALO_STRAYS``
     - RO
     - 0
     - bits 15:0
   * - 0x0098
     - ``CALO_LOST``
     - RO
     - 0
     - bits 15:0
   * - 0x009C
     - ``CALO_UPSTREAM_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x00A0
     - ``TRACK_CRC_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x00A4
     - ``TRACK_FRAMING_ERR``
     - RO
     - 0
     - bits 15:0
   * - 0x00A8
     - ``TRACK_STRAYS``
     - RO
     - 0
     - bits 15:0
   * - 0x00AC
     - ``TRACK_LOST``
     - RO
     - 0
     - bits 15:0
   * - 0x00B0
     - ``TRACK_MISSING``
     - RO
     - 0
     - bits 15:0
   * - 0x00B4
     - ``TRACK_DROPPED``
     - RO
     - 0
     - bits 15:0
   * - 0x00B8
     - ``TRACK_UNUSED``
     - RO
     - 0
     - bits 15:0
   * - 0x00BC
     - ``FAKE_TRACKS``
     - RO
     - 0
     - 32-bit counter
   * - 0x00C0
     - ``NO_VERTEX``
     - RO
     - 0
     - bits 15:0

``STATUS`` changes at the end of the cycles that the track slots section
gives: a slot is being written from f + 2, complete from s + 17 (bit 2 set
when the outcome is good), and read from p + 1. Bits 2 and 3 clear when the
slot starts to be written. When a pass selects a slot in the cycle in which a
frame starts to be written to it, the slot shows being written with bit 3
clear from the next cycle. A frame that starts on its word 15 shows complete
from s + 17. Bit 8 changes at the end of cycle f + 1 of a frame that is
written.

Counters
~~~~~~~~

All counters saturate at their largest value. They count at the end of these
cycles.

.. list-table::
   :header-rows: 1

   * - counter
     - counts one for
     - cycle
   * - ``CALO_FRAMES_IN``, ``TRACK_FRAMES_IN``
     - each started frame on the lane
     - f + 1
   * - ``FRAMES_OUT``
     - each output frame
     - c_T + L, output word 0 on ``tx_data``
   * - ``CALO_CRC_ERR``, ``TRACK_CRC_ERR``
     - each frame of the lane with a CRC error
     - s + 16
   * - ``CALO_FRAMING_ERR``, ``TRACK_FRAMING_ERR``
     - each frame of the lane with a framing or lane-ID error
     - s + 16
   * - ``CALO_STRAYS``, ``TRACK_STRAYS``
     - each stray word on the lane's pins in cycle t
     - t + 1
   * - ``CALO_LOST``, ``TRACK_LOST``
     - each word with index 0 on the lane's pins in cycle t inside a running
       frame, outside its word-0 slot
     - t + 1
   * - ``CALO_UPSTREAM_ERR``
     - each good calo frame with flag bit 5 set
     - s + 16
   * - ``TRACK_MISSING``
     - each pass with no matching slot
     - p_T
   * - ``NO_VERTEX``
     - each pass that reads a frame with vertex valid clear
     - p_T
   * - ``TRACK_DROPPED``
     - each dropped track frame
     - f + 1
   * - ``TRACK_UNUSED``
     - each good track frame written over before any pass read it
     - f + 1 of the frame written over it
   * - ``FAKE_TRACKS``
     - each fake track, track j of the pass
     - p_T + j + 6

Writing 1 to ``CTRL.COUNT_CLEAR`` clears every counter at the end of the access
cycle. An event counted at the end of that same cycle is counted after the
clear, so the counter then holds the count of that cycle.

Reset
-----

``rst_n`` asserts asynchronously. Its release is synchronized to ``clk``, and
the block leaves reset on the second rising edge of ``clk`` after ``rst_n``
rises. While reset is asserted or being released, no word is taken on either
lane, ``pready`` is low and ``tx_valid`` is low. The first cycle after the
block has left reset is handled normally. A word on either lane in it is
taken, and a transfer whose setup cycle it is completes in the next cycle. A
transfer that is still open when the block leaves reset takes that first cycle
as its setup cycle, so it completes in the second cycle after the block has
left reset.

Reset clears every register to its reset value, the counters, the settings in
use, the slot states (both track slots empty, slot 0 next), both receivers,
every pass waiting or running and every output frame in progress. A calo frame
whose word-15 slot is before reset gives no output frame after it, and an
output frame on the pins stops with ``tx_valid`` low. Words of a frame cut by
reset that arrive after reset are taken as the frame rules describe, so its
tail can start a back-dated frame with a framing error. Slot contents,
accumulators and the output hold are data and are not cleared, and no value
from before reset reaches an output frame after it. The block has one clock
domain, so there is no partial reset.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
     - section
   * - track frame written to the slot under read, s ≥ p − 1
     - written behind the pass, every word read is the old frame's
     - Writes over a slot under read
   * - track frame written to the slot under read, s < p − 1
     - dropped and counted, the turn does not move
     - Writes over a slot under read
   * - track frame starts over a complete slot in the cycle in which a pass
       selects it
     - the pass reads the old frame, which is not counted unused
     - Writes over a slot under read
   * - both slots match a pass
     - the slot written last is read
     - Pass selection
   * - track frame written over a good frame no pass has read
     - the old frame is lost and counted unused
     - Writes over a slot under read
   * - setting write and a pass
     - applies when its access cycle is c_T + W or earlier
     - Settings of a pass
   * - ``CALO_LANE_ID`` or ``TRACK_LANE_ID`` write and a frame
     - applies when its access cycle is s + 4 or earlier
     - Input frames
   * - calo frame with an input error and a good track frame
     - no slot is read, no candidates, flag bit 1, the track frame stays for
       a later pass with its tick number
     - Pass selection
   * - a second pass with the tick number of a frame already read
     - the frame does not match again
     - Pass selection
   * - good calo frame and no good track frame
     - no charged candidates, flag bit 2
     - Pass selection
   * - word 0 inside a running frame, on either lane
     - framing error of the running frame, the early frame is lost
     - Input frames
   * - register update and a read
     - the read returns the value of its setup cycle
     - Registers
   * - counter event and clear in one cycle
     - cleared, then counted
     - Counters
   * - APB transfer that spans reset
     - held with ``pready`` low, completes in the second cycle after reset
     - Reset
   * - APB setup cycle or lane word in the first cycle after reset
     - handled normally
     - Reset
   * - reset during a frame or pass
     - no output frame for calo frames that ended before reset, and their
       tails after reset can start back-dated frames
     - Reset

Limits
------

The block works on candidates, not towers. Overlapping jet windows can count
the same neutral energy twice, and an e/γ cluster partly outside a jet's
5 × 5 window is subtracted whole. A back-dated start trusts the index of its
first word, as in the candidate classifier. A track frame is matched by its
tick number alone, so a frame that repeats an earlier tick number within the
window is used as that tick's.
