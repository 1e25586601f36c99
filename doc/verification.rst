..
   ===========================================================================
   verification.rst : reference model, testbench and test plan
   ===========================================================================

==============================
amr_ofdm_rx verification plan
==============================

1. Approach
===========

The block is checked against one transaction-level reference model in
double precision (``amr_model_pkg``, dv/model). The model and the top-level
testbench are written from the functional specification and the interface
specification only. The model transmits superframes, passes them through an
impairment channel and a 12-bit converter, and receives the converter stream
as the specification describes. The testbench plays the same converter
stream into ``amr_ofdm_rx`` at eight samples a cycle and compares every
packet on the AXI4-Stream output with the model's soft bits for that data
symbol.

Expected values come from the model or from the sent bits, never from the
design. Where the model and the design disagree, the specification decides
which one is fixed.

2. Reference model
==================

2.1 Classes
-----------

The model is built from the classes in the next table.

=======================  ===================================================
Class                    Function
=======================  ===================================================
``amr_fft``              Radix-2 FFT, forward and unscaled inverse
``amr_rng``              Own random source, so a stimulus depends only on
                         its seed
``amr_model_seq``        Known sequences, tone maps, Gray constellations,
                         max-log LLRs, CRC-16 and header word
``amr_model_tx``         Superframes of section 3 of the specification,
                         midambles with alternating halves, cut superframes
``amr_model_channel``    Multipath within the prefix, gain to the converter
                         back-off, change of level, AWGN, carrier offset,
                         Wiener phase noise, IQ imbalance, rail skew and
                         low-pass, DC offset, saturation bursts, one sample
                         slip, sample-clock offset, 12-bit converter with
                         overrange
``amr_model_stream``     Superframes and gaps rendered to one converter
                         stream
``amr_model_rx``         Receiver of sections 4 to 6 and expected soft bits
=======================  ===================================================

2.2 Channel
-----------

The channel applies, per converter sample n, in this order: the far-end
sample clock, multipath taps, the converter gain, an optional change of
level over a range of samples, AWGN, the carrier offset and phase noise
(z = y exp(j (2 pi eps n / N + phi(n)))), the IQ imbalance r = alpha z +
beta z* of section 6.1 of the specification, the optional rail filters, the
DC offset, an optional gain burst and the converter. The SNR is the mean
power of a data symbol over the noise power per sample, both before the IQ
imbalance. The back-off is the RMS of one rail of a data symbol below
converter full scale and is 16 dB unless a test sets it. A sample is marked
saturated when the converter value lies outside -2,048 to 2,047. The
converter input is kept with the stream, so that a gain step of the radio
can be converted again while the stream is played (section 5.7).

A sample-clock offset delta (``ppm`` x 10^-6) resamples the transmitted
waveform, so that local sample n takes the far-end waveform at
n (1 + delta). A positive delta is a fast far-end clock, as in section 5.10
of the specification, and a symbol sent at sample m arrives at
m / (1 + delta). The interpolator is a 64-tap windowed sinc with a Kaiser
window (beta 20), evaluated at each output sample's own fractional
position. The window is tabulated at 16,384 points over half its length
and interpolated linearly. The test ``model_channel`` measures the error
floor of the resampler against the exactly delayed signal for random tones
on the 1,120 active tones. The floor measured at ±20 ppm, at 1,000 ppm and
at random positions is -163.4 dB or lower, far below the -40 dB EVM of
1024-QAM at 40 dB SNR. Without an offset the waveform is passed through
unchanged.

A slip repeats one sample of the resampled stream, so that every later
sample arrives one sample late.

The rail filters stand for the separate filter and converter of each rail
behind the mixer. They act on the real rails I and Q of r, each with its
own delay in samples (``rail_delay_i``, ``rail_delay_q``) followed by its
own first-order low-pass with a cutoff in Hz (``rail_cutoff_i``,
``rail_cutoff_q``). A cutoff of 0 leaves the rail without a low-pass, and
the filters are off while all four settings are 0, which is their default.
The delay uses the interpolator of the sample-clock offset. The low-pass
1 / (1 + j f / f_c) is discretized exactly for a band-limited rail. With
a = 2 pi f_c / f_s and p = exp(-a) the output is

   y(n) = p y(n - 1) + sum over j of w_j x(n - j),

   w_j = integral over 0 <= u <= 1 of a exp(-a u) sinc(j - u) du,

which is the analog section's output at the sample instants, because w_j
applies its impulse response over the last sample interval to the
band-limited input. The weights use the interpolator's windowed sinc and
Simpson's rule on 512 steps. With H_p and H_m half the sum and half the
difference of the two rail responses, the rails give r = g1 * z + g2 * z*
with G1 = alpha H_p + beta* H_m and G2 = beta H_p + alpha* H_m. The error
of the channel's G1 and G2 against this closed form, measured by
``model_rail_image``, is at least 159.8 dB below \|G1\|. The DC offset is
added behind the filters, which pass DC with unit gain.

The carrier offset can step by ``eps_step`` subcarrier from a given sample
on. The phase stays continuous across the step, and the new offset holds
for the rest of the stream.

2.3 Receiver
------------

The receiver takes the sync positions from the transmitter, delayed by the
first path of the channel as the detector reports them (section 5.2 of the
specification), and places
every window on its own schedule as section 5.10 of the specification
does. It follows the specification
throughout. The choices it makes where the specification leaves
room, and the rules it takes from the specification where an earlier model
made its own choice, are listed in the next table. A choice of the model
does not bind the design.

=========================  =================================================
Step                       Model choice
=========================  =================================================
DC offset                  Estimate of section 5.1 of the specification from
                           the seven sync periods of the sync slot, in
                           double precision from the weights rounded to
                           2^-15, removed from every sample. The coarse
                           offset that chooses between the plain mean and
                           the fit is that of the next row. A
                           report whose window holds a gain step keeps the
                           estimate held instead, in search the IIR's run on
                           the converter codes (section 5.7).
Gain steps                 The exponent and the scaled DC estimate of section
                           5.1 of the specification, from the steps,
                           requests and resets that the testbench played
Coarse offset              The chain and sign correlations of section 5.2
                           of the specification, from the conditioned
                           stream with the DC estimate held while the sync
                           passes (the IIR's in search). Ms starts from
                           zero 16 periods before the sync. The plateau
                           test is taken in double precision, and the chain
                           is formed twice, with the detector armed on
                           every beat where the slack of section 5.2 allows
                           it and on those where it requires it. The
                           report's entry is the one at the strongest tap's
                           sync end, or failing that at another path's end
                           in order of power. A value is marked when the
                           two chains give different values or its angle
                           lies within 1/64 of a rounding step, and a
                           marked value is not compared with the design's.
                           Where no entry lies at any path's end and
                           ``coarse_fallback`` is set, the channel's own
                           offset is taken and the superframe is left free.
FFT windows                On the grid of the acquisition sync, 2,304
                           samples a slot, moved by the window position W
                           and less a back-off of 16 samples. The pair's
                           two windows share one position.
Lock                       A sync within 2 samples of its prediction (grid
                           plus W) keeps the grid. One further off moves
                           the grid so that the window lands on it, sets A
                           to W and keeps the rate. After a superframe
                           that was not acquired, and after a loss of lock
                           in holdover or at a disable, the lock starts
                           again from SEARCH (lock_first), with A, W and
                           the rate cleared.
Holdover                   A prediction whose confirmation window closes
                           (104 cycles after the predicted pair start)
                           before the next sync is reported carries a
                           superframe of the active N_DATA forward on the
                           predicted slots. After HOLDOVER_MAX of them the
                           next such prediction loses the lock where its
                           window closes, and the DC IIR runs again from
                           there. The carried pair is estimated with the
                           last accepted offset, as a midamble is. Its CE
                           symbol is stored with the noise ratio of the
                           set in force and sets the next smoothing
                           choice. Its header and data symbols meet the
                           header-failure and EVM-loss rules as those of
                           any superframe do.
                           A slot whose marker (96 cycles after its
                           nominal start) would come after a sync report,
                           a disable or a loss of lock is not received. A
                           sync reported while a superframe is carried is
                           judged as in lock, and a disable in lock loses
                           the lock at once.
Slot creation              A slot is created in the cycle of its nominal
                           start at the input. The timing states that took
                           effect before it (four cycles after their
                           arrival) set A, using the slot created last as
                           c, and A then advances by the latest rate. The
                           reference is A at the creation of the state's CE
                           slot (A_CE). Only
                           SYNC, HDR and DATA slots move.
Sync correction            A sync confirmed within 2 samples adds a quarter
                           of its offset from A at the PAIR slot to A and
                           to every held A_CE when the CE slot is created.
                           A move back against the latest move needs
                           A - W beyond 7/8. The sync is predicted with the
                           W before the SYNC slot's own move.
Timing loop                Section 5.10 with its roundings and ranges. A
                           HDR or DATA symbol publishes its state 727
                           cycles after its delayed slot start, with the
                           measured timing tau_p + e in place of tau. An
                           erased symbol holds the loop and takes the
                           predicted ramp.
Slip                       Found by the model's own pilots (a coarse slope
                           beyond ±320 that passes the slip test) or by a
                           midamble pair's slope against the stored half
                           (beyond ±4,480), whose report reaches the
                           equalizer and the frame controller 900 cycles
                           after the pair's delayed slot start. tau moves by
                           the slip at once. A pair of the slip's epoch does
                           not refresh. The window and A move at the next
                           SYNC, HDR or DATA slot of the same superframe,
                           the epoch advances there, slots created while the
                           move waits are erased, and so is every later
                           symbol of the old epoch. The symbols from one
                           slot before the channel's slip to ten slots after
                           it are not compared.
Fixed point                Four passes from beta_0, each computing alpha_i
                           from beta_i, then beta_(i+1) = rho alpha_i*. The
                           final pair is (alpha_3, beta_4), whose ratio is
                           exactly rho.
Estimate checks            The checks of section 6.5 in double precision,
                           the branch check on the powers of the bins 2 to
                           6 inside and outside the populated half's edge
                           at ±560 + m_c and 10 to 14 inside it, over T1
                           and T2, against the T1 power of the candidate
                           bins, only where \|eps_c\| exceeds 3.5
Coefficient swap           Preamble set from the CE slot start, midamble
                           set from the start of the first data slot after
                           the pair, NCO phase continuous across each swap
Midamble capture offset    Last accepted total offset, rounded to 1/256
                           subcarrier
Timing step of the pair    b r / 2,304 added to eps_f, with the rate of the
                           latest state published before the T1 capture
                           starts
Channel estimate           Least squares H = Y C from the CE symbol. With
                           the back-off ramp removed, each half is split
                           into runs by the DC guard band of the CE symbol
                           and smoothed run by run: the one-sided
                           (10 6 3 0 -3) / 16 inward at both ends of a run,
                           (1 2 1) / 4 next to them and (1 2 2 2 1) / 8
                           inside. A run shorter than five tones and the
                           guard band keep their LS values. The ramp is
                           then put back.
Noise ratio                q = (P - 2 S) / (2 S) over every candidate bin,
                           weak or not, with C summed in the eight
                           groups of \|b\| and S the sum of their
                           magnitudes, floored at 0. A rejected estimate
                           keeps the q of the set in force.
Noise variance             q M / (1 + q), with M the mean \|H_LS\|^2 over
                           k = 12 to 550 of the CE symbol and q that of the
                           set taken at the CE slot. A midamble does not
                           change it.
Smoothing choice           The residual r (mean \|H_LS - H_5tap\|^2 over the
                           1,112 tones k = ±3 to ±558, divided by 46/64) is
                           measured on every stored CE symbol. The next CE
                           symbol is smoothed when SMOOTH_ENABLE is set and
                           r <= 2 sigma_n^2 held on the last stored one. The
                           first CE symbol of a run, and of a superframe
                           that a test names as the first after a reset
                           (``fresh_sf``), is not smoothed. Where r /
                           2 sigma_n^2 lies within a band around 1,
                           either choice is taken as correct. The model
                           then runs a second time with every such choice
                           taken the other way, and the scoreboard
                           compares each such superframe with the run
                           that its first packet nearer one run's soft
                           bits lies closer to. The band is 0 unless a
                           test sets it (``choice_band``, section 8).
Estimate error             e(k) = sigma_n^2 without smoothing and on a tone
                           that keeps its LS value, and c(k) sigma_n^2 + D
                           with it, c by the tone's filter, with D from
                           groups of 16 tones of each half, 1.6 D on a
                           one-sided k = ±1 or ±560 and 2 D on the other
                           one-sided tones
DC guard                   k_0 = floor(-eps_hat + 1/2), with eps_hat of the
                           set in force rounded to 2^-12 subcarrier. The
                           soft bits of data tones with \|k - k_0\| <=
                           DC_GUARD (4) are erased in data symbols, and the
                           tones at DC_GUARD + 1 take twice their variance.
                           The CE symbol latches k_0 and DC_GUARD for its
                           smoothing band, \|k - k_0\| <= max(DC_GUARD - 2,
                           0). The header keeps every tone.
Midamble refresh           LS values of the T1 window on the populated half,
                           with the ramp of the predicted timing removed,
                           rotated by -arg(sum H_pair H_stored*) and then
                           smoothed when the CE symbol was. Skipped when
                           either window holds a saturated sample.
Equalizer                  MMSE, common phase error from all 56 pilots
Residual-offset loop       Section 5.8 in double precision, integrator
                           added before the delta is formed. A DATA slot
                           takes the newest delta that reached the
                           corrector 727 cycles after its symbol's
                           delayed slot start, normally that of the data
                           symbol three slots earlier. An erased symbol
                           sends the held delta again.
Loop clear                 A passing estimate is armed 575 cycles after the
                           last T2 sample and clears the integrator and
                           the held delta. Symbols that the loop finishes
                           later update the cleared loop. A rejected
                           estimate clears nothing.
Pilot EVM                  Mean of \|y_p - P_p\|^2 after the common phase
                           is removed. A data symbol above 0.125 is erased.
