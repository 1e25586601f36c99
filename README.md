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

- Superframe sync from a lag-256 plateau and a cross-correlation chain, with
  sample-exact timing and a coarse offset over ±4.5 subcarriers.
- IQ-imbalance and fractional-offset estimate from the training pair with an
  optional Hamming window, four fixed-point passes and sanity checks.
- Eight-lane widely linear correction and a phase-continuous 32-bit NCO.
- Streaming 2,048-point FFT with block floating point and an active-tone
  output buffer (pilots first for header and data symbols).
- Least-squares channel estimate with back-off ramp removal, smoothing,
  midamble refresh with phase alignment and a SECDED store.
- One-tap MMSE equalizer, pilot common-phase removal, second-order offset
  loop, pilot EVM with erasure.
- Max-log LLRs for BPSK to 1024-QAM, 48 per beat, erasure bit per LLR in
  TUSER, four-symbol output buffer that drops whole symbols.
- APB4 registers with shadowed configuration, counters, an error log and
  interrupts, and a C register header (`sw/amr_ofdm_rx_regs.h`).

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
The tool-specific commands are in `tools/`.

## Measured results

Each figure names the make target that measured it and the test inside it.

| Figure | Target | Result |
|---|---|---|
| Estimate ready after the last T2 sample (limit 1,000 cycles) | `make test` (`est_basic`) | 570 cycles |
| Residual image, 6 to 24.4 dB input image rejection, 40 dB SNR (target 35 dB) | `make test` (`est_targets`) | 58.4 dB worst with the window, 38.4 dB without |
| MSE of beta-hat against the model's (limit 1 dB) | `make test` (`est_targets`) | within -0.16 to +0.09 dB |
| Preambles found at 10 dB SNR (target 198 of 200), false reports in 200 noise slots | `make test` (`det_stats`) | 200 of 200, none |
| FFT quantization noise at -12 dBFS RMS | `make test` (`fft_core`) | 70.4 dB below the signal |
| NCO error power | `make test` (`corr_basic`) | -67.1 dB |
| Line and branch coverage of the RTL over passing runs (target 90 %) | `make coverage` | 99.4 % of lines, 96.2 % of branches |
| One-line RTL faults of the mutant table | `make mutants` | 27 of 30 killed, 1 proved equivalent, 2 waived with reasons |
| Whole design at the slow corner, 450 MHz | `make synth` | 919,644 cells, 198,030 um2, +69 ps estimated setup slack |
| Layout of every block or its parts, slow and fast corners | `make pnr UNIT=<module>` | all routed, no router violation, no negative setup or hold slack, each netlist proved equal to its RTL (smallest setup slack 95 ps) |

`make pnr UNIT=<module>` lays out one block from one configuration
(`pnr/config.mk`) and one constraint file (`syn/amr_block.sdc`). The input
conditioning, delay line, symbol aligner, output buffer, frame controller
and registers are laid out whole. The frame detector, corrector, estimator,
FFT, channel estimator, equalizer and demapper are above 40,000 cells and
are laid out as their submodules, listed in `doc/implementation.rst`, which
also gives every figure and the limits of these runs.

The following are not met at this commit: the sample-clock drift test and
two top-level LLR magnitude checks fail, and the equalized 1024-QAM EVM has
not been compared with the model at the top level. These and the other
open items are listed in `doc/known_issues.rst`.
