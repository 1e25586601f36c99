..
   ===========================================================================
   implementation.rst : synthesis, layout and equivalence results
   ===========================================================================

==============================
amr_ofdm_rx implementation
==============================

1. Flow
=======

Every block is synthesized at the slow corner from its RTL, placed and
routed on ASAP7 by the stock OpenROAD flow scripts, timed on the routed
database at the slow and fast corners, and proved equal to its RTL by the
equivalence checker. The tools that run each step and their versions are
listed in ``tools/README.rst``.

The whole design is synthesized and timed at full size. It is not laid out
in one piece, because layout runs are kept to about 40,000 cells. Blocks
above that size are laid out as their submodules, from the same
configuration and constraints.

The steps and their make targets are listed in the next table. ``UNIT``
names the module and defaults to ``amr_ofdm_rx``.

===========================  ==============================  ========================
Steps                        Target                          Output folder
===========================  ==============================  ========================
Synthesis, timing            ``make synth UNIT=<module>``    ``build/synth/<module>``
All steps                    ``make pnr UNIT=<module>``      ``build/pnr/<module>``
Equivalence alone            ``make equiv UNIT=<module>``    ``build/pnr/<module>/eq``
===========================  ==============================  ========================

``make equiv`` repeats the equivalence check on the last layout of the
block. ``make pnr`` ends with one line of figures and writes them to
``summary.json`` in the output folder. It fails if synthesis, layout, the
corner report or the equivalence check fails. Only a proof counts as a
pass of the equivalence check. An undecided check is a failure. These
targets are release steps and do not run in CI.

A block is added by one line in ``syn/flow.mk`` that names its file lists.
A module that is not named there is read from every list.

2. Constraints
==============

One constraint file, ``syn/amr_block.sdc``, serves every block and the top
level. Its values are given in the next table, in picoseconds.

==============================  ==========  ===========================================
Item                            Value       Applies to
==============================  ==========  ===========================================
Clock period                    2,222       ``clk`` (450 MHz)
Setup uncertainty               50          ``clk``
Hold uncertainty                10          ``clk``
Input delay, maximum            444.4       All inputs but ``clk`` (a fifth of the period)
Input delay, minimum            111.1       All inputs but ``clk``
Output delay, maximum           444.4       All outputs
Output delay, minimum           -44.4       All outputs
Input drive                     BUFx2       All inputs but ``clk``
Output load                     2 fF        All outputs
==============================  ==========  ===========================================

Every block input comes from a register of a neighbouring block, and
every output goes to one. The wiring and the neighbouring block are
therefore given a fifth of the period on each side of a boundary. The minimum input delay stands for the insertion delay of
the shared clock tree ahead of the driving register, which the ideal input
clock of a block run leaves out. Without it, the layout would add hold
buffers on every input for a race that the full design does not have.

The one exception is a false path from ``rst_n``. The reset is asserted
asynchronously, and its net is not buffered before placement. Its release
comes from the reset synchronizer at the top level, so recovery and
removal are checked where that synchronizer and its loads are placed
together.

3. Libraries and settings
=========================

The corners are those of the ASAP7 platform, with regular threshold cells
only. They are listed in the next table.

========  ===============  =======  ===========  =========================
Corner    Cell library     Supply   Temperature  Used for
========  ===============  =======  ===========  =========================
WC        SS, NLDM         0.63 V   100 C        Synthesis, setup, hold
BC        FF, NLDM         0.77 V   25 C         Setup, hold
========  ===============  =======  ===========  =========================

The memory macros (fakeram and fakeregfile) are library cells in synthesis
and layout. Their simulation models in ``rtl/common/macros`` are left out
of synthesis. The libraries of the macros that a netlist instantiates are
added to both corners, as are their abstracts.

The layout settings are listed in the next table.

===========================  ==========================================
Setting                      Value
===========================  ==========================================
Core utilization             40%
Placement density            0.60
Macro halo                   2 um on each side
Hold repair margin           20 ps
Cells not used               ``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``
Parasitics                   One extraction, read for both corners
===========================  ==========================================

