..
   ===========================================================================
   input_cond.rst : amr_input_cond microarchitecture
   ===========================================================================

=============================
Input conditioning
=============================

1. Design
=========

``amr_input_cond`` takes eight complex 12-bit converter samples and their
overrange bits on every cycle and delivers the conditioned beat to the
detector, the estimator and the delay line. Each sample is flagged, has the
DC estimate of its rail removed and is scaled by the digital gain. In
search the estimate follows a slow IIR, and each sync report of the detector
loads it from a window inside the sync slot, with the part of the sync that
the carrier offset leaves there fitted out. A separate path
measures the input power over blocks and asks the radio for gain steps,
and every acknowledged step is undone on the conditioned stream by a
power-of-two scale, so that the units after it see no step. The unit has
no backpressure: a beat is taken on every cycle out of reset.

The pipeline has five stages, given in the next table.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        Input register
2        Converter flags, sum of the eight lanes per rail, I^2 + Q^2 per lane
3        DC estimate update and subtraction (17-bit difference)
4        Gain multiply (17 x 13 bits) and compensation shift
5        Rounding, saturation and output register
=======  ===================================================================

2. Ports
========

The ports are listed in the next table.

======================  =====  ==============  =========================================
Port                    Dir    Type            Description
======================  =====  ==============  =========================================
cfg                     in     cfg_cond_t      Gain, DC and gain-step settings
adc_cond_i              in     8 x 12          I codes, lane 0 earliest
adc_cond_q              in     8 x 12          Q codes
adc_cond_ovr            in     8               Converter overrange per lane
ctrl_cond_dc_freeze     in     1               Hold the IIR (high outside SEARCH)
ctrl_cond_sync_start    in     1               The schedule created a sync slot
det_cond_sync_valid     in     1               Sync report, starts the window fit
det_cond_sync_coarse    in     12              Coarse offset eps_c of the report
ctrl_cond_gain_allow    in     1               Gain steps may be requested
det_cond_armed          in     1               Detector armed, gain requests held
cond_radio_gain_req     out    1               Gain-step request
cond_radio_gain_down    out    1               Direction, 1 = lower the gain
radio_cond_gain_ack     in     1               Step done
cond_dp_valid           out    1               Output beat valid
cond_dp_beat            out    sample_beat_t   Conditioned samples and flags
cond_regs_sat           out    8               Saturated sample per lane, per cycle
cond_regs_gain_step     out    1               Pulse per acknowledged step
======================  =====  ==============  =========================================

3. Data path
============

3.1 Latency and format
----------------------

``cond_dp_valid`` rises in the fifth cycle after reset and stays high. The
beat presented in cycle k leaves in cycle k + 5. A sample is 16-bit two's
complement with the converter code in bits 15 to 4 at unit gain. ``unc`` is
always 0 here.

3.2 DC removal
--------------

With ``dc_enable`` set, each rail keeps an estimate dc in output units with
16 fraction bits. Each beat is corrected with the estimate formed from the
beats before it, rounded half up to whole output units. With ``dc_enable``
clear the estimate is held at zero and nothing is subtracted.

While ``ctrl_cond_dc_freeze`` is low, the lane mean m of a beat (twice the
sum of its eight codes) updates the estimate as

   dc = dc - dc / 2^dc_shift + m / 2^dc_shift,

with arithmetic shifts. The beat presented in cycle k enters the estimate at
the clock edge that ends cycle k + 3, and ``ctrl_cond_dc_freeze`` and
``dc_enable`` are sampled at that edge. While frozen the IIR holds.

A report on ``det_cond_sync_valid`` starts the fit of section 3.4, whether
or not the IIR is frozen, and takes the place of that cycle's IIR update.
The fit's estimate is loaded 16 cycles later in place of that cycle's IIR
update. The beat presented in cycle k is the last one corrected with the
old estimate when the report is sampled at the edge that ends cycle
k - 13, so the first corrected beat leaves 20 cycles after the report.

3.3 Sync-slot window
--------------------

The window holds 224 beats (1,792 samples, seven periods of the sync
segment). At a report in cycle c the window holds the converter beats that
leave the unit in cycles c - 290 to c - 67. The detector reports 38 or 39
cycles after the sync end is at its input, so at least 36 beats of the
sync slot lie before the window and 27 after it. The early margin covers
echoes within the prefix, and the late margin covers a late timing
decision.

