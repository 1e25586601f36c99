..
   ===========================================================================
   frame_ctrl.rst : amr_frame_ctrl microarchitecture
   ===========================================================================

=============================
Frame controller
=============================

1. Design
=========

``amr_frame_ctrl`` keeps the input-side timebase of the receiver. It owns the
free-running cycle counter that stamps every conditioned beat, turns each
detected or predicted sync into the slots of a superframe, and issues the
delay-line markers, the estimator captures and the corrector arming for
those slots. It also combines and checks the header, runs the lock states
and accounts for every data symbol it frames. The unit is split into seven
modules, listed in the next table.

=====================  ======================================================
Module                 Content
=====================  ======================================================
``amr_frame_ctrl``     Cycle counter, detection register, estimate
                       attribution and arming, events, front-end controls
``amr_ctrl_sched``     Slot schedule, markers, captures, sync prediction
``amr_ctrl_timing``    Timing accumulator, window moves, slot numbers, slips
``amr_ctrl_state``     Lock states, loss counters, watchdog
``amr_ctrl_evm``       EVM results held for their header's verdict
``amr_ctrl_header``    Descrambling, combining, CRC-16 and field check
``amr_ctrl_account``   Superframe-number base and symbol drops over soft
                       resets
=====================  ======================================================

All control flops except those of ``amr_ctrl_account`` are reset by the
data-path reset, so a soft reset returns the unit to SEARCH with the cycle
counter at zero. ``amr_ctrl_account`` is reset by ``rst_full_n`` only and
sees the soft-reset bit itself.

2. Timebase and schedule
========================

2.1 Slots
---------

Sample index s of lane l in the beat with stamp c is 8c + l, modulo 2^19.
The schedule holds the nominal first sample P of the current slot and steps
through the slot map of the specification. It creates the next slot in the
cycle whose stamp is floor(P_next / 8), where P_next = P + 2,304. The pair
takes two slots, a midamble pair follows data symbols 64, 128 and so on when
more follow, and the slot after the last data symbol is the next sync. A
superframe whose sync is detected is created from its sync end E instead,
with P = E for its pair.

The fields of each descriptor are set as given in the next table.

================  ==========================================================
Field             Value
================  ==========================================================
sf_seq            Local count, 0 for the first superframe after reset
slot_type         PAIR, PAIR2, CE, HDR or DATA. SYNC slots get no marker.
midamble          Set on both slots of a midamble pair
lower_half        Set on odd midambles (the first, third and so on)
data_index        DATA: the symbol number. Midamble: the number of the next
                  data symbol. Preamble pair, CE and HDR: 0.
last_data         Set on data symbol N_data - 1
erase             Set on a slot created while a slip waits
cfg_n_data        N_data copied when the superframe is created
cfg_mod_mask      Modulation mask copied when the superframe is created
coef_id           0, stamped by the corrector
est_rejected      0, stamped by the corrector
backoff           Back-off copied when the superframe is created
slot_num          Slot count since the acquisition from SEARCH, modulo 256
win_offset        W of the slot minus W of the superframe's pair
epoch             Slip moves since the acquisition, modulo 4
prefix_short      Set on a slot whose -1 move wraps the lane from 0 to 7
lock_first        Set on every slot of the superframe acquired from SEARCH
================  ==========================================================

N_data, the modulation mask and the back-off are copied from the active
configuration in the cycle the superframe is created. An N_data of 0 is
taken as 1 and one above 1,024 as 1,024.

2.2 Markers
-----------

A slot's marker carries stamp floor((P - b) / 8) and phase (P - b) mod 8,
with b the back-off of the superframe. A slot with ``prefix_short`` set
carries a stamp one higher. It is issued 96 cycles after the
stamp floor(P / 8) of the slot's nominal start. The lag exists because a
sync is reported up to 71 cycles after its end, and the pair marker of a
newly detected superframe must not be overtaken by a marker of the
schedule it replaces. At a rebase, a waiting marker whose stamp lies before
the new pair's stamp is issued at once, so that the slot drains. One at or
after that stamp is dropped, and so is the first marker of a predicted
superframe that the rebase replaces.

