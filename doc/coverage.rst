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
of the target's time. Every test still runs on its own seed in its own
process. The full-length runs listed in dv/tests/long.list are left out,
as in ``make test``.

The target fails when a test fails or does not build (unless it is listed
in dv/tests/known_fail.list or dv/tests/known_fail_coverage.list), when line or branch coverage is below 90 %,
when an exclusion has no reason, or when a cover property of a bound checker
is hit by no test and not listed in dv/tests/known_fail_coverage.list,
each listed one with its reason. The report is written to build/coverage/report.txt and
the missed lines and branches of each file to build/coverage/uncovered.txt.

2. Results
==========

The figures in the next table were measured by ``make coverage`` on eight
cores, over the 22 runs that passed. The shared top-level build took 12
minutes and the longest top-level run 26 seconds.

==============  ===============  ========  ===============  ========
Unit            Lines            %         Branches         %
==============  ===============  ========  ===============  ========
input_cond      88 / 91          96.7      39 / 42          92.9
frame_detect    176 / 176        100.0     147 / 147        100.0
delay_line      29 / 29          100.0     38 / 38          100.0
iq_estimator    383 / 383        100.0     199 / 209        95.2
corrector       98 / 98          100.0     55 / 56          98.2
symbol_align    46 / 46          100.0     22 / 22          100.0
fft             288 / 288        100.0     126 / 126        100.0
channel_est     255 / 263        97.0      124 / 147        84.4
equalizer       194 / 196        99.0      90 / 94          95.7
demapper        221 / 221        100.0     86 / 90          95.6
out_buffer      86 / 86          100.0     51 / 52          98.1
frame_ctrl      263 / 265        99.2      122 / 127        96.1
regs            240 / 240        100.0     44 / 44          100.0
top             34 / 34          100.0     10 / 10          100.0
common          121 / 121        100.0     138 / 138        100.0
Total           2,522 / 2,537    99.4      1,291 / 1,342    96.2
==============  ===============  ========  ===============  ========

Both figures clear the 90 % target. Nine test folders fail under Verilator
(ch_eq, cond_basic, ctrl_sched, dly_basic, dmp_llr, obuf_stream, top_e2e,
top_recovery and top_stall), although all but top_e2e and top_stall pass
in the project simulator. Their data is left out of the figures, and the
cover points that only they reach are not hit. Both are known issues,
listed with their reasons in dv/tests/known_fail_coverage.list.

3. Exclusions
=============

Exclusions are kept in dv/coverage_waivers.txt, one a line, as a file
pattern, a line, a range or the word ``return``, and a reason. They fall
into the three groups of the next table.

=============================  ==========  =================================
Group                          Points      Reason
=============================  ==========  =================================
Return statements              99          Verilator 5.052 never counts an
                                           ``if`` or ``case`` arm whose
                                           first statement is a ``return``
Constant functions             102         Functions that only set a
                                           localparam run at elaboration
                                           and never in simulation
Default state arm              2           amr_ctrl_state loads only its
                                           five named states
=============================  ==========  =================================

Note that the first group hides the saturation arms of the rounding
functions in the estimator, channel estimator, equalizer and demapper.
Whether these arms are reached is not measured.

4. Cover points
===============

Every cover property of a bound checker is counted. The cover points of the
test plan and their hits in the passing runs are given in the next table.

======================  ======  ===========================================
Cover point             Hits    Note
======================  ======  ===========================================
c_stall_mid_packet      0       Hit only in the failing run of top_stall.
                                top_e2e does not reach it on seed 1.
c_truncated             1       top_reset
c_erased_symbol         1       top_slip_late (top_recovery fails)
c_rejected_estimate     0       Hit only in the failing runs of
                                top_recovery and top_stall
c_gain_step             9       top_reset
======================  ======  ===========================================

No test reaches c_input_gap of amr_frame_detect. The cover points
c_full_drop and c_truncation (amr_out_buffer), c_status (amr_equalizer)
and the five of amr_input_cond are reached only by unit tests that fail
under Verilator.