The lane sums of stage 2 pass through a 69-beat delay (a 64-entry memory
and five registers), and the beat that leaves it enters the period memory. Each row of that memory holds the beats
0, 32, ... 192 beats older than the row's last write. The row is read back
32 cycles after it was written and written again with the new beat in
front, so one read gives the eight period edges of the window. Seven
running sums, one per period, each add the beat that enters their period
and subtract the one that leaves it. The period sums are 20 bits wide and
exact.

After reset the delays hold no valid data. Each edge that would come from
a beat not yet written is replaced by zero, and a report starts no fit
until 293 beats have entered the delays, which is 290 cycles after
``cond_dp_valid`` rises. The detector withholds every sync that it finds
before then, so in the receiver every report finds the window full.

3.4 Window fit
--------------

The fit forms both estimates of the specification, section 5.1, from the
period sums of the report's cycle and the coarse offset reported with it.
It runs once per report and takes 16 cycles, and reports come at least 32
cycles apart. The steps and their cycles after the report are given in the
next table.

=========  ==================================================================
Cycle      Work
=========  ==================================================================
0          Capture of the period sums and the code, cos(theta) from the
           NCO octant table (``amr_corr_sincos_table``)
1, 2       cos(2 theta) and cos(3 theta) from the same table, squares
3 to 5     C1, C2 and D = 7 C2 - C1^2, exact in 15 and 30 fraction bits
1 to 4     Sc, one real-by-complex product per cycle
1 to 4     Plain mean, S0 x 2^12 / 7
5 to 7     N = C2 S0 - C1 Sc, two partial products per term, real part
           first, kept with 9 fraction bits
6 to 13    Reciprocal of D (``amr_recip``, 18-bit mantissa)
13 to 15   N / D, rounded half up, limited to the lane-mean range, and the
           choice between fit and mean
16         Load
=========  ==================================================================

The period turn theta = pi eps_c / 4 is 2 eps_c in units of 2^-12 turn, so
every cos(q theta) falls on an entry of the table, which holds cosines
rounded to 2^-15. The fit is used for codes from 80 to 1,968 in magnitude,
where D lies between 0.48 and 49 and the reciprocal's shift between 22 and
29. The loaded fit then lies within 2^-11 output units plus 9 x 10^-6 of
its magnitude of the exact value, which the reciprocal's error sets.

The mean in output units with 16 fraction bits is S0 x 2^12 / 7. The
factor 1/7 is formed as (1/8)(1 + 2^-3)(1 + 2^-6)(1 + 2^-12)(1 + 2^-24)
with truncating shifts, and the result is below the exact mean by less than
2^-13 output units. Every stage fits in 32 bits. A window of converter
minimum codes gives exactly -2^31, and the largest positive window stays
below 2^31.

3.5 Memories
------------

The memories are listed in the next table. Both are written and read on
every cycle, and each reads the word after the one being written.

==============  =====  =====  ====================================
Instance        Depth  Width  Implementation
==============  =====  =====  ====================================
u_lead_ram      64     30     Flops in the 1R1W wrapper
u_window_ram    32     210    1R1W register-file macros
==============  =====  =====  ====================================

3.6 Gain and saturation
-----------------------

The difference is multiplied by ``gain`` (8 fraction bits, 256 = 1.0) and
by 2^e, where e is the compensation exponent of section 4.3, then rounded
half up and saturated to 16 bits. The factor 2^e is applied in stage 4 as
a shift of the 29-bit product into 31 bits. A right shift there drops only
bits below the rounding point, so the result equals a single rounding of
the exact product. ``sat`` is set on a sample when
its overrange bit is set, when I or Q is -2,048 or 2,047, or when either
rail saturated in the gain. ``cond_regs_sat`` carries the ``sat`` bits of
every valid output beat.

4. Gain steps
=============

4.1 Power figure
----------------

The power figure P is the mean of I^2 + Q^2 over one block of 256 beats
(2,048 samples) of converter codes, in units of 2,048 code^2, saturated to
12 bits. A full-scale sine gives 2,048, and a rail rms of A codes gives
A^2 / 1,024. The figure is taken before DC removal and gain, because it
describes the converter loading.

4.2 Requests
------------

