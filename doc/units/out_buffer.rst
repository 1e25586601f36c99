..
   ===========================================================================
   out_buffer.rst : amr_out_buffer microarchitecture
   ===========================================================================

=============================
Output buffer
=============================

1. Design
=========

``amr_out_buffer`` holds up to four data symbols and sends them as
AXI4-Stream packets in the order they arrived. A symbol is stored whole
before it is sent. It runs on the full reset ``rst_n``, and takes the soft
reset as the level ``soft_rst``.

The buffer has four slots of 111 words. Each word holds two beats of 369
bits (TDATA, TUSER and TLAST), so the single-port memory is written at
most every other cycle and the free cycles serve the reads. The storage is
given in the next table.

=====================  ==========================  ===========================
Part                   Size                        Memory
=====================  ==========================  ===========================
Symbol slots           444 x 738 bits              ``amr_ram_sp``
Prefetch queue         8 x 377 bits                flops
Output register        369 bits                    flops
=====================  ==========================  ===========================

2. Normal operation
===================

At a symbol's first beat the buffer takes the next slot if one is free.
Two beats are paired into a word and written one cycle after the second,
and a symbol with an odd beat count writes its last beat alone. The slot
becomes readable when its last word is written. Reads go to the oldest
readable slot, one word in every cycle that has no write and room in the
prefetch queue, and a slot is freed when its last word is read. The queue
feeds the output register, which holds TVALID and the payload until the
handshake.

A symbol's first beat leaves 5 cycles after its last beat arrived when the
buffer is empty. With TREADY high, the buffer sends one beat a cycle
between writes, and keeps up with symbols that start 280 or more cycles
apart, whatever their modulation. ``obuf_regs_delivered`` pulses when the
last beat of a symbol is taken.

3. Drops
========

A symbol is dropped whole at its first beat when all four slots are in
use, and its other beats are ignored. A drop marker from the demapper
(``dmp_obuf_sym_beats`` = 0 on a first beat) is counted the same way and
stores nothing. Each dropped symbol gives one ``obuf_regs_dropped``
pulse. Drops that happen in the same cycle are queued and reported one a
cycle.

4. Resets
=========

``rst_n`` clears every slot and the output register at once, so TVALID
falls and a packet may end without TLAST. The next packet starts with the
first-beat bit set. TVALID is also gated by ``rst_n``, so it is low in
reset even when the reset was already low at power-up and no reset edge
has cleared the output register yet.

While ``soft_rst`` is high nothing is taken from the demapper, every slot,
the queue and any read in flight are discarded, and each discarded
symbol counts as dropped. A packet is open from the moment its first beat
is presented until its last beat is taken. An open packet is finished:

- the beat already presented stays as it is until the handshake;
- every later beat up to the symbol's beat count carries TDATA zero,
  every erasure bit set and ``truncated`` set, with the symbol fields of
  the first beat;
- TLAST marks the last of them, and the symbol counts as dropped.

TVALID stays low during the soft reset once no packet is open. The
truncation finishes even when ``soft_rst`` falls before it, and new
symbols are taken from the first cycle after ``soft_rst`` falls.

5. Verification
===============

The ``obuf_stream`` test runs the phases of the next table from random
initial state on seeds 1 to 4. ``rst_n`` is low from time zero with no
falling edge, so TVALID must be low before the first clock edge clears the
random state.

==============================  ============================================
Phase                           Check
==============================  ============================================
Full rate                       Symbols of one length, 280 cycles apart, at
                                5 in 6 beats a cycle, TREADY high. Nothing
                                is dropped.
Random                          30 symbols of mixed lengths with drop
                                markers, TREADY high 85 % of cycles.
Stall                           TREADY low for 1,500 cycles while six
                                symbols arrive. Exactly four are delivered.
Soft reset in a packet          Soft reset after four beats of a packet,
                                with traffic in flight, then a symbol in
                                the first cycle after it.
Soft reset at a first beat      Soft reset while a first beat waits for
                                TREADY.
Full reset in a packet          ``rst_n`` in mid-packet, then three
                                groups of three symbols at the
                                demapper's rate from the first cycle
                                after it. All nine are delivered.
==============================  ============================================

The scoreboard matches every packet to the oldest symbol with its tag,
counts the skipped ones as dropped, compares every beat, and checks the
truncated tail beat by beat. After each phase the drop pulses must equal
the skipped, truncated and marker symbols, and the delivery pulses the
delivered ones. The checker asserts that TVALID is not withdrawn, the
payload is stable while stalled, the first-beat bit opens every packet,
truncated beats are erased, TVALID is low in reset and during a soft
reset with no open packet, and no more than four slots are in use.

Synthesis of the unit alone at the slow corner gives 18,347 cells and meets
the 2,222 ps clock with 87 ps to spare by the layout estimate.
