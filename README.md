# amr_ofdm_rx

OFDM receiver baseband for one direct-conversion E-band radio channel. It
takes eight complex 12-bit converter samples per cycle at 450 MHz
(3.6 GS/s), measures IQ imbalance and carrier offset from a training pair in
every superframe, corrects both in the time domain, and delivers 6-bit soft
bits on a 288-bit AXI4-Stream. A chip carries four independent instances.

```
 ADC 8 x (I, Q, ovr)
        |
  amr_input_cond ---+--> amr_frame_detect --------> amr_frame_ctrl <--> amr_regs <-- APB4
        |           +--> amr_iq_estimator (own FFT core) --> coefficients, NCO step
        |
  amr_delay_line (4 slots, SECDED)
        |
  amr_corrector (widely linear, NCO) -> amr_symbol_align -> amr_fft (2,048 points)
        |
  amr_channel_est -> amr_equalizer -> amr_demapper -> amr_out_buffer --> AXI4-Stream
```

## Features

- Superframe sync from a lag-256 plateau and a cross-correlation chain whose
  peak search gives one peak a period over two paths of similar level while
  the period sum still rises, with timing on the first path of the channel, taken from the pair-prefix
  correlation only well above its own measured floor and told from an echo
  behind by its rise over the previous period (misses near the strongest
  path are listed in the known issues), one report per preamble, and a
  coarse offset over ±4.5 subcarriers.
- DC offset removed with an estimate loaded at each sync report from a
  least-squares fit of the seven sync periods at the coarse offset, which
  takes out the turning sync and its image, so that its error is set by
  noise at every offset of the acquisition range.
- Gain steps of the radio compensated on the sample stream, with the DC
  estimate scaled at each step, so that no symbol sees two gains, and
  requests held while the detector is armed.
- IQ-imbalance and fractional-offset estimate from the training pair with an
  optional Hamming window, four fixed-point passes and sanity checks, on the
  estimator's own transform with 18-bit multiplier operands. A check of the
  pair's band edge rejects an estimate whose coarse offset lies a whole
  branch off.
- Eight-lane widely linear correction and a phase-continuous 32-bit NCO.
- Streaming 2,048-point FFT with block floating point and an active-tone
  output buffer (pilots first for header and data symbols).
- Least-squares channel estimate with back-off ramp removal, smoothing
  with one-sided filters at the band edges and kept out of the middle of
  the DC guard, chosen
  per superframe from the smoother's residual against the noise variance,
  midamble refresh with timing ramp removal and phase alignment, and a
  SECDED store.
- Noise variance from the training pair's difference, independent of the
  channel's shape, and an LLR variance per tone and per symbol that adds
  the channel estimate's own error at the equalized point's power and a
  noise factor from each symbol's pilot error, so that an error fixed per
  tone (a CE symbol taken across a slip, or under phase noise) leaves no
  confident wrong soft bit.
- One-tap MMSE equalizer, pilot common-phase removal, second-order offset
  loop, pilot EVM with erasure.
- Sample-clock offset tracking up to ±20 ppm: a second-order timing loop
  on the pilots with a per-tone phase ramp, whole-sample window moves from
  one input-side timing accumulator, corrected from confirmed syncs, and
  the rate term in the estimator's offset.
- Slip detection from the pilots and from a midamble pair against the
  stored half, with erasure of every symbol taken with the old timing, of
  every symbol whose fine timing residual exceeds a quarter sample, and of
  the rest of a superframe whose refreshed half holds a slip. A header that
  shows a slip in its own pilots is kept only when its EVM under the moved
  timing passes, and it gives up the channel taken across the slip, so the
  superframe's data leave erased until the next CE symbol.
- An EVM-loss or header-failure verdict that arrives after the next
  superframe's sync was confirmed enters acquisition on that superframe
  instead of search, so the next intact superframe is kept.
- Exact symbol accounting: every framed data symbol is delivered or
  counted as dropped, abandoned slots and FFT drops included. Every window
  that the FFT output buffer drops is counted and logged, and a dropped CE
  or header window fails its superframe's header.