Blocks run back to back while no request is open and no settle time is
running, and restart from the beginning after either. At the end of a block,
with ``gain_step_enable`` and ``ctrl_cond_gain_allow`` high and
``det_cond_armed`` low, the unit requests a lower gain when P exceeds ``gain_high`` and a higher gain when P
is below ``gain_low``. The handshake follows the interface description,
section 3. The request and its direction hold until the acknowledge, an
acknowledge without a request is ignored, and ``gain_settle`` cycles follow
each acknowledged step with no new request. ``ctrl_cond_gain_allow`` and
``det_cond_armed`` gate only the raising of a request. An open request stays
open when the allow falls or the detector arms. While
``ctrl_cond_dc_freeze`` is high, no step down is requested at e = +2 and no
step up at e = -2.

4.3 Step compensation
---------------------

The compensation exponent e is a 3-bit signed register beside the stage-1
beat, reset to 0 and kept from -2 to +2. The updates of e on the edge that
ends cycle k are given in the next table, in order of priority, where the
later rows act on the result of the earlier ones.

=========================================  ===================================
Condition in cycle k                       Update
=========================================  ===================================
``ctrl_cond_sync_start``, or a request      e = 0
raised with ``ctrl_cond_dc_freeze`` low
Acknowledged request, step up               e = e - 1
Acknowledged request, step down             e = e + 1
=========================================  ===================================

The beat presented in cycle k carries the new e through stages 2 and 3 to
the shift of stage 4. The beat presented with the acknowledge is the first
at the new gain (interface description, section 3), so it is the first
with the new e. The frame controller raises ``ctrl_cond_sync_start`` two
cycles after it creates a sync slot, so the beat with stamp floor(P / 8) + 7
is the first at e = 0, well ahead of the sync slot's DC window.

In the cycle after an acknowledge the DC estimate is doubled for a step up,
limited to the range of the lane mean (-2^31 to 32,752 x 2^16), or halved
by an arithmetic shift for a step down. This takes the place of the IIR
update of that cycle and of any load. A counter then runs for 293 cycles,
and a report in the scaling cycle or while the counter runs leaves the
estimate as it is instead of loading its fit. The window of such a report
holds beats from before the step. A scaling while a fit runs drops that
fit's load as well, because its window was measured at the old gain.

In SEARCH the IIR's estimate therefore stands in for the window's estimate
after a step. Its residual spread of about 2 codes (section 5) is small against
the error of a window that holds a step, which reaches half the change of
the offset.

5. Configuration
================

The configuration fields and their proposed reset values are given in the
next table.

==================  ========  ===================================================
Field               Reset     Meaning
==================  ========  ===================================================
gain                256       Digital gain, 8 fraction bits
dc_shift            12        IIR coefficient 2^-dc_shift, used in search
dc_enable           1         DC removal on
gain_step_enable    0         Gain-step requests off
gain_high           516       P above this lowers the gain (rail rms 727, -9 dBFS)
gain_low            64        P below this raises the gain (rail rms 256, -18 dBFS)
gain_settle         1,024     Cycles after each acknowledged step
==================  ========  ===================================================

With ``dc_shift`` at 12 the IIR has a time constant of 4,096 beats (9.1 us)
and a residual spread of about 2 codes on a signal of -12 dBFS. That spread
lands on the data tone nearest DC after derotation, which is why the
estimate is loaded from the sync slot once the receiver leaves search.

6. Implementation
=================

Synthesis of the unit alone at the slow corner (ASAP7, regular threshold,
2,222 ps) gave 12,110 cells, of which 1,633 are registers, and an area of
1,787 um^2, before the sync-slot window was added. The compensation adds
a five-way shift after the gain multiply of stage 4 and a scaled input to
the DC estimate's register, and its exponent travels with the beat through
three 3-bit registers. Layout has not been run.

The window fit replaced a 224 x 30 memory and one running sum by a
32 x 210 memory, seven running sums and a sequential datapath of twelve
multipliers of up to 23 x 18 bits besides the reciprocal. Synthesis of the
unit (``make synth UNIT=amr_input_cond``) with the fit and of the fit alone
gave the figures in the next table, against the unit before the fit,
which held the plain window and the step compensation.