Noise after equalization   ((1 + s(k) (Q - 1) + (f - 1) 23/8) v(k) +
                           (1 + Q) c(k) \|H\|^2) \|H\|^2 / (\|H\|^2 +
                           sigma_n^2)^2 per tone, with s(k) = e(k) / v(k),
                           Q = max(1, \|y\|^2) of the equalized tone after
                           its rotation and saturation, and c(k) = (2 pi k
                           r / 2,304)^2 / 12, where r is the timing loop's
                           rate after the symbol's update (held on an
                           erased symbol, 0 with ``timing_enable`` low).
                           The same rule holds for the header and data
                           symbols. The figures' part is floored at
                           10^-200 so that a stream without noise (q = 0)
                           gives saturated LLRs and not a division by zero
Soft bits                  Max-log LLRs of y against the points scaled by
                           the MMSE gain g = \|H\|^2 / (\|H\|^2 +
                           sigma_n^2), formed as the distance of y / g from
                           the unit points times g^2 over the variance of
                           the row above, for the header and data symbols
                           alike. A tone with g of 0 gives LLRs of 0.
Noise factor               f = max(1, (E - B) / E_p) from all 56 pilots of a
                           data symbol that is not erased, 1 for the header
                           and erased symbols. E is the pilots' error sum
                           after the common phase is removed, B the sum of
                           their biases (1 - g_p)^2 with g_p = \|H_p\|^2 /
                           (\|H_p\|^2 + sigma_n^2), and E_p takes each
                           pilot's D limited to sigma_n^2.
Slip test                  \|S\| and \|S'\| of section 5.8 of the
                           specification from all 56 pilots in double
                           precision. A header or data symbol that fails is
                           erased, reports no slip and holds both loops, and
                           keeps its pilot EVM for the EVM-loss count. Where
                           \|S'\| and \|S\| differ by less than 2^-8 of
                           \|S\| either outcome is taken as correct. The
                           model then runs a second time with every such
                           test decided the other way. The scoreboard
                           compares the superframe with the run that matches
                           the first packet that one run erases alone, or
                           that lies closer to one run's soft bits. A header
                           that passes in one run only may pass or fail.
Header across a slip       A header whose own pilots show a slip is judged
                           by its moved EVM, its pilots taken again with
                           the ramp of tau_p plus the slip. Above 0.125 it
                           is erased, reports no slip and holds the loop.
                           Otherwise its common phase and tones are taken
                           with the moved tau, and the slip erases the
                           later symbols of its epoch.
Channel given up           A header with valid pilots whose coarse slope
                           lies beyond ±320, whether or not it passes the
                           slip test, or whose fine residual lies beyond a
                           quarter sample, marks the stored channel lost
                           until the next CE symbol, kept or not. Every
                           later symbol of the superframe is then erased
                           without valid pilots, and its pairs do not
                           refresh.
EVM loss                   Data symbols in a row with a pilot EVM above
                           evm_loss (0.25) are counted over superframes whose
                           header passed, or over every superframe when
                           hdr_fail_max is 0. A symbol without valid pilots
                           leaves the count as it is. At evm_loss_count (16)
                           the lock is lost and the superframe's later
                           symbols are still formed. The verdict is taken
                           727 cycles after the delayed slot start of the
                           symbol that completes the run. When it comes
                           after the report of the next superframe's sync,
                           and that sync lies within one prefix of its
                           prediction, the schedule and rate are kept and
                           that superframe is acquired on its own slots.
                           Otherwise its sync acquires from SEARCH.
Header failures            hdr_fail_max (3) failed headers in a row lose
                           the lock at the last one's verdict, taken 1,056
                           cycles after its delayed slot start. A passing
                           header, an acquisition and a late verdict
                           restart the count. A verdict after the next
                           sync's report keeps the schedule as for the EVM
                           loss.
est_rejected               Set on every data symbol of a superframe whose
                           preamble estimate was rejected, and on the data
                           symbols after a rejected midamble estimate
Reset                      A reset is given as the first converter sample
                           after it (``reset_at``). A sync whose DC window
                           begins before that sample, so that its report
                           would come less than 290 cycles after the
                           conditioned stream restarts, is not reported.
                           Its superframe is not received, and the next
                           sync acquires from SEARCH.
Staged fields              LLR_SCALE, DC_GUARD and EVM_ERASE can take a new
                           value from a named superframe on, for every
                           symbol of it and of later superframes, as a
                           write during the data slots of the superframe
                           before does. EVM_LOSS, MIN_PILOTS and
                           TIMING_ENABLE are not staged by the model.
Reports near DC            Each data symbol keeps the noise variance of
                           every data tone after equalization, and the power
                           over sigma_n^2 that the DC left after removal
                           puts on each tone within 16 of DC. The latter is
                           formed from the channel's own DC and serves the
                           reports only.
=========================  =================================================

The channel estimate, noise variance, midamble refresh, pilot EVM erasure,
coefficient swap point and midamble capture offset follow the
specification since this revision. The model had used a 9-tone moving
average with a 9/8 noise scale, the mean of both pair windows for the
refresh, a swap at the window start and the preamble's coarse offset for
every midamble. The smoother no longer shortens at the band edge, which
had biased the estimate of the outermost data tones.

Three settings of the model are not states of the design. ``fresh_sf``
names the superframes whose CE symbol is the first stored after a reset
that the testbench applies, and ``smooth_first`` smooths the first CE
symbol of a run as in steady state. Only the loop and timing cases of
``model_self`` set the latter. ``coarse_fallback`` is set by
``top_sync_once_two_paths``, ``top_sync_tone_nulls`` and
``top_sync_after_lone_sync``, whose channels have two paths of similar
level or a sync run longer than the chain's sums. With the armed links and
fills of section 5.2 of the specification the model formed the coarse
offset of every sync of those tests on their seeds, so the setting changes
none of their outcomes.

The testbench gives the model the N_DATA of the configuration, its
HOLDOVER_MAX and every change of CTRL.ENABLE during the stream
(``n_data``, ``holdover_max``, ``disabled_from`` and ``disabled_to``).
Once the model has met a prediction that no sync confirms, a LIMITS write
with another HOLDOVER_MAX than the model ran with stops the run, because
design and model would then carry different superframes forward. Each run
prints the number of superframes that the model carried and its losses of
lock at an unconfirmed prediction and at a disable.

The model uses the reset values of the configuration fields in the
interface specification: im_beta_max 0.9375, image_max 0.5 and spread_max
0.25, offset_max 0.375 subcarrier, the Hamming window on, weak_shift 4,
smoothing on, a back-off of 16 samples, loop gains kp 15 and ki 20, and an
LLR scale of 16, which gives unit scaling. Until this revision the model
ran with the window off and spread_max at 0.03125. The larger residual
image of its unwindowed estimate raised its noise variance, so that its
LLRs in the third superframe of ``top_e2e`` were 0.73 to 0.91 times the
design's.

The equalized EVM is given by ``amr_model_rx::evm_db(sf_index, k_limit)``,
the mean of \|y_d - s_d\|^2 over the data tones of every data symbol of a
superframe that is neither erased nor left out of the comparison, against
the sent points s_d, with no gain normalization. A positive k_limit keeps
the tones with \|k\| <= k_limit and a negative one the tones with
\|k\| > -k_limit. ``tone_evm_db(sf_index, k)`` gives the same figure for
one tone.

2.4 Model figures
-----------------

The figures below were measured by ``model_self`` (seed 1) and set the
reference that the design is compared with.

======================================================  ==================
Figure                                                  Value
======================================================  ==================
Residual image, 18 cases, no window (worst)             39.8 dB
Residual image, 18 cases, Hamming window (worst)        57.1 dB
Residual image at fractional offsets of 0.05 (worst)    57.7 dB
MSE of beta-hat, psi 15 degrees, eta 15 %, 40 dB        -56.1 dB
MSE of beta-hat, psi 15 degrees, eta 15 %, 20 dB        -46.7 dB
1024-QAM EVM at 32 dB SNR, 10.3 dB image, 2.3 sc        -31.6 dB
EVM with an ideal channel (converter only)              -60.4 dB
Spread at 10 dB SNR, 6 dB image, offset 0.45 (worst)    0.051
======================================================  ==================

The EVM and ideal-channel figures come from a single superframe, whose CE
symbol is not smoothed because it is the first after a reset. Smoothed,
the 1024-QAM figure was -33.5 dB. The residual-image figures were not
measured again for this revision, which leaves the estimator's own path
unchanged.

The 18 image cases cover image rejection of 6, 10.3 and 24.4 dB, offsets of
0.05 and 0.45 subcarrier plus 0 and 4 whole subcarriers of either sign, at
40 dB SNR with three echoes. Without the window the cases at a fractional
offset of 0.45 keep only about 5 dB of margin, because leakage into the
mirror bins biases Im beta.

With a sample-clock offset of ±20 ppm and no noise, the model's timing
loop starts from a zero rate, reaches the true rate within 0.0001 sample a
slot and follows the true timing within 0.004 sample from the 32nd data
symbol of a lock on. Over a superframe of N_data 200 it moves the windows
nine times for 9.8 samples of drift, and 256-QAM shows an EVM of -38.0 dB.
The interference from the scaled tone spacing limits it, and leaves
1024-QAM with a few bit errors at the band edges even without noise. With the rate term the
midamble estimates at +20 ppm lie within 0.0001 subcarrier of the true
offset.

The sample-clock term of the soft-bit variance was measured by
``model_llr_calib`` (seed 1). In its 1024-QAM case at 32 dB with every
impairment and +20 ppm, the mean \|L\| of the nonzero soft bits is 16.10,
against 16.92 without the term (4.9 % lower), and the wrong signs with
\|L\| of 10 or more fall from 4 to 0. The cases without a sample-clock
offset keep their mean \|L\| to three decimals.

The spread at 10 dB SNR (0.051) lies well below the reset value of
spread_max (0.25).

The residual image with the rail filters of 2.2 was measured by ``make test
TESTS=model_rail_image``. Each case receives one superframe at 40 dB SNR,
an offset of 1.3 subcarriers and a single path, and the model's preamble
estimate is applied by the corrector matrix of section 5.4 of the
specification to noise-free probes of unit tones on each half of the band,
without offset. The residual image of tone k is its power over the power it
leaves on -k, summed over groups of 16 tones. The skew is 0.1 sample, split
as +0.05 and -0.05 between I and Q, and the cutoffs are 1.5 GHz (I) and
1.35 GHz (Q). The flat imbalance is 6 dB image rejection at psi 20 degrees,
or psi 15 degrees with eta 15 % (10.3 dB). The next table gives the worst
group and the band mean of each case.

================================  =========================  =========
Case                              Worst group (centre tone)  Band mean
================================  =========================  =========
Flat, 6 dB                        69.9 dB (every group)      69.9 dB
Flat, 10.3 dB                     73.7 dB (every group)      73.7 dB
Skew 0.1 sample                   17.9 dB (-552.5)           23.6 dB
Cutoffs 10 % apart                27.7 dB (-552.5)           32.8 dB
Skew and cutoffs, flat 6 dB       18.5 dB (-552.5)           25.3 dB
Skew and cutoffs, flat 10.3 dB    19.6 dB (-552.5)           26.4 dB
================================  =========================  =========

Uncorrected, the skew alone leaves 21.3 dB at the band edge and the cutoffs
alone 30.5 dB. The image of both is odd in frequency to first order, and
the preamble pair populates only the upper half, so beta-hat takes the mean
of the upper half's image. The correction then cancels the rail image near
tone 280 and adds to it on the lower half, where every rail case has its
worst group at the band edge.

3. Testbench
============

3.1 Components
--------------

The top-level testbench (dv/tb) is class based and runs on fixed seeds. Its
components are given in the next table.

=======================  ===================================================
Class                    Function
=======================  ===================================================
``amr_tb_impairments``   Constrained-random impairments per test
``amr_tb_scenario``      Superframe sequence, faults at fixed positions,
                         expectation per superframe, model run
``amr_tb_driver``        Converter stream into adc_rx_i, adc_rx_q and
                         adc_rx_ovr, sample 8c + l on lane l of cycle c
``amr_tb_radio``         Acknowledges each gain step 0 to 30 cycles after
                         the request is seen and records it. Applies the
                         step to the converter input in the tests of
                         section 5.7 and in ``top_reset_gain``, and in no
                         other test.
``amr_tb_apb``           APB4 reads and writes, PSLVERR and timeout checks
``amr_tb_monitor``       TREADY always, random, or random with long stalls,
                         plus stalls at fixed cycles. Collects packets.
``amr_tb_scoreboard``    Packets against the model
``amr_tb_eq_monitor``    Bound to the design, records the equalizer's
                         output tones without driving anything
``amr_tb_est_monitor``   Bound to the estimator, records the noise ratio
                         of every result at its output port
``amr_tb_evm``           Equalized EVM of design and model per group of
                         superframes
``amr_tb_dc``            Superframes at their own offsets, the DC sweeps
                         and their reports near DC
``amr_tb_env``           Resets, configuration, watchdog and end of test
=======================  ===================================================

The design starts from random two-state values (file ``dut``), and
``rst_n`` falls before the first clock edge. The bound checker
``amr_ofdm_rx_checker`` holds the port rules and invariants of section 4.

Every testbench process drives the ports and waits on the falling edge of
``clk``, with blocking assignments, so the design samples each input on the
rising edge that follows without a race between simulators. The stream
monitor and the APB driver sample the outputs on the rising edge, before
the design's flops update. The cycle count rises on each rising edge.

Every stimulus follows from one 64-bit seed, which a run prints and which
``+ENV_SEED=N`` sets. The impairments are drawn by the simulator's
constraint solver from that seed, so another simulator can draw other
impairments, while the payload, noise, TREADY and radio streams stay the
same.

3.2 End of a test
-----------------

The receiver is disabled (CTRL.ENABLE low) 1,008 cycles after the last
superframe has been played. The delayed side has then started the last
data slot, with any coefficient set armed for it, and the superframe that
holdover would carry forward on the idle tail has no header slot yet, so
the receiver frames no superframe of its own. The model is given the same
point and, as the frame controller does (section 7.1 of the
specification), arms no set that is ready only after it. Disabling a locked
receiver counts one LOCK_LOST, and the environment keeps that count and the
state read just before. The test then waits until the output has been
quiet for 3,000 cycles and STATUS.STATE reads SEARCH, and reads the
counters. The wait is bounded by four superframes plus 8,000 cycles.

3.3 Expectations
----------------