Hold is repaired on the parasitics of global routing. The margin of 20 ps
keeps it met after detailed routing, which moved the hold slack at macro
data pins by a few picoseconds.

The abstracts of the register-file macros (fakeregfile) leave a 0.1 um
strip of M4 unobstructed along their pin edge. The router reaches the pins
through that strip and leaves spacing faults and shorts (334 on
``amr_fft_butterfly``, 3,928 on ``amr_est_bins``). The flow therefore
reads copies of these abstracts, made in the run folder, whose M4
obstruction covers the whole macro as in the single-port abstracts. Pins
are then reached from outside the macro, and both blocks route clean.

4. Layout units
===============

The next table lists how each block is laid out. Cell counts are those of
``make synth UNIT=<module>``, macros included.

====================  ========  =======================================================
Block                 Cells     Laid out as
====================  ========  =======================================================
amr_input_cond        20,099    Whole
amr_frame_detect      139,952   ``amr_det_lag``, ``amr_det_xcorr``, ``amr_det_peak``,
                                ``amr_det_sync``
amr_delay_line        10,632    Whole
amr_corrector         51,379    ``amr_corr_matrix``, ``amr_corr_rotate``,
                                ``amr_corr_nco``
amr_symbol_align      1,116     Whole
amr_iq_estimator      194,365   ``amr_est_capture``, ``amr_est_bins``,
                                ``amr_est_ratio_lane``, ``amr_est_post``, and the
                                FFT parts below for its transform
amr_fft               151,222   ``amr_fft_butterfly``, ``amr_fft_rotate``,
                                ``amr_fft_dft8``, ``amr_fft_obuf``
amr_channel_est       124,770   ``amr_ch_delay``, ``amr_ch_smooth``, ``amr_ch_store``
amr_equalizer         111,994   ``amr_eq_tone``
amr_demapper          81,089    ``amr_dmp_llr``, ``amr_dmp_pack``
amr_out_buffer        18,347    Whole
amr_frame_ctrl        9,925     Whole
amr_regs              6,843     Whole
====================  ========  =======================================================

The butterfly, rotator and DFT8 are laid out at their default parameters,
which match the first butterfly (``u_bf1``), the first rotator
(``u_rot1``) and the DFT8 of ``amr_fft_core``. ``amr_det_xcorr``,
``amr_det_peak`` and ``amr_fft_obuf`` are above 40,000 cells but have no
submodules of size and no parameter that reduces them, so they are laid
out whole.

The parts do not cover the logic that joins them inside their block. That
logic is timed in the synthesis of the whole design only.

5. Results
==========

5.1 Layout
----------

The next table gives the figures of ``make pnr UNIT=<module>`` for each
block that has been laid out. Slack is in picoseconds, and the time is
the wall time of the whole run in seconds. Cells count standard cells with
tap cells, without fill and macros. Area, in square micrometres, covers
cells and macros.

