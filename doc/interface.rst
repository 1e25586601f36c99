..
   ===========================================================================
   interface.rst : amr_ofdm_rx ports, stream layout and registers
   ===========================================================================

===============================
amr_ofdm_rx interface
===============================

1. Ports
========

All ports are synchronous to ``clk`` except ``rst_n``. The ports are listed
in the next table.

=======================  =====  ======  ==========================================
Port                     Dir    Width   Description
=======================  =====  ======  ==========================================
clk                      in     1       Block clock, 450 MHz
rst_n                    in     1       Asynchronous reset, active low
adc_rx_i                 in     8x12    I samples, lane 0 earliest, two's complement
adc_rx_q                 in     8x12    Q samples
adc_rx_ovr               in     8       Converter overrange, one bit per lane
rx_radio_gain_req        out    1       Gain step request
rx_radio_gain_down       out    1       Direction of the requested step, 1 = lower
radio_rx_gain_ack        in     1       Step done
s_apb_psel               in     1       APB4 select
s_apb_penable            in     1       APB4 enable
s_apb_pwrite             in     1       APB4 write
s_apb_paddr              in     12      APB4 byte address
s_apb_pwdata             in     32      APB4 write data
s_apb_pstrb              in     4       APB4 write strobes
s_apb_pprot              in     3       APB4 protection, ignored
s_apb_prdata             out    32      APB4 read data
s_apb_pready             out    1       APB4 ready
s_apb_pslverr            out    1       APB4 error
irq                      out    1       Interrupt, active high, level
m_axis_tvalid            out    1       AXI4-Stream valid
m_axis_tready            in     1       AXI4-Stream ready
m_axis_tdata             out    288     48 LLRs of 6 bits
m_axis_tuser             out    80      Erasure bits and symbol information
m_axis_tlast             out    1       Last beat of a symbol
=======================  =====  ======  ==========================================

Lane l of a converter cycle is sample 8c + l of the stream. A sample is
taken on every rising edge of ``clk`` while the block is out of reset.

2. Output stream
================

2.1 Packets
-----------

Every delivered data symbol is one AXI4-Stream packet, closed by TLAST. The
LLR order inside a packet is given in the functional specification,
section 4.4. Packets leave in the order of their data symbols. TVALID, once
asserted, stays asserted with TDATA, TUSER and TLAST stable until the
handshake.

2.2 TUSER
---------

TUSER carries one erasure bit per LLR and the symbol information, as given
in the next table. The symbol fields are the same on every beat of a
packet, except ``truncated``, which is set on the erased beats that close a
packet cut short by a soft reset.

========  ==============  ====================================================
Bits      Field           Meaning
========  ==============  ====================================================
47:0      erase           Erasure bit of LLR i in bit i
48        first           First beat of a packet
55:49     reserved        Zero
56        truncated       The packet was closed early by a soft reset
57        est_rejected    The superframe's estimate was rejected
58        sym_erased      The whole symbol is erased
61:59     modulation      Modulation code of the symbol
71:62     data_index      Data symbol number in the superframe
79:72     sf_seq          Local superframe count
========  ==============  ====================================================

2.3 Backpressure
----------------

TREADY may be held low for any time. The input is never stalled. The
output buffer holds four symbols, and a symbol that does not fit whole when
it arrives is dropped and counted.

3. Gain-step handshake
======================

The block raises ``rx_radio_gain_req`` with ``rx_radio_gain_down`` stable
and holds both until ``radio_rx_gain_ack`` is high for one cycle. The radio
may acknowledge at any time after the request. An acknowledge without a
request is ignored. After each acknowledged step the block requests no
other step for the programmed settle time.

The radio must meet the requirements given in the next table, because the
block compensates every acknowledged step by an exact power of two
(functional specification, section 5.1).

==========  ===============================================================
Item        Requirement
==========  ===============================================================
Size        Every step scales the converter input by exactly 2 in amplitude
            (6.02 dB), up for a request with ``rx_radio_gain_down`` low and
            down for one with it high
Scope       The whole converter input is scaled, the DC offset of each
            rail included, so that the offset follows the step
Timing      The first converter beat at the new gain is the one sampled in
            the cycle in which ``radio_rx_gain_ack`` is high. Every later
            beat is at the new gain.
==========  ===============================================================

A radio whose steps differ from a factor of 2 leaves the difference in the
conditioned stream from the landing to the next sync slot.

``rst_n`` or a soft reset withdraws an open request, and the radio must
then not make the step.

4. APB4 port
============

The APB4 port follows the AMBA APB protocol version 2.0 with PREADY and
PSLVERR. PREADY is low while ``rst_n`` is asserted and rises at the fourth
rising edge of ``clk`` after its release. An access set up before then
waits. From that edge on the port has no wait states, so an access
completes in its first access phase.
Accesses are 32-bit, and byte strobes apply to writes of read-write
registers.

