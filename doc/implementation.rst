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

The whole design is synthesized and timed at full size. For the release
it is laid out unit by unit: blocks up to 40,000 cells whole, larger blocks
as their submodules, from the same configuration and constraints. A
submodule above 40,000 cells is in turn laid out as its own submodules,
unless it has none of size. The runs are listed in section 4 and, as
``PNR_UNITS``, in ``syn/flow.mk``.

A plain ``make pnr`` lays out every run of that list, three at a time
(``PNR_PARALLEL``), then synthesizes the whole design, runs its netlist in
the top-level test and from unknown values (section 5.2), and prints one
table of all runs, which it also writes to ``build/pnr/summary.txt``. It
fails if any run fails, if a run left no figures, if the runs started on
different commits, or if a source of a run had uncommitted changes.
``make pnr UNIT=<run>`` lays out one run alone. The other steps and their
make targets are listed in the next table. ``UNIT`` names the module, or
the run name of a part (section 4), and defaults to ``amr_ofdm_rx``.

===========================  ==============================  ========================
Steps                        Target                          Output folder
===========================  ==============================  ========================
Release layout, all runs     ``make pnr``                    ``build/pnr``
One run, all steps           ``make pnr UNIT=<module>``      ``build/pnr/<module>``
Synthesis, timing            ``make synth UNIT=<module>``    ``build/synth/<module>``
Equivalence alone            ``make equiv UNIT=<module>``    ``build/pnr/<module>/eq``
===========================  ==============================  ========================

``make equiv`` repeats the equivalence check on the last layout of the
block. Each run ends with one line of figures and writes them to
``summary.json`` in its output folder. It fails if synthesis, layout, the
corner report or the equivalence check fails. Synthesis fails when a
constraint cannot be applied, and ``make synth`` also when its estimate
misses the clock. Only a proof counts as a pass of the
equivalence check. An undecided check is a failure. These targets are
release steps and do not run in CI.

The corner report also checks the routed database against its
constraints and rules. A run fails if a port lacks a minimum or a maximum
delay, if a register is unclocked or an endpoint unconstrained, if a corner
has no timed path, if a net is not fully joined by its wires, or if the
design-rule check of the final database finds a violation.

A block is added by one line in ``syn/flow.mk`` that names its file lists.
A module that is not named there is read from every list. A module that
several blocks use at different parameters is laid out under a run name
of its own for each parameter set. The run name gives the module and its
parameters in ``syn/flow.mk`` and names the output folder. Every run also
records the commit it was made on, and whether ``rtl/``, ``syn/``,
``pnr/``, ``tools/`` and the Makefile were clean, in
``summary.json``.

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
therefore given a fifth of the period on each side of a boundary. The
minimum input delay stands for the insertion delay of the shared clock
tree ahead of the driving register, which the ideal input clock of a
block run leaves out. Without it, the layout would add hold buffers on
every input for a race that the full design does not have.

The reset inputs take the same budgets. The top level has a release
register (``amr_reset_release``) for each block that a reset reaches.
``rst_n`` clears the release registers and the two reset synchronizers
directly, and the synchronizers release the registers through their data
inputs. Each release register drives one reset input of one block with no
gate, and nothing else. A block run therefore times recovery and removal
from its reset input through the reset tree to every load, against the
same input budget as the data inputs. A part of a block that is laid out
in parts takes the block's reset at its own ``rst_n`` port, and its run
times that port in the same way. The release registers sit in the top
level rather than in the blocks, because the equivalence check accepts a
clear pin of a block run only when it comes from an input.

The one exception is a false path to every asynchronous set and reset pin
before placement. The reset nets are not buffered until placement, and an
unbuffered net of a few thousand loads would miss by nanoseconds, for
which synthesis would relax the whole clock. Synthesis and the floorplan
and placement steps of the layout run with the exception. The layout
removes it before clock tree synthesis (``pnr/reset_timing.tcl``, named by
``PRE_CTS_TCL`` in ``pnr/config.mk``). The timing repair of clock tree
synthesis and global routing, and the corner report, then time recovery
and removal at both corners. The corner report gives the worst recovery
and removal slack at each corner beside setup and hold, with the number
of asynchronous register pins. A run whose report has no recovery or
removal path at a corner fails, unless the block has no such pin. The top level
is synthesized only, so its ``rst_n`` input, which reaches only the
synchronizers and the release registers, is never timed.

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
``make synth UNIT=<module>``, macros included, on commit 9945e56, but for
the input conditioning, whose count is that of its layout run on aeff932.
The frame detector, estimator, channel estimator, equalizer, demapper,
frame controller and registers have changed since, and their counts were
not taken again at block level. Their parts were synthesized
again in the layout runs of section 5.1, and the whole design in section
5.2.