Each superframe of a scenario is expected to deliver all its data symbols,
none of them, or any of them. A superframe that the model cannot acquire or
whose header fails delivers none. Superframes cut by a reset or by a far-end
restart may deliver any. A test may also allow drops in one superframe,
which is done only under a forced stall of the output.

A packet is assigned to a superframe by its sf_seq. The first packet with a
new sf_seq is assigned to the earliest later superframe whose model LLRs
agree in sign with at least 80 % of its confident LLRs, or, for an erased
packet, to the earliest later superframe that can hold it. Until the next
reset, the sf_seq values must differ by the same amount as the superframes
they were assigned to. In tests with faults or resets they need only rise,
because the design may schedule superframes of its own, for example in
holdover. A packet that started before a reset belongs to the count before
it.

Every superframe that the schedule creates takes the next count, whether
its header passes or not (sections 4.2, 8 and 9 of the specification). The
first packet after the power-on reset therefore carries an sf_seq of 0 only
when no superframe was created before its own, and it must lie between two
bounds. The lower bound is the number of DATA slots framed before the first
sample of its superframe's header is driven, divided by N_data and rounded
up, because a superframe frames at most N_data of them. The slots are
counted by the monitor on the framing strobe that the counter check uses.
The upper bound is the number of superframes and lone sync slots sent
before its superframe, because the schedule creates a superframe only where
a sync slot was sent, unless the detector reports a false sync, a
superframe is predicted where none was sent, or a sync is re-timed. A test
in which one of these can happen before its first packet turns the rule off
and states why.

A packet of a superframe that the far end cut short, whose data_index lies
beyond the symbols sent, carries the new preamble and must be erased.

3.4 Comparison
--------------

The checks applied to every packet are listed in the next table. LLR values
are on the output scale of -31 to +31.

=======================  ===================================================
Check                    Rule
=======================  ===================================================
Form                     ceil(1,064 m / 48) beats, first bit on beat 0 only,
                         symbol fields equal on every beat, reserved bits
                         zero, no LLR of -32
Padding                  LLRs past 1,064 m carry zero with the erasure bit
Order                    (superframe, data_index) strictly increasing, no
                         symbol twice
Erasure                  sym_erased equal to the model. An erased symbol
                         has every LLR zero and erased. No single LLR is
                         erased unless the symbol is.
est_rejected             Equal to the model
Sign                     Equal to the model where \|model\| > 8
Magnitude                \|seen - model\| <= 4 + \|model\| / 4
Hard decision            In tests that ask for it, every LLR sign equal to
                         the sent bit and no LLR of zero
Soft-bit calibration     In tests that ask for it (``llr_calibration``),
                         per superframe, the unerased LLRs whose sign
                         contradicts the sent bit number at most twice the
                         sum of 1 / (1 + exp(\|L\|)) over those LLRs, plus
                         20
Truncation               Only within a soft reset, every LLR erased from
                         the first truncated beat, counted as dropped
Gain steps               No request rises from 64 cycles into the pair to
                         the end of the header slot of a superframe that
                         delivered symbols
Counters                 At the end, SYM_DELIVERED equals the whole
                         packets seen since rst_n. SYM_DELIVERED plus
                         SYM_DROPPED equals the DATA slots that the
                         schedule created since rst_n, counted by a
                         monitor bound to the frame controller's framing
                         strobe. Where no lock is lost inside a
                         superframe, that count is N_data times HDR_OK
                         plus HDR_FAIL, and in runs without a reset HDR_OK
                         equals the superframes whose header the model
                         passes. SYM_DROPPED is at least the truncated
                         packets, the symbols of superframes with a
                         corrupted header and the symbols missing where
                         drops are allowed. A corrupted header that gives
                         up the lock before the next sync leaves the rest
                         of its superframe unframed and adds nothing to
                         that bound.
=======================  ===================================================

The calibration limit was four times the prediction until the soft bits
took the channel estimate's error and the per-symbol noise factor into
their variance (section 4.4 of the specification). It is now twice the
prediction.

The sign margin of 8 keeps decisions that noise can move between the model
and the design out of the sign check. The magnitude tolerance allows for
the design's fixed-point channel store, noise variance and rounding.
Symbols are not compared when a saturated sample lies within one prefix of
either edge of the model's window, because the design's window may start
elsewhere, nor within ten slots after a slip.

3.5 Equalized EVM
-----------------

The monitor bound to ``amr_ofdm_rx`` records every beat of the equalizer's
output stream (``eq_dmp_valid``, ``eq_dmp_beat``) with its tone index and
value in Q2.13. At the end of a run without a reset, each DATA symbol is
matched to its superframe through the scoreboard's sf_seq assignment. A
symbol is summed when neither the design nor the model erased it and the
scoreboard compares it. Over its 1,064 data tones the EVM is

   EVM = 10 log10( sum \|y - s\|^2 / number of tones )

with s the sent unit-power point, for the design's tones y and the model's
equalized tones alike, with no gain normalization. The tones with
\|k\| <= 8 are also reported on their own. A test may add groups of
superframes, optionally restricted to a range of data_index (modulo the
midamble period for the symbols after each midamble), and check each
group's two figures against a limit. The requirement's limit is 0.5 dB.

3.6 Soft-bit calibration
------------------------

The calibration check of section 3.4 (``llr_calibration``) judges the
design's soft bits against the bits sent, without the model. LLRs of zero
and erased LLRs are left out, and the prediction is taken at the reset
value of ``LLR_SCALE``. The check also applies the rules in the next table.

======================  ====================================================
Rule                    Condition
======================  ====================================================
Confident signs         Where a test asks for it, no wrong sign with
                        \|L\| of 16 or more, whose odds are about 1 in
                        9 x 10^6
Kept packets            At least one unerased packet
======================  ====================================================

The confident signs are asked for by ``top_two_path_bits``,
``top_two_path_bits256``, ``top_dc_sweep``, ``top_dc_sweep_bpsk``,
``top_slip_stale_pair_draw``, ``top_slip_in_ce``, ``top_slip_in_ce_edge``,
``top_slip_in_ce_sweep`` (also on seeds 1 to 66 in ``make test-long``),
``top_slip_in_header``, ``top_pn_calib`` and ``top_drift``.

Every run of a test with the check prints, for each superframe, its
modulation, the wrong signs, the predicted count, their ratio, the wrong
signs with \|L\| of 16 or more and the mean \|L\| of its nonzero soft
bits. The check bounds over-confident soft bits
only. Pessimistic soft bits, which predict more wrong signs than occur, are
reported and not judged.

With ``+LLR_DETAIL`` the check also prints, for each \|L\| from 1 to 31,
the soft bits, wrong signs and predicted count of the design and of the
model over the same bits, and the count that the design's magnitudes
predict at \|L\| of 16 or more. Every wrong sign at \|L\| of 16 or more,
in the design or the model, is printed with the model's equalized point,
the point sent, the MMSE gain, the variance and the noise factor.

4. Port checks
==============

The checker bound to ``amr_ofdm_rx`` holds the assertions in the next
table. The assertions run in every top-level test.

========================  ==================================================
Assertion                 Rule
========================  ==================================================
a_reset_no_tvalid         TVALID low while rst_n is low
a_reset_no_pready         PREADY low while rst_n is low
a_known_controls          No unknown control output after reset
a_axis_known              TDATA, TUSER and TLAST known while TVALID is high
a_axis_hold               TVALID and the payload held until the handshake
a_axis_reserved           TUSER reserved bits zero
a_axis_modulation         Modulation code at most 5
a_first_beat              First bit set exactly on the first beat
a_packet_length           TLAST on beat ceil(1,064 m / 48)
a_fields_stable           Symbol fields equal on every beat of a packet
a_truncated_holds         Truncated bit held to the end of the packet
a_symbol_order            data_index rises within one sf_seq
a_llr_range               No LLR of -32
a_erased_zero             An erased LLR is zero
a_symbol_erased           Erased or truncated symbols have every bit erased
a_apb_ready               At most one wait state, except within 8 cycles
                          after rst_n rises
a_apb_error_with_ready    PSLVERR only with PREADY in an access phase
a_apb_read_known          Read data known when PREADY is high
a_gain_hold               Request and direction held until acknowledged
========================  ==================================================

5. Tests
========

5.1 Model tests
---------------

The model's own tests are listed in the next table.

================  ============================================================
Test              Checks
================  ============================================================
model_fft         Forward and inverse transforms of sizes 2,048, 256 and 8 on
                  random, single-tone and impulse vectors, written to the
                  simulation folder and compared with numpy.fft by post.py
                  (relative error below 10^-12)
model_channel     Resampler error floor against the exactly delayed signal
                  at random positions and over whole streams at ±20 ppm and
                  1,000 ppm (limit -80 dB), and the arrival of a late
                  symbol at ±20 ppm found by correlation where the stream's
                  received position puts it
model_rail_image  Rail filters of the channel against the closed form of 2.2
                  for a skew of 0.1 sample, cutoffs 10 % apart and both with
                  flat imbalance. On every active tone the image ratio
                  \|G2(-k)\|^2 / \|G1(k)\|^2 must lie within 0.01 dB, and
                  the error of G1 and G2 at least 80 dB below \|G1\|.
                  Residual image after the model's estimate per group of 16
                  tones in the six cases of 2.4, printed as a table. The
                  flat cases must reach 35 dB in the band mean, no estimate
                  rejected, and every group must lie within 0.01 dB of
                  ``residual_image_db``. The rail cases carry no limit
model_self        Ideal channel recovers every bit for all six modulations.
                  Residual image at least 35 dB in the 18 cases of 2.4, no
                  estimate rejected, offset within 0.01 subcarrier. An
                  offset error of 0.01 subcarrier is removed by the
                  residual-offset loop, every delta follows the loop
                  equation, and the common phase steps fit the three-slot
                  delay better than one slot less or more. At ±20 ppm
                  without noise the timing loop follows the true timing
                  within 0.02 sample, the windows stay within the move
                  threshold, 256-QAM carries no bit error, and the midamble
                  offsets lie within 0.001 subcarrier. The loop and timing
                  cases smooth their single CE symbol as in steady state.
                  Reports beta-hat MSE and 1024-QAM EVM.
model_papr        Peak-to-average of 4,096 data symbols of each modulation
                  and of 2,002 header words (1,000 valid, 1,000 random, all
                  zeros, all ones) from the testbench's transmitter. Every
                  header lies within 1 dB of the data's 99.9th percentile
                  (limit 12.60 dB, worst header 11.53 dB)
model_llr_calib   Wrong soft-bit signs against the count that the LLR
                  magnitudes predict, on a fixed channel at an offset of 16/7
                  subcarrier, four superframes of 24 data symbols a case.
                  Ratio within 1.6 for 1024-QAM at 30 dB, 256-QAM at 26 dB
                  and 1024-QAM at 30 dB with smoothing off. The channel
                  estimate's own error is 0.219 ± 0.05 of sigma_n^2 on the
                  smoothed superframes and 1.0 ± 0.15 without smoothing.
                  The rule of ``llr_calibration`` holds in every superframe
                  of 1024-QAM and 256-QAM at 40 dB with 450 Hz of phase
                  noise, 1024-QAM at 32 dB with every impairment (10.3 dB
                  image, three echoes, 450 Hz, DC, +20 ppm), and 64-QAM and
                  256-QAM at 35 dB on a first path 6 dB down 240 samples
                  ahead, whose CE symbols must not be smoothed. Reports an
                  offset of -4.167 without a limit, and the mean \|L\| of
                  the nonzero soft bits of every case
================  ============================================================

5.2 Top-level tests
-------------------

The top-level tests are listed in the next table. Every test runs with
assertions on and from a random start state.

========================  ========================================  ==================
Test                      Stimulus and checks                       Covers
========================  ========================================  ==================
top_smoke                 Two 64-QAM superframes, N_data 4, mild    Chain end to end
                          impairments, TREADY low for 40 cycles
                          inside the first packet. All symbols
                          delivered once, in order, hard decisions
                          equal to the sent bits.
top_e2e                   Three superframes, N_data 65, 10 dB       Requirements'
                          image, offset 2.3, three echoes, phase    targets, DR-2,
                          noise, random TREADY (92 %). 64-QAM at    DR-4, DR-9, DR-10,
                          30 dB with hard decisions, then 1024-QAM  DR-11
                          at 40 dB against the model's confident
                          signs and magnitudes. Seeds 1, 2 and 3.
top_reset                 Six superframes, N_data 10, gain steps    Reset rules, DR-8,
                          enabled. rst_n alone during the data of   gain-step windows
                          the second, between packets once the
                          first has left whole, the soft reset
                          alone while a packet of the fourth is
                          half sent once the third has left whole,
                          each followed by an APB access in the
                          first cycle after it. The open packet
                          must finish truncated and erased. The
                          next intact superframe is delivered
                          complete.
top_reset_edges           Eleven 64-QAM superframes, N_data 4, at   Reset edges of
                          35 dB. rst_n at power-on, between two     section 9 of the
                          packets of the first superframe, and      specification,
                          after each of the next six, set again     first access
                          1 to 6 edges after its release. Each
                          edge of rst_n falls at a random phase of
                          the period. After every release PREADY
                          is low at edges 1 to 3 and high at 4,
                          TVALID low at 1 to 6, and a read set up
                          by edge 3 completes at edge 5 with the
                          reset value. Overrange on the beats
                          around the data path's first beat must
                          raise SAT by exactly the beats from edge
                          6 on. SOFT_RST, set in the first access
                          after rst_n and alone between
                          superframes, takes no beat from the edge
                          that completes the setting write until
                          edge 4 after the write that clears it.
                          Every superframe after a reset is
                          delivered complete. Seeds 1 to 4.
top_recovery              Twelve superframes at 6 dB image: a       DR-5, DR-12,
                          saturated T1 (rejected estimate, kept     SR-3, SR-5,
                          coefficients), a corrupted header, a      recovery rules
                          saturated CE symbol (data erased), a
                          timing change of 100 samples, a far end
                          restarting after three data symbols, a
                          slip mid-superframe. The superframe
                          after each fault is delivered complete.
                          Seeds 1, 2 and 3.
top_stall                 Four superframes, N_data 66. TREADY low   Output buffer,
                          for seven slots across the first          SR-1, DR-6
                          midamble, drops allowed there only. A
                          saturated midamble in the third, which
                          must not refresh the channel. Seeds 1,
                          2 and 3.
