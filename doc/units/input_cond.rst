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
DC estimate of its rail removed and is scaled by the digital gain. A
separate path measures the input power over blocks and asks the radio for
gain steps. The unit has no backpressure: a beat is taken on every cycle out
of reset.

The pipeline has five stages, given in the next table.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        Input register
2        Converter flags, sum of the eight lanes per rail, I^2 + Q^2 per lane
3        DC estimate update and subtraction (17-bit difference)
4        Gain multiply (17 x 13 bits)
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
ctrl_cond_dc_freeze     in     1               Hold the DC estimate
ctrl_cond_gain_allow    in     1               Gain steps may be requested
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
16 fraction bits. The lane mean m of a beat (twice the sum of its eight
codes) updates it as

   dc = dc - dc / 2^dc_shift + m / 2^dc_shift,

with arithmetic shifts. Each beat is corrected with the estimate formed
from the beats before it, rounded half up to whole output units. The beat
presented in cycle k enters the estimate at the clock edge that ends cycle
k + 3, and ``ctrl_cond_dc_freeze`` and ``dc_enable`` are sampled at that
edge. While frozen the estimate holds. With ``dc_enable`` clear the estimate
is held at zero and nothing is subtracted.

3.3 Gain and saturation
-----------------------

The difference is multiplied by ``gain`` (8 fraction bits, 256 = 1.0),
rounded half up and saturated to 16 bits. ``sat`` is set on a sample when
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
with ``gain_step_enable`` and ``ctrl_cond_gain_allow`` high, the unit
requests a lower gain when P exceeds ``gain_high`` and a higher gain when P
is below ``gain_low``. The handshake follows the interface description,
section 3. The request and its direction hold until the acknowledge, an
acknowledge without a request is ignored, and ``gain_settle`` cycles follow
each acknowledged step with no new request. ``ctrl_cond_gain_allow`` gates
only the raising of a request. An open request stays open when the allow
falls.

5. Configuration
================

The configuration fields and their proposed reset values are given in the
next table.

==================  ========  ===================================================
Field               Reset     Meaning
==================  ========  ===================================================
gain                256       Digital gain, 8 fraction bits
dc_shift            12        IIR coefficient 2^-dc_shift
dc_enable           1         DC removal on
gain_step_enable    0         Gain-step requests off
gain_high           516       P above this lowers the gain (rail rms 727, -9 dBFS)
gain_low            64        P below this raises the gain (rail rms 256, -18 dBFS)
gain_settle         1,024     Cycles after each acknowledged step
==================  ========  ===================================================

With ``dc_shift`` at 12 the estimate has a time constant of 4,096 beats
(9.1 us) and a residual spread of about 2 codes on a signal of -12 dBFS.

6. Implementation
=================

Synthesis of the unit alone at the slow corner (ASAP7, regular threshold,
2,222 ps) gives 12,110 cells, of which 1,633 are registers, and an area of
1,787 um^2. The clock is met by the layout estimate. Layout has not been
run.

7. Verification
===============

``cond_basic`` runs the unit from a random initial state against a model
written from this note. The results on seeds 1 to 3 are given in the next
table.

====================================  ================================================
Check                                 Result
====================================  ================================================
Samples and ``sat`` at gains 1.0,     Exact on every lane, with converter extremes,
2.73, 0.30 and 16.0, DC off           overrange and gain saturation
Samples with DC removal on            Within one estimate unit times the
                                      gain, plus one output step, of the
                                      model's real-valued estimate
DC convergence, freeze, release       Residual offset within 12 codes of the model
Gain steps, radio applying 6 dB       2 steps down from far above, 2 up from far
per step                              below, direction always right, one event per
                                      acknowledge, stray acknowledges ignored
Allow low                             No request in 2,000 cycles, request after
                                      the allow returns
Reset with a request open             Request cleared, valid again after 5 cycles,
                                      first beats exact
====================================  ================================================

The checker asserts the handshake rules, the settle time, the allow gate,
one gain-step event per acknowledged request, a valid that never falls, the
``sat`` events and known outputs.
