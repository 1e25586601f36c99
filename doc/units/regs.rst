..
   ===========================================================================
   regs.rst : amr_regs microarchitecture
   ===========================================================================

=============================
Register block
=============================

1. Design
=========

``amr_regs`` is the APB4 slave of the block. It holds the staged and the
active configuration, the copies kept for each superframe, the control
register, the 32-bit event counters, the
error log and the interrupt registers, and it reads the controller's
status. It runs on ``clk`` with the synchronized and released ``rst_n``
and is not cleared by the soft reset. The register map is section 5 of
the interface specification. The unit is split into the modules of the
next table.

=======================  ==================================================
Module                   Content
=======================  ==================================================
``amr_regs``             APB decode, configuration, status, interrupts
``amr_regs_counters``    Twenty saturating counters
``amr_regs_log``         Pending event bits and the 16-entry log FIFO
=======================  ==================================================

2. APB timing
=============

The unit's ``rst_n`` comes from the reset synchronizer of the top level
and a release register, which end the reset at the third rising edge of
``clk`` after ``rst_n`` of ``amr_ofdm_rx`` is released. PREADY is low while
the unit is in reset and rises at the fourth edge. An access set up before
then waits, and every later access completes in its first access cycle. Read data and the error are registered in the setup phase, so the
access phase drives PRDATA from a flop. A read has its side effect, the
log pop, and a write its effect at the end of the access phase. PRDATA is
zero outside access phases.

3. Configuration
================

A write goes to the staged copy, which is what a read returns. The active
copy, ``regs_cfg``, takes the staged copy at every ``ctrl_regs_sf_boundary``
pulse and in every cycle that ``ctrl_regs_apply_now`` is high. The enable
bit of ``regs_cfg`` comes straight from CTRL and is not staged, so that
disabling takes effect at once. The soft reset bit is a level and holds
until software clears it. The unit gives the bit (``regs_soft_rst``) and
the value it takes at the next rising edge (``regs_soft_rst_next``). The
top level holds the data path in reset from the next value, so that the
reset starts at the edge that completes the write that sets the bit.

The equalizer and demapper groups are also kept in four copies, one for
each superframe that may still have symbols behind the delay line, and
leave as ``regs_sf_eq`` and ``regs_sf_dmp``. ``ctrl_regs_sf_created``
pulses one cycle after the schedule creates a superframe, with its
``sf_seq`` in ``ctrl_regs_sf_created_seq``, and writes copy
``sf_seq`` mod 4. The copy is taken from a register that holds the active
groups one cycle late, so it holds the values of the creation cycle, the
same that gave the superframe its N_data. The copies are reset to the
reset configuration and are not touched by the soft reset.

The reset values of the configuration are given with the register map.
Those of the detector and the input conditioning are the values proposed in
their unit notes. The others were chosen from the specification and are to
be confirmed by the unit designers.

4. Counters, log and interrupts
===============================

The event inputs are registered once. They come from ``unit_regs_events``
and, for WIN_DROPPED, from ``ctrl_regs_win_dropped``. Each counter adds its event's step
(the number of saturated lanes for SAT, otherwise 1) and saturates at
0xFFFF_FFFF. The log takes the event types listed in the register map. An
event sets its type's pending bit, and the lowest pending type is written
to the log in the next cycle with the status sf_seq of that cycle, so one
entry is written a cycle. The interrupt status bit of an event is set one
cycle after the event input.

5. Verification
===============

``regs_apb`` checks every register against a model typed from the
register map and against the C header, which it reads through a DPI-C file
(``dv/tests/regs_apb/regs_header.c``) that includes
``sw/amr_ofdm_rx_regs.h``. It covers reset values, reads and writes with
random strobes, read-only and unmapped addresses with PSLVERR, shadowing at
the boundary and at once with ``apply_now``, a boundary in the cycle of a
write, the copies by superframe with the creation report zero to three
cycles after a boundary, status fields, counters with random events, a clear meeting an
event, saturation, the log with overflow, interrupts with W1C meeting an
event, and ``rst_n`` in the access phase followed by an access in the first
cycle after it. At every edge out of reset it checks that the soft reset bit
takes the next value given before the edge. The checker ``amr_regs_checker`` asserts the APB4 rules and
the interrupt level.