top_drift                 1024-QAM over one superframe of 1,024     SR-2, DR-13,
                          data symbols at +20 ppm, 32 dB SNR,       DR-16
                          with image, offset, multipath, phase      calibration
                          noise and DC. See section 5.4.
top_slip_late             A slip in the last data symbol of a       SR-4
                          superframe. The next two superframes are
                          delivered complete and correct.
top_evm                   Six 1024-QAM superframes at 32 dB SNR,    Requirements'
                          N_data 32, image rejection 6 to 15 dB,    EVM target, DC
                          two or three echoes, 50 to 500 Hz phase   estimate with a
                          noise, DC of 15 to 40 codes per rail.     carrier offset
                          Superframes 0 and 1 at a drawn offset of
                          1 to 4 whole plus 0.05 to 0.45
                          subcarrier, 2 to 5 at 0.57, 1.71, 2.86
                          and 4.0 subcarriers with a drawn sign.
                          EVM of each part within 0.5 dB of the
                          model, soft-bit calibration (section
                          3.6). Seeds 1, 2 and 3.
top_dc_sweep              1024-QAM at 40 dB SNR, DC of 15 to 40     DC estimate and
                          codes per rail, no echo or phase noise.   guard over the
                          Thirty offsets: every multiple of 4/7     offset range,
                          subcarrier from -4 to +4, ±0.30, ±0.33,   noise ratio
                          ±0.5, ±0.75, ±1, ±2, ±3 and ±4.49. Seed
                          1 takes the three lowest, seed 2 the
                          next three and so on, four superframes
                          of N_data 16 at each. The residual on
                          the tones around -eps is printed
                          (section 6.1). The EVM within 8 of the
                          guard's centre, outside the guard, lies
                          within 1 dB of the band's, the EVM of
                          each offset within 0.5 dB of the
                          model's, the noise ratio of each
                          preamble estimate within 2^-7 of the
                          model's, its coarse offset equal to the
                          model's unless the model marks it as
                          within 1/64 of a rounding step, and no
                          sign is wrong at \|LLR\| 16 or more.
                          Seeds 1 to 10.
top_dc_sweep_bpsk         The same sweep at 10 dB SNR in BPSK,      DC guard at low
                          with the pilot-EVM erasure off in design  SNR
                          and model, because the pilot EVM lies
                          near its threshold there. Noise ratio
                          and coarse offset as above, soft-bit
                          calibration with no wrong sign at
                          \|LLR\| 16 or more (section 3.6).
                          Seeds 1 to 10.
top_hdr_clip              One superframe, N_data 64, the gain set   DR-11
                          so that the largest data sample just
                          reaches full scale on the rails and in
                          magnitude after the corrector. No sample
                          saturates, no window is flagged, and the
                          header passes. Seeds 1 and 2.
top_hdr_clip_adc          The same with the gain set on the         Corrector
                          converter rails alone. Samples that       saturation
                          saturate in the corrector flag and erase
                          their symbols in design and model alike.
                          Seeds 1 and 2.
top_mid_result            N_data 65. Data symbols 0 to 63 take the  Midamble set
                          preamble's coefficient set and symbol 64  timing
                          the last midamble's. Seeds 1 and 2.
top_pn_calib              Six superframes of N_data 64, 1024-QAM    Noise factor,
                          and 256-QAM in turn, at 40 dB SNR with    soft-bit
                          450 Hz phase noise, image rejection 6 to  calibration
                          24.4 dB, an offset of 0.05 to 0.45
                          subcarrier plus whole ones, two or three
                          echoes, DC of 15 to 40 codes per rail,
                          and the reset configuration. No symbol
                          erased, EVM of each superframe within
                          0.5 dB of the model, soft-bit
                          calibration (section 3.6). Seeds 1, 2
                          and 3.
top_branch_off            Four 64-QAM superframes of N_data 12 at   Branch check
                          35 dB SNR. The sync tones of the first    (section 6.5 of
                          and the third are moved by 8 bins, and    the
                          the true offset lies 3.55 to 4.45         specification)
                          subcarriers from zero on the side where
                          the move keeps the sync's apparent
                          offset inside ±4.5, so the detector's
                          coarse offset lies a whole branch off
                          the pair's. Both estimates rejected in
                          the model, the first acquisition
                          delivers nothing, and the third
                          superframe leaves whole on the kept set
                          with ``est_rejected`` set on exactly its
                          12 symbols. EST_REJECTED 2, or 3 with
                          the capture at the sync predicted after
                          the last superframe. Seeds 1 to 4.
========================  ========================================  ==================

The FFT output banking (SR-6), the estimator deadline (DR-1), the pilot
flop arrays (DR-3) and the channel-store faults (DR-7) are not visible at
the ports and are covered by the unit tests named in the review record.
An uncorrectable delay-line word and an FFT overflow cannot be caused from
the ports, so SR-1 is covered at the top level by a saturated midamble,
which takes the same path.

In top_reset_edges the register block's release edge is seen only through
PREADY one edge later, and the data path's through the SAT counter, because
a part that leaves reset at edge n takes its first converter beat at edge
n + 1. The release of the frame controller, the output buffer and the count
of framed symbols in flight is checked only through the superframes
delivered after each reset and the counters at the end.

5.3 Cover points
----------------

The cover points in the next table must be hit by the top-level tests.

========================  ==================================================
Cover point               Hit by
========================  ==================================================
c_stall_mid_packet        top_smoke, top_stall
c_truncated               top_reset
c_erased_symbol           top_recovery, top_stall
c_rejected_estimate       top_recovery, top_stall
c_gain_step               top_reset, top_gain_fade, top_gain_rise,
                          top_gain_search, top_gain_search_quiet
c_report_kept             top_gain_search_kept
c_comp_bound              top_gain_comp_bound
========================  ==================================================

The last two belong to the checker of the input conditioning
(``amr_input_cond_checker``), which only these two top-level tests and
``cond_basic`` bind. ``c_report_kept`` is a sync report in a cycle whose DC
window holds the landing of a step, so that the estimate is kept (section
5.1 of the specification). ``c_comp_bound`` is the compensation exponent at
-2 or +2 while the DC estimate is frozen, which takes two steps in one
direction between two sync slots in lock.

5.4 Sample-clock and recovery scenarios
---------------------------------------

These tests follow the rules of sample-clock timing (section 5.10 of the
specification) and the recovery rules. Besides the scoreboard, they read
counters over APB at the end and use the monitor ``amr_slot_timing_checker``,
which is bound to the top level and logs every input-side slot start with
its descriptor, every FFT window with its flagged bit, the equalizer's
status of every header and data symbol, and, where a test asks, every
delivered packet. From that log the timing check finds each window move
as a slot start one sample off the grid of the previous one and requires
the following:

* no move on a PAIR or PAIR2 slot, and no other step of the grid while
  the lock is held,
* ``win_offset`` equal to the slot start's distance from the grid of its
  superframe's CE slot, and ``slot_num`` counting the slots from it,
* ``prefix_short`` set exactly on the moves of -1 that wrap the lane,
  whose marker comes one cycle after the slot's first sample (a move of
  the sync slot, which has no window and shows on the pair's marker,
  needs none),
* every window within 1.25 samples of the true arrival of its slot (2.25
  with a slip), with the integer offset taken from the first slot seen,
* net moves within 1.5 of the true drift over the run (plus a slip), and
  no move against the drift,
* no FFT window flagged other than a DATA window that holds a flagged
  input sample in the model, or has one within a prefix of either edge,
  and no slip reported by the equalizer where no slip is sent.

Lock losses are read where the last superframe of the stream ends,
because the missing next sync takes the lock away afterwards. Each lock
loss of the model's EVM-loss rule is expected on top of those that the
scenario causes. The drift
runs set HOLDOVER_MAX to 0, so that a run ends without carrying a full
superframe forward.

The untagged check requires every delivered symbol that is not erased to
agree with the model's confident signs, also near a slip, where the
scoreboard compares nothing. The framed count requires the DATA slot
starts seen by the monitor to equal the delivered and the dropped counts.
In the tests with a cut superframe it stands in for the header rule of
section 3.4, because the far-off sync ends the cut superframe's schedule
after about two more data slots than were sent.

The tests are listed in the next table. The tests marked long run only in
``make test-long`` and not in CI (file dv/tests/long.list), because each
takes one to three minutes of one core. A name in that file followed by seed
ranges runs those seeds in ``make test-long`` and its own seeds file in
``make test`` and the coverage build.

========================  =============================================  ==========
Test                      Stimulus and checks                            Covers
========================  =============================================  ==========
top_drift                 One superframe of 1,024 1024-QAM data          DR-13,
                          symbols at +20 ppm and 32 dB SNR, 10.3 dB      DR-16
                          image, offset 1.1 to 1.45 or -2.1 to -3.45,
                          two echoes, phase noise, DC. Scoreboard,
                          timing check, no slip, no symbol erased but
                          those whose window holds a flagged input
                          sample in the model, no refresh skipped, no
                          lock lost. Equalized EVM
                          of all data symbols and of the first ten
                          after each midamble, and the pilot EVM of
                          the latter, within 0.5 dB of the model.
                          Soft-bit calibration (section 3.6).
top_drift_m20 (long)      The same at -20 ppm                            DR-16
top_drift_p1 (long)       The same at +1 ppm
top_drift_m20_draw        top_drift_m20 on the stimulus seed and         DR-16
                          impairments that the coverage build drew
                          (offset -3.283, two echoes, 175 Hz phase
                          noise), long. The I rail reaches the
                          converter's full scale on three samples, and
                          the one in the window of data symbol 655
                          erases it in design and model alike.
top_drift_short           48 superframes of N_data 1 at +20 ppm back     DR-15
                          to back. No lock lost, one sync found a
                          superframe, timing check.
top_drift_short2          44 superframes of N_data 2 at -20 ppm          DR-15
top_drift_short2_draw     As top_drift_short2 with a fixed stimulus      DR-15
                          seed and impairments (offset -4.131, one
                          echo). Fails, see the known issues.
top_drift_pair2 (long)    One superframe of N_data 1,024 with a move     DR-14
                          due every 22.5 slots, so that one falls due
                          inside a midamble pair. Timing check, no
                          refresh skipped, and at least one such move
                          seen and taken at the slot after the pair.
top_drift_wrap (long)     30 superframes of N_data 65 at +20 ppm. At     DR-13
                          least one lane-wrapping move on the slot
                          after a pair or a CE, nothing flagged or
                          erased.
top_drift_slip            A slip in data symbol 40 of a superframe of    Slip rule
                          N_data 130 at +20 ppm. One slip counted, 1
                          to 12 symbols erased, untagged check.
top_slip_points           1024-QAM, a slip in data symbol 5, 21, 47 or   Slip rule
                          70 by seed, pilot-EVM erasure and EVM loss
                          off. One slip, untagged check.
top_slip_midamble         A slip in the last data slot before the        DR-6
                          first midamble. One slip, one refresh
                          skipped, untagged check, and every untagged
                          data symbol after the slip decoded against
                          the sent bits (at most 1 % wrong, or no
                          more wrong signs than twice what its soft
                          bits predict plus 20, because phase noise
                          on an unsmoothed CE costs a symbol more
                          than 1 % with no slip).
top_slip_midamble_prefix  A slip inside that midamble's prefix           DR-6
top_slip_midamble_draw    As top_slip_midamble with a fixed stimulus     DR-6,
                          seed and impairments (offset -1.286, 393 Hz    slip rule
                          of phase noise, no echo), whose window across
                          the slip shows a coarse slope inside the
                          bound and a fine residual above a sample.
                          One slip, one refresh skipped, untagged
                          check.
top_slip_midamble_t1      A slip 1,088 samples into that midamble's T1   DR-6
                          window, whose slope stays inside the bound.
                          One slip, the store given up after the pair,
                          untagged check.
top_far_sync_stall        A far end that restarts after 20 of 40 data    DR-5,
                          symbols, its new sync 1,000 samples off the    counts
                          old grid, with TREADY low for six slots
                          across the restart. One lock lost, framed
                          count.
top_retime_close          A new sync 1,832 to 1,928 samples after a      Output
                          cut, so that its T1 window follows the last    buffer
                          old window closely. One lock lost, framed      guard
                          count, later superframes whole, and a window
                          followed by two more within 538 cycles, which
                          leaves it unsafe in the FFT output buffer.
                          The unsafe window is the old superframe's
                          last data slot, so the window dropped is the
                          new pair's T2 and no DATA drop is counted.
top_retime_drop           A superframe of N_data 128 cut after its 64th  FFT
                          data symbol, where the old grid places a       drops
                          midamble, and a new sync 1,824 to 1,968
                          samples after the cut, so that the new T1
                          window follows the old T2 by 260 to 278
                          cycles. One lock lost, framed count, later
                          superframes whole. WIN_DROPPED equals the
                          windows that the rule of the specification
                          drops over the aligner's window starts (the
                          new T1 and its T2), at least one, and the
                          error log holds a WIN_DROPPED entry.
top_reset_gain            The scenario of top_reset with the gain loop   Gain
                          closed and GAIN_HIGH and GAIN_LOW at 0.6 and   steps,
                          0.4 of the signal's power figure, so a step    resets
                          is requested whenever steps are allowed. The
                          model runs after the stream, so each reset
                          waits for the last data symbol of the
                          superframe before it to leave, and the
                          counter bases at rst_n are formed from the
                          packets seen before it. For a delivered
                          superframe, no
                          request from 40 cycles after its sync slot
                          to 64 cycles into its pair, and none in its
                          sync slot when the one before was delivered
                          with no reset between.
top_two_path              Two paths 240 samples apart (the prefix less   Timing
                          the back-off), the later 6 dB stronger, at     on the
                          the reset configuration, so the receiver       first path,
                          chooses the smoothing. No symbol erased,       smoothing
                          LLRs against the model.                        choice
top_recovery_retime       top_recovery with impairments drawn so that    Saturation
                          the DC removal saturates a sample of a data    in the
                          symbol of the re-timed superframe, which       conditioning
                          must leave erased.
