..
   ===========================================================================
   common.rst : shared memories, codes and arithmetic blocks
   ===========================================================================

=============================
Common blocks
=============================

1. Overview
===========

The common blocks are shared by several units. They are the two RAM
wrappers with their macro models, the SECDED encoder and decoder, two
pipelined CORDIC engines, a reciprocal, an integer square root, a
synchronous FIFO, and the reset synchronizer and release register
(section 8). Every pipelined block accepts one operand per cycle,
has a fixed latency and a reset only on its valid chain. Its datapath
registers load only when their stage is valid and have no reset.

The blocks are listed in the next table with their latency at the
default parameters.

================  ==============================  ==========================
Module            Function                        Latency (cycles)
================  ==============================  ==========================
amr_ram_sp        Single-port RAM                 1 (read)
amr_ram_1r1w      One-read one-write RAM          1 (read)
amr_secded_enc    SECDED encoder                  0 (combinational)
amr_secded_dec    SECDED decoder                  0 (combinational)
amr_cordic_vec    Magnitude and angle             ANG_W + 5 (21)
amr_cordic_rot    Vector rotation                 IN_W + 5 (23)
amr_recip         Reciprocal                      7
amr_sqrt          Integer square root             (IN_W + 1) / 2 (16)
amr_fifo          Show-ahead FIFO                 1 (push to head)
================  ==============================  ==========================

The file list also holds ``amr_corr_sincos_table``, the combinational
first octant of cosine and sine written by ``scripts/gen_nco_table.py``,
which the corrector's NCO and the input conditioning's DC fit both read.

Each pipelined module holds its latency in a localparam ``LATENCY``.
The file list ``rtl/common.f`` contains the blocks and includes
``rtl/common/macros.f``, which lists the macro models for simulation
only.

2. RAM wrappers
===============

2.1 Single port
---------------

``amr_ram_sp`` has one port that either reads or writes in a cycle. Its
ports are listed in the next table.

========  =====  =================  ==========================================
Port      Dir    Width              Description
========  =====  =================  ==========================================
clk       in     1                  Clock
en        in     1                  Access enable
we        in     1                  Write when ``en`` is also high, else read
addr      in     $clog2(DEPTH)      Word address, below DEPTH
wdata     in     WIDTH              Write data
rdata     out    WIDTH              Read data
========  =====  =================  ==========================================

A read (``en`` high, ``we`` low) returns the word on ``rdata`` in the
next cycle, and ``rdata`` holds it until the next read. A write leaves
``rdata`` unchanged. The macros have no write mask, so a partial write
must be done by the user as a read followed by a write. Before the first
read ``rdata`` is undefined. The wrapper has no reset because it holds
no control state beyond the read-select and hold registers.

2.2 One read and one write
--------------------------

``amr_ram_1r1w`` reads and writes in the same cycle. Its ports are
listed in the next table.

========  =====  =================  ==========================================
Port      Dir    Width              Description
========  =====  =================  ==========================================
clk       in     1                  Clock
we        in     1                  Write enable
waddr     in     $clog2(DEPTH)      Write address
wdata     in     WIDTH              Write data
re        in     1                  Read enable
raddr     in     $clog2(DEPTH)      Read address
rdata     out    WIDTH              Read data, the cycle after ``re``
========  =====  =================  ==========================================

A read of the word that is written in the same cycle returns the old
data. The new data can be read from the next cycle on. ``rdata`` holds
the last word read until the next read.

2.3 Mapping
-----------

An array of DEPTH x WIDTH up to 4,096 bits is built from flops. A larger
array is tiled from ASAP7 macros, the single-port fakeram macros for
``amr_ram_sp`` and the fakeregfile macros for ``amr_ram_1r1w``. The
wrapper takes the macro whose tiling needs the least area, counting each
macro with its 2 um placement halo on every side. The macro outlines are
those of the platform LEF files and are tabulated in ``amr_ram_pkg``.
Deep arrays are split into banks on the upper address bits. The bank of
a read is registered, and the read data pass a bank multiplexer and the
hold multiplexer after the macro output. Users should therefore register
``rdata`` before heavy logic. The fakeregfile write mask is tied high.