5. Registers
============

5.1 Access
----------

The registers are 32 bits wide at word-aligned byte addresses from 0x000.
An access to an address that is not listed below, or that is not word
aligned, completes with PSLVERR, returns zero and changes nothing. A write
to a read-only (RO) register also completes with PSLVERR and changes
nothing. Reserved bits read as zero and ignore writes. Byte strobes select
the bytes that a write changes in read-write (RW) registers and the bytes
whose bits a write-one-to-clear (W1C) write may clear. A write to a counter
clears it whatever the data and strobes. A write to LOG_STATUS completes
without PSLVERR.

5.2 Map
-------

The registers are listed in the next table. Reset values are those after
``rst_n``. The soft reset changes no register.

==========  ==============  ======  ============  ==================================
Offset      Name            Access  Reset         Content
==========  ==============  ======  ============  ==================================
0x000       ID              RO      0x414D524F    Block identifier
0x004       VERSION         RO      0x00010000    Major (31:16), minor (15:0)
0x008       CTRL            RW      0x00000000    Enable and soft reset
0x00C       STATUS          RO      0x00000000    State and superframe number
0x010       IRQ_STATUS      W1C     0x00000000    Interrupt status
0x014       IRQ_ENABLE      RW      0x00000000    Interrupt enable
0x018       LOG_DATA        RO      0x00000000    Oldest log entry, popped by a read
0x01C       LOG_STATUS      RO/W1C  0x00000000    Log level and overflow
0x040       COND_GAIN       RW      0x010C0100    Digital gain and DC removal
0x044       COND_LEVEL      RW      0x02040040    Gain-step levels
0x048       COND_SETTLE     RW      0x00000400    Gain-step settle time
0x050       DET             RW      0x00302666    Detector threshold and plateau
0x060       EST_CTRL        RW      0x00000401    Window and weak-tone shift
0x064       EST_BETA        RW      0x8000F000    Beta checks
0x068       EST_CHECK       RW      0x06004000    Spread and offset checks
0x080       FRAME           RW      0x103F0040    Superframe shape
0x084       LIMITS          RW      0x00001032    Loss-of-lock limits
0x088       WATCHDOG        RW      0x00100000    Watchdog limit
0x090       EQ_EVM          RW      0x40002000    EVM thresholds
0x094       EQ_LOOP         RW      0x01140F28    Pilots and loop gains
0x098       EQ_TIMING       RW      0x00000411    Sample-clock timing loop
0x0A0       DMP             RW      0x00000610    LLR scale and DC guard
0x0C0       EST_EPS         RO      0x00000000    Last estimate, offsets
0x0C4       EST_BETA_RE     RO      0x00000000    Last estimate, Re beta
0x0C8       EST_BETA_IM     RO      0x00000000    Last estimate, Im beta
0x0CC       EST_REJECT      RO      0x00000000    Last estimate, failed checks
0x0D0       EST_C11         RO      0x00000000    Last estimate, c11
0x0D4       EST_C12         RO      0x00000000    Last estimate, c12
0x0D8       EST_C21         RO      0x00000000    Last estimate, c21
0x0DC       EST_C22         RO      0x00000000    Last estimate, c22
0x0E0       EST_NCO_STEP    RO      0x00000000    Last estimate, NCO step
0x0E4       EVM             RO      0x00000000    Pilot EVM of the last symbol
0x0E8       LOOP_DELTA      RO      0x00000000    Tracker NCO delta
0x100       COUNT[0..19]    RW      0x00000000    Event counters, one word each
==========  ==============  ======  ============  ==================================

5.3 Control and status
----------------------

The fields of the control and status registers are given in the next table.
CTRL acts at once and is not staged.

==============  =======  ================  =====================================
Register        Bits     Field             Meaning
==============  =======  ================  =====================================
CTRL            0        ENABLE            Receiver enabled. Low keeps the
                                           frame controller in SEARCH.
CTRL            1        SOFT_RST          Data path and frame controller held
                                           in reset while set
STATUS          2:0      STATE             0 SEARCH, 1 ACQUIRE, 2 TRACK,
                                           3 HOLDOVER, 4 LOST
STATUS          15:8     SF_SEQ            Local number of the input-side
                                           superframe
IRQ_STATUS      19:0     EVENTS            Bit e set by event e (section 5.6)
IRQ_STATUS      20       LOG_OVERFLOW      An entry was lost to a full log
IRQ_ENABLE      20:0                       Enable of the IRQ_STATUS bit
LOG_DATA        7:0      SF_SEQ            STATUS.SF_SEQ when logged
LOG_DATA        20:16    TYPE              Event number (section 5.6)
LOG_DATA        31       VALID             An entry was read and popped
LOG_STATUS      4:0      LEVEL             Entries held, 0 to 16
LOG_STATUS      8        OVERFLOW          W1C. An entry was lost to a full
                                           log.