====================  ========  =======================================================
Block                 Cells     Laid out as
====================  ========  =======================================================
amr_input_cond        38,437    Whole
amr_frame_detect      164,370   ``amr_det_lag``, ``amr_det_xcorr``, ``amr_det_peak``,
                                ``amr_det_sync``
amr_delay_line        11,233    Whole
amr_corrector         51,609    ``amr_corr_matrix``, ``amr_corr_rotate``,
                                ``amr_corr_nco``
amr_symbol_align      1,297     Whole
amr_iq_estimator      195,855   ``amr_est_capture``, ``amr_est_bins``,
                                ``amr_est_edge``, ``amr_est_ratio_lane``, and for
                                ``amr_est_post``
                                (41,581 cells laid out) ``amr_est_noise``,
                                ``amr_est_passes``, ``amr_est_coef``,
                                ``amr_est_offset``, ``amr_est_checks``, and for
                                its transform the butterflies below with
                                ``amr_fft_rot1_est`` to ``amr_fft_rot4_est`` and
                                ``amr_fft_dft8_est``
amr_fft               151,643   ``amr_fft_butterfly``, ``amr_fft_bf2`` to
                                ``amr_fft_bf8``, ``amr_fft_rotate``, ``amr_fft_rot2``
                                to ``amr_fft_rot4``, ``amr_fft_dft8``,
                                ``amr_fft_obuf``
amr_channel_est       149,027   ``amr_ch_noise``, ``amr_ch_distortion``,
                                ``amr_ch_refresh``, ``amr_ch_align``,
                                ``amr_ch_lookup``, ``amr_ch_store``, and for
                                ``amr_ch_front`` (59,855) ``amr_ch_smooth`` and
                                ``amr_cordic_rot_ch``
amr_equalizer         200,655   ``amr_eq_tone``, ``amr_eq_track``,
                                ``amr_eq_factor``, ``amr_eq_slip_cpe``, and for
                                ``amr_eq_pilot`` (92,229) ``amr_eq_fine``,
                                ``amr_eq_evm_sum``, ``amr_cordic_rot_eq``,
                                ``amr_cordic_vec``, ``amr_eq_ramp_pilot``,
                                and for ``amr_eq_rotate``
                                (42,938) ``amr_cordic_rot_eq``, ``amr_ch_delay_eq``,
                                ``amr_eq_ramp_rotate``
amr_demapper          81,713    ``amr_dmp_llr``, ``amr_dmp_pack``
amr_out_buffer        18,347    Whole
amr_frame_ctrl        12,822    Whole
amr_regs              7,092     Whole
====================  ========  =======================================================

The estimator post stage (``amr_est_post``) contains ``amr_est_noise``,
``amr_est_passes``, ``amr_est_coef``, ``amr_est_offset`` and
``amr_est_checks``. With the noise ratio it came to 41,581 cells laid out,
so it is now laid out as these parts. Laid out whole on commit feddb9f it
routed with no violation and positive slack at both corners (132 ps and
53 ps at the slow corner), but the equivalence check of its routed netlist
ended undecided, with 1,299 registers left without a partner. ``amr_ch_lookup`` contains its own ``amr_ch_delay``.
``amr_eq_rotate`` contains ``amr_eq_leakage``, which is laid out with it. The
frame controller contains ``amr_ctrl_header``, ``amr_ctrl_state``,
``amr_ctrl_sched`` (with ``amr_ctrl_timing``) and ``amr_ctrl_account``.

The parts that stand for one parameter set of a shared module are listed
in the next table.

======================  ==================  =============================  ======================================
Run name                Module              Parameters                     Instances
======================  ==================  =============================  ======================================
amr_cordic_rot_ch       ``amr_cordic_rot``  ``IN_W=20``                    Four in ``amr_ch_front``
amr_cordic_rot_back     ``amr_cordic_rot``  ``IN_W=20``, ``IN_FRAC=4``,    Four in ``amr_channel_est`` (the ramp
                                            ``OUT_DROP=2``                 return)