Markers therefore leave in increasing stamp order, at most 128 cycles after
their stamp, with at most five outstanding. As a guard, a marker whose
stamp is not above the last one issued since the schedule last started, or
that is more than 1,100 cycles old, is dropped. The order guard is cleared
whenever the schedule stops, because the stamps are compared as signed
16-bit differences and after 2^15 cycles in SEARCH every new stamp would
look older than the last one issued.

2.3 Captures
------------

The capture of every pair, preamble or midamble, is started in the cycle
whose stamp is floor((P + 512) / 8) - 4, which is P / 8 + 60 rounded down.
``ctrl_est_lower_half`` follows the pair's ``lower_half``. The coarse offset
is the detector's for a detected or confirmed preamble. For a midamble, and
for a predicted preamble whose sync was not confirmed before the capture,
it is the last accepted eps_hat rounded to the coarse format
((eps_hat + 8) >> 4). The estimator then reads its bins at the integer
part, and its offset check compares against the full estimate rather than
an integer, which a fractional offset near 0.5 would otherwise fail.

``ctrl_est_acquire`` is high from SEARCH until the first capture start after
it, so that it marks the capture of a pair acquired from SEARCH, whose
estimate takes no loop rate.

2.4 Timing accumulator
----------------------

``amr_ctrl_timing`` holds the difference D = A - W (24 bits, 16 fractional)
rather than A, because only D and W relative to a CE window are used. W is
a 16-bit count that wraps. D + r is registered every cycle, and the move
of a slot being created is taken from that register, so a report or slot
that changed D in the cycle before is seen one slot later. The same
create cycle writes D + r minus the move, formed from the live D.

A report passes three steps. The first registers it. The second looks up
the superframe's CE entry and forms r (c - s) and D_CE + (W_CE - W) + tau,
where D_CE is D as the CE slot was created, so that A_CE = D_CE + W_CE. The
third adds them into D and takes r rounded to 16 fractional bits as the new
advance. A slot created during the second or third step changes W or c,
so the second step is repeated. A report waits in the third step while a
slip waits and is then dropped if its slot number lies before the slip's
move, which is tracked for 63 slots after each move. The record is
cleared when the schedule stops and at an acquisition from SEARCH, because
the slot count restarts there.

The CE entries (W taken at the pair, D taken at the CE slot) of four
superframes are held, indexed by the low bits of sf_seq with the whole
number as a tag. An entry is valid from its CE slot on. An acquisition from SEARCH clears
D, W, r, the slot count, the epoch and the table. A rebase while locked
clears D only.

A confirmed sync registers its offset E - P (3 bits), and D is captured as
each preamble PAIR slot is created. Two free-running stages form
d = (E - P) - D_P and d / 4 rounded half up, which are settled long before
the CE slot. The cycle after a CE slot created with a confirmation pending
adds the correction to D and to the D_CE of all four entries. A report in
its second or third step at that cycle repeats the second step, as for a
slot. The direction of the latest hysteresis move is kept, and a move
against it compares D + r with ±7/8 instead of ±5/8.

3. Syncs and estimates
======================

3.1 Sync prediction
-------------------

When the schedule enters the sync slot after the last data symbol, it
predicts the next pair at P_sync + 2,304 and opens a confirmation window,
which closes 104 cycles after the predicted pair's stamp, one prefix plus
the detector's longest report latency. A detection is
handled by the rules of the next table.

=====================================  ======================================
Detection                              Action
=====================================  ======================================
In SEARCH, enabled                     New superframe from E, ACQUIRE
Window open, within 2 samples          Confirmed, predicted timing kept
Window open, within 256 samples        Rebase to E. The predicted superframe
                                       keeps its number when none of its
                                       markers has left.
