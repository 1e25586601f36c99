..
   ===========================================================================
   corrector.rst : amr_corrector microarchitecture
   ===========================================================================

=============================
Corrector and derotator
=============================

1. Design
=========

``amr_corrector`` applies the widely linear IQ correction of the
functional specification, section 5.4, to each of the eight lanes and then
derotates the result with a phase-continuous 32-bit NCO. Coefficients and
NCO step change only at delayed slot starts, as armed by the frame
controller and the tracker. Every beat leaves seven cycles after it
enters, with its flags and descriptor delayed alongside.

2. Ports
========

The ports are listed in the next table.

=====================  =====  ============  ======================================
Port                   Dir    Type          Description
=====================  =====  ============  ======================================
dly_corr_valid         in     1             Input beat valid
dly_corr_beat          in     slot_beat_t   Beat from the delay line
ctrl_corr_arm          in     1             Arm a set (one-cycle pulse)
ctrl_corr_keep         in     1             The armed set keeps the current one
ctrl_corr_set          in     coef_set_t    Coefficients and absolute NCO step
ctrl_corr_set_id       in     2             Identifier of the armed set
eq_corr_delta_valid    in     1             Arm a tracker delta (one-cycle pulse)
eq_corr_delta          in     NCO_W         Tracker delta, 2^-32 turns a sample
corr_align_valid       out    1             Output beat valid
corr_align_beat        out    slot_beat_t   Corrected beat with stamped descriptor
=====================  =====  ============  ======================================

3. Arithmetic
=============

3.1 Correction
--------------

The coefficients are 18-bit two's complement with 14 fractional bits. Each
output rail is the sum of two products plus 2^13, shifted right by 14 with
the floor, and saturated to 16 bits. So I' = floor((c11 I + c12 Q) / 2^14
+ 1/2), and a saturated rail sets the sample's ``sat`` flag.

3.2 NCO
-------

The accumulator holds the phase of lane 0 of the current beat, and lane l
uses that phase plus l times the step. The accumulator advances by eight
steps of the beat it has just served, on valid beats only. When the step
changes at a slot start, the first sample of the slot therefore has the
phase of the previous sample plus the old step, and the new step applies
from there on.

The top 12 bits of each lane phase address a table of the first octant.
The two next bits select the octant half and the two top bits the
quadrant, by swapping and negating cosine and sine. The table holds 513
entries of cos and sin at i x 2 pi / 4,096 in units of 2^-15 (the entry at
pi / 4 serves both halves). It is a constant table written by
``scripts/gen_nco_table.py``. The accumulator starts at 2^19 after reset,
half a table step, so the truncation rounds the phase to the nearest entry.
With a zero step the derotator is then exactly transparent.

3.3 Rotation
------------

Each rail of (I' + jQ')(cos + j sin) is the sum of two 16 x 17 products plus
2^14, shifted right by 15 with the floor, and saturated to 16 bits. A
saturated rail sets ``sat``. The rotation keeps the magnitude, so it only
saturates when the corrected sample lies near the corner of the range.

4. Pipeline
===========

The stages are given in the next table. A beat enters in cycle 0.

=========  ============================================  ==========================
Cycle      Correction and rotation                       NCO
=========  ============================================  ==========================
0          Swap decision, input register                 New step registered
1          Four products per lane                        Lane multiples of the step
2          Two sums per lane, rounded and scaled         Lane phases, next accumulator
3          Saturation                                    Table, folding
4          Four products per lane
5          Two sums per lane, rounded and scaled
6          Saturation, output register
=========  ============================================  ==========================

Every stage holds at most one multiply or one add. The output is valid in
cycle 7 (``LATENCY``).

5. Swap rules
=============

The pending set and the pending delta are single registers. A new arm
replaces what is pending. The decisions at a valid input slot start are
given in the next table.

==============================  ==============================================
Condition                       Action
==============================  ==============================================
Set pending, slot type not      The set is taken. With keep = 0 the
PAIR or PAIR2                   coefficients, absolute step and identifier
                                change, the delta becomes zero and a pending
                                delta is discarded. With keep = 1 nothing
                                changes but ``est_rejected`` is set.
Delta pending, slot type DATA,  The delta is taken. The step becomes the
no new set taken in the cycle   absolute step plus the delta.
==============================  ==============================================

A take with keep = 0 also loads a hold count of 575, which runs down by one
a cycle. A delta that arrives in the cycle of the take or while the count
is not zero is discarded, so the window covers 576 cycles. The delta of a
data symbol reaches the corrector 727 to 751 cycles after its delayed slot
start, so the window holds the late deltas of the symbols before the take,
such as that of the old grid's last data slot after a far-off sync, and
ends before the first delta of the new set.

``est_rejected`` stays set until a set with keep = 0 is taken. An arm in
the same cycle as a slot start that takes a set is kept pending for the
next boundary, since the decision sees the registers as they were. The
coefficient identifier and ``est_rejected`` are written into the
descriptor of every beat from the values in force for that beat. After
reset the coefficients are the identity (c11 = c22 = 2^14), both steps are
zero, the identifier is 0, ``est_rejected`` is clear and no delta is held
off.

The discarded deltas follow from the rule that a new estimate clears the
tracker's integrator, because a delta formed under the old estimate is
stale.

6. Results
==========

The measured figures of ``corr_basic`` over seeds 1 to 3 and of a synthesis
run at the slow corner are given in the next table.

=======================================  =====================================
Quantity                                 Value
=======================================  =====================================
Error power against the double model     -67.1 dB of the signal power
Cells (whole unit)                       52,900, of them 4,800 registers
Slack at 450 MHz, slow corner            met (733 ps in a build for speed)
=======================================  =====================================

The error power bounds every spur, so the NCO is better than the 60 dB
spurious-free requirement. The 64 multipliers take about three quarters of the area.

7. Verification
===============

The test ``corr_basic`` runs superframes with midambles, random sets with
one in eight wide enough to saturate, keeps, tracker deltas, rare gaps in
the valid stream and a reset in mid-traffic, from random initial state. Sets
are also armed inside every pair (the swap-timing case of a midamble,
PAIR, PAIR2 and then DATA) and in the cycle of a slot start. The model
applies the swap rules itself, computes the correction in exact integers
and the rotation in double precision with the ideal phase. Every sample
must lie within \|y\| pi / 4,096 x 1.1 + 2 LSB of the model, and the error
power of the whole run must be at least 60 dB below the signal power. Beats before the first swap must be bit-exact.
A rail's ``sat`` flag is checked wherever the rotation at the phase that
addresses the table (the lane phase rounded to 12 bits) leaves the rail
more than 7 LSB inside full scale. The model drops the deltas that arrive
in the 576 cycles from a take with keep = 0, and each run must drop at
least three.

The checker ``amr_corrector_checker`` keeps its own record of what was
armed and asserts that the coefficients and the absolute step change only
in the cycle after an armed set boundary, and the total step only after an
armed set or delta boundary. A delta in the 576 cycles from a take with
keep = 0 is never armed there. It also asserts the latency and that
control outputs are known.