amr_cordic_rot_eq       ``amr_cordic_rot``  ``IN_W=16``                    Four in ``amr_eq_pilot``, four in
                                                                           ``amr_eq_rotate``
amr_ch_delay_eq         ``amr_ch_delay``    ``WIDTH=344``, ``DELAY=61``    ``u_wait`` of ``amr_eq_rotate``
amr_eq_ramp_pilot       ``amr_eq_ramp``     ``FIXED_STEPS=1``              ``u_ramp`` of ``amr_eq_pilot``
amr_eq_ramp_rotate      ``amr_eq_ramp``     ``K_START=-561``               ``u_ramp`` of ``amr_eq_rotate``
amr_fft_rot1_est        ``amr_fft_rotate``  ``SHIFT=0``, ``GUARD=0``,      ``u_rot1`` of the estimator's core
                                            ``MUL_W=18``
amr_fft_rot2_est        ``amr_fft_rotate``  ``IN_W=21``, ``SHIFT=2``,      ``u_rot2`` of the estimator's core
                                            ``GUARD=0``, ``TABLE=1``,
                                            ``MUL_W=18``
amr_fft_rot3_est        ``amr_fft_rotate``  ``IN_W=21``, ``SHIFT=1``,      ``u_rot3`` of the estimator's core
                                            ``GUARD=0``, ``TABLE=2``,
                                            ``MUL_W=18``
amr_fft_rot4_est        ``amr_fft_rotate``  ``IN_W=21``, ``SHIFT=1``,      ``u_rot4`` of the estimator's core
                                            ``GUARD=1``, ``TABLE=3``,
                                            ``MUL_W=18``
amr_fft_dft8_est        ``amr_fft_dft8``    ``MUL_W=18``                   ``u_dft8`` of the estimator's core
======================  ==================  =============================  ======================================

``amr_fft_butterfly``, ``amr_fft_rotate`` and ``amr_fft_dft8`` are laid
out at their default parameters, which match the first butterfly
(``u_bf1``), the first rotator (``u_rot1``) and the DFT8 of the data
path's ``amr_fft_core``. The other butterflies and rotators of that core
are laid out as ``amr_fft_bf2`` to ``amr_fft_bf8`` and ``amr_fft_rot2`` to
``amr_fft_rot4``, at the parameters of the instance of the same number
(``u_bf2``, ``u_rot2`` and so on). The estimator's core takes 18-bit
multiplier operands, which change its rotators and DFT8 but not its
butterflies, so only those are laid out again under run names of their
own. ``amr_cordic_vec`` is laid out at its
default parameters, which match both vectoring units of ``amr_eq_pilot``.
``amr_eq_pilot`` came to 92,229 cells and 10 ps of slack in its own
synthesis on commit 4c03be9, with the full-width error sum
(``amr_eq_evm_sum``), and is laid out as its parts.
``amr_ch_smooth`` is laid out at the parameters of its one instance
(``u_smooth`` of ``amr_ch_front``). The instances of every other part
share one set of parameters, and the part is laid out at that set. ``amr_det_xcorr``,
``amr_det_peak`` and ``amr_fft_obuf`` are above 40,000 cells but have no
submodules of size and no parameter that reduces them, so they are laid
out whole.

The parts do not cover the logic that joins them inside their block. This
logic is timed in the synthesis of the whole design only. It is listed in
the next table. Its size is the cell count of the module less those of its
parts and their instances, rounded to hundreds. Separate syntheses of a
module and its parts differ by a few percent, so a share below that spread
is given as none of size. The figures are those of the block counts of this
section, and the logic added since (the noise-ratio transport of the
channel estimator, the noise factor's wiring in the equalizer and the
rotation stage's factor, the estimator post stage's own logic) was not
counted again. The point's variance of ``amr_eq_rotate`` is the
exception. That module alone was synthesized on commit 43cf6f5 to 52,194
cells with 10 ps of slack at the slow corner, against 44,142 cells
before, and the difference is added to its row. Because the point's
variance lies in its own logic, ``amr_eq_rotate`` was also laid out whole
on that commit, above the 40,000 cells at which its parts stand for it,
and its row in section 5.1 covers that logic. The sample-clock leakage of
the soft-bit weight, with its four reciprocals, raised the module to
75,459 cells with 6 ps of slack in the same synthesis on commit 1ba68b5,
and that difference is added to its row too. The leakage then moved into
``amr_eq_leakage`` with no change at the module's ports, and the same
synthesis of commit 5d54ea4 again gave 75,459 cells and 6 ps. The row of
``amr_eq_rotate`` in section 5.1 is the layout of that commit.