top_null_tones            Ten superframes of N_data 6, 256-QAM or        Soft bits
                          1024-QAM at 26 to 30 dB, over paths 1, -1/2
                          and -1/2 at 0, 64 and 128 samples, which null
                          every 32nd tone, unsmoothed. No soft bit of a
                          null tone against the bit sent at \|LLR\| 16
                          or more, soft-bit calibration with the
                          confident check. Stops when the former metric
                          would give no such sign on the model's tones.
top_faded_tones           Three superframes of N_data 16, BPSK or QPSK   Soft bits
                          at 14 dB, a second path of 0.90 to 0.95 at 30
                          to 60 samples, smoothing on or off. The same
                          checks on the tones with an MMSE gain below
                          1/2, no slip, pilot-EVM erasure and EVM loss
                          off. A channel is drawn again, up to 16
                          times, while a model slope lies within 40 of
                          the slip bound or the former metric gives no
                          wrong sign on the faded tones.
top_reset_sync_straddle   A soft reset or rst_n set in the header slot   Resets
                          of superframe 1 and ended 43 to 51 cycles
                          into the sync slot of superframe 2 (40 dB,
                          offset -0.391, 18.6 codes of DC on I). The
                          sync of superframe 2 is not counted, no
                          packet carries it, superframe 3 leaves whole,
                          and no soft bit is confidently wrong.
top_far_sync_old_delta    1024-QAM at 42 dB, LLR_SCALE 2, an offset      Loop delta
                          step of 0.008 to 0.012 at data symbol 1 of
                          superframe 1, cut after 50 of 56 data
                          symbols, and a far-off sync 440 to 1,370
                          samples later. The innermost bits of data
                          symbols 0 to 2 of superframe 2, against those
                          of its symbols 30 to 55, within 0.2 of the
                          model's figure.
top_slip_straddle         A slip of +1 1,724 samples into data symbol    Slip rule
                          8 (offset 2.352) or 1,935 into data symbol 9
                          (1.485) of a QPSK superframe, on a draw whose
                          window across the slip shows a coarse slope
                          beyond +340 in the model. Up to 200 draws are
                          tried, and the seeds of ``make test`` pass on
                          their first. One SLIP, one equalizer report
                          of +1, one window move, five to nine erased
                          data symbols in one run from the slipped one,
                          no confident wrong soft bit. The model's
                          erasures over 25 slots after the slip are
                          not compared.
top_staged_llr_scale      QPSK and 16-QAM at 16 dB, N_data 10,           Staging
                          LLR_SCALE 32 and 8 written in the data slots
                          of superframe 1. Each half of every packet
                          matched against both scales, superframes 0
                          and 1 at 32 and later ones at 8.
top_staged_dc_guard       The same with DC_GUARD 6 written over 4. Each  Staging
                          packet erases exactly the data tones within
                          the guard of its own superframe.
top_staged_evm_erase      The same with EVM_ERASE 0x0100 written.        Staging
                          Superframe 1 leaves whole and unerased, and
                          the two later headers fail.
========================  =============================================  ==========

5.5 Review scenarios
--------------------

The top-level tests that run the cases of the review record are listed in
the next table, with the review finding that each covers.

============================  ============================================================  ======
Test                          Stimulus and checks                                           Covers
============================  ============================================================  ======
top_sync_step_p2              The far end steps by +2 samples at a sync. Confirmed,         DR-19
                              corrected over a few superframes, no erasure
top_sync_step_m2              The same at -2                                                DR-19
top_sync_step_p3              A step of +3 re-times its superframe                          DR-19
top_sync_step_m3              The same at -3                                                DR-19
top_sync_step_m3_draw         top_sync_step_m3 on the stimulus seed and impairments that    DR-19
                              the coverage build drew (offset -3.672, no echo, 293 Hz
                              phase noise), whose smoothing choice of superframe 6 lies
                              within its band (section 8)
top_sync_step_prefix          A step of one prefix re-times its superframe                  DR-19
top_sync_step_far             A step beyond one prefix drops lock and acquires              DR-19
top_sync_step_untimed         A step of two with the timing loop off moves nothing          DR-19
top_sync_step_back            A step of +1 and later -1. The move back waits for the        DR-20
                              7/8 bound. Slot starts against the model's schedule
top_restart_drift             Far end restarts mid-superframe after 30 samples of drift,    DR-21
                              late reports after the far-off sync
top_slip_stale_eq             A slip of +1 found by the equalizer after its superframe      DR-18
top_slip_stale_eq_early       The same with a slip of -1 (one sample early)                 DR-18
top_slip_stale_pair           A slip of +1 in the last midamble, reported after its         DR-18
                              superframe
top_slip_stale_pair_early     The same with a slip of -1 (one sample early)                 DR-18
top_slip_stale_pair_drift     The slip of top_slip_stale_pair at 20 ppm                     DR-18
top_slip_in_header            A slip early in the header slot. The header is kept and       DR-17
                              its CRC decides, so no symbol is dropped
top_slip_in_ce                A slip in the middle of the CE window. The superframes        DR-22
                              after it are delivered complete, and a slipped superframe
                              that leaves carries no more wrong-sign soft bits than its
                              magnitudes predict. Either side may pass the slipped
                              superframe's header, whose copies sum close to zero, and
                              what the design alone delivers of it is judged by its soft
                              bits only. A header that shows the slip gives up the
                              channel, and the data symbols that leave are erased
top_slip_in_ce_edge           The same within 200 samples of either end of the window       DR-22
top_slip_in_ce_sweep          The same with the slip's place and direction set by the       DR-22
                              seed, 11 seeds across the window in CI and the whole
                              window in steps of 64 samples in make test-long
                              (seeds 1 to 66)
top_slip_in_ce_lost           Seed 35 of the sweep, whose header window shows the slip.     DR-22
                              Lock kept unless the model loses it by the EVM-loss rule
top_slip_in_ce_lost_draw      Seed 35 of the sweep on the stimulus seed and impairments     DR-22
                              that the coverage build drew (offset -0.322, one echo 46
                              samples behind, 170 Hz phase noise). The header's moved EVM
                              is 1.93 in the model, so the header fails and the channel
                              is given up. Superframe 2 is delivered complete
top_slip_stale_pair_draw      top_slip_stale_pair on the stimulus seed and impairments      DR-18
                              that the coverage build drew (offset -4.292, one echo 46
                              samples behind, 378 Hz phase noise). Fails, see the known
                              issues
top_evm_loss_late             Four 64-QAM superframes of N_data 40 at 38 dB SNR. A fade     Recovery
                              of 10 dB over the last 16 to 21 data symbols of superframe    rules
                              1 lifts their pilot EVM to 0.47, so the EVM-loss run of 16
                              completes on the last to the sixth-last data symbol (seeds
                              1 to 6). One lock lost, superframes 2 and 3 delivered
                              complete, framed count, soft-bit calibration, the
                              completing symbol's result later than the start of
                              superframe 2's sync slot, and superframe 2's pair marked
                              ``lock_first`` exactly where the model's verdict comes
                              before that sync's report
top_first_path_far            A first path 248 samples ahead with no back-off and           DR-26
                              SMOOTH_ENABLE clear. Windows on the first path, LLRs
                              against the model
top_two_path_bits             The channel of top_two_path, 64-QAM at 35 dB SNR at the       DR-32
                              reset configuration. Every hard decision equal to the sent
                              bit, a zero LLR counting as wrong only where the model's
                              LLR is confident, soft-bit calibration with confident
                              signs (section 3.6)
top_two_path_bits256          The same with 256-QAM, whose weakest tones make hard          DR-32
                              decision errors. Soft-bit calibration with confident
                              signs. Seeds 1 and 2
top_first_path_252            The scenario of top_first_path_far with the first path 252    DR-26
                              samples ahead at the reset configuration, and the soft
                              bits of every superframe against the bits sent
                              (``llr_calibration``)
top_echo_behind               Sixteen 16-QAM superframes of N_data 8 at 30 dB SNR over      DR-28
                              one echo 1 to 3 dB below the strongest path and 20 to 200
                              samples behind it, with the image rejection drawn over
                              6 to 24.4 dB and smoothing off. One sync found a
                              superframe, slot starts on the model's schedule, no
                              re-time, and the soft bits of every superframe against
                              the bits sent. Fails on seeds 8 and 57 (see the known
                              issues)
============================  ============================================================  ======

A test whose name ends in ``_draw`` repeats a draw of the coverage build,
whose simulator draws the stimulus seed and the constrained impairments
differently from the same seed. Every scenario prints its draw as
constraints (``scenario draw``), and the test fixes them with the stimulus
seed that the run printed.

The EVM-loss rule cannot be driven by a noise burst. At a pilot EVM above
the loss threshold the coarse pilot slope reports a slip every few
symbols, and the slip erasure of the symbols after each one stops the run
(0 to 3 dB SNR over the burst, in the model). ``top_evm_loss_late`` fades
the signal instead, which leaves the slope clean.

The figures of ``top_evm_loss_late`` from ``make test
TESTS=top_evm_loss_late`` are given in the next table. The result column
gives the cycle at which the equalizer passed the completing symbol's EVM
to the frame controller, counted from the first sample of superframe 2's
sync slot at the input. The model places that sync's report about 330
cycles after the same point.

====  ==============  ===========  ==========  ===============  =============
Seed  Completing      Result       Verdict in  Superframe 2     Lock lost
      symbol          (cycles)     the model   delivered
====  ==============  ===========  ==========  ===============  =============
1     39              1,593        late        40 of 40         1
2     38              1,305        late        40 of 40         1
3     37              1,017        late        40 of 40         1
4     36              729          late        40 of 40         1
5     35              441          late        40 of 40         1
6     34              153          early       40 of 40         1
====  ==============  ===========  ==========  ===============  =============

Before the late verdict of section 8 of the specification was built, seeds
1 to 5 lost superframe 2 whole (seed 1 delivered one of its 40 data
symbols), and seed 6 passed.

The CE-window sweep was run on seeds 1 to 66 with ``python3
scripts/run_tests.py --long top_slip_in_ce_sweep``, its share of ``make
test-long``, after the rules of section 5.8 of the specification for a CE
symbol taken across a slip were built. Every seed passes, and superframe 2
is delivered complete on each. Design and model agree on the slipped
superframe's header on every seed, which passes on 28 and fails on 38, and
the channel is given up on 46. Before these rules, seeds 16, 29 and 66
failed.

The sweep was run again on seeds 1 to 66 with the confident check set,
after the soft-bit variance of section 4.4 of the specification took the
estimate's share at the tone's power and the noise factor's excess at the
peak power. Every seed passes, and no soft bit of any superframe carries a
wrong sign at \|L\| of 16 or more. The 12 seeds whose slipped superframe
leaves unerased soft bits are seeds 1 to 9, 12, 13 and 15 (the slip within
the first 448 samples of the window). With the slip at the first sample
(seeds 1 and 2) its soft bits have a mean \|L\| of 25.7 and 31.0, and
those of the other ten have a mean \|L\| of 1.1 to 4.6 with no wrong sign
where their magnitudes predict 537 to 18,041. Under the previous variance
seeds 3 to 7, 9 and 12, the only ones of seeds 1 to 12 so measured, left 1
to 153 wrong signs at \|L\| of 16 or more in the slipped superframe.

The soft bits are judged by the sum over a superframe's unerased LLRs of
1 / (1 + exp(\|L\|)), the number of wrong signs that their magnitudes
predict. A superframe fails when the signs that contradict the bits sent
exceed four times that number plus 20. Each packet's sf_seq is matched to
the superframe whose sent bits its signs contradict least, of the one that
the scoreboard assigned and the one counted from the first packet.

5.6 Frame detector scenarios
----------------------------

The frame detector's own tests are described with its microarchitecture.
The tests below drive the detector alone in the same way and measure
the first-path findings of the review on drawn channels. Each preamble is
placed at a random sample, so the sync end falls in every lane.

========================  ===========================================================  ======
Test                      Stimulus and checks                                          Covers
========================  ===========================================================  ======
det_stats_echo            The 200 preambles and 200 noise-only slots of det_stats at   DR-29
                          10 dB SNR, each preamble over two paths. The echo lies 1 to
                          255 samples from the main path (uniform), ahead of it or
                          behind with equal chance, at a power drawn uniformly in dB
                          from 15 dB below the main path up to equal, each path at
                          a random phase. At least 198 preambles found and no false
                          report. The strongest path's end is exact. An echo 8 to
                          255 samples ahead may be taken as the first path, and its
                          end then lies within one sample. Paths less than 8
                          samples apart are accepted within one sample of either.
                          An echo behind with 1/4 of the main path's power or more
                          may be the strongest path by its metric, so the main path
                          is then accepted within one sample and the echo exactly.
                          No report lies one segment ahead of either path. Coarse
                          offset within 0.25 subcarrier, report at most 71 cycles
                          after the beat that holds the reported end. Seeds 1 to
                          10.
det_echo_behind           40 channels a seed, each at the four offsets of              DR-28
                          det_first_path, with one echo 1 to 3 dB below the
                          strongest path and 20 to 200 samples behind it (both
                          uniform), 30 dB SNR, 10.3 dB image rejection. The
                          strongest path's end is reported exactly. Seeds 1 to 5.
det_stats_two_path        200 preambles at 35 dB SNR and 200 at 10 dB over two paths,  DR-29
                          two data slots before each, then 200 noise-only slots. Half
                          of the draws are within 2 % in amplitude and 96 to 160
                          samples apart, and the others 8 to 255 apart with either
                          path weaker by 0 to 15 dB (uniform in dB). Phases, offsets
                          and image rejection are drawn as in det_stats. At 35 dB
                          every preamble is reported once on the path that the
                          first-path rule names, and at 10 dB at least 198 are. The
                          coarse offset lies within 0.25 subcarrier in both groups,
                          and nothing is reported in the noise. Seeds 1 to 5.
det_stats_two_path_sweep  The checks of det_stats_two_path on paths 40, 96, 112, 131,  DR-29
                          160 and 200 samples apart at amplitude ratios 0.8, 0.9,
                          0.95, 0.98, 1.0 and 1.02 (earlier over later), eight
                          preambles a point at 35 dB, then 200 near-equal draws 96 to
                          160 apart at 10 dB. Run by make test-long only.