==============  =======  ================  =====================================

``irq`` is high one cycle after any IRQ_STATUS bit is set with its enable
bit, and stays high until they no longer meet. A read of LOG_DATA on an
empty log returns zero and pops nothing.

5.4 Configuration
-----------------

The configuration fields are given in the next table. A write goes to a
staged copy, which reads return. The staged copy becomes the active copy at
the next superframe boundary, which is the creation of a sync slot or a
detection that creates a superframe, or in the cycle after the write while
the receiver is disabled or in SEARCH.

FRAME, EQ_EVM, EQ_LOOP, EQ_TIMING and DMP are kept for each superframe.
A superframe takes them from the active copy in the cycle in which its
preamble pair slot is created, and every symbol of it is received with
them, however late it passes the units behind the delay line (functional
specification, section 7.2). In tracking, a write that reaches the staged
copy before a sync slot is created therefore governs the superframe that
follows that sync slot and every later one, and no symbol or packet of an
earlier superframe. A superframe created from a detection while lock is
held takes the values that were active before the detection. The other
fields act on the active copy as it changes. TIMING_ENABLE also gates the
frame controller's sync correction, which takes it from the active copy.

==============  =======  ================  ========  ===========================
Register        Bits     Field             Reset     Meaning
==============  =======  ================  ========  ===========================
COND_GAIN       11:0     GAIN              256       Digital gain, 8 fraction
                                                     bits
COND_GAIN       19:16    DC_SHIFT          12        DC IIR coefficient
                                                     2^-DC_SHIFT
COND_GAIN       24       DC_ENABLE         1         DC removal on
COND_GAIN       25       GAIN_STEP_ENABLE  0         Gain-step requests on
COND_LEVEL      11:0     GAIN_LOW          64        Level below which a step
                                                     up is requested
COND_LEVEL      27:16    GAIN_HIGH         516       Level above which a step
                                                     down is requested
COND_SETTLE     15:0     GAIN_SETTLE       1024      Cycles after a step
DET             15:0     THRESHOLD         0x2666    Plateau threshold
DET             23:16    PLATEAU_MIN       48        Minimum plateau length
EST_CTRL        0        WINDOW_ENABLE     1         Hamming window on
EST_CTRL        15:8     WEAK_SHIFT        4         Weak-tone shift
EST_BETA        15:0     IM_BETA_MAX       0xF000    im_beta check limit
EST_BETA        31:16    IMAGE_MAX         0x8000    image check limit
EST_CHECK       15:0     SPREAD_MAX        0x4000    spread check limit
EST_CHECK       31:16    OFFSET_MAX        0x0600    offset check limit
FRAME           10:0     N_DATA            64        Data symbols, 1 to 1,024
FRAME           21:16    MOD_MASK          0x3F      Allowed modulation codes
FRAME           31:24    BACKOFF           16        Timing back-off, samples
LIMITS          3:0      HOLDOVER_MAX      2         Superframes in HOLDOVER
LIMITS          7:4      HDR_FAIL_MAX      3         Failed headers in a row
LIMITS          15:8     EVM_LOSS_COUNT    16        EVM-loss symbols in a row
WATCHDOG        23:0     CYCLES            2^20      Cycles without progress
EQ_EVM          15:0     EVM_ERASE         0x2000    Erasure threshold
EQ_EVM          31:16    EVM_LOSS          0x4000    Loss threshold
EQ_LOOP         5:0      MIN_PILOTS        40        Minimum valid pilots
EQ_LOOP         12:8     LOOP_KP           15        Loop proportional gain
EQ_LOOP         20:16    LOOP_KI           20        Loop integral gain
EQ_LOOP         24       SMOOTH_ENABLE     1         Channel smoothing allowed
EQ_TIMING       0        TIMING_ENABLE     1         Timing loop and ramp on
EQ_TIMING       7:4      TIMING_KT         1         Timing gain shift
EQ_TIMING       11:8     TIMING_KR         4         Rate gain shift
DMP             7:0      LLR_SCALE         16        LLR scale, 4 fraction bits
DMP             11:8     DC_GUARD          4         Guard half-width at -eps
==============  =======  ================  ========  ===========================

The formats of the thresholds are those of the units in the functional
specification. A limit of 0 in HDR_FAIL_MAX, EVM_LOSS_COUNT or WATCHDOG
disables its rule. An N_DATA of 0 acts as 1, and one above 1,024 as 1,024.
DC_GUARD erases the soft bits of the data tones within DC_GUARD of the tone
nearest -eps_hat, at most 2 DC_GUARD + 1 of them (9 after reset). The
channel smoothing keeps the tones within DC_GUARD - 2 of that tone, and the
tone itself, out of its filters (functional specification, sections 5.7
and 5.9).