==================  ===================================  ==============
Module              Logic in no part                     Cells
==================  ===================================  ==============
amr_frame_detect    Own logic (estimator stream delay)   6,400
amr_corrector       Own logic (coefficient sets)         3,300
amr_iq_estimator    Own logic                            None of size
amr_est_post        Own logic (result)                   Not counted
amr_fft             Own logic and info FIFO              None of size
amr_fft_core        Own logic                            None of size
amr_channel_est     Own logic                            3,200
amr_ch_front        Own logic                            7,700
amr_equalizer       Own logic                            None of size
amr_eq_pilot        Own logic                            19,000
amr_eq_rotate       Own logic (result sets, point        42,600
                    variance) and ``amr_eq_leakage``
amr_demapper        Own logic                            5,000
==================  ===================================  ==============

5. Results
==========

5.1 Layout
----------

The next table gives the figures of one plain ``make pnr`` on commit
da708e1, which laid out every run of section 4 in 64 minutes on eight
cores, four runs at a time, beside a CI run. Slack is in picoseconds, and
the time is the wall time of each run in seconds. Cells count standard
cells with tap cells, without fill and macros. Area, in square
micrometres, covers cells and macros. The sources of every run were clean.

===================  =======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  =======
Block                Cells    Area    Setup WC  Hold WC  Setup BC  Hold BC  DRC  Routed  Equivalence  Time (s)  Commit
===================  =======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  =======
amr_input_cond       45,167   6,501   141       53       981       18       0    yes     pass         511       da708e1
amr_det_lag          36,287   4,980   221       57       1,027     24       0    yes     pass         397       da708e1
amr_det_xcorr        60,889   7,433   713       66       1,298     25       0    yes     pass         2,145     da708e1
amr_det_peak         101,024  14,081  300       56       1,075     19       0    yes     pass         567       da708e1
amr_det_sync         19,895   2,712   250       62       780       22       0    yes     pass         134       da708e1
amr_delay_line       24,282   20,554  689       65       1,406     15       0    yes     pass         599       da708e1
amr_corr_matrix      22,245   2,990   163       48       979       19       0    yes     pass         400       da708e1
amr_corr_rotate      21,022   2,810   177       54       990       19       0    yes     pass         376       da708e1
amr_corr_nco         12,399   1,242   192       60       984       31       0    yes     pass         122       da708e1
amr_symbol_align     2,241    292     1,396     22       1,575     34       0    yes     pass         48        da708e1
amr_est_capture      17,444   2,106   286       45       1,266     23       0    yes     pass         125       da708e1
amr_est_bins         18,560   6,539   310       54       1,059     20       0    yes     pass         124       da708e1
amr_est_edge         1,939    248     260       56       1,025     25       0    yes     pass         55        da708e1
amr_est_ratio_lane   26,677   3,583   162       60       987       20       0    yes     pass         527       da708e1
amr_est_noise        18,809   2,330   152       57       1,026     20       0    yes     pass         123       da708e1
amr_est_passes       2,121    230     81        63       915       25       0    yes     pass         49        da708e1
amr_est_coef         3,803    414     272       58       1,015     33       0    yes     pass         51        da708e1
amr_est_offset       1,054    121     367       55       1,239     27       0    yes     pass         55        da708e1
amr_est_checks       1,410    157     173       63       864       30       0    yes     pass         56        da708e1
amr_fft_butterfly    4,881    1,891   680       48       1,228     17       0    yes     pass         54        da708e1
amr_fft_bf2          5,079    1,723   399       46       1,071     22       0    yes     pass         57        da708e1
amr_fft_bf3          5,217    1,266   511       43       1,147     20       0    yes     pass         52        da708e1
amr_fft_bf4          6,507    1,476   302       43       1,018     22       0    yes     pass         59        da708e1
amr_fft_bf5          11,250   1,453   648       32       1,212     18       0    yes     pass         68        da708e1
amr_fft_bf6          8,072    1,016   426       36       1,104     19       0    yes     pass         56        da708e1
amr_fft_bf7          4,998    631     629       40       1,198     21       0    yes     pass         55        da708e1
amr_fft_bf8          4,985    598     438       42       1,099     28       0    yes     pass         57        da708e1
amr_fft_rotate       20,561   2,800   248       48       1,234     18       0    yes     pass         293       da708e1
amr_fft_rot2         20,202   2,774   261       47       1,249     21       0    yes     pass         148       da708e1
amr_fft_rot3         18,859   2,539   304       35       1,262     20       0    yes     pass         120       da708e1
amr_fft_rot4         25,784   3,228   232       56       1,230     20       0    yes     pass         492       da708e1
amr_fft_dft8         10,017   1,382   489       43       1,181     18       0    yes     pass         74        da708e1
amr_fft_rot1_est     21,812   3,015   206       50       1,209     23       0    yes     pass         452       da708e1
amr_fft_rot2_est     22,257   3,049   250       39       1,238     25       0    yes     pass         446       da708e1
amr_fft_rot3_est     20,676   2,781   259       44       1,242     20       0    yes     pass         338       da708e1
amr_fft_rot4_est     27,303   3,451   226       41       1,228     20       0    yes     pass         442       da708e1
amr_fft_dft8_est     10,169   1,405   453       40       1,196     17       0    yes     pass         93        da708e1
amr_fft_obuf         54,670   18,069  343       57       1,210     21       0    yes     pass         449       da708e1
amr_ch_noise         13,592   1,793   168       54       994       20       0    yes     pass         112       da708e1
amr_ch_distortion    19,298   2,717   292       57       1,033     21       0    yes     pass         131       da708e1
amr_ch_refresh       3,749    2,442   708       25       1,234     27       0    yes     pass         50        da708e1
amr_ch_align         20,723   2,843   182       51       986       20       0    yes     pass         329       da708e1
amr_ch_lookup        7,184    1,888   862       33       1,217     19       0    yes     pass         61        da708e1
amr_ch_store         24,379   5,903   785       50       1,266     31       0    yes     pass         708       da708e1
amr_ch_smooth        14,361   2,021   287       50       1,046     20       0    yes     pass         82        da708e1
amr_cordic_rot_ch    11,648   1,652   286       65       1,246     24       0    yes     pass         92        da708e1
amr_cordic_rot_back  11,928   1,685   295       65       1,247     24       0    yes     pass         101       da708e1
amr_eq_tone          25,039   3,277   155       43       1,210     19       0    yes     pass         689       da708e1
amr_eq_factor        9,150    1,128   186       49       1,009     21       0    yes     pass         72        da708e1
amr_eq_slip_cpe      16,984   2,369   246       57       1,026     21       0    yes     pass         215       da708e1
amr_eq_track         6,176    805     111       55       952       21       0    yes     pass         61        da708e1
amr_eq_fine          23,632   3,228   203       39       1,233     19       0    yes     pass         398       da708e1
amr_eq_evm_sum       11,200   1,489   160       64       1,187     24       0    yes     pass         89        da708e1
amr_cordic_rot_eq    8,359    1,188   488       61       1,347     23       0    yes     pass         64        da708e1
amr_cordic_vec       7,730    1,084   252       59       1,240     23       0    yes     pass         68        da708e1
amr_eq_ramp_pilot    1,460    182     493       37       1,349     33       0    yes     pass         49        da708e1
amr_eq_ramp_rotate   2,368    294     338       35       1,278     33       0    yes     pass         47        da708e1
amr_eq_rotate        93,650   14,171  149       34       1,187     15       0    yes     pass         601       da708e1
amr_ch_delay_eq      2,586    1,571   1,364     30       1,430     20       0    yes     pass         49        da708e1
amr_dmp_llr          20,539   2,711   207       51       1,213     19       0    yes     pass         151       da708e1
amr_dmp_pack         10,127   1,249   749       41       1,259     27       0    yes     pass         85        da708e1
amr_out_buffer       29,243   20,274  992       60       1,137     12       0    yes     pass         377       da708e1
amr_frame_ctrl       17,079   2,284   275       42       1,050     25       0    yes     pass         99        da708e1
amr_regs             10,504   1,453   454       38       1,074     21       0    yes     pass         82        da708e1
===================  =======  ======  ========  =======  ========  =======  ===  ======  ===========  ========  =======