Otherwise, in ACQUIRE, TRACK or        Rebase to E (far-off sync)
HOLDOVER
Disabled                               Ignored
=====================================  ======================================

A window that closes without a detection counts a missing sync. A
detection that arrives while the state passes through LOST is held until
SEARCH and then acquired.

3.2 Estimates
-------------

A capture stays open until its result arrives. A result that arrives less
than 512 cycles after the latest capture start cannot be that capture's,
so it belongs to one the latest start replaced, and it is only counted.
Results in SEARCH or LOST are also only counted.

An accepted result is armed in the next cycle: ``ctrl_corr_arm`` with the
set, ``ctrl_corr_keep`` set when any reject bit is set, and
``ctrl_corr_set_id``. The set id counts up by one for every set that is not
kept, and a kept set repeats the current id. ``ctrl_eq_loop_clear`` pulses
with every arm that is not kept. A rejected first estimate is still armed
with keep, so the corrector marks the symbols already scheduled as
``est_rejected``.

4. States
=========

The states change as given in the next table. A count limit of 0 disables
its rule.

=====================================  ======================================
Event                                  Effect
=====================================  ======================================
Detection in SEARCH                    ACQUIRE
Accepted estimate rejected, no         LOST
earlier passing estimate since
SEARCH
Passing estimate of a far-off sync     ACQUIRE, ``lock_lost`` pulse
in TRACK or HOLDOVER
Header passes in ACQUIRE, for the      TRACK
acquired superframe or a later one
Missing sync                           HOLDOVER, or LOST when holdover_max
                                       superframes have already been missing
Confirmed or re-timed sync in          TRACK, or ACQUIRE when no header has
HOLDOVER                               passed since the acquisition
hdr_fail_max failed headers in a row   LOST
evm_loss_count data symbols with       LOST
``evm_loss`` in a row (section 4.1)
Either count completed by a verdict    ACQUIRE, ``lock_lost`` pulse
or result of an earlier superframe
after the sync of the one being
created was timed
watchdog cycles without progress       LOST, ``watchdog`` pulse
``cfg.enable`` low                     LOST
LOST                                   SEARCH in the next cycle
=====================================  ======================================

Progress is a confirmed, re-timed or far-off sync, a passing estimate or a
passing header. Every entry into LOST pulses ``ctrl_regs_lock_lost``. A
loss of lock therefore reaches SEARCH two cycles after its cause, inside
the bound of 16 cycles.

4.1 EVM results
---------------

Only data symbols with an EVM of their own enter the EVM-loss count, and
the equalizer marks the others with ``evm_none``. The first data symbol's result
leaves the equalizer before its header's soft bits have been checked, so
``amr_ctrl_evm`` holds each result until the verdict of its superframe is
known. Verdicts are kept for the last four superframes, indexed by the low
bits of sf_seq with the whole number as a tag, and a verdict of a later
superframe also decides an earlier one, whose header then counts as
failed. A result whose verdict is known and that finds no earlier result
waiting passes in the cycle after the status, as before. Others wait in
a queue of four in arrival order. While ``hdr_fail_max`` is above 0, a
result of a failed header leaves the queue without reaching the counter.
The queue is cleared whenever lock is not held.

A loss-of-lock verdict is late when the header verdict that completes the
header-failure count, or the EVM result that completes the EVM-loss run,
belongs to a superframe other than the one being created and that
superframe's sync was confirmed, re-timed or taken as far off since its
SYNC slot was created (``sync_timed_q``, cleared at each SYNC slot and
whenever lock is not held). A late verdict enters ACQUIRE instead of LOST
and restarts the holdover, header-failure and EVM-loss counts, while the
watchdog and the passing-set flag run on. In the next cycle
``amr_ctrl_evm`` clears its queue and sets a floor at the superframe being
created, and results of older superframes that arrive later are dropped.
The floor is released by the first result at or past it, so that sf_seq
can wrap.