Only the reset values of LOOP_KP, LOOP_KI, TIMING_KT and TIMING_KR are
supported. Far from them the loops can oscillate and erase most symbols
(LOOP_KP 8 or LOOP_KI 13, for example). DC_ENABLE low needs a converter
without offset, because the DC guard does not cover one.

5.5 Status of the last estimate
-------------------------------

EST_EPS holds eps_hat in bits 15:0 and eps_frac in bits 31:16, each in
subcarriers with 12 fraction bits. EST_BETA_RE, EST_BETA_IM and EST_C11 to
EST_C22 hold their 18-bit values sign-extended, beta with 16 fraction bits
and the coefficients with 14. EST_NCO_STEP holds the NCO step in 2^-32
turns a sample. The step is formed from the estimate with 16 fraction bits,
of which EST_EPS is the rounding to 12, so it is not exactly
-EST_EPS x 2^9.
EST_REJECT holds the failed checks: bit 0 weak_tones, 1 flagged, 2 offset,
3 spread, 4 image, 5 im_beta and 6 branch. EVM holds the pilot EVM of the last
equalized symbol in bits 15:0, and LOOP_DELTA the tracker's NCO delta.

5.6 Events
----------

Each event has a number, which is its counter's index, its IRQ_STATUS bit
and its log type. The events are listed in the next table. Counter e is at
0x100 + 4e. The SAT counter counts saturated samples, and the others count
one a cycle. Counters saturate at 0xFFFF_FFFF.

======  ===================  ====  ===========================================
Number  Name                 Log   Source
======  ===================  ====  ===========================================
0       SAT                  no    Saturated samples, all lanes
1       GAIN_STEP            no    Gain step acknowledged
2       SYNC_FOUND           no    Sync reported by the detector
3       EST_DONE             no    Estimate finished
4       EST_REJECTED         yes   Estimate rejected
5       DLY_CORRECTED        no    Delay-line word corrected
6       DLY_UNCORRECTABLE    yes   Delay-line word uncorrectable
7       FFT_OVERFLOW         yes   FFT overflow
8       CH_CORRECTED         no    Channel-store word corrected
9       CH_UNCORRECTABLE     yes   Channel-store word uncorrectable
10      CH_REFRESH_SKIPPED   yes   Midamble refresh skipped
11      SYM_ERASED           no    Symbol erased
12      HDR_OK               no    Header passed
13      HDR_FAIL             yes   Header failed
14      SLIP                 yes   One-sample slip taken
15      SYM_DELIVERED        no    Symbol delivered
16      SYM_DROPPED          yes   Symbol dropped or DATA slot abandoned
17      LOCK_LOST            yes   Lock lost
18      WATCHDOG             yes   Watchdog expired
19      WIN_DROPPED          yes   FFT window dropped, any slot type
======  ===================  ====  ===========================================

Every event of a logged type is counted. Its log entry is written one
cycle a type, lowest number first, so events of one type less than a few
cycles apart share one entry. A sync that the detector withholds after a
reset is not an event, and its superframe is not received (functional
specification, section 5.2).

5.7 Requests that meet
----------------------

Where two requests meet on one register or resource, the outcome is given
in the next table.

================================================  =============================
Case                                              Outcome
================================================  =============================
Counter cleared in the cycle it counts an event   The counter holds that
                                                  event's step
IRQ_STATUS bit cleared in the cycle its event     The bit stays set
sets it
Log entry written while the log is full           The entry is dropped,
                                                  OVERFLOW and IRQ bit 20 set
Log entry written in the cycle a read pops a      Both take effect
full log
Superframe boundary in the access cycle of a      The boundary copies the
write to a staged register                        older value. The new value
                                                  is copied at the next one.
                                                  A write whose access cycle
                                                  is up to 5 cycles after the
                                                  converter beat that holds
                                                  the first sample of the
                                                  sync slot applies to that
                                                  superframe, and one from 6
                                                  cycles on to the next.
SOFT_RST written while LOG_DATA is read           Both take effect. The soft
                                                  reset does not touch the
                                                  log, counters or registers.
Access while ``rst_n`` is asserted                PREADY low. The access
                                                  completes after the reset.
Drops of the output buffer and of abandoned DATA  Every drop is counted, one
slots in one cycle                                a cycle, so the count may
                                                  lag by a few cycles
================================================  =============================

The C header ``sw/amr_ofdm_rx_regs.h`` gives every offset, reset value,
field shift and mask, and the event numbers.