Every run in the table ended with all nets routed, no violation from the
router or from the final rule check, no constraint warning, no negative
slack at either corner, and the routed netlist proved equal to its RTL.
Every block and part of section 4 has a row, laid out with the
constraints of section 2 that time the reset release.

The next table gives the recovery and removal slack of the asynchronous
reset pins in the same runs, in picoseconds, for the blocks that have such
pins. The other blocks (``amr_det_xcorr``, ``amr_corr_matrix``,
``amr_corr_rotate``, ``amr_est_passes``, ``amr_est_coef``,
``amr_est_checks`` and ``amr_dmp_llr``) hold only data registers without a
reset, and their corner reports list no recovery or removal path.

===================  ==========  ===========  ==========  ===========  ==========
Block                Reset pins  Recovery WC  Removal WC  Recovery BC  Removal BC
===================  ==========  ===========  ==========  ===========  ==========
amr_input_cond       976         1,347        152         1,559        108
amr_det_lag          360         1,706        59          1,729        59
amr_det_peak         308         1,258        111         1,513        73
amr_det_sync         522         1,564        97          1,664        84
amr_delay_line       438         1,297        128         1,524        91
amr_corr_nco         60          1,600        76          1,677        78
amr_symbol_align     488         1,701        75          1,721        82
amr_est_capture      134         1,696        54          1,730        61
amr_est_bins         224         1,632        121         1,701        89
amr_est_edge         178         1,646        59          1,690        79
amr_est_ratio_lane   2,486       1,414        66          1,596        66
amr_est_noise        250         1,583        94          1,673        81
amr_est_offset       2           1,745        67          1,736        81
amr_fft_butterfly    34          1,706        73          1,731        74
amr_fft_bf2          32          1,716        71          1,736        74
amr_fft_bf3          30          1,713        72          1,735        72
amr_fft_bf4          28          1,718        68          1,737        72
amr_fft_bf5          20          1,749        39          1,753        54
amr_fft_bf6          20          1,735        54          1,745        64
amr_fft_bf7          20          1,726        66          1,734        78
amr_fft_bf8          20          1,729        66          1,736        76
amr_fft_rotate       24          1,712        66          1,735        69
amr_fft_rot2         20          1,726        62          1,739        73
amr_fft_rot3         16          1,727        60          1,744        62
amr_fft_rot4         24          1,716        71          1,737        71
amr_fft_dft8         14          1,737        56          1,746        60
amr_fft_rot1_est     24          1,718        64          1,744        64
amr_fft_rot2_est     20          1,743        44          1,750        59
amr_fft_rot3_est     16          1,742        46          1,751        58
amr_fft_rot4_est     24          1,727        58          1,743        67
amr_fft_dft8_est     14          1,731        60          1,743        62
amr_fft_obuf         310         1,372        109         1,588        80
amr_ch_noise         422         1,567        94          1,658        82
amr_ch_distortion    4,836       1,421        85          1,594        76
amr_ch_refresh       396         1,582        93          1,671        91
amr_ch_align         930         1,528        69          1,638        78
amr_ch_lookup        132         1,673        82          1,711        79
amr_ch_store         12          1,682        102         1,720        85
amr_ch_smooth        10          1,723        75          1,732        77
amr_cordic_rot_ch    50          1,629        71          1,693        69
amr_cordic_rot_back  50          1,667        105         1,712        86
amr_eq_tone          44          1,597        86          1,677        80
amr_eq_factor        212         1,630        64          1,686        72
amr_eq_slip_cpe      422         1,556        97          1,666        89
amr_eq_track         618         1,601        86          1,682        79
amr_eq_fine          250         1,621        57          1,692        67
amr_eq_evm_sum       42          1,699        79          1,728        76
amr_cordic_rot_eq    42          1,711        71          1,734        70
amr_cordic_vec       42          1,650        61          1,702        68
amr_eq_ramp_pilot    58          1,652        43          1,700        71
amr_eq_ramp_rotate   64          1,639        65          1,693        81
amr_eq_rotate        1,574       1,224        116         1,510        84
amr_ch_delay_eq      134         1,561        77          1,652        89
amr_dmp_pack         66          1,646        53          1,704        65
amr_out_buffer       208         1,443        76          1,615        67
amr_frame_ctrl       4,572       1,404        67          1,578        70
amr_regs             3,852       1,292        66          1,539        60
===================  ==========  ===========  ==========  ===========  ==========