5. Slip
=======

A status from the equalizer or the channel estimator with a non-zero
``slip`` in ACQUIRE, TRACK or HOLDOVER is taken when no slip waits, its
descriptor's epoch is the current epoch and its sf_seq is that of the
superframe whose slots the schedule is creating, and ``ctrl_regs_slip``
pulses. From the cycle that creates a SYNC slot, that superframe is the next
one, whose number the following PAIR slot takes. A report of the old
superframe taken later would move the next superframe's HDR slot but not its
CE slot. The equalizer's report is taken first when both arrive together. A
report from an older superframe comes from a symbol whose superframe has no
slots left to create, or from the cut-off symbols of a far end that
restarted, so it is ignored. A slip of +1 means that the far end's symbols
now arrive one sample later. The next SYNC, HDR or DATA slot created starts
at P + slip, in place of any accumulator move there, and every later slot
and the predicted sync move with it. The epoch advances at that slot. Slots
created while the slip waits carry ``erase``. Symbols marked before the move
carry the old epoch, and their reports are ignored.

6. Header check
===============

The header check is a five-stage pipeline, with the verdict valid five
cycles after the last LLR beat. The stages are given in the next table.

=======  ===================================================================
Stage    Work
=======  ===================================================================
1        Tone d = index + lane, scrambler bit HDR_SCR[d], signed LLR negated
         where the bit is 1, zero for erased lanes and d >= 1,024
2        Sixteen copies summed in 64 accumulators of 10 bits, cleared by
         the first beat
3        Bit i is 0 when its sum is positive and 1 otherwise, W[63 - i] =
         bit i
4        CRC-16 over W[63:16], lookup of the superframe's N_data and mask
5        Verdict: CRC, N_data - 1 in W[63:54], modulation W[53:51] allowed
         by the mask (codes 6 and 7 never are)
=======  ===================================================================

The N_data and mask copies are kept for the last four superframes,
indexed by the low bits of sf_seq, because the header of a superframe is
checked after up to two later ones have been created.

7. Front-end controls and events
================================

``ctrl_cond_dc_freeze`` is high in every state but SEARCH, because the DC
estimate then comes from each sync slot. ``ctrl_cond_gain_allow`` is high
in SEARCH, and otherwise inside DATA slots only. It is registered and
follows the slot start by two cycles. A sync report pulls it low in the
next cycle and holds it low for 576 cycles. ``ctrl_regs_sf_boundary`` pulses when the
schedule enters a sync slot and when a detection creates a superframe.
``ctrl_regs_apply_now`` is high while disabled or in SEARCH.
``ctrl_regs_sf_created`` pulses one cycle after the schedule creates a new
superframe, with its ``sf_seq`` in ``ctrl_regs_sf_created_seq``, so that
the registers keep that superframe's copy of the back-end configuration.
It is the same pulse that writes the header check's N_data copy.
``ctrl_cond_sync_start`` pulses two cycles after the schedule creates a
sync slot, and never for a superframe created from a detection. The input
conditioning clears its gain-step compensation there.
``ctrl_regs_sync_found`` pulses for every detection, ``ctrl_regs_est_done``
for every result and ``ctrl_regs_est_rejected`` for every rejected result.

8. Symbol accounting
====================