Some mappings that the wrappers choose are given in the next table.

================  =============  =======================  =========
Wrapper           DEPTH x WIDTH  Macro                    Tiles
================  =============  =======================  =========
amr_ram_sp        1152 x 50      fakeram_256x64           5 x 1
amr_ram_sp        64 x 32        flops                    none
amr_ram_1r1w      300 x 40       fakeregfile_128x64       3 x 1
amr_ram_1r1w      32 x 16        flops                    none
================  =============  =======================  =========

2.4 Macro models
----------------

Each macro has a behavioural model under ``rtl/common/macros`` with the
module and pin names of the platform Liberty and LEF files. The models
are for simulation only and are not read by synthesis. Their behaviour
is as follows:

- every word starts unknown, so a read of an unwritten word returns X;
- a read drives the word on the output after the clock edge, and a cycle
  without a read (a write or an idle cycle) drives X, so that a user that
  relies on the output holding is caught;
- an unknown enable, or an unknown address or write enable while
  enabled, is reported with ``$error`` and makes the whole array X;
- in the register file, a read of the word written at the same edge
  returns the old data.

Every model has the task ``flip_bit(addr, bit_index)``, which inverts one
stored bit for fault injection. The macro of a tile is reached from the
wrapper as ``g_macro.g_row[r].g_col[c].u_tile.g_macro.u_macro``. Row r
holds the words from r times the macro depth, and column c holds the bits
from c times the macro width.

3. SECDED code
==============

``amr_secded_enc`` and ``amr_secded_dec`` are combinational. Users
register around them. Their ports are listed in the next table, where
CODE_W is ``amr_pkg::secded_code_w(DATA_W)``.

==============  =====  ========  ==========================================
Port            Dir    Width     Description
==============  =====  ========  ==========================================
data (enc)      in     DATA_W    Data to protect
code (enc)      out    CODE_W    Code word
code (dec)      in     CODE_W    Stored code word
data (dec)      out    DATA_W    Corrected data
corrected       out    1         A single-bit error was corrected
uncorrectable   out    1         A double-bit error was detected
==============  =====  ========  ==========================================

The code word is packed as {overall parity, check bits, data}, so the
data bits are stored unchanged in the low DATA_W bits. There are
CODE_W - DATA_W - 1 Hamming check bits. Data bit i takes the i-th Hamming
position that is not a power of two, counting from 3, and check bit j
covers the positions that have bit j set. The overall parity makes the
weight of the whole code word even.

The decoder forms the syndrome and the overall parity and classifies the
word as shown in the next table.

================  ================  ==========================================
Overall parity    Syndrome          Result
================  ================  ==========================================
even              zero              No error, both flags low
odd               valid position    Bit at that position flipped, corrected
even              non-zero          Double error, uncorrectable
odd               past last         Three or more errors, uncorrectable
================  ================  ==========================================

A syndrome of zero with odd parity is an error in the overall parity bit.
An error in a check bit is also reported as corrected. Three errors whose
syndrome points at a valid position are miscorrected, as in every SECDED
code.

Every syndrome bit and the overall parity are balanced XOR trees. At
DATA_W = 280 (CODE_W = 290) the syndrome trees are 8 levels of 2-input
XOR, the overall parity is 9 levels, and the position compare, the flip
gate and the final XOR add about 4 levels, so the decoder is about 13
gate levels deep. The encoder is 8 levels deep.

4. CORDIC
=========

4.1 Magnitude and angle
-----------------------

``amr_cordic_vec`` turns a complex value into its magnitude and angle.
Its ports are listed in the next table.