- Max-log LLRs for BPSK to 1024-QAM, measured against the points scaled
  by the MMSE gain so that a faded tone leaves with little weight, 48 per
  beat, erasure bit per LLR in TUSER, erasure of the data tones within a
  programmable distance of the tone where the DC residual lands, which
  follows the carrier offset (at most 9 of the 1,064 data tones after
  reset), four-symbol output buffer that drops whole symbols.
- APB4 registers with configuration shadowed to superframe boundaries and
  carried with each superframe to the units behind the delay line,
  counters, an error log and interrupts, and a C register header
  (`sw/amr_ofdm_rx_regs.h`).
- Each block takes its reset from a release register of its own, so that
  recovery and removal are timed on every block's layout.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, one file list per unit and `rtl/amr_ofdm_rx.f` for the whole block |
| `dv/` | Reference model, testbenches, checkers, tests and the mutant table |
| `doc/` | Specification, interface, unit notes, review record, known issues |
| `syn/`, `pnr/` | Constraints and layout settings |
| `formal/` | Proofs |
| `sw/` | C register header |
| `tools/` | Everything specific to the simulator, synthesis, layout and equivalence tools |

## Test command

    make ci

`make ci` runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal`
and `make coverage` (line and branch coverage, see `doc/coverage.rst`).
`make test-long` runs the full-length drift runs and the whole CE-window
slip sweep listed in `dv/tests/long.list`, which CI leaves out. A name in
that file followed by seed ranges runs those seeds there and its own seeds
file in `make test`. The tool-specific commands are
in `tools/`.

## Release layout

    make synth
    make pnr

`make synth` synthesizes and times the whole design at full size and
fails if its estimate misses 450 MHz. `make pnr` lays out the design on
ASAP7 unit by unit: blocks of up to 40,000 cells whole, larger blocks as
their parts, in the 64 runs listed as `PNR_UNITS` in `syn/flow.mk` and in
section 4 of `doc/implementation.rst`, three at a time (`PNR_PARALLEL`).
Each run is routed, timed at the slow and fast corners with reset recovery
and removal, checked against its constraints and the design rules, and
its routed netlist is proved equal to its RTL. `make pnr` then
synthesizes the whole design, runs that netlist in a top-level test and
from unknown values, and prints one table of the runs, also written to
`build/pnr/summary.txt`. It fails if any step fails or a run misses. The
logic that joins the parts of a block is in none of the runs (see the
known issues). `make pnr UNIT=<run>` lays out one run alone. On da708e1
the 64 runs took 64 minutes on 8 cores, four at a time (`PNR_PARALLEL=4`),
and every step passed.

## Status

This commit is release 1.0. Every feature of the requirements' first
release is built, and no known finding passes corrupted data unflagged or
stops the block. The soft bits' variance carries the leakage of the
sample-clock offset, which left confidently wrong soft bits at ±20 ppm.
Tests that still fail, the limits of operation and the known weaknesses
are listed in `doc/known_issues.rst`. A plain `make pnr` on the final RTL
laid out every block or its parts with its reset release timed, and
synthesized the whole design and ran it at gate level. The logic that
joins the parts of a block has no signed-off layout (see the known
issues). The requirements' later work is not built. The review
of its first step, frequency-dependent IQ correction, is section 9 of
`doc/design_review.rst`, and the reference model's channel can apply the
rail filters that it corrects (`model_rail_image`).

## Measured results

Each figure names the make target that measured it, the test inside it and
the commit it ran on. The RTL of this commit is that of da708e1. Since
58bb4f4 only the reset release of the top level and one output of the
register block have changed, and `make test` passes on da708e1. A figure
from an earlier commit belongs to a unit whose RTL has not changed since,
or is marked with the change that followed it.

| Figure | Target | Result |
|---|---|---|
| Estimate ready after the last T2 sample (limit 1,000 cycles) | `make test` (`est_basic`) on cc8a162 | 570 cycles, plus the fixed 15-cycle delay of the estimator's stream at the top level |
| Offset estimate at an acquisition after a lock at the opposite ±20 ppm offset | `make test` (`est_acquire`, seeds 1 to 3) on cc8a162 | within 0.0068 subcarrier, residual image 48.1 dB worst |
| Residual image, 6 to 24.4 dB input image rejection, 40 dB SNR (target 35 dB) | `make test` (`est_targets`, seeds 1 to 5) on cc8a162 | 58.6 dB worst with the window, 38.4 dB without |
| Residual image at +20 and -20 ppm sample-clock offset (target 35 dB) | `make test` (`est_targets`, seeds 1 to 5) on cc8a162 | 41.1 dB worst |
| MSE of beta-hat against the model's (limit 1 dB) | `make test` (`est_targets`, seeds 1 to 5) on cc8a162 | within -0.14 to +0.36 dB |
| Noise ratio q of the pair against the model's exact q at 40 dB (check 2^-7) | `make test` (`top_dc_sweep`, seeds 1 to 10, 120 pairs) on 30bb84b, checks passing again on a07c872 after the soft-bit and detector changes | -0.37 % to +0.65 %; rounding floor of the estimator's transform 1.7e-8 to 1.5e-7 (`est_q_floor`) |
| Preambles found at 10 dB SNR (target 198 of 200), false reports in 200 noise slots | `make test` (`det_stats`, seeds 1 to 20) on 58bb4f4 | 200 of 200 on every seed, all exact, none |
| The same with one echo anywhere within the prefix | `make test` (`det_stats_echo`, seeds 1 to 10) on 58bb4f4 | 200 of 200 on every seed, none in the noise slots, coarse offsets within 0.25 subcarrier; seed 2 reports one end a sample late (see the known issues) |
| The same over two paths 8 to 255 samples apart, half of them within 2 % in amplitude and 96 to 160 apart, data before each preamble (target every preamble at 35 dB, 198 of 200 at 10 dB) | `make test` (`det_stats_two_path`, seeds 1 to 5) on 58bb4f4 | 1,000 of 1,000 at 35 dB, each on the path that the first-path rule names; 198 to 200 of 200 at 10 dB; none in the noise slots; coarse offsets within 0.25 subcarrier |
| Two paths 40 to 200 samples apart at amplitude ratios 0.8 to 1.02, 35 dB, and 200 near-equal draws 96 to 160 apart at 10 dB | `make test-long` (`det_stats_two_path_sweep`) on c35451a, whose peak search is that of 58bb4f4 written otherwise | 288 of 288 at 35 dB; 198 of 200 at 10 dB, coarse offsets within 0.25 subcarrier |
| Superframes back to back over two paths of equal level 96 to 160 samples apart, 35 dB, syncs found in SEARCH, TRACK and HOLDOVER | `make test` (`top_sync_equal_paths`, seeds 1 to 6; `top_sync_equal_paths_states`, seeds 1 to 4 and 15) on c35451a | every sync reported once and in the state expected, every superframe delivered; seed 6 fails a soft-bit comparison outside the detector (see the known issues) |
| Coarse offset against a model built from section 5.2 alone | `make test` (`top_dc_sweep`, `top_dc_sweep_bpsk`, seeds 1 to 10) on 30bb84b, checks passing again on c35451a after the change of the detector's peak rule | equal on 239 of 240 preambles, the other within the stated rounding band |
| Coarse offset a whole branch off, 10 and 35 dB SNR, 6 dB image rejection | `make test` (`est_checks`, seeds 1 to 10; `top_branch_off`, seeds 1 to 4) on cc8a162 | 160 of 160 rejected, none of 720 correct estimates rejected; rejected at the top level with the superframe flagged |
| FFT quantization noise at -12 dBFS RMS | `make test` (`fft_core`; `fft_core_fine` for the estimator's 18-bit operands) on cc8a162 | 70.46 dB below the signal; 80.2 dB at 18 bits |
| NCO error power | `make test` (`corr_basic`) on cc8a162 | -67.09 dB |
| Equalized 1024-QAM EVM at 32 dB SNR against the model (limit 0.5 dB), image, offset, multipath, phase noise and DC on | `make test` (`top_evm`, seeds 1 to 3) on a07c872 | design -32.50 to -29.85 dB per offset, within 0.01 dB of the model |
| Same over one superframe of 1,024 symbols at +20 ppm, the first after a reset and so unsmoothed | `make test` (`top_drift`) on a07c872 | design -28.54 dB, model -28.55 dB; first ten symbols after each midamble 0.01 dB apart |
| DC sweep at 40 dB SNR, 1024-QAM, 30 carrier offsets from -4.49 to +4.49 | `make test` (`top_dc_sweep`, seeds 1 to 10) on 30bb84b, checks passing again on a07c872 after the soft-bit and detector changes | EVM of the tones within 8 of the guard's centre at most 0.82 dB above the band's (limit 1 dB), residual DC at most 0.26 sigma_n^2 beside the guard and 0.18 further out, no wrong soft-bit sign |
| The same at 10 dB SNR, BPSK | `make test` (`top_dc_sweep_bpsk`, seeds 1 to 10) on 30bb84b, checks passing again on a07c872 after the soft-bit and detector changes | residual DC at most 0.31 sigma_n^2 beside the guard and 0.21 further out, no wrong soft-bit sign |
| Next superframe after a slip anywhere in the CE window | `make test-long` (`top_slip_in_ce_sweep`, seeds 1 to 66) on 4ee027e, not run since; its 16 seeds in `make test` pass on a07c872 | delivered complete on all 66 seeds, no sign wrong at \|LLR\| 16 or more |
| Next superframe after an EVM-loss verdict on the last data symbols | `make test` (`top_evm_loss_late`, seeds 1 to 6) on a07c872 | delivered complete on every seed |
| Soft-bit calibration, wrong signs against twice the count the magnitudes predict plus 20 | `make test` (every test that prints it, 817 superframes) on bdb907b | every superframe within the limit, at most 1.24 times the prediction where more than 20 wrong signs are predicted, no sign wrong at \|LLR\| 16 or more |
| Header peak-to-average (DR-11), limit 1 dB over the data's 99.9th percentile | `make test` (`model_papr`) on cc8a162 | worst header 11.53 dB against 11.60 dB for data |
| Line and branch coverage of the RTL over passing runs (target 90 %) | `make coverage` on ee78821 | 98.9 % of lines, 98.8 % of branches; one cover point and the runs of the coverage build's own draws listed in `doc/known_issues.rst` |
| One-line RTL faults of the mutant table | `make mutants` on da708e1 | 29 of 32 killed, 1 proved equivalent, 2 waived with reasons |
| Whole design at the slow corner, 450 MHz | `make synth` in `make pnr` on da708e1 | 1,288,695 cells, 255,708 um2, +23 ps estimated setup slack |
| Layout of every block or its parts, slow and fast corners, reset release timed | `make pnr` on da708e1, 64 runs | all routed, no router or final rule violation, no constraint warning, no negative setup, hold, recovery or removal slack, each routed netlist proved equal to its RTL (smallest setup slack 81 ps, hold 11 ps, recovery 1,224 ps, removal 39 ps) |
| Whole design laid out in one piece, before the present reset release | `make pnr UNIT=amr_ofdm_rx` on 971c147 | routed, no router violation, setup 78 ps and hold 27 ps at the slow corner, 786 ps and 6 ps at the fast corner; equivalence check undecided, so not signed off (see the known issues) |
| Synthesized whole-design netlist in a top-level test | `make gate-sim` in `make pnr` on da708e1 (`top_smoke`, seed 1) | pass, 11,497 cycles |
| Synthesized netlist started from unknown values | `make gate-xstart` in `make pnr` on da708e1 | pass: TVALID and PREADY low during reset, every control output known in the 4,000 cycles after it |