The schedule pulses ``sched_sym_framed`` for every DATA slot it creates and
``sched_sym_abandoned`` for every DATA marker that leaves the pending
register without being issued (lock lost, disable, a rebase that replaces
it, or an order or age guard). The delay line and the aligner report DATA
slots that give no window, and the FFT reports DATA windows its output
buffer drops. ``amr_ctrl_account`` keeps the count of framed
symbols that have not reached the output buffer (the first beat of a
symbol at the buffer's input, as the buffer itself counts it). Lost slots
leave that count and join a queue of drops, and a soft reset moves the
whole count into the queue. The queue sends one drop a cycle on
``ctrl_regs_sym_dropped`` in cycles without a drop from the output buffer,
which passes through, so the SYM_DROPPED counter sees at most one event a
cycle.

The FFT also reports every window it drops, with its descriptor. Each
report pulses ``ctrl_regs_win_dropped`` a cycle later, and a midamble's T2
report also pulses ``ctrl_regs_refresh_skipped``, which the top level adds
to the channel estimator's CH_REFRESH_SKIPPED event. A dropped CE window
leaves its superframe number in a register, and the verdict of that
superframe's header leaves with ``ok`` cleared. The register is cleared by
any verdict of that superframe or a later one. A dropped HDR window leaves
its number in a second register, which becomes a failing verdict in the
next cycle without a verdict from ``amr_ctrl_header``. The verdict port is
registered after these rules, one cycle after the header check's own
verdict register, which keeps the comparison off the state machine's
paths. The extra cycle stays inside the demapper's bound of 10 cycles
after the last header soft bit. Both failures reach the
demapper, the state machine and the HDR_FAIL event like any other header
failure.

The superframe-number base that keeps TUSER sf_seq and STATUS.SF_SEQ rising
across a soft reset is held here too. It adds the schedule's count plus one
at each rise of the soft-reset bit, and a packet keeps the base of its
first beat.

9. Verification
===============

The tests are listed in the next table. Every test runs with
the checker ``amr_frame_ctrl_checker`` bound in, from a random two-state
start, on seeds 1 to 3.

=====================  =========================================================
Test                   Checks
=====================  =========================================================
``ctrl_sched``         Four superframes with N_data 1, 64, 65 and 130 in random
                       order and a random back-off. Every marker (stamp, phase,
                       descriptor) and every capture (cycle, half, coarse,
                       acquisition mark on the first only) is
                       compared with the slot map, as are the front-end controls
                       (gain steps blocked in sync slots and just after a sync
                       report) and the boundary count.
``ctrl_timing``        A far end drifting by -0.046 and +0.046 sample a slot,
                       with an ideal equalizer stand-in that reports its timing
                       against each superframe's CE symbol 1,700 cycles after
                       each HDR and DATA marker. 40 short superframes (N_data 1
                       and 2) and two with midambles (N_data 130) each way, one
                       rate whose third move falls due on a midamble's PAIR2,
                       and a slip of +1 under drift that the stand-in reports
                       with the first symbol after it, together with a timing
                       report that holds the step. Every marker stays within one
                       sample of the far end's timing since the first CE, never
                       moves on PAIR, PAIR2 or CE, moves only towards the far
                       end and never back (the slip's own move aside), and
                       carries the right slot_num, win_offset, epoch, erase,
                       lock_first and prefix_short (a lane wrap is required). No
                       sync is re-timed, no lock is lost, and the slip gives
                       exactly one move up.
``ctrl_header``        60 headers with random fields, amplitude, noise and up to
                       30 % erasures, bit errors and field mismatches. Verdict
                       and latency against a model with its own table CRC.
``ctrl_recovery``      Rejected first estimate, holdover to LOST, a sync up to
                       one prefix off, a far-off sync, EVM loss inside the next
                       sync slot (SEARCH), a late EVM loss after the next sync
                       was confirmed (ACQUIRE on that superframe, no LOST or
                       SEARCH, all its DATA slots framed), watchdog, reset
                       in mid-traffic with a sync in the first cycle after it,
                       header failures completed before the next sync was
                       confirmed (SEARCH) and after it (ACQUIRE on that
                       superframe as for the late EVM loss), a rejected
                       estimate while tracking, a sync reported while the
                       state passes through LOST, the two-sample tolerance,
                       slips inside and outside a pair, a slip reported by an
                       older superframe, a slip of the old superframe reported
                       in the cycle that creates the next SYNC slot and later
                       inside that slot, which must move nothing, a disable
                       beside a DATA slot whose marker waits, which must count
                       one drop, slips from both reporters across epochs, a
                       far end that returns 40,000 to 56,000 cycles after lock
                       was given up by holdover or by a disable, whose
                       superframes must be framed as laid out, and FFT window
                       drops: a CE and a header window dropped in
                       different superframes, whose headers must fail (the
                       header one within three cycles of the drop) while every
                       other header passes and the lock holds, and a midamble
                       T1 and T2 drop that must count one skipped refresh and
                       four dropped windows. The drop scenario fails on the
                       controller without the drop rules. EVM results are
                       sent as data symbols of a superframe whose header
                       passed, and around a failed header, whose results
                       must neither count nor restart the count. A result
                       sent before its own header's verdict must take
                       effect only after it. With N_data of 3 that verdict
                       comes after the next sync, so the run ends late.
``ctrl_account``       ``amr_ctrl_account`` alone with stand-ins: random framed
                       symbols that arrive, are lost by one of four reporters
                       or are in flight at random soft resets, with random
                       output-buffer drops. The drop count, STATUS sf_seq and
                       the packet sf_seq are checked exactly.
``ctrl_late_result``   A midamble's estimator result at N_data 65 that arrives
                       570 cycles after T2, and 2, 1 and 0 cycles before, and 1,
                       2, 363 and 511 cycles after the next capture start. The
                       earlier ones are applied, the later ones counted only,
                       and the next preamble's result is always applied with
                       lock held.
``ctrl_slip_restart``  A slip of +1 in superframe 1, then loss of lock by a
                       missing sync and by a disable, and a new lock a few
                       thousand cycles later. The timing report of the new
                       superframe's HDR slot (slot 3, below the slot of the
                       slip move) carries a tau of 0.7 to 1.3 sample and a
                       rate of 0, and must move the last DATA window up by
                       one sample. Every marker of the new superframe is
                       compared in full, slot_num and lock_first included.
                       The test fails on a controller that keeps the slip's
                       slot number across the new lock.
=====================  =========================================================

The proofs in ``formal/`` are run by ``formal/run.sh``, which fails unless
every one passes. They are listed in the next table.

================  ===========  =======  ======================================
Proof             Mode         Depth    Design and property
================  ===========  =======  ======================================
``ctrl_return``   k-induction  24       ``amr_ctrl_state``: bounded return to
                                        SEARCH
``obuf_order``    bounded      12       ``amr_out_buffer``: exactly the
                                        accepted symbols leave, whole and in
                                        order
================  ===========  =======  ======================================

``ctrl_return`` runs ``amr_ctrl_state`` with every input free, a fixed
configuration and a watchdog limit of at most 12 cycles. It proves that a
loss of lock reaches SEARCH within 16 cycles, that LOST lasts one cycle,
that a disabled controller is in SEARCH or LOST, that only the five named
states occur, and that the watchdog fires within its limit. The checker
asserts the same properties as concurrent SVA in simulation, together with
the marker order, the 1,100-cycle marker deadline, at most eight
outstanding markers, a verdict within eight cycles of the last header
beat and a failing verdict within three cycles of a dropped HDR window.

``obuf_order`` feeds ``amr_out_buffer`` tagged symbols of one to three
beats with random gaps and a random TREADY, and holds the soft reset low.
A stand-in for the RAM wrapper keeps only the two words a slot uses with
such symbols and the bits the proof reads. The proof checks that every
packet starts with its first beat, carries its symbol's beats in order and
ends with TLAST on the last, that the first beats follow the order in which
the buffer accepted its symbols with none lost or repeated, and that TVALID
and the beat hold until the handshake. Cover runs reach a full buffer in 5
cycles and a reused slot in 6, well inside the depth. Deeper runs grow too
slowly for the regression.