==========  =====  ========  ================================================
Port        Dir    Width     Description
==========  =====  ========  ================================================
clk         in     1         Clock
rst_n       in     1         Asynchronous reset of the valid chain, active low
in_valid    in     1         Operand valid
in_x        in     IN_W      Real part, two's complement
in_y        in     IN_W      Imaginary part, two's complement
out_valid   out    1         Result valid, LATENCY cycles after ``in_valid``
out_mag     out    IN_W + 1  sqrt(x^2 + y^2), unsigned, LSB of the input
out_angle   out    ANG_W     atan2(y, x) in turns times 2^ANG_W
==========  =====  ========  ================================================

The angle is two's complement in [-0.5, 0.5) turn, so a vector on the
negative real axis gives -0.5 turn. The angle of (0, 0) is undefined and
its magnitude is 0. A vector in the left half-plane is first turned by a
quarter turn, then ANG_W + 2 micro-rotations follow. The CORDIC gain is
removed by a constant multiply in Q0.22 that is split over two stages,
and both results are rounded to nearest. The x and y paths carry 8 guard
bits and the angle path 7 guard bits.

The magnitude error is below one LSB. The angle error is below one LSB
for magnitudes above 512 input LSBs, and below 1 + 500 / \|v\| LSB for a
shorter vector \|v\|, because the input quantization limits its angle.

4.2 Rotation
------------

``amr_cordic_rot`` rotates x + jy by exp(j 2 pi angle / 2^ANG_W). Its
ports are listed in the next table.

==========  =====  ========  ================================================
Port        Dir    Width     Description
==========  =====  ========  ================================================
clk         in     1         Clock
rst_n       in     1         Asynchronous reset of the valid chain, active low
in_valid    in     1         Operand valid
in_x        in     IN_W      Real part, two's complement
in_y        in     IN_W      Imaginary part, two's complement
in_angle    in     ANG_W     Rotation in turns times 2^ANG_W, two's complement
out_valid   out    1         Result valid, LATENCY cycles after ``in_valid``
out_x       out    IN_W + 1  Real part of the result, LSB of the input
out_y       out    IN_W + 1  Imaginary part of the result
==========  =====  ========  ================================================

An angle beyond a quarter turn either way is first reduced by half a
turn, with the vector negated. IN_W + 2 micro-rotations follow, because
the residual angle must stay below half an output LSB at full scale.
The gain is removed in the last two stages, with the same result as a
multiply by the Q0.22 inverse gain rounded to nearest. The first stage
forms the product as a carry-save sum over the canonical signed digits of
the constant, with the rounding constant in the same sum, and adds the
low IN_W bits of the two rows to keep only their carry. The second stage
adds the upper 32 bits. At IN_W = 20 the earlier multiply split over two
stages did not meet the clock.
Each output is within one LSB of the exact rotation of the quantized
angle. The full-scale result, sqrt(2) times 2^(IN_W-1), fits the
IN_W + 1 bit output.

5. Reciprocal
=============

``amr_recip`` returns 1 / x as a normalized mantissa and a shift. Its
ports are listed in the next table.

==========  =====  =======  ==================================================
Port        Dir    Width    Description
==========  =====  =======  ==================================================
clk         in     1        Clock
rst_n       in     1        Asynchronous reset of the valid chain, active low
in_valid    in     1        Operand valid
in_x        in     IN_W     Unsigned operand
out_valid   out    1        Result valid, 7 cycles after ``in_valid``
out_mant    out    OUT_W    Mantissa, unsigned Q1.(OUT_W - 1)
out_shift   out    6        Position of the leading one of x
==========  =====  =======  ==================================================

For x in [2^s, 2^(s+1)), ``out_shift`` is s and 1 / x equals
out_mant x 2^-(OUT_W-1) x 2^-s. The mantissa lies in [0.5, 1]. It equals
0.5 only when rounding takes it there, for x just below 2^(s+1). The
relative error is below 2^-(OUT_W-2). An input of 0 gives ``out_mant``
all ones and ``out_shift`` 0.

The pipeline finds the leading one, normalizes x to [1, 2), looks up a
seed of 12 bits indexed by the 8 fraction bits below the leading one,
and applies one Newton step y1 = y0 (2 - m y0) before rounding. The seed
is the reciprocal of the interval midpoint, so its relative error is
below 2^-9 and the Newton step brings it to about 2^-18. The seed table
is computed at elaboration by a constant function. One Newton step is
enough for OUT_W up to 18.