=======================  ========  ==========  ===========  ================
Block                    Cells     Registers   Area (um^2)  Spare at 2,222 ps
=======================  ========  ==========  ===========  ================
Unit before the fit      21,769    3,975       3,760.2      15 ps
Unit with the fit        38,437    5,719       5,961.9      19 ps
Fit alone                15,913    1,639       2,204.9      12 ps
=======================  ========  ==========  ===========  ================

The latest path of the unit runs from the reciprocal's mantissa through the
N x mantissa product. Synthesis trades spare time for area, and by its own
estimate a build for speed would leave about 750 ps.

7. Verification
===============

``cond_basic`` runs the unit from a random initial state against a model
written from this note, which follows the step compensation of section
4.3. The results on seeds 1 to 3 are given in the next table. The
coverage build has not been run with the compensation.

====================================  ================================================
Check                                 Result
====================================  ================================================
Samples and ``sat`` at gains 1.0,     Exact on every lane, with converter extremes,
2.73, 0.30 and 16.0, DC off           overrange and gain saturation
Samples with DC removal on            Within one estimate unit times the
                                      gain, plus one output step, of the
                                      model's real-valued estimate
DC convergence, freeze, release       Residual offset within 12 codes of the model
Sync-slot window, three reports       Loaded estimate within 0.001 output units of
(lane 0 and other lanes, in search    the model's window mean, samples as above,
and frozen), offset up to 40 codes    residual offset within 12 codes, load 16
                                      cycles after the report
Sync with carrier offsets -2.6 and    Fit loaded within 2^-10 output units plus
4.3 (coarse offset one code off the   2^-15 of its magnitude of the model's
true one) and 0.2, frozen             double-precision fit (largest difference
                                      seen 0.0015), within 3 codes of the input
                                      offset, plain mean loaded at 0.2
Gain steps, radio scaling the whole   2 steps down from far above, 2 up from far
input by 2 per step                   below, direction always right, one event per
                                      acknowledge, stray acknowledges ignored,
                                      samples as above with the exponent applied
Allow low                             No request in 2,000 cycles, request after
                                      the allow returns
Reset with a request open             Request cleared, valid again after 5 cycles,
                                      first beats exact
Converter at its minimum code for     Report loads exactly -32,768 output units,
600 cycles, a report, then gain       power figure saturates, step down requested
steps enabled
====================================  ================================================

The checker asserts the handshake rules, the settle time, the allow gate,
one gain-step event per acknowledged request, a valid that never falls, the
``sat`` events, known outputs and reports at least 32 cycles apart. For
the step compensation it asserts the range of e, the bound on requests,
the clear at a sync slot start and at a request in search, one move per
acknowledge, and an estimate left unchanged by a report inside the keep
time. For the fit it asserts the 16-cycle delay, no report while a fit
runs, a load only from a pending fit, the load dropped by a report in the
keep time or a step during the fit, the loaded value and the range of the
fit. It covers a report in search, a report while frozen, a report kept
after a step, e at its bound, a fit and a mean loaded, and a fit dropped
by a step.

``cond_fit`` drives the fit alone from a random initial state with 4,000
reports a seed, at least 17 cycles apart, with codes over the whole format
and weighted at both bounds of the fit. The period sums hold an offset of
up to 2,000 codes, a sync turning at an offset up to 4 codes from the
reported one, its image and noise, and one window in ten is drawn over the
whole range of the sums. Every result must come 16 cycles after its
report, a fit within 2^-10 output units plus 2^-15 of its magnitude of the
double-precision fit of the specification, and a mean below the exact mean
by less than 2^-13 output units. The results on seeds 1 to 3 are given in
the next table.

======  ============  ==================  ==============  ====================
Seed    Fits (held    Largest fit         Largest share   Largest mean
        at a limit)   difference          of the          truncation
                      (output units)      tolerance
======  ============  ==================  ==============  ====================
1       3,086 (51)    0.210               0.236           0.0000283
2       3,138 (60)    0.210               0.236           0.0000283
3       3,106 (57)    0.229               0.236           0.0000283
======  ============  ==================  ==============  ====================

The largest differences in output units come from estimates near the
limit of the range (magnitude about 32,770), where the tolerance is about
1.0.

The test's model also keeps the estimate at a report inside the keep time,
but no report of the test falls there, so that rule is covered only by the
checker and by the top-level tests.