det_peak_rule             24 preambles, a third over two paths within 2 % in           DR-29
                          amplitude 96 to 160 samples apart, a third over two paths 8
                          to 255 apart at any level and a third over one path, at 10
                          or 35 dB, with data ahead, and the input valid low for
                          seven cycles halfway. Every peak of the peak search after
                          the first 1,600 beats must be a peak of the model's rule of
                          section 5.2 on the same signs, at the same sample, and no
                          other. Peaks that the hold one period on and the growth
                          allowance let through must both occur. Seeds 1 to 3.
========================  ===========================================================  ======

``det_stats_echo`` also prints a record of every missed preamble. It gives
the echo, whether a report on the strongest path would have counted as
found under the rule above, and whether the detector reported the preamble
elsewhere. A miss is laid on the first-path search when a report on the
strongest path would not have counted, or when a report that counted for
no preamble lies 7 to 256 samples ahead of the strongest path (or of an
echo behind that may be the strongest). The test fails on any such miss,
in addition to its other checks. The record ends with the number of
misses, those that would have counted on the strongest path and those laid
on the search. On seeds 1 to 10 the 19 misses would all have counted on
the strongest path, the detector reported none of them elsewhere, and none
was laid on the search.

``det_stats_two_path`` orders the two paths with the metric factor of 4 of
``det_stats_echo``, so the earlier path is accepted within one sample
whenever the later path has 1/4 of its power or more. At 35 dB the later
path's exact end is accepted only where the earlier path has less than 1/4
of the later path's power, or less power and lies 64 samples or less ahead,
because section 5.2 lets the later path's pair mask such a first path's
correlation below the floor. At 10 dB it is accepted wherever the later path
may be the strongest. A preamble counts as found only when it has exactly
one report and that report lies on an accepted path.

Every detector test judges the reported end by the first-path rule of
section 5.2 of the specification. All paths arrive exactly on a sample, so
the strongest path's end must be exact and a first path's end may lie one
sample either side of its arrival. A report one segment ahead of the
strongest path's end fails in every test. Where a path 8 to 255 samples
ahead has 1/4 of the strongest path's power or more at 15 dB SNR or above,
it must be taken. Below 1/32 it must not be reported, and between the two
either outcome passes. The checks that the first-path rule of section 5.2
changed are listed in the next table.

=====================  ==========================================  ===============================
Test                   Check                                       Change and reason
=====================  ==========================================  ===============================
det_first_path_rule    First path 6 dB down, 8 to 255 samples      Loosened from exact. A first
                       ahead at 15 dB, reported within one         path's end lies within one
                       sample                                      sample of its arrival.
det_first_path_rule    First path 255 ahead reported 254 or 255    Changed from exact. A path 254
                       samples ahead of the strongest path,        or 255 ahead is reported at its
                       never 256                                   own end, and the sample one
                                                                   segment ahead of the strongest
                                                                   path's end is never reported.
                                                                   Paths 254 and 255 ahead stay
                                                                   in the range.
det_first_path_rule    Paths 100 ahead at 1/8 and 1/16 at 40 dB,   Loosened. Both lie in the free
                       reported on the first path within one       band, so the checks that 1/8 is
                       sample or on the strongest path exactly     always taken and 1/16 never
                                                                   are removed.
det_first_path_rule    First path at 1/4 (-6.02 dB) 100 and 200    Added. The upper edge of the
                       ahead at 15 dB, always taken                band.
det_first_path_rule    Path at -15.1 dB 100 and 200 ahead at       Added. The lower edge of the
                       15 dB and 100 ahead at 40 dB, never         band.
                       reported
det_echo               First path at 1/4 of the strongest          Loosened from exact on every
                       path's power, 240 ahead at 15 dB,           preamble.
                       reported within one sample
det_echo_jitter        The check of det_echo                       The same.
det_first_path         Strongest path with an echo behind,         Tightened from one sample. The
                       exact. First paths within one sample        strongest path's end is exact
                                                                   for an arrival on a sample.
det_echo_behind        Strongest path exact                        Tightened from one sample, for
                                                                   the same reason.
det_stats_echo         Strongest path exact, an echo behind near   Tightened from one sample for
                       the main path's power accepted as the       the strongest path. Loosened
                       strongest path                              for the echo behind, because
                                                                   the rule orders paths by their
                                                                   metrics.
=====================  ==========================================  ===============================

The other cases of det_first_path_rule and their seeds are unchanged. So
are det_stats, which requires every report exact because its first path is
the strongest, and the detection counts, false reports, coarse offset and
latency of every test. The band of section 5.2 is stated at 15 dB SNR and
above, so at 10 dB (det_stats_echo) an earlier path of any power may be
taken. The metric factor of 4 that det_stats_echo applies to an echo
behind comes from the band, which at 15 dB lets a path at 1/32 of the
strongest's power reach the metric ratio of 1/8.

The present text of section 5.2 takes a path at 1/4 or more always only
from 9 to 254 samples ahead, and leaves paths 7, 8, 255 and 256 samples
ahead free at any power. det_first_path_rule has not been changed to it. It
still requires the first path 6 dB down at 8 and 255 samples ahead to be
taken and paths 7 and 256 ahead to leave the strongest path's end, as the
band read when these checks were set. Ten of its failing draws below fall
on these four cases only.

The results on the detector of this commit are given in the next table.
The detector figures were taken by ``make test`` on 401fee4, whose
detector RTL is that of this commit, and the pass or fail of every run
was confirmed by ``make test`` on 1882e0f. The top-level tests of section
5.5 that cover the same findings are included.

===================  =========  ==================================================
Test                 Seeds      Result
===================  =========  ==================================================
det_first_path_rule  1 to 3     Fails on every seed, 18 of 92 draws a seed. A
                                first path 6 dB down at 15 dB SNR gives a pair
                                correlation of 120 to 300, below the floor of
                                256, and the strongest path is reported in 11 of
                                12 draws at 8 ahead, 12 at 12, 10 at 16, 8 at
                                24, 7 at 32, 5 at 64 and 1 at 255. The cases of
                                paths 7 and 256 ahead and of an echo 1 dB down
                                128 behind now pass.
det_echo             1 to 5,    Passes.
                     8 to 10,
                     13 to 15,
                     17 to 20
det_echo_jitter      6, 7, 11,  Passes.
                     12, 16
det_first_path       1 to 3     Passes.
det_stats            1 to 20    Passes. 200 of 200 a seed, all exact, no false
                                report. The largest false lobe in the
                                first-path search over the 4,000 preambles was
                                200, and the measured floor in the sync lay
                                between 11.3 and 25.7.
det_stats_echo       1 to 10    198, 199, 200, 198, 199, 199, 200, 200, 200 and
                                198 of 200 found, no report in the noise slots,
                                and no miss caused by the first-path search.
                                Fails on seeds 2 and 6. On seed 2 a first path
                                98 or 199 ahead below the floor moves the
                                strongest path's end one sample late twice. On
                                seed 6 the coarse offset for -4.49 is -4.219,
                                on the right branch, and the estimate's offset
                                is -4.49. Of the 9 missed preambles most have
                                two paths within 2.5 dB, where the metric one
                                period after the true end reaches 1.0 to 1.74
                                of the pair correlation, a range that early end
                                tests also show (1.12 to 1.60).
det_echo_behind      1 to 5     Passes. 800 of 800 draws exact.
top_echo_behind      1 to 8,    Passes on every seed. Seeds 8 and 57 failed on
                     57, 80     LLR magnitudes until the noise ratio's lane sums
                                were sign-extended.
top_first_path_252   1 to 4     Passes. The soft bits of every superframe stay
                                within the calibration limit.
===================  =========  ==================================================

5.7 Gain-step scenarios
-----------------------

In these tests the gain-step loop is closed. The radio scales the whole
converter input, DC offset and noise included, by exactly 2 in amplitude
at every acknowledged step, as the interface specification (section 3)
requires. The step takes effect on the beat that the design samples
together with the acknowledge, 0 to 30 cycles after the request is seen,
with the latency drawn per step. The driver converts each sample again
under the gain in force and keeps the codes it drives, and the model runs
on those codes once the stream has been played. Packets are held until
then, so that the design and the model see exactly the same samples.

The model compensates the steps as section 5.1 of the specification
states. It is given the beat on which each step landed, the beat of each
request and each reset, all taken at the ports, and forms the exponent
and the scaled DC estimate from them on its own schedule. The exponent
returns to 0 at the sync slots that its schedule creates in lock, and at
the requests that lie in a search period, which runs from the start or
from a reset to the report of the acquisition that ends it. A report
whose window holds a landing keeps the estimate held. In search that is
the model's own IIR over the converter codes, with ``dc_shift`` 12. The
request decisions themselves are not modelled. They are checked by the
rules below. A return to search after a loss of lock is not modelled, so
the requests raised there do not return the model's exponent to 0.

The checks of ``amr_tb_gain_checks`` work from the ports, the codes driven
and the transmitter's slot positions. The reports of the detector and the
design's power blocks are not visible there, so each check allows for the
latencies given in the next table.

==============================  =========  ===================================================
Quantity                        Value      Use
==============================  =========  ===================================================
Power block                     256 beats  Power figure of the converter codes, in units of
                                           2,048 code^2, saturated at 4,095
Block end to request            0 to 16    A request is explained by any block that ends in
                                cycles     this range before it
Sync end to report              44 cycles  Conditioning (5) and detector (39) latency
Report block                    576        No request may rise from 3 to 576 cycles after the
                                cycles     report of a superframe the design delivered from
DATA slot end to request        12 cycles  A request of a locked superframe lies in a DATA
                                           slot or this far after one
Pair windows                    62 cycles  From this far into the pair slot to its end, the
                                           windows of T1 and T2 with the back-off of 16
                                           samples
Sync lead                       36 cycles  Beats at the start of a sync slot that the DC
                                           window leaves out
==============================  =========  ===================================================

The rules checked in every test of this section are listed in the next
table.

=====================  =====================================================
Check                  Rule
=====================  =====================================================
Direction              A step down follows a power figure above GAIN_HIGH
                       and a step up one below GAIN_LOW
Settle                 A request rises at least GAIN_SETTLE plus one block
                       after the step before it. GAIN_STEP counts every
                       acknowledge.
Allow                  The report block above, and inside a superframe held
                       in lock only DATA slots. A superframe is taken as
                       held from its sync slot when the one before it left
                       whole, and otherwise from its report.
Landing                No step lands in the windows of a midamble pair
                       of a superframe the design delivered from, in the
                       preamble pair of a superframe held in lock, or in
                       the sync-slot DC window of a superframe held in
                       lock. The DC window is the model's placement of
                       the conditioning's window. A step may land in the
                       preamble pair of an acquisition from SEARCH
                       (section 7.3 of the specification, DR-33). It is
                       reported, and the pair's level is checked through
                       the scoreboard against the model, which compensates
                       the step. Such an acquisition is recognized by the
                       marker of its pair in the slot monitor
                       (``amr_tb_timing_log``), issued 101 cycles after
                       the pair's first converter beat, within 32 cycles.
Touched symbols        A data symbol whose window, or the CE symbol it is
                       equalized with, lies after a change of level in the
                       same superframe leaves erased or without an LLR of
                       magnitude above 8 against the bit sent, and its
                       wrong signs stay within 4 times the prediction of
                       its magnitudes plus 20.
Intact superframe      The first superframe after the last change that no
                       change touches from its 37th sync-slot beat on
                       leaves whole.
=====================  =====================================================

The tests are listed in the next table. Each also runs the scoreboard
against the model and the counter checks of section 3.4.

========================  ==================================================  =============
Test                      Stimulus and checks                                 Covers
========================  ==================================================  =============
top_gain_fade             Four 16-QAM superframes of N_data 24 at 35 dB SNR,  Gain steps
                          the level falling by 10 dB at a drawn sample of     in lock
                          data symbol 12 of the second. Steps are enabled
                          during the first and taken from the second on, so
                          every step is taken in lock. Two steps up inside
                          the superframes, LLR calibration of every
                          superframe. Seeds 1, 2 and 3.
top_gain_rise             The same with a rise of 10 dB, which saturates the  Gain steps,
                          converters before the step. One step down inside    saturation
                          the superframes, and a saturated sample between
                          the rise and the step. Seeds 1, 2 and 3.
top_gain_search           Six 16-QAM superframes of N_data 8 after a lead-in  Gain steps
                          of 4 to 6 slots drawn by seed, steps on from        in SEARCH,
                          reset, the level falling by 10 dB at a drawn        DR-33
                          sample from two slots before the first sync to the
                          end of its pair. The noise of the lead-in and the
                          weak sync raise the gain while the receiver
                          searches. Reports each step that lands in the DC
                          window of an acquisition from SEARCH, with the DC
                          estimate against the offset at the converter and
                          the EVM of that superframe. Seeds 2, 11, 19, 34,
                          51 and 96, chosen from a run of seeds 1 to 160
                          against an earlier design to hold a clean case,
                          steps inside the DC window, steps in the pair of
                          an acquisition and a step after the DC window.
top_gain_search_quiet     The scenario of top_gain_search with the DC offset  Gain steps
                          drawn from -2 to +2 codes per rail, so the lead-in  in SEARCH,
                          leaves the detector unarmed and steps are raised    DC kept
                          while the receiver searches. Seeds 1, 2, 12, 29,    from the
                          37 and 39, chosen from a run of seeds 1 to 40 to    IIR
                          hold a clean case, a step in the DC window of a
                          rejected acquisition and steps in the DC window
                          early and late.
top_gain_search_kept      The scenario of top_gain_search_quiet with a        Gain steps
                          lead-in of 11,800 to 11,960 samples and the fall    in SEARCH,
                          of level two slots to one slot before the first     c_report_kept
                          sync. The lead-in raises a step at cycle 272 and
                          the next one 38 to 88 cycles into the first sync
                          slot, before the detector arms, so the step lands
                          in the DC window of a report in SEARCH on every
                          draw. Fails when no step lands there. Impairments
                          come from the stimulus seed, so ``+ENV_SEED``
                          repeats a run in either simulator. Seeds 1, 2 and
                          3.
top_gain_comp_bound       The scenario of top_gain_fade with the impairments  Gain steps
                          drawn in the same way. Exactly two steps up, both   in lock,
                          landing between the sync slots of superframes 1     c_comp_bound
                          and 2, which is held in lock, so the compensation
                          exponent reaches -2 while the DC estimate is
                          frozen. Seeds 1, 2 and 3.