6. Square root
==============

``amr_sqrt`` returns floor(sqrt(x)) exactly. Its ports are listed in the
next table.

==========  =====  ================  =========================================
Port        Dir    Width             Description
==========  =====  ================  =========================================
clk         in     1                 Clock
rst_n       in     1                 Asynchronous reset of the valid chain
in_valid    in     1                 Operand valid
in_x        in     IN_W              Unsigned operand
out_valid   out    1                 Result valid, LATENCY cycles later
out_root    out    (IN_W + 1) / 2    floor(sqrt(x))
==========  =====  ================  =========================================

The root is built by a restoring digit recurrence that settles one bit
per stage from two operand bits, so the latency equals the root width.
Each stage holds one subtraction of root width plus two bits. A caller
with f fractional bits scales the operand by 4^f to get a root with f
fractional bits.

7. FIFO
=======

``amr_fifo`` is a synchronous show-ahead FIFO. Its ports are listed in
the next table.

==========  =====  ====================  =====================================
Port        Dir    Width                 Description
==========  =====  ====================  =====================================
clk         in     1                     Clock
rst_n       in     1                     Asynchronous reset, active low
push        in     1                     Write ``wdata``
wdata       in     WIDTH                 Data to write
full        out    1                     DEPTH words held
pop         in     1                     Remove the head
rdata       out    WIDTH                 Head, valid while ``empty`` is low
empty       out    1                     No word held
count       out    $clog2(DEPTH + 1)     Words held
==========  =====  ====================  =====================================

A pushed word is at the head in the next cycle when the FIFO was empty.
A push and a pop in the same cycle are both taken when the FIFO is
neither full nor empty. A push while full is an error even with a pop in
the same cycle, and so is a pop while empty with a push. The FIFO ignores
such a request and the checker reports it. ``empty``
and ``full`` always agree with ``count``. Reset empties the FIFO but
does not clear the stored words.

Up to 4,096 bits the words are held in flops and the head is read
through a multiplexer. A larger FIFO keeps its words in ``amr_ram_1r1w``
and its head in two registers. A word written to the RAM arrives at the
head two cycles after it can first be read, so the RAM is read ahead
whenever the head registers and the read in flight hold fewer than two
words. A push while the RAM is empty goes straight to the head
registers, behind a word still in flight. With this, ``empty`` is low
whenever ``count`` is non-zero and both builds behave the same at the
ports.

8. Resets
=========

``amr_reset_sync`` is a two-stage reset synchronizer. Both stages are
cleared at once by ``rst_n_in``. Out of reset the output follows
``run_in`` two rising edges late. Where only the reset is synchronized,
``run_in`` is tied high, so the output rises at the second edge after
``rst_n_in`` is released. Its ports are listed in the next table.

==========  =====  ======  ==============================================
Port        Dir    Width   Description
==========  =====  ======  ==============================================
clk         in     1       Clock
rst_n_in    in     1       Asynchronous reset, active low
run_in      in     1       Release request of ``clk``, active high
rst_n_out   out    1       Synchronized reset, active low
==========  =====  ======  ==============================================

``amr_reset_release`` holds COPIES release registers. Each copy is cleared
at once by ``rst_n_in``, takes ``release_in`` at every rising edge and
drives its output with no gate. Every copy is kept as a register of its
own. The ports of the release registers are listed in the next table.

==========  =====  ======  ==============================================
Port        Dir    Width   Description
==========  =====  ======  ==============================================
clk         in     1       Clock
rst_n_in    in     1       Asynchronous reset, active low
release_in  in     1       Synchronized release, active high
rst_n_out   out    COPIES  Released copies, active low
==========  =====  ======  ==============================================

