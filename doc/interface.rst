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
packet.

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

4. APB4 port
============

The APB4 port follows the AMBA APB protocol version 2.0 with PREADY and
PSLVERR. Register accesses complete in the cycle after PENABLE is asserted.
Accesses are 32-bit, and byte strobes apply to writes of read-write
registers.

5. Registers
============

The register map is given in section 5 of this document when the register
block is built.