========================  ==================================================  =============

Both tests bind the checker of the input conditioning
(``amr_input_cond_checker``) in addition to the checkers of the other
top-level tests, so its assertions on the step compensation and the kept
estimate are also checked at the top level, and the coverage build counts
its cover points. The checker's assertions start at the first clock edge
that finds the unit in reset. At the top level the unit's reset arrives
through a register, and the edges before it see the random start state.

The results with the design and model that compensate the steps are given
in the next table. Every listed seed passes, with no scoreboard error.

========================  =====  ========================================================
Test                      Seeds  Result
========================  =====  ========================================================
top_gain_fade             1-3    4 steps up, 2 in DATA slots of superframe 1 in lock and
                                 2 after the last superframe. The 12 data symbols after
                                 the fade leave erased on both sides. Superframe 2
                                 whole.
top_gain_rise             1-3    1 step down in a DATA slot of superframe 1 in lock and
                                 2 up after the last superframe. The 12 data symbols
                                 after the rise leave erased on both sides.
                                 Superframe 2 whole.
top_gain_search           all 6  3 or 4 steps up, two in DATA slots of superframe 0 and
                                 the rest after the last superframe. Every data symbol
                                 after a step leaves with no sign against the bits
                                 sent, as the model predicts. No request rises while
                                 the receiver searches before superframe 0, so no step
                                 lands in a sync slot or in the pair of an acquisition
                                 from SEARCH on these seeds.
top_reset_gain            1      20 steps, superframes 0, 2, 4 and 5 whole
top_gain_comp_bound       1-3    4 steps up, 2 landing in DATA slots 12 to 18 of
                                 superframe 1 in lock and 2 after the last superframe.
                                 11 or 12 of the 12 data symbols after the fade leave
                                 erased. Superframe 2 whole. Design and model agree
                                 within 0.01 dB on the EVM over all superframes.
========================  =====  ========================================================

The results of ``top_gain_search_kept`` are given in the next table. On
every seed a step lands in the DC window of superframe 0, which is acquired
from SEARCH and leaves whole, and the report keeps the IIR's estimate.

====  ===========  ===========  ================  ==============================
Seed  Offset       Landing in   Error of the      EVM of superframe 0 within 8
                   the window   kept estimate     tones of DC, design / model
====  ===========  ===========  ================  ==============================
1     -0.002       48 of 224    5.48 codes        -27.04 / -27.05 dB
2     3.436        25 of 224    5.73 codes        -17.98 / -17.95 dB
3     -3.813       59 of 224    7.74 codes        -18.87 / -18.90 dB
====  ===========  ===========  ================  ==============================

Seed 1 fails and is listed in dv/tests/known_fail.list. Superframe 4, in
lock and far from every step, takes a rejected estimate in the design
(offset and spread checks, fine offset -0.4924) where the model's estimate
passes (-0.0042) at a true offset of -0.002. The LLR magnitudes of the
design in that superframe are about 0.6 of the model's (19 against 31).

The six seeds of ``top_gain_search`` no longer reach the case they were
chosen for, because an offset of 20 to 40 codes per rail correlates over
the detector's lag and arms it on the lead-in, which holds every request
there. ``top_gain_search_quiet`` keeps the offset within 2 codes, and its
lead-in raises a step at cycle 272 on every seed. Its results on seeds 1
to 40 are given in the next table. All 40 pass with no scoreboard error.

=============  ================================================================
Seeds          Result
=============  ================================================================
1, 29, 30,     A step lands 34 to 73 beats into the DC window of the
37, 39         acquisition's sync slot. The report keeps the IIR's estimate,
               which lies 0.1 to 7.0 codes from the offset at the converter.
               The acquisition's superframe leaves whole, and design and
               model agree within 0.07 dB on the EVM of the tones within 8
               of DC, which reaches -15.2 dB on seed 29 against -25.1 dB
               over the band.
12             A step lands 45 beats into the DC window, and design and model
               both reject the acquisition's estimate
Others         No step lands in a sync slot or a pair of an acquisition
=============  ================================================================

No seed lands a step in the pair of an acquisition from SEARCH, which needs
the detector to arm less than 30 cycles before the pair (section 7.3 of the
specification). That case has not been run against the compensating model.

5.8 Known failures
------------------

Runs that fail for a known issue are listed in dv/tests/known_fail.list.
A line holds the test name, the seeds that fail, the failure that the run
is listed for as a quoted regular expression, and the reason after ``#``.
Seeds are single numbers or ranges such as ``3-5``, and a line without
seeds covers every seed of the test. A test may stand on several lines
whose seeds do not overlap, one for each failure. An example is given
below.

::

   top_echo_behind  8 57  "LLR magnitudes outside tolerance"  # first symbols after the echo

A failure line of a log is a line of the simulator that reports an error
or a fatal error, or a time-out of the run, without the closing count of
the testbench (``TEST FAILED with N errors``). A listed run that fails is
a known failure only when its log holds at least one failure line and
every failure line matches the listed expression. Any other failure of the
run, a failure without a failure line and a time-out sort it as FAIL, and
the first failure line that the expression does not explain is printed
beside it. Every later check of a listed run therefore still counts.

``make test`` (and ``make test-long``) sorts every run into one of the
four classes of the next table. The summary line reads ``N passed, M
failed``, where M counts the last two classes, and the target exits with 0
only when M is 0. Each failed run is named again just above it with the
first failure line of its log. A line without a reason, a test listed
twice, a listed seed that neither the seeds file nor dv/tests/long.list
gives, a test whose seeds file is empty, and, in a run of all tests, a
listed test that does not exist also fail the target. A run that reaches
its time-out is stopped together with the simulator under it.

==============  ==============  ===============================================
Class           Run             Listed
==============  ==============  ===============================================
PASS            passes          no
KNOWN-FAIL      fails           yes, counted and printed as known
FAIL            fails           no
LISTED-PASS     passes          yes, so the line must be taken off the list
==============  ==============  ===============================================

The coverage build (Coverage, section 1) draws its own stimulus, because
the random streams of the two simulators differ, and runs each test on the
first seed of its seeds file. Its runs are listed in
dv/tests/known_fail_coverage.list in the same format, where a seed names
the coverage build's run on that seed, and a line ``cover:NAME`` names a
cover point that no passing run reaches. Of dv/tests/known_fail.list the
coverage build takes only the lines without seeds. A listed run of the
coverage build is a known failure under the same rule of failure lines,
and a build that fails never is. ``make coverage`` fails on a listed run
that passes, on a listed seed other than the one it runs, and on a listed
cover point that is reached or that no checker holds.

5.9 Recovery and detection cases
--------------------------------

The tests in the next table run recovery and detection cases at the
block's ports. Each fails loudly when its stimulus does not reach its case,
from the model's schedule or from the design's own slot and equalizer
logs.

==============================  ==========================================================
Test                            Stimulus and checks
==============================  ==========================================================
top_header_fail_late            HDR_FAIL_MAX (3, 2 or 1) headers with a wrong CRC after a
                                locked superframe, N_data 2 to 5 at 38 dB. The last
                                verdict comes after the next sync's report, so that
                                superframe is acquired on its own slots and delivered
                                whole, with one LOCK_LOST and no ``lock_first``
                                (section 8 of the specification)
top_slip_report_in_sync_slot    A slip of +1 in superframe 1 whose first report arrives
                                during superframe 2's sync slot, from a data symbol
                                (N_data 8 to 30) or after a midamble pair with the slip
                                in T2 (N_data 70). The report is not taken, superframe 2
                                leaves whole and unerased, and the slot starts follow the
                                model's schedule (section 5.8)
top_sync_once_two_paths         40 preambles at 10 to 16 dB over two paths of 0.97 to
                                1.0 relative level, 69 to 71 samples apart. Exactly one
                                report per preamble (section 5.2)
top_sync_equal_paths            Superframes of N_data 6 back to back at 35 dB after 400
                                cycles of noise, over two paths 96 to 160 samples apart
                                within 2 % in amplitude, with HOLDOVER_MAX 1. Seed 1 sends
                                four over 0.3148 - 0.9365j and 1.0 at 131 samples with an
                                offset of -0.8186, later seeds eight over a drawn channel.
                                One report per preamble, each found in TRACK after the
                                first, LOCK_LOST 0, every superframe delivered whole and
                                each coarse offset within 0.25 subcarrier (section 5.2)
top_sync_equal_paths_states     Eight such superframes with one superframe of noise after
                                the third and two superframes and four slots of noise
                                after the fifth. STATUS.STATE where each sync ends shows
                                syncs found in TRACK, HOLDOVER and SEARCH, and one report
                                per preamble, one LOCK_LOST and every superframe delivered
                                whole (section 7.1)
top_sync_tone_nulls             16 preambles at an offset of 1.3 over two equal paths 40
                                samples apart, with two sync tones in nulls, at 13.6 to
                                30 dB. At least 15 reported, none twice
top_sync_after_lone_sync        A lone sync slot between superframes of N_data 2 to 11.
                                It is not reported, and the next superframe is reported
                                and delivered whole
top_sync_after_soft_reset       A soft reset of 978 cycles that ends 1,277 cycles before
                                a sync, at 40 dB with -7.4 codes of offset on I. Every
                                sync reported and the next superframe delivered whole
top_return_after_long_search    A far end that returns 40,000 to 56,000 cycles after the
                                lock was lost through holdover or by CTRL.ENABLE. Every
                                superframe after the gap acquired and delivered whole
                                (section 7.1)
top_slip_then_reacquire         64-QAM superframes of N_data 48 at +20 or -20 ppm. A slip
                                of +1 or -1 moves the window at slot 49 of the first lock,
                                and the next header, sent with a wrong CRC under
                                HDR_FAIL_MAX 1, gives up the lock 14 slots later. After a
                                pause of up to 4,000 cycles the next superframe is
                                acquired from SEARCH, with ``slot_num`` 0 and
                                ``lock_first`` on its pair. Every header and data window
                                of the new lock lies within 1.25 samples of where its CE
                                window and the drift put it, and superframes 2 and 3
                                leave whole (section 5.10)
==============================  ==========================================================

Before the record of the latest slip move was cleared at an acquisition,
``top_slip_then_reacquire`` failed on seeds 1 to 8. The windows of
superframe 2 did not move until its data symbol 45, where the model moves
them at data symbols 14 and 34, and they drifted to 2.12 samples from
where the CE window put them and up to 2.67 samples from the true arrival.
The back-off kept every window inside the prefix, so superframes 2 and 3
still left whole and matched the model.

Under the former peak rule, where a beat was a peak only when none of the
20 beats after it exceeded it, ``top_sync_equal_paths`` and
``top_sync_equal_paths_states`` failed on every seed run. Seed 1 of the
first reported only the sync of superframe 0 (SYNC_FOUND 1 of 4), entered
HOLDOVER after superframe 1 and lost the lock, so superframes 2 and 3 were
not delivered. Seeds 2 to 16 reported 1 to 7 of their 8 syncs, and
``top_sync_equal_paths_states`` reported 4 to 7 of 8 on seeds 1 to 4 and
15. With the rule of section 5.2 every sync of both tests is reported once,
on seeds 1 to 40 and 1 to 30. The model's chain follows the same rule. Over
two paths of equal level its coarse offset equals the detector's on 443 of
472 reports of seeds 7 to 40 and 5 to 30 and differs by up to 3/256
subcarrier on the others, so these tests hold the detector's value to the
budget of 0.25 subcarrier and show the model's beside it.

6. Measured EVM
===============

The figures in the next table were measured by ``make test`` (``top_evm``)
against the model with its residual-offset loop. Each figure is the
design's EVM, then the model's, over the part's compared symbols.

====  ===================  ===================  ===================  ===================
Seed  Drawn offset         Same, \|k\| <= 8     DC worst offsets     Same, \|k\| <= 8
====  ===================  ===================  ===================  ===================
1     -27.56 / -27.56 dB   -29.37 / -29.41 dB   -31.52 / -31.52 dB   -31.25 / -31.32 dB
2     -31.26 / -31.26 dB   -29.65 / -29.50 dB   -32.39 / -32.40 dB   -29.44 / -29.53 dB
3     -29.32 / -29.31 dB   -30.45 / -30.43 dB   -30.38 / -30.38 dB   -30.46 / -30.37 dB
====  ===================  ===================  ===================  ===================

The drawn offsets were 4.31, -3.18 and -3.06 subcarriers. The design and
the model agree within 0.01 dB over the band and within 0.34 dB on the
tones near DC of any single worst offset. The tones with \|k\| <= 8 hold
the DC guard's tones, which keep the DC residual and an unsmoothed channel
estimate, and on seed 2 they lie 2.7 to 3.3 dB below the band at every
worst offset.

With ``+EVM_SYMBOLS`` the figures of every compared symbol are printed,
with its coefficient set and the phase between the design's and the
model's tones on each half of the band. The end of every run also prints the design's last estimate
(EST_EPS, EST_BETA_RE, EST_BETA_IM, EST_REJECT) beside the model's.

6.1 DC residual across the offset range
---------------------------------------

The figures below were measured by ``make test TESTS="top_dc_sweep
top_dc_sweep_bpsk"`` on seeds 1 to 10, with the DC estimate of section 5.1,
the coarse offset of section 5.2, and the guard of section 5.9 of the
specification at its reset width of 4, whose smoothing band reaches 2 tones
from k_0. Both sweeps pass on every seed. The residual is the model's power
of the DC left after removal on the data symbols, over sigma_n^2, formed
from the channel's own DC. The tones are grouped by their distance from the
guard's centre k_0. The next table gives the worst of each group over the
thirty offsets.

==========================  ======================  ======================
Tones                       40 dB, 1024-QAM         10 dB, BPSK
==========================  ======================  ======================
Inside the guard            12.7 (eps 0.330)        13.9 (eps -0.300)
Beside it, \|k - k_0\| = 5  0.26 (eps 0.330)        0.31 (eps -0.300)
Further out                 0.18 (eps 0.330)        0.21 (eps -0.300)
==========================  ======================  ======================

The residual inside the guard is largest just past the coarse offset of
0.3125 where the estimate changes to the fit. At 40 dB the design's
equalized error on each tone outside the guard exceeds the tone's own noise
variance by at most 0.66 of it, and the model's by 0.67, both at eps =
-1.000 on k = -5. At 10 dB both reach 0.62, at eps = 1.714 on k = -9.