The top level clears both synchronizers and every release register with
``rst_n`` itself, so every copy falls with ``rst_n`` whatever state it
starts in. The first synchronizer releases ``rst_n``. Its output is the
release input of the copies for the register block, the output buffer
and the count of framed symbols in flight, which leave reset at the third
edge. The second synchronizer adds two edges for the data path. The soft
reset holds its first stage and the data-path copies low through their
data inputs, from the edge that completes the write that sets SOFT_RST
(the register block gives the bit's next value for this) until the bit
is cleared. The data path therefore leaves reset at the fifth edge after
``rst_n`` and at the third after the write that clears SOFT_RST.

Each release register drives the ``rst_n`` of one block (or
``rst_full_n`` of the frame controller) and nothing else. The
synchronizers then reach one register per block, and every block's reset
tree lies inside the block, where its layout times it. Every asynchronous
clear of the design comes from one register, or from ``rst_n`` in the
reset release, with no gate on the way, so no clear net can pulse on an
edge of ``clk``.

9. Verification
===============

Each block has a test under ``dv/tests`` that compares it with an
independent model in the testbench. The tests are listed in the next
table.

===================  =========================================================
Test                 Content
===================  =========================================================
common_secded        Widths 8, 26, 64 and 280 against a reference code built
                     on the textbook layout. All-zero, all-one and random
                     words with every single flip, every double flip on three
                     words per width, and random triple flips.
common_cordic_vec    20,000 random operands over all magnitudes and the
                     corners (axes, full scale, -2^(IN_W-1)) against $sqrt
                     and $atan2.
common_cordic_rot    20,000 random operands and angles and the corners
                     against real rotation.
common_recip         Every seed interval, powers of two, 0, all ones and
                     20,000 random operands spread over the exponents.
common_sqrt          Zero, all ones, exact squares and their neighbours and
                     20,000 random operands against an exact integer root.
common_fifo          Flop build (8 x 5) and RAM builds (72 x 100 and
                     40 x 300) against a queue, with phases that fill and
                     drain the FIFO and two resets under traffic.
common_ram           Both wrappers in flops and on macros against a word
                     model, with reads of the word being written, a check of
                     the chosen macros, and a bit flipped in a macro model.
===================  =========================================================

The pipelined tests start the block from a random two-state value,
drive an operand in the first cycle after reset, leave random gaps in the
operand stream and reset the block once under traffic. Results in flight
at a reset are discarded. The bound checkers carry the following
assertions:

- ``out_valid`` equals ``in_valid`` delayed by LATENCY cycles, counting
  only inputs after reset, and neither is unknown;
- no push while full and no pop while empty;
- ``count`` follows the accepted pushes and pops, stays at or below
  DEPTH, and ``empty`` and ``full`` agree with it;
- the head does not change without a pop, and it is known while the FIFO
  is not empty;
- the FIFO is empty from the first clock edge in reset.

The accuracy measured on seed 1 is given in the next table.

=================  ===================================  ======================
Block              Measure                              Result
=================  ===================================  ======================
amr_cordic_vec     Magnitude error                      0.52 LSB
amr_cordic_vec     Angle error, magnitude above 512     0.74 LSB
amr_cordic_rot     Error of each output                 0.79 LSB
amr_recip          Relative error                       8.6e-6 (limit 1.5e-5)
amr_sqrt           Results differing from the model     0
=================  ===================================  ======================

Every test passes on its seeds in the project simulator and, on seed 1,
in Verilator with assertions enabled. Each test was also run against a
copy of the RTL with one fault planted (a wrong FIFO head slot, a
corrected flag without the position check, a wrong trial bit in the
square root, a wrong half-turn test in the rotation, a latency of one
cycle less and a wrong empty flag), and every fault was caught.

A trial synthesis at the ASAP7 slow corner took all pipelined blocks,
the SECDED pair at 280 data bits, a 16 x 32 FIFO in flops, a 300 x 40
FIFO and a 1,152 x 50 single-port RAM on macros. It met the 2.22 ns
clock by its layout estimate, with the CORDIC gain multiply as the
latest path. No layout was run.