The logic that joins the parts of ``amr_eq_pilot``, ``amr_equalizer``,
``amr_channel_est``, ``amr_iq_estimator``, ``amr_fft_core`` and
``amr_frame_detect`` is timed in the synthesis of the whole design only
(section 5.2), and in the layout of section 5.3 on an earlier commit. The
runs shared the machine, so their times vary with its load.

5.2 Full design
---------------

The next table gives the figures of ``make synth`` for ``amr_ofdm_rx``
in the ``make pnr`` of commit da708e1, after its unit runs. Slack is the
synthesis estimate of the layout, with wires, port buffers and a clock
tree included.

=================================  ================
Figure                             Value
=================================  ================
Cells, macros included             1,288,695
Registers                          232,655
Area                               255,708 um2
Worst setup slack, slow corner     23 ps
CPU time                           818 s
Peak memory                        9,952 MB
=================================  ================

The latest path runs inside the equalizer's fine pilot stage
(``u_pilot.u_fine``), from a select register (``sel_z_q``) to a product
register (``ir_q``). On 58bb4f4, before the present reset release, the
same synthesis gave 31 ps on the rotator's leakage product, and a run on
591f0af gave 1 ps on the channel estimator's alignment stage. No timing
exception was added for these paths. Synthesis trades spare time for
area, so the figure moves between runs by some tens of picoseconds.