The next table gives, for each offset, the EVM of the data tones within 8
of k_0 outside the guard less the EVM over the band. The test requires at
most 1 dB at 40 dB SNR and does not judge it at 10 dB.

=======  ====  ====  ============  ===========  ============  ===========
Offset   Seed  k_0   Design 40 dB  Model 40 dB  Design 10 dB  Model 10 dB
=======  ====  ====  ============  ===========  ============  ===========
-4.490   1     4     0.81 dB       0.77 dB      1.55 dB       1.54 dB
-4.000   1     4     0.21 dB       0.19 dB      -0.08 dB      -0.08 dB
-3.429   1     3     0.44 dB       0.42 dB      0.39 dB       0.39 dB
-3.000   2     3     -0.60 dB      -0.58 dB     -0.64 dB      -0.64 dB
-2.857   2     3     -0.02 dB      -0.02 dB     -0.01 dB      -0.01 dB
-2.286   2     2     -0.23 dB      -0.20 dB     -0.21 dB      -0.21 dB
-2.000   3     2     -0.48 dB      -0.53 dB     -0.81 dB      -0.81 dB
-1.714   3     2     -0.44 dB      -0.44 dB     -0.49 dB      -0.49 dB
-1.143   3     1     -0.18 dB      -0.16 dB     -0.24 dB      -0.25 dB
-1.000   4     1     0.00 dB       0.02 dB      -0.28 dB      -0.28 dB
-0.750   4     1     -0.15 dB      -0.14 dB     -0.12 dB      -0.12 dB
-0.571   4     1     0.56 dB       0.58 dB      0.51 dB       0.51 dB
-0.500   5     1     0.48 dB       0.50 dB      0.14 dB       0.14 dB
-0.330   5     0     0.34 dB       0.33 dB      0.31 dB       0.31 dB
-0.300   5     0     0.66 dB       0.64 dB      0.88 dB       0.88 dB
0.000    6     0     -0.27 dB      -0.27 dB     -0.31 dB      -0.31 dB
0.300    6     0     0.29 dB       0.27 dB      0.26 dB       0.25 dB
0.330    6     0     0.82 dB       0.83 dB      0.76 dB       0.76 dB
0.500    7     0     -0.24 dB      -0.27 dB     -0.32 dB      -0.32 dB
0.571    7     -1    -0.06 dB      -0.05 dB     0.07 dB       0.07 dB
0.750    7     -1    -0.27 dB      -0.26 dB     0.00 dB       0.00 dB
1.000    8     -1    0.74 dB       0.73 dB      0.08 dB       0.08 dB
1.143    8     -1    -0.54 dB      -0.54 dB     -0.44 dB      -0.44 dB
1.714    8     -2    0.71 dB       0.70 dB      0.41 dB       0.41 dB
2.000    9     -2    0.16 dB       0.14 dB      0.21 dB       0.21 dB
2.286    9     -2    0.28 dB       0.25 dB      0.11 dB       0.12 dB
2.857    9     -3    -0.02 dB      -0.04 dB     0.11 dB       0.11 dB
3.000    10    -3    0.31 dB       0.27 dB      0.06 dB       0.07 dB
3.429    10    -3    0.45 dB       0.44 dB      0.12 dB       0.12 dB
4.000    10    -4    0.17 dB       0.20 dB      0.24 dB       0.24 dB
=======  ====  ====  ============  ===========  ============  ===========

The largest difference at 40 dB is 0.82 dB in the design and 0.83 dB in the
model, at eps = 0.330, and design and model agree within 0.05 dB at every
offset. No soft bit of either sweep carries a wrong sign at any magnitude.

The coarse offset that each preamble estimate started with equals the
model's on 239 of the 240 preambles of the two sweeps. The other
(``top_dc_sweep`` seed 2, superframe 10) was -584/256 in the design and
-585/256 in the model, whose e_L lay within 1/64 of a rounding step, where
section 5.2 of the specification allows either value. The model marked 8
preambles so.

The design's noise ratio q less the model's is given in the next table,
over the 120 preamble estimates of each sweep. The check allows 2^-7 of
the model's q (0.78 %).

=============  ==============  ================  =====================
Sweep          Mean            Std. deviation    Range
=============  ==============  ================  =====================
40 dB          8.8 x 10^-8     1.35 x 10^-7      -0.37 % to +0.65 %
10 dB          7.0 x 10^-6     1.5 x 10^-5       -0.05 % to +0.06 %
=============  ==============  ================  =====================

At 40 dB the mean is the rounding floor of the estimator's transform
(section 6.3 of the specification), about 0.16 % of q. No estimate lies
outside 2^-7.

At 10 dB the model's coarse pilot slope has an rms of 86 units over the 200
unslipped symbols of seed 5, with the predicted timing within 0.05 sample of
the true one. On data symbol 11 of superframe 0 it reaches -323.5 from
noise, beyond the slip bound of 320. The pilots turned by the sample sum to
0.615 of the plain sum, far outside the band of the slip test of section
5.8 of the specification. Design and model both erase that symbol alone,
report no slip and move no window.

7. Gate-level runs
==================

The netlist that ``make synth`` writes for the whole design is simulated
with the cell models of the PDK and the macro models of
``rtl/common/macros``, without timing. Every register and memory word
starts unknown, with no random start state. Both targets below read the
netlist of the last ``make synth`` and stay outside CI. A plain ``make
pnr`` runs both after its own ``make synth``.

The next table lists the two targets and their pass conditions.

=====================  =====================================================
Target                 Run and pass condition
=====================  =====================================================
``make gate-sim``      One top-level test (``GATE_TEST``, top_smoke by
                       default) with the testbench, model and port checker
                       of the RTL runs. It passes as the RTL run does.
``make gate-xstart``   Idle inputs with TREADY high, ``rst_n`` low for 5
                       cycles and high for 4,000. TVALID and PREADY must be
                       low in every reset cycle. TVALID, TLAST, PREADY,
                       PSLVERR, ``irq``, ``rx_radio_gain_req`` and
                       ``rx_radio_gain_down`` must be known in every cycle
                       after reset.
=====================  =====================================================

A gate-level run uses the top-level testbench (``dv/tb/tb.sv``) with
``AMR_TB_NETLIST`` defined, which leaves out the monitors that bind to
internal signals of the RTL, because the netlist is flat. The framed-slot count
that the end of a test checks is taken from the output of the register
``sched_sym_framed`` of the frame controller, which keeps its RTL name in
the netlist. The equalizer monitor is left out, so a gate-level run prints
no EVM figure.

The results of the runs are given in the next table. The netlists of
7fdafab, c443509, 9945e56, 4625bdc, a07c872, bbb9086, 591f0af, 58bb4f4 and
da708e1 have 1,051,656, 1,050,443, 1,073,919, 1,078,064, 1,260,444,
1,265,457, 1,284,254, 1,286,752 and 1,288,695 cells. The runs on 7c3db01 use the netlist of 4625bdc with the
testbench of that later commit. The runs on bbb9086 use the netlist of that
commit, with the release register of every block. The runs on 591f0af and
58bb4f4 use the netlist of each commit, and the runs on da708e1, made by
its ``make pnr``, that of its present reset release. A build takes about
40 s and 2.6 GB, and the netlist then runs at about 50 cycles a second, so
a test of 100,000 cycles would take about half an hour. Wall time includes
the build and varied with the load of the machine.

==============================  ========  ======  ======  =========
Target                          Commit    Result  Cycles  Wall time
==============================  ========  ======  ======  =========
gate-sim, top_smoke, seed 1     4f788aa   pass    11,492  228 s
gate-xstart                     4f788aa   fail    4,005   126 s
gate-sim, top_smoke, seed 1     7fdafab   pass    11,492  279 s
gate-sim, top_smoke, seed 2     7fdafab   pass    11,492  226 s
gate-xstart                     7fdafab   pass    4,005   194 s
gate-sim, top_smoke, seed 1     c443509   pass    11,492  144 s
gate-sim, top_smoke, seed 2     c443509   pass    11,492  129 s
gate-xstart                     c443509   pass    4,005   79 s
gate-sim, top_smoke, seed 1     9945e56   pass    11,492  112 s
gate-sim, top_smoke, seed 2     9945e56   pass    11,492  112 s
gate-xstart                     9945e56   pass    4,005   45 s
gate-sim, top_smoke, seed 1     9945e56   pass    11,495  113 s
gate-sim, top_smoke, seed 1     4625bdc   pass    11,495  124 s
gate-sim, top_smoke, seed 2     4625bdc   pass    11,495  118 s
gate-xstart                     4625bdc   pass    4,005   50 s
gate-sim, top_smoke, seed 1     7c3db01   pass    11,495  307 s
gate-sim, top_smoke, seed 2     7c3db01   pass    11,495  107 s
gate-xstart                     7c3db01   pass    4,005   51 s
gate-sim, top_smoke, seed 1     01c7128   pass    11,495  228 s
gate-sim, top_smoke, seed 2     01c7128   pass    11,495  216 s
gate-xstart                     01c7128   pass    4,005   152 s
gate-sim, top_smoke, seed 1     a07c872   pass    11,497  84 s
gate-sim, top_smoke, seed 2     a07c872   pass    11,497  93 s
gate-xstart                     a07c872   pass    4,005   55 s
gate-sim, top_smoke, seed 1     bbb9086   pass    11,497  57 s
gate-sim, top_smoke, seed 2     bbb9086   pass    11,497  70 s
gate-xstart                     bbb9086   pass    4,005   30 s
gate-sim, top_smoke, seed 1     591f0af   pass    11,497  81 s
gate-sim, top_smoke, seed 2     591f0af   pass    11,497  86 s
gate-xstart                     591f0af   pass    4,005   37 s
gate-sim, top_smoke, seed 1     58bb4f4   pass    11,497  140 s
gate-sim, top_smoke, seed 2     58bb4f4   pass    11,497  95 s
gate-xstart                     58bb4f4   pass    4,005   56 s
gate-sim, top_smoke, seed 1     da708e1   pass    11,497  105 s
gate-xstart                     da708e1   pass    4,005   61 s
==============================  ========  ======  ======  =========

The rows from 7c3db01 on were run with the top-level testbench of the RTL
runs, which the gate-level runs now share. It ends in the same cycle as the RTL run of
the test. The earlier rows used a copy of that testbench without the
monitors, which ended three cycles earlier.

The failed run found TLAST unknown in every cycle after reset. TLAST was
driven through one inverter by the last-beat bit of the output buffer's
beat register (``out_beat_q``), which has no reset. TLAST is now held low
while TVALID is low, and the run of 7fdafab passes.

8. Open points
==============

The points in the next list are not settled by the specification and are
assumed as stated by the testbench.

* The formats of the estimator thresholds are not given. The model reads
  them as stated in 2.3.
* Data slots that the schedule never creates, because lock is lost first
  (a far-end restart, or the pilot EVM loss rule in a superframe carried
  forward in holdover), are neither framed nor counted. Every test
  therefore disables the receiver at its end, and top_recovery and
  top_reset do not relate the framed count to the headers.
* The truncated bit cannot be the same on every beat of a packet, because
  earlier beats have left before the soft reset. It is excluded from the
  symbol fields that must hold over a packet.
* A rejected midamble estimate is taken to set est_rejected on the data
  symbols that follow it in the superframe.
* The pair of a superframe carried forward in holdover is taken to be
  captured with the last accepted total offset, as a midamble is, because
  no sync report gives it a coarse offset. On noise alone its estimate is
  rejected whichever offset is used.
* A CE symbol whose slot marker was issued before a disable is taken to
  be stored, and it sets the smoothing choice of the next CE symbol.
* The smoother is taken to run on each half of the band separately, with
  k = ±1 and ±560 as the edge tones and k = ±2 and ±559 next to them. This
  is the only reading that leaves 1,112 tones for the 5-tap residual.
* A data symbol without valid pilots (erased on input or by the slip rule)
  is taken to leave the EVM-loss count as it is, because it has no pilot
  EVM.
* A noise ratio of 0 gives a noise variance of 0, and the LLR variance of
  section 4.4 of the specification is then 0. The model floors it, so the
  LLRs saturate.
* The lock loss of the EVM-loss rule is taken to abandon the rest of its
  superframe's slots. The scenario then expects any of that superframe's
  symbols, and the counter checks that rest on whole superframes are not
  made.
* The noise variance after equalization is taken as the variance of the
  noise term of the MMSE output, sigma^2 \|H\|^2 / (\|H\|^2 + sigma^2)^2.
* The smoothing choice of a CE symbol is decided by the model in double
  precision. Section 5.7 of the specification gives a band around the
  bound within which the design may decide either way, b_low below and
  b_high above, in terms of sigma_n in LSB of the CE symbol's tones,
  and 2^-7 to both against a model that keeps q exact, because the
  testbench holds the design's q within 2^-7 of the model's. The model
  does not form the design's tone format, so it applies no band by
  default. On the coverage build's draw of ``top_sync_step_m3``
  (``top_sync_step_m3_draw``) the model's r / 2 sigma_n^2 of superframe
  5 is 1 + 1.9e-4 and the design's sigma_n^2 lies 0.33 % above the
  model's, so the design smooths the CE symbol of superframe 6 and the
  model does not. Data symbol 2 of that superframe has a noise factor of
  2.69 in the design and 4.02 in the model, which leaves 138 LLR
  magnitudes below the model's. The smoothed run of the model gives
  2.68. No band is set in the test, which is listed as a known failure.
* A packet whose soft bits lie as near to both runs of a tied smoothing
  choice decides nothing, because the saturated soft bits of a dense
  constellation can hide the choice for several symbols. The first packet
  that lies nearer one run decides the superframe.
* The cycle in which the data path leaves a soft reset, against the APB
  write that clears SOFT_RST, is not given. top_reset_sync_straddle takes
  it as the rising edge that completes the write and keeps its releases
  9 to 15 beats inside the bound of 290 cycles.
* Section 5.8 of the specification gives no rule for a window that holds
  a slip and shows a coarse slope beyond the bound against the slip's
  sign. The model takes the slope's sign there, as for any symbol.
* A read in the first cycle after rst_n is taken to be held off with
  PREADY low until the register block leaves reset, and then to return the
  register value.
