..
   ===========================================================================
   coverage.rst : line and branch coverage of the RTL
   ===========================================================================

=================
Coverage
=================

1. Measurement
==============

The project simulator counts no line or branch coverage, so the target
``make coverage`` (``scripts/coverage.py``) builds every test folder again
with Verilator 5.052 and runs it on the first seed of its ``seeds`` file.
Line coverage counts every statement line of a block that was entered.
Branch coverage counts every arm of an ``if``, ``case`` and conditional
operator. Cover properties are counted as well. Toggle coverage is off.

Each run uses the options in the next table.

=========================================  =================================
Option                                     Purpose
=========================================  =================================
``--binary --timing``                      Testbench with delays and events
``--assert``                               Concurrent and immediate
                                           assertions enabled
``--coverage-line --coverage-user``        Line, branch and cover property
                                           counters
``--output-split-cfuncs 2000``             Long generated functions split
                                           to shorten the compile
``+verilator+seed+N``                      Seed of the test
``+verilator+rand+reset+2``                Random initial state of every
                                           variable
``+verilator+error+limit+1000``            Run goes on after an error
=========================================  =================================

A run passes when it exits with 0, prints ``TEST PASSED`` and logs no
error. Only passing runs are merged (``verilator_coverage --write``). A
failing run keeps its data in ``failed.dat`` for diagnosis, and
``scripts/coverage.py --report-only --with-failed`` merges it into a report
that is not a pass. Warnings go to ``build/coverage/<test>/build.log``.

The figures cover the files under rtl/ except rtl/common/macros/, which
holds simulation models of the memory macros. A point inside a module with
several instances counts as hit when any instance hit it. Test folders
whose file list holds no RTL (the model tests) are not built.

The top-level tests differ only in their ``test.sv``. Tests with the same
file list otherwise are built once, with each test package renamed and the
test chosen by ``+TEST``, because one build of the whole design takes most
of the target's time. Include folders do not part a group: its build takes
the folders of all its tests, unless a file name stands in two of them. Every test still runs on its own seed in its own
process. The full-length runs listed in dv/tests/long.list are left out,
as in ``make test``, except a long run given with seed ranges, which runs
its own seeds file in both.

The shared builds split the compile jobs between them. A build
that reaches its time-out is stopped together with its compile jobs.
The target fails when a test does not build, and names the first error
line of the build's log, and when a test fails, and names the first
failure line of the run's log,
unless its run is listed in dv/tests/known_fail_coverage.list, or the test
is listed without seeds in dv/tests/known_fail.list, and every failure line
of its log matches the listed failure (verification plan, section 5.8). It
also fails when line or branch coverage is below 90 %, when an exclusion
has no reason or its quoted text no longer stands on its first line, and
when a cover
property of a bound checker is hit by no test and not listed in
dv/tests/known_fail_coverage.list. A listed run that passes, a listed seed
other than the one that the build runs, and a listed cover point that is
hit fail the target as well, so that the list stays true. Merged data
that holds no line or branch of rtl/, or a line that the script cannot
read, also fails it. Only the data of the tests of the current run is
merged. The format of
both lists is given in the verification plan (section 5.8). The report is
written to build/coverage/report.txt and the missed lines and branches of
each file to build/coverage/uncovered.txt.

2. Results
==========

The figures in the next table were measured by ``make coverage`` in a
clean-clone CI run on commit ee78821, on eight cores shared with other
simulation jobs, over the 128 runs that passed.

==============  ===============  ========  ===============  ========
Unit            Lines            %         Branches         %
==============  ===============  ========  ===============  ========
input_cond      124 / 124        100.0     45 / 45          100.0
frame_detect    287 / 287        100.0     239 / 239        100.0
delay_line      30 / 30          100.0     40 / 40          100.0
iq_estimator    719 / 725        99.2      305 / 318        95.9
corrector       100 / 100        100.0     57 / 58          98.3
symbol_align    49 / 49          100.0     24 / 24          100.0
fft             347 / 347        100.0     119 / 119        100.0
channel_est     412 / 418        98.6      257 / 258        99.6
equalizer       717 / 749        95.7      403 / 406        99.3
demapper        250 / 250        100.0     101 / 102        99.0
out_buffer      86 / 86          100.0     51 / 52          98.1
frame_ctrl      465 / 465        100.0     226 / 231        97.8
regs            259 / 259        100.0     50 / 50          100.0
top             27 / 27          100.0     0 / 0            100.0
common          121 / 121        100.0     116 / 116        100.0
other           67 / 67          100.0     64 / 64          100.0
Total           4,060 / 4,104    98.9      2,097 / 2,122    98.8
==============  ===============  ========  ===============  ========

Both figures clear the 90 % target. The row "other" holds the input
conditioning's DC fit (``amr_cond_dc_fit``), whose name matches no unit
pattern of the script. Six test folders fail under Verilator, and their
data is left out of the figures. det_first_path_rule, top_drift_short2_draw
and top_sync_step_m3_draw fail in the project simulator too and are listed
in dv/tests/known_fail.list. est_acquire, top_drift_short2 and
top_sync_step_m3 fail on the stimulus that the coverage build draws, and
are listed with their reasons in dv/tests/known_fail_coverage.list. One cover
point, ``c_fit_dropped``, is not reached by a passing run and is listed
there too.

3. Exclusions
=============

Exclusions are kept in dv/coverage_waivers.txt, one a line, as a file
pattern, then the word ``return`` or a line or range followed by the quoted
text of its first line, and a reason. ``make coverage`` fails when that
text no longer stands on the line, so an exclusion that an edit has moved
off its point never takes another one out. They fall
into the three groups of the next table, with the points that each took out
of the run of section 2 (``build/coverage/report.txt``). Three ranges match
no point in that build and are kept for other Verilator releases.

=============================  ==========  =================================
Group                          Points      Reason
=============================  ==========  =================================
Return statements              172         Verilator 5.052 never counts an
                                           ``if`` or ``case`` arm whose
                                           first statement is a ``return``
Constant functions             71          Functions that only set a
                                           localparam run at elaboration
                                           and never in simulation
Default state arm              0           amr_ctrl_state loads only its
                                           five named states
=============================  ==========  =================================

Note that the first group hides the saturation arms of the rounding
functions in the estimator, channel estimator, equalizer and demapper.
Whether these arms are reached is not measured.

4. Cover points
===============

Every cover property of a bound checker is counted, and each is reached by
a passing run. The cover points of the test plan and their hits over all
passing runs are given in the next table.

======================  ======
Cover point             Hits
======================  ======
c_stall_mid_packet      3,739
c_truncated             2
c_erased_symbol         154
c_rejected_estimate     18
c_gain_step             26
======================  ======