Every asynchronous reset comes from one register, or from ``rst_n`` in
the reset release, with no gate on the way, and the soft reset holds the
data path through the data inputs of its release registers. The synthesis
of the whole design on da708e1 warns of no reset that can pulse. On
58bb4f4, when each release register reached its block through a gate with
the synchronizer output, it warned for every register with an asynchronous
reset. Recovery and removal at every block are timed in the block runs of
section 5.1. Synthesis also found 7,057 register bits constant and
replaced them by their values, bits without a reset included.

The same ``make pnr`` ran the netlist in the top-level test and from
unknown values, and both passed (verification plan, section 7).

5.3 Whole design in one piece
-----------------------------

The whole design was laid out in one piece once, by ``make pnr
UNIT=amr_ofdm_rx`` on commit 971c147, which precedes the present reset
release. The run covers the logic that joins the parts of a block, the
paths between blocks and the reset nets of the top level, which the unit
runs leave out. Its figures are given in the next table, with slack in
picoseconds.

=================================  ================
Figure                             Value
=================================  ================
Standard cells, with tap cells     1,448,361
Area of cells and macros           267,817 um2
Die area                           648,851 um2
Setup and hold, slow corner        78.4 and 26.7
Setup and hold, fast corner        786.2 and 5.6
Recovery and removal, slow corner  459.0 and 76.7
Recovery and removal, fast corner  1,334.0 and 22.8
Router violations, open nets       0 and 0
Peak memory of a layout step       15.5 GB
Wall time                          6,051 s
=================================  ================

The equivalence check of its routed netlist did not decide. Without a
named reset it found no relation between the registers of the two
designs. With ``rst_n`` held low for four cycles it ran out of its budget
of 3,600 s, at 19.9 GB. The run therefore does not sign off, and it is
not part of a plain ``make pnr``. The final rule check and the constraint
checks of the present corner report were added after it and did not run
on it. The run shared the machine with unit runs.

6. Limits
=========

The following limits hold for the figures above:

- Parasitics are extracted once and read for both corners, so both
  corners see the same wire resistance and capacitance.
- A block run times its ports against the budgets of section 2. On the
  present RTL, paths between blocks are timed only in the synthesis of
  the whole design, and their hold is not checked.
- Reset recovery and removal are timed in the layout runs only, from clock
  tree synthesis on. Synthesis, that of the whole design included, leaves
  them out. The top-level net from ``rst_n`` to the synchronizers and
  release registers is not timed, and the nets from the release registers
  to the blocks are covered only by the input budget of each block run.
- The logic that joins the parts of a block, and the paths between
  blocks, are laid out and timed only in the run of section 5.3, on an
  earlier commit and without a proof of equivalence.
- Each block was laid out from the RTL of the commit in its row.
- A shared module laid out at the parameters of one user stands for the
  instances named in section 4 only.
- The gate-level runs of the verification plan (section 7) use the
  synthesized netlist of the whole design. No routed netlist has been
  simulated.