==================  ======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  ===
Block               Cells   Area    Setup WC  Hold WC  Setup BC  Hold BC  DRC  Routed  Equivalence  Time (s)  Met
==================  ======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  ===
amr_input_cond      24,324  3,863   195       43       998       18       0    yes     pass         1263      yes
amr_det_lag         36,168  4,952   258       62       1049      24       0    yes     pass         165       yes
amr_det_xcorr       60,889  7,434   713       66       1298      25       0    yes     pass         2153      yes
amr_det_peak        50,643  7,144   389       47       1105      18       0    yes     pass         284       yes
amr_det_sync        14,517  1,953   269       66       1037      24       0    yes     pass         360       yes
amr_delay_line      20,779  20,334  776       55       1416      15       0    yes     pass         377       yes
amr_corr_matrix     22,245  2,991   163       48       979       19       0    yes     pass         1499      yes
amr_corr_rotate     21,022  2,810   177       54       990       19       0    yes     pass         512       yes
amr_corr_nco        12,397  1,242   192       60       984       31       0    yes     pass         378       yes
amr_symbol_align    1,986   249     1360      21       1556      31       0    yes     pass         119       yes
amr_est_capture     17,235  2,088   268       49       1254      20       0    yes     pass         134       yes
amr_est_bins        18,905  6,515   306       61       1052      16       0    yes     pass         173       yes
amr_est_ratio_lane  20,286  2,688   214       55       1000      21       0    yes     pass         175       yes
amr_est_post        22,727  2,984   95        46       935       24       0    yes     pass         154       yes
amr_fft_butterfly   5,136   1,900   684       49       1233      20       0    yes     pass         71        yes
amr_fft_rotate      20,597  2,802   248       42       1237      21       0    yes     pass         149       yes
amr_fft_dft8        10,018  1,383   488       34       1192      18       0    yes     pass         88        yes
amr_fft_obuf        55,394  17,994  383       57       1092      21       0    yes     pass         1151      yes
amr_ch_delay        16,872  2,350   1418      30       1566      21       0    yes     pass         161       yes
amr_ch_smooth       6,719   934     761       32       1488      20       0    yes     pass         87        yes
amr_ch_store        24,380  5,904   784       52       1263      33       0    yes     pass         222       yes
amr_eq_tone         16,203  2,130   239       52       1232      19       0    yes     pass         131       yes
amr_dmp_llr         19,355  2,559   265       51       1246      20       0    yes     pass         204       yes
amr_dmp_pack        10,130  1,250   745       40       1257      27       0    yes     pass         143       yes
amr_out_buffer      28,811  20,204  1116      30       1451      12       0    yes     pass         156       yes
amr_frame_ctrl      12,268  1,606   310       45       1078      23       0    yes     pass         543       yes
amr_regs            8,681   1,188   358       58       1081      25       0    yes     pass         93        yes
==================  ======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  ===

Every run ended with all nets routed, no violation from the router, no
negative slack at either corner, and the routed netlist proved equal to
its RTL. The equivalence check of ``amr_det_xcorr`` ran out of its first
budget of 30 minutes and passed in 25 minutes under ``make equiv`` with
the budget of 60 minutes that the flow now sets. The runs shared the
machine with other jobs, so their times vary by up to ten times between
runs of one block.

5.2 Full design
---------------

The next table gives the figures of ``make synth`` for ``amr_ofdm_rx``.
Slack is the synthesis estimate of the layout, with wires, port buffers and
a clock tree included.

=================================  ================
Figure                             Value
=================================  ================
Cells, macros included             919,644
Registers                          157,789
Area                               198,030 um2
Worst setup slack, slow corner     69 ps
Run time, eight threads            33 minutes
=================================  ================

The latest path runs from the corrector coefficient register ``c21_q``
through a lane multiplier of ``amr_corr_matrix`` to ``p21_q``. Synthesis
warns that the pipeline reset of the estimator (``u_pipe_reset``) is
requested by a register, ``restart_s1`` of the capture stage, so that a
clock edge can pulse the asynchronous clear of the transform and the
ratio lanes. The request lasts at least one cycle and the synchronizer holds the
reset for two more, so the pulse is not short. No block run times the
recovery of that internal reset, because the estimator is laid out in
parts.

6. Limits
=========

The following limits hold for the figures above:

- Parasitics are extracted once and read for both corners, so both
  corners see the same wire resistance and capacitance.
- A block run times its ports against the budgets of section 2. Paths
  between blocks are timed only in the synthesis of the whole design, and
  their hold is not checked.
- The logic that joins the parts of a block is timed in synthesis only.
- Each block was laid out from the RTL of the time of its run, while some
  units were still changing. The cell counts of section 4 and the layout
  figures can therefore differ by a few percent for one block.
- The gate-level runs of the verification plan (section 7) use the
  synthesized netlist of the whole design. No routed netlist has been
  simulated.
