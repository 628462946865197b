.. ============================================================================
.. interface.rst : ports, registers and line format of Yamba-FEC
.. ============================================================================

==========================
Yamba-FEC interface
==========================

1. Overview
===========

Yamba-FEC is a forward error correction block for one 400G slice of a
coherent optical DSP. It encodes a 1024-bit host stream into 1024-bit coded
line beats and decodes 1024 five-bit LLRs per line beat back into host beats
with a per-beat fail flag. All logic runs in one clock (``i_clk``, 575 MHz)
with one synchronous active-low reset (``i_rst_n``). APB4 runs in the same
clock, so the block has no clock-domain crossings.

Two modes share the ports. The braided mode uses two interleaved braided codes
with extended BCH(256,239) components. The staircase mode uses a BCH(1022,990)
staircase code over a Hamming(128,119) inner code. Two instances can carry
one 800G braided stream as a pair (section 11). Section 12 lists what the
current release does not implement.

2. Ports
========

2.1 Port list
-------------

The ports of ``yf_top`` are given in the following table. Every output is
driven from a register unless the table says otherwise. ``o_apb_pready`` is a
register gated with ``i_rst_n``, and ``o_tx_tready`` a register gated with
``i_rst_n`` and with the run state of the transmit direction, so both are low
in every cycle in which the reset is applied.

==========================  =====  =========  ===========================================
Port                        Dir    Width      Function
==========================  =====  =========  ===========================================
``i_clk``                   in     1          core clock, 575 MHz
``i_rst_n``                 in     1          synchronous reset, active low
``i_apb_psel``              in     1          APB4 select
``i_apb_penable``           in     1          APB4 enable
``i_apb_pwrite``            in     1          APB4 write
``i_apb_paddr``             in     12         APB4 byte address
``i_apb_pwdata``            in     32         APB4 write data
``i_apb_pstrb``             in     4          APB4 write strobes
``i_apb_pprot``             in     3          APB4 protection, ignored
``o_apb_prdata``            out    32         APB4 read data (combinational)
``o_apb_pready``            out    1          APB4 ready
``o_apb_pslverr``           out    1          APB4 error (combinational)
``o_irq``                   out    1          interrupt, active high, level (OR of two registers)
``i_tx_tvalid``             in     1          host TX stream valid
``o_tx_tready``             out    1          host TX stream ready
``i_tx_tdata``              in     1024       host TX stream data
``o_rx_tvalid``             out    1          host RX stream valid
``i_rx_tready``             in     1          host RX stream ready
``o_rx_tdata``              out    1024       host RX stream data
``o_rx_tuser``              out    1          host RX beat failed to decode
``o_line_tx_valid``         out    1          line TX beat valid
``o_line_tx_data``          out    1024       line TX coded bits
``o_line_tx_pilot``         out    128        line TX pilot symbol mask
``i_line_rx_valid``         in     1          line RX beat valid
``i_line_rx_llr``           in     5120       line RX LLRs, five bits each
``o_gang_link``             out    3126       link to the partner of a pair (section 11)
``i_gang_link``             in     3126       link from the partner, 0 without a pair
==========================  =====  =========  ===========================================

2.2 Host streams
----------------

Both host streams follow AXI4-Stream. A transfer takes place in a cycle in
which valid and ready are both high. Bit ``j`` of host beat ``b`` of a frame
is information bit ``1024*b + j`` of that frame. Neither stream has
``TLAST``, ``TKEEP`` or ``TID``, because the payload is a continuous bit
stream.

``o_tx_tready`` is low while ``i_rst_n`` is low and in every cycle in which
the transmit direction is stopped (sections 6.2 and 8). While it runs,
``o_tx_tready`` is high whenever the transmit buffer has room for one host
beat. The buffer holds at least four host beats.

``o_rx_tuser`` is high with a host beat that may contain wrong bits
(section 9).

2.3 Line ports
--------------

A line beat is 128 symbols of 8 bits. Symbol ``s`` occupies bits
``8*s`` to ``8*s+7`` of ``o_line_tx_data``. The bits of a symbol are given in
the following table.

====  ================================
Bit   Meaning
====  ================================
0     X polarization, I sign
1     X polarization, I amplitude
2     X polarization, Q sign
3     X polarization, Q amplitude
4     Y polarization, I sign
5     Y polarization, I amplitude
6     Y polarization, Q sign
7     Y polarization, Q amplitude
====  ================================

Each dimension takes the Gray-coded level ``(1 - 2*sign) * (3 - 2*amplitude)``,
so an amplitude bit of 0 selects an outer level. The mapper and the demapper
are outside the block.

``o_line_tx_valid`` is either high in every cycle or low, as section 6.2
describes. ``o_line_tx_pilot`` has bit ``s`` set when symbol ``s`` is a pilot,
which is the case for symbols 0, 32, 64 and 96 of every beat. It is zero while
``o_line_tx_valid`` is low, and so is ``o_line_tx_data``.

``i_line_rx_llr`` carries LLR ``i`` in bits ``5*i`` to ``5*i+4`` as a
two's complement number. LLR ``i`` belongs to line bit ``i``. A positive
value favours a 0 bit, zero carries no information, and -16 is treated as
-15. The line cannot be held off. Every beat with ``i_line_rx_valid`` high is
taken while the receive direction runs, and discarded otherwise. An LLR of
-16 is changed to -15 where it is taken.

2.4 APB4
--------

The slave adds no wait states. ``o_apb_pready`` is a register that is low
while ``i_rst_n`` is low and in the first cycle after it rises, and high
after that, so no transfer completes during reset. An access whose setup
phase falls in the first cycle after the reset completes in its access phase
without a wait state. A write takes effect at the end of its access phase. Read data
reflects all writes that completed before the access phase. ``i_apb_pstrb``
selects the bytes that a write changes. ``i_apb_pprot`` is ignored.

An access to an address that section 7 does not list completes with
``o_apb_pslverr`` high, changes nothing and reads as zero. Writes to read-only
registers and to read-only fields are ignored without an error.

3. Line format
==============

3.1 Data positions
------------------

The 124 symbols of a beat that are not pilots carry 992 data bits. Data bit
``d`` (0 to 991) of a beat is line bit

::

   256 * floor(d / 248) + 8 + (d mod 248)

so data bits fill the symbols after each pilot in ascending order.

3.2 Frames
----------

Every frame starts with the frame alignment word (FAW) in data bits 0 to 127
of its first beat. The FAW is the 128-bit value below, and its bit ``i`` is
data bit ``i``.

::

   FAW = 0x2A6774B1_BDAD9238_5F2B9A27_8A18207F

The frame layout of each mode is given in the following table. Data bits of
a frame are numbered across its beats, 992 per beat, starting at 0.

==================================  =================  ======================
Item                                Braided            Staircase
==================================  =================  ======================
Frame length                        1190 beats         2268 beats
FAW                                 data bits 0-127    data bits 0-127
Zero pad after the FAW              data bits 128-831  none
FEC data                            1,179,648 bits     2,249,728 bits
Information bits                    1,022,976          1,957,888
Host beats of information           999                1912
==================================  =================  ======================

3.3 Pilots
----------

Each polarization has its own pilot sequence ``p[n]``, which satisfies

::

   p[n] = p[n-2] xor p[n-6] xor p[n-7] xor p[n-10]     (n >= 10)

from the generator polynomial x^10 + x^8 + x^4 + x^3 + 1. At the start of
every frame ``p[0]`` to ``p[9]`` are bits 0 to 9 of the seed, 0x19E for X
and 0x0D0 for Y. Pilot symbols are numbered from 0 at the start of each
frame in transmission order, so pilot ``q`` is symbol ``32*(q mod 4)`` of
beat ``floor(q / 4)``. Pilot ``q`` carries ``pX[2q]`` as the X I sign,
``pX[2q+1]`` as the X Q sign, ``pY[2q]`` as the Y I sign and ``pY[2q+1]`` as
the Y Q sign. All four amplitude bits of a pilot are 0.

3.4 Scrambler
-------------

Information bits are scrambled before encoding with an additive scrambler
that restarts at the first information bit of every frame. The scrambler
sequence satisfies

::

   s[n] = s[n-28] xor s[n-31]     (n >= 31)

with ``s[0]`` to ``s[30]`` all ones. Scrambled information bit ``i`` of a
frame is information bit ``i`` xor ``s[i]``. The FAW, the pad and the pilots
are not scrambled.

4. Braided code
===============

4.1 Component code
------------------

A component is a codeword of the extended BCH(256,239) code. Its bits
``v[0]`` to ``v[255]`` define the polynomial

::

   v(x) = v[0] x^254 + v[1] x^253 + ... + v[254]

which is a multiple of

::

   g(x) = x^16 + x^14 + x^13 + x^11 + x^10 + x^9 + x^8 + x^6 + x^5 + x + 1

the product of the minimal polynomials of alpha and alpha^3 in GF(2^8) with
alpha a root of x^8 + x^4 + x^3 + x^2 + 1. ``v[255]`` is the even parity of
``v[0]`` to ``v[254]``, so every component has an even number of ones. The
encoder is systematic: ``v[239]`` to ``v[254]`` hold the remainder of
``x^16 * (v[0] x^238 + ... + v[238])`` divided by ``g(x)``, with ``v[239]``
the coefficient of x^15.

4.2 Bit array
-------------

Each lane is a braided code over an array of 16 x 16 blocks. A bit is named
``[R, r, C, c]``: block row ``R``, row ``r`` (0 to 15) in the block, block
column ``C`` (0 to 7) and column ``c`` (0 to 15) in the block. Block rows are
numbered from 0 at the first block row that a lane emits after the transmit
direction starts (section 6.2), and both lanes use the same numbers.

Component ``(R, r)`` takes its bits from the array as given in the following
table, with B = 16, N = 128 and G = 3.

==================  =============================================
Component bit       Array bit
==================  =============================================
``k < 128``         ``[R - 21 + 2*floor(k/16), k mod 16, floor(k/16), r]``
``k >= 128``        ``[R, r, floor((k-128)/16), (k-128) mod 16]``
==================  =============================================

Bits 128 to 238 of component ``(R, r)`` are its information bits and bits
239 to 255 its parity, so columns 0 to 110 of each array row carry
information and columns 111 to 127 parity. Array bits of block rows below 0
are zero. The six block rows between a component's front and back parts are
its guard rows.

4.3 Lanes and block pairs
-------------------------

Scrambled information bit ``i`` of a frame goes to lane ``i mod 2`` as lane
information bit ``m = floor(i/2)``. A block pair ``P`` (0 to 143) of a frame
holds 32 rows of each lane, block rows ``2P`` and ``2P+1`` counted from the
first block row of the frame. Lane information bit ``m`` lands in row
``floor((m mod 3552) / 111)`` of block pair ``floor(m / 3552)``, column
``m mod 111``.

Every lane emits its rows in order, each row from column 0 to column 127.
Lane coded bit ``n`` of a frame is therefore column ``n mod 128`` of row
``floor((n mod 4096) / 128)`` of block pair ``floor(n / 4096)``. FEC data bit
``f`` of a frame is lane coded bit ``floor(f/2)`` of lane
``(f xor floor(f/2)) mod 2``, so lane coded bit ``n`` of lane ``l`` is FEC
data bit ``2*n + (l xor (n mod 2))``. Every frame holds 144 block pairs, so a
frame starts on an even block row of both lanes.

The FEC data of a frame starts at data bit 832, and every beat holds 992 data
bits, so FEC data bit ``f`` is bit ``f mod 8`` of its symbol (section 2.3).
Lane 0 therefore carries the I sign and the Q amplitude bits of both
polarizations, and lane 1 the I amplitude and the Q sign bits. Both lanes see
the same share of the less reliable amplitude bits.

4.4 Start of the code
---------------------

The code starts with block row 0 whenever the transmit direction starts. Rows
below 0 are zero, so the first components of a lane are encoded as if 21 zero
block rows had been sent. Both codes then run without a break across frame
boundaries until the transmit direction stops.

5. Staircase code
=================

5.1 Component code
------------------

A staircase component is a codeword of a BCH(1022,990) code over GF(2^10),
with alpha a root of x^10 + x^3 + 1. Its bits ``v[0]`` to ``v[1021]`` define
the polynomial

::

   v(x) = v[0] x^1021 + v[1] x^1020 + ... + v[1021]

which is a multiple of

::

   g(x) = m1(x) m3(x) m5(x) (x^2 + 1)                        (0x1_120D_555F)

where ``m1``, ``m3`` and ``m5`` are the minimal polynomials of alpha,
alpha^3 and alpha^5 (0x409, 0x40F and 0x50D, bit ``e`` the coefficient of
x^e). This is the BCH(1023,993) code times (1 + x^2) shortened by three bits,
as in "Algorithms of coherent transponders", section 3.6.2. A codeword
therefore has ``v(alpha) = v(alpha^3) = v(alpha^5) = 0`` (the 30 BCH rows of
the check matrix), and an even number of ones among the bits with even ``k``
and among the bits with odd ``k`` (the last two rows). The encoder is
systematic: ``v[990]`` to ``v[1021]`` hold the remainder of
``x^32 * (v[0] x^989 + ... + v[989])`` divided by ``g(x)``, with ``v[990]``
the coefficient of x^31.

5.2 Blocks
----------

The code is a sequence of blocks ``B(i)`` of 512 rows by 510 columns. Bit
``B(i)[r][c]`` is row ``r`` (0 to 511), column ``c`` (0 to 509) of block
``i``. Columns 0 to 477 carry information and columns 478 to 509 parity.
Blocks are numbered from 0 at the first block that the transmitter emits
after the transmit direction starts, and ``B(-1)`` is all zeros.

Row ``r`` of block ``i`` is protected by component ``(i, r)``, whose bits
are given in the following table.

==================  =============================================
Component bit       Block bit
==================  =============================================
``k < 512``         0 for ``r < 2``, else ``B(i-1)[k][r-2]``
``k >= 512``        ``B(i)[r][k-512]``
==================  =============================================

The first 512 bits are row ``r`` of the transpose of ``B(i-1)`` with two
zero rows placed on top, and bits 990 to 1021 are the parity columns of row
``r``. Every bit ``B(i)[r][c]`` is therefore in two components: bit
``512 + c`` of ``(i, r)`` and bit ``r`` of ``(i+1, c+2)``.

5.3 Frame content
-----------------

A staircase frame holds eight blocks. Blocks run on across frame boundaries,
so frame ``F`` since the start holds blocks ``8F`` to ``8F+7``. Scrambled
information bit ``m`` of a frame (0 to 1,957,887) is
``B(8F + floor(m/244736))[floor((m mod 244736)/478)][m mod 478]``.

The blocks leave in order, each row by row and each row from column 0 to
509. Staircase bit ``n`` of a frame (0 to 2,088,959) is therefore
``B(8F + floor(n/261120))[floor((n mod 261120)/510)][n mod 510]``. Bits
2,088,960 to 2,091,543 of the frame are a zero pad of 2,584 bits, which
brings the frame to 17,576 inner codewords.

5.4 Inner code
--------------

Inner codeword ``w`` (0 to 17,575) of a frame is a Hamming(128,119)
codeword ``v[0]`` to ``v[127]``. Its bits ``v[0]`` to ``v[118]`` are the
staircase bits and pad bits ``119*w`` to ``119*w + 118`` in order, and
``v[119]`` to ``v[127]`` are its parity. Column ``j`` of the 9 x 128 check
matrix ``H`` is the 9-bit value ``h[j]``, bit ``i`` of which is row ``i``, as
given in the following table.

===============  ===========================================================
Columns          ``h[j]``
===============  ===========================================================
0 to 118         the 119 smallest 9-bit values with bit 8 set and an odd
                 number of ones, at least three, in ascending order (259,
                 261, 262, 265, 266, ..., 491, 493, 494)
119 to 127       ``2^(j-119)``
===============  ===========================================================

Every column is distinct and has an odd weight, so the minimum distance is
4. Row 8 covers every information bit, so ``v[127]`` is their parity and no
line bit is constant. Parity bit ``v[119+i]`` is the XOR of ``v[j]`` over
``j < 119`` with bit ``i`` of ``h[j]`` set, and the syndrome of every
codeword is zero.

Bit ``v[b]`` of inner codeword ``w`` is FEC data bit ``128*w + b``. The FEC
data of a staircase frame starts at data bit 128, right after the FAW, so
FEC data bit ``f`` is data bit ``128 + f`` of the frame (section 3.1).

5.5 Start of the code
---------------------

The code starts with block 0 whenever the transmit direction starts in
staircase mode, so the row components of block 0 see a zero ``B(-1)``.
The code then runs without a break across frame boundaries until the
transmit direction stops.

6. Transmit direction
=====================

6.1 Data flow
-------------

The transmit direction scrambles host beats, encodes them in the mode taken
at its start and frames the coded bits with the FAW, the pad and the pilots.
In braided mode it splits the information into the two lanes of section 4,
and in staircase mode it encodes the blocks of section 5 and then the inner
codewords. It emits one line beat in every cycle while it runs. The host
stream supplies ``H`` = 999 beats per 1190 line beats in braided mode (84
percent of the cycles) and ``H`` = 1912 beats per 2268 line beats in
staircase mode (84.3 percent), and is held off with ``o_tx_tready`` when it
runs ahead.

When the transmit direction forms information for the encoder and no host
beat accepted in an earlier cycle is waiting, a host beat of zeros is used in
its place (an underrun). The zero beat is
scrambled and encoded like any host beat and takes the next position in the
host beat grid. An underrun is counted in ``CNT_TX_UNDERRUNS`` and raises
the ``TX_UNDERRUN`` interrupt cause only if at least one host beat has been
accepted since the transmit direction last started. Beats that are filled
before the first host beat are not counted. An underrun is counted when its
zero beat is formed, so a stop can discard up to 8 counted zero beats in
braided mode and 10 in staircase mode before their last bit reaches the line.

Host beats are never reordered, duplicated or dropped. The transmit
direction therefore puts host beat ``j`` (counting accepted beats and zero
beats from its start) into host beat position ``j mod H`` of frame
``floor(j / H)``.

6.2 Start and stop
------------------

The transmit direction runs while ``CTRL.TX_ENABLE`` is 1 and
``CTRL.TX_SOFT_RESET`` is 0. It starts in the first cycle in which this condition holds and stops in
the first cycle in which it no longer holds. ``o_line_tx_valid`` rises within
16 cycles of the start with the first beat of a frame, then stays high in
every cycle, and is low from the cycle after the stop. A stop discards every beat and every
host beat inside the transmit direction. A start begins a new frame, a new
scrambler sequence and a new code, from block row 0 in braided mode and from
block 0 in staircase mode (sections 4.4 and 5.5).

The transmit direction takes ``CTRL.MODE`` at its start, including a mode
written by the same write that starts it. ``STATUS.TX_MODE`` gives the mode
taken at the last start, so it is the mode of the code on the line while the
direction runs. It reads 0 after ``i_rst_n`` until the first start. A change
of ``CTRL.MODE`` while the direction runs has no effect on the line until
the next start.

6.3 Latency
-----------

The latency from an accepted host beat to the line is not fixed, because it
depends on how far the host runs ahead. The transmit buffer and the line
schedule together keep it below one frame.

7. Registers
============

7.1 Register map
----------------

The registers are given in the following table. Offsets are byte addresses on
``i_apb_paddr``. Every register is 32 bits wide, and unused bits read as 0.

=======  ===========================  ======  ============  ====================================
Offset   Name                         Access  Reset         Function
=======  ===========================  ======  ============  ====================================
0x000    ``ID``                       RO      0x59464543    block identifier
0x004    ``VERSION``                  RO      0x00000300    register map version
0x008    ``CTRL``                     RW      0x00000000    mode, enables, soft resets, loopback
0x00C    ``STATUS``                   RO      0x00000000    run and lock state
0x010    ``INT_STATUS``               W1C     0x00000000    sticky interrupt causes
0x014    ``INT_ENABLE``               RW      0x00000000    interrupt cause enables
0x020    ``ALIGN``                    RW      0x000C0302    alignment hysteresis and tolerance
0x024    ``PILOT_CHECK``              RW      0x00800010    pilot check window and threshold
0x028    ``LOS_TIMEOUT``              RW      0x00000100    cycles without line valid for LOS
0x030    ``EXT_SCALE``                RW      0x000C0A08    extrinsic scale of each soft stage
0x040    ``INJECT_CTRL``              RW      0x00000000    error injector enable
0x044    ``INJECT_RATE``              RW      0x130B4240    error injector gap base and spread
0x048    ``INJECT_SEED``              RW      0x00000001    error injector seed
0x050    ``ALARM_INTERVAL``           RW      0x0008C618    alarm interval in core clock cycles
0x054    ``SD_SET``                   RW      0x00001700    corrected bits that raise SD
0x058    ``SD_CLEAR``                 RW      0x0000024D    corrected bits that clear SD
0x05C    ``SF_SET``                   RW      0x000001E3    failed host beats that raise SF
0x060    ``CNT_CTRL``                 RW      0x00000000    counter snapshot and clear
0x080    ``CNT_CORRECTED_ONES_LO``    RO      0x00000000    counter 0, bits 31:0
0x084    ``CNT_CORRECTED_ONES_HI``    RO      0x00000000    counter 0, bits 47:32
0x088    ``CNT_CORRECTED_ZEROS_LO``   RO      0x00000000    counter 1, bits 31:0
0x08C    ``CNT_CORRECTED_ZEROS_HI``   RO      0x00000000    counter 1, bits 47:32
0x090    ``CNT_UNCORRECTABLE_LO``     RO      0x00000000    counter 2, bits 31:0
0x094    ``CNT_UNCORRECTABLE_HI``     RO      0x00000000    counter 2, bits 47:32
0x098    ``CNT_FAILED_BEATS_LO``      RO      0x00000000    counter 3, bits 31:0
0x09C    ``CNT_FAILED_BEATS_HI``      RO      0x00000000    counter 3, bits 47:32
0x0A0    ``CNT_RX_FRAMES_LO``         RO      0x00000000    counter 4, bits 31:0
0x0A4    ``CNT_RX_FRAMES_HI``         RO      0x00000000    counter 4, bits 47:32
0x0A8    ``CNT_LOCK_LOSSES_LO``       RO      0x00000000    counter 5, bits 31:0
0x0AC    ``CNT_LOCK_LOSSES_HI``       RO      0x00000000    counter 5, bits 47:32
0x0B0    ``CNT_FIFO_DROPS_LO``        RO      0x00000000    counter 6, bits 31:0
0x0B4    ``CNT_FIFO_DROPS_HI``        RO      0x00000000    counter 6, bits 47:32
0x0B8    ``CNT_TX_UNDERRUNS_LO``      RO      0x00000000    counter 7, bits 31:0
0x0BC    ``CNT_TX_UNDERRUNS_HI``      RO      0x00000000    counter 7, bits 47:32
=======  ===========================  ======  ============  ====================================

Counter ``n`` has its low word at ``0x080 + 8*n`` and its high word, which
holds bits 47:32 in bits 15:0, at ``0x084 + 8*n``. Section 7.6 describes the
counters.  The gang registers from 0x200 are given in section 11.8.

7.2 CTRL
--------

The fields of ``CTRL`` are given in the following table.

=====  =================  =====  ==========================================
Bits   Field              Reset  Function
=====  =================  =====  ==========================================
0      ``MODE``           0      0 braided, 1 staircase
4      ``TX_ENABLE``      0      transmit direction enabled
5      ``RX_ENABLE``      0      receive direction enabled
8      ``TX_SOFT_RESET``  0      hold the transmit direction in reset
9      ``RX_SOFT_RESET``  0      hold the receive direction in reset
12     ``LOOPBACK``       0      feed TX line beats to the receiver
=====  =================  =====  ==========================================

7.3 STATUS
----------

The fields of ``STATUS`` are given in the following table.

=====  ==============  ==========================================
Bits   Field           Function
=====  ==============  ==========================================
0      ``TX_ACTIVE``   ``o_line_tx_valid`` is high
1      ``TX_MODE``     mode taken at the last transmit start
4      ``RX_LOCKED``   the receiver is locked (section 9.2)
8      ``SD``          signal degrade is raised (section 9.8)
9      ``SF``          signal fail is raised (section 9.8)
=====  ==============  ==========================================

7.4 Interrupts
--------------

``INT_STATUS`` and ``INT_ENABLE`` share the cause bits given in the following
table. A cause is set by its event and stays set until software writes 1 to
it. An event in the same cycle as a write of 1 to its bit leaves the bit set.
``o_irq`` is high in exactly the cycles in which ``INT_STATUS`` and
``INT_ENABLE`` have a common bit set, from a register, and section 11.8 adds
the gang causes to it.

=====  ==================  ========================================================
Bit    Cause               Event
=====  ==================  ========================================================
0      ``TX_UNDERRUN``     a counted underrun (section 6.1)
1      ``RX_LOCK``         the receiver locks (section 9.2)
2      ``RX_LOCK_LOSS``    the receiver loses lock, by FAW misses or by LOS
3      ``RX_LOS``          loss of signal is declared (section 9.3)
4      ``FIFO_DROP``       a host beat is dropped at the output FIFO (section 9.6)
5      ``SD``              ``STATUS.SD`` changes (section 9.8)
6      ``SF``              ``STATUS.SF`` changes (section 9.8)
=====  ==================  ========================================================

The ``SD`` and ``SF`` causes are set when their alarm is raised and again
when it is cleared. A stop of the receive direction clears both alarms
without setting a cause.

7.5 Alignment and pilot check
-----------------------------

The fields of ``ALIGN``, ``PILOT_CHECK``, ``LOS_TIMEOUT`` and
``EXT_SCALE`` are given in the following table. They configure the receive
direction.

================  =======  ===================  =====  =====================================
Register          Bits     Field                Reset  Function
================  =======  ===================  =====  =====================================
``ALIGN``         3:0      ``LOCK_COUNT``       2      matches one frame apart to lock
``ALIGN``         11:8     ``LOSS_COUNT``       3      consecutive misses to lose lock
``ALIGN``         22:16    ``FAW_TOLERANCE``    12     FAW sign mismatches still a match
``PILOT_CHECK``   7:0      ``WINDOW``           16     beats per pilot check window
``PILOT_CHECK``   27:16    ``THRESHOLD``        128    bad pilot LLRs that declare LOS
``LOS_TIMEOUT``   15:0     ``CYCLES``           256    cycles without valid that declare LOS
``EXT_SCALE``     4:0      ``STAGE1``           8      soft stage 1 factor, value / 16
``EXT_SCALE``     12:8     ``STAGE2``           10     soft stage 2 factor, value / 16
``EXT_SCALE``     20:16    ``STAGE3``           12     soft stage 3 factor, value / 16
================  =======  ===================  =====  =====================================

A ``LOCK_COUNT`` or ``LOSS_COUNT`` of 0 acts as 1. A ``LOS_TIMEOUT`` of 0
turns the timeout off.

7.6 Counters
------------

The block has the eight counters given in the following table. Each is 48
bits wide and saturates at 2^48-1. The code counts are added once per block
row pair that leaves the braided decoder and once per tile row that leaves
the staircase window, and the other counters count one per event.

====  =======================  ==================================================================
n     Counter                  Count
====  =======================  ==================================================================
0     ``CNT_CORRECTED_ONES``   bits decided 1 whose channel LLR is zero or positive (9.5)
1     ``CNT_CORRECTED_ZEROS``  bits decided 0 whose channel LLR is negative (9.5)
2     ``CNT_UNCORRECTABLE``    back components that fail the final check of a row (9.5)
3     ``CNT_FAILED_BEATS``     host beats delivered with ``o_rx_tuser`` high (9.5)
4     ``CNT_RX_FRAMES``        frame starts of a lock, from the locking one, that keep it (9.2)
5     ``CNT_LOCK_LOSSES``      losses of lock, by FAW misses or by LOS (9.2, 9.3)
6     ``CNT_FIFO_DROPS``       host beats dropped at the output FIFO (9.6)
7     ``CNT_TX_UNDERRUNS``     counted underrun beats (6.1)
====  =======================  ==================================================================

A frame start is counted in ``CNT_RX_FRAMES`` when it completes a lock, and
when it is checked while locked and does not end the lock, whether its FAW
matched or missed. A check of the locked position and a replacement lock
decided in the same beat count as one frame start.

The first four counters measure the code, and what they count depends on the
mode, as given in the following table. A bit is corrected when its final
decision differs from the sign of its channel LLR (a zero LLR counts as a 0
decision of the channel), so the sum of the first two counters over the
decoded bits is the pre-FEC bit error count of the FEC data other than the
staircase pad.

=======================  ====================================  ======================================
Counter                  Braided                               Staircase
=======================  ====================================  ======================================
``CNT_CORRECTED_ONES``   the 4096 coded bits of both lanes of  the 128 bits of every inner codeword,
                         a block row pair when it leaves the   when their block leaves the staircase
                         decoder                               window, where the 2,584 pad bits of a
                                                               frame take the LLR +15 and so never
                                                               count
``CNT_CORRECTED_ZEROS``  as above, for bits decided 0          as above, for bits decided 0
``CNT_UNCORRECTABLE``    back components of the row pair       row components of a leaving block
                         that fail the final check             whose final syndrome or one of the
                                                               two parity checks of section 5.1 is
                                                               not zero
``CNT_FAILED_BEATS``     host beats with ``o_rx_tuser`` high   host beats with ``o_rx_tuser`` high
=======================  ====================================  ======================================

Every row pair of a lock counts, the flagged history rows ``R0`` to
``R0+20`` and a row pair that leaves the decoder after a flush included
(section 9.4). The row counts of a row pair arrive together, once per row
pair. A failed beat arrives in the cycle after the host takes it, so a beat
taken in the setup phase of a snapshot is not in that snapshot and is the
first count after a clear.

In staircase mode the counts of a block arrive in 32 parts, one for each
tile row of 16 block rows as the staircase window reads it out. The
staircase bits and the row components of the tile row count with it. The
parity bits of inner codeword ``w`` count with the last tile row of the
block that holds staircase bit ``min(119w, 2088959)`` of the frame, so the
parity of a codeword of pad alone counts with block 7. Every block of a
lock counts, block 0 included. A flush drops the counts of the tile rows not
yet read out.

Software reads the counters through a snapshot. Writing 1 to
``CNT_CTRL.SNAPSHOT`` (bit 0) copies every counter into its snapshot
register, and the counter registers of section 7.1 return the snapshot.
Writing 1 to ``CNT_CTRL.SNAPSHOT`` and to ``CNT_CTRL.CLEAR`` (bit 1) together
also clears every counter. A count that arrives in the cycle of the snapshot
is not in the snapshot. With ``CLEAR`` it is the first count of the cleared
counter, so no count is lost. ``CLEAR`` written without ``SNAPSHOT`` has no
effect. Both bits read as 0. Counters are cleared by ``i_rst_n`` only, not by
the soft resets.

7.7 Error injector
------------------

The error injector inverts FEC data bits of the transmitted line beats. It
sits behind the framer, ahead of ``o_line_tx_data``, so loopback
(section 9.1) carries the inverted bits too. It works in both modes. The
fields of its registers are given in the following table.

=================  =======  ===============  ==========  ========================================
Register           Bits     Field            Reset       Function
=================  =======  ===============  ==========  ========================================
``INJECT_CTRL``    0        ``ENABLE``       0           invert bits at the programmed rate
``INJECT_RATE``    23:0     ``GAP_BASE``     0x0B4240    shortest gap between inversions, bits
``INJECT_RATE``    28:24    ``GAP_SPREAD``   19          gap spread exponent ``W``
``INJECT_SEED``    31:0     ``SEED``         1           seed of the lane generators
=================  =======  ===============  ==========  ========================================

The beat is cut into 32 lanes of 32 bits, and lane ``l`` holds line bits
``32*l`` to ``32*l+31``. Line bit ``32*l + j`` of beat ``t`` is lane bit
``32*t + j`` of lane ``l``, where ``t`` counts the line beats sent since the
injector last restarted, from 0. Each lane inverts its bits at positions

::

   p[1] = g[1]
   p[k] = p[k-1] + g[k]                                  (k >= 2)
   g[k] = B + (x[k-1] and (2^W - 1))

where ``B`` is ``GAP_BASE`` and ``W`` is ``GAP_SPREAD``, except that a
``GAP_BASE`` below 32 acts as 32 and a ``GAP_SPREAD`` above 23 acts as 23.
A gap of 32 bits or more leaves at most one inversion per lane and beat. The
lane state ``x`` is a 32-bit xorshift generator,

::

   x[0] = SEED xor ((l * 0x9E3779B9) mod 2^32)
   y = x[k-1] xor ((x[k-1] << 13) mod 2^32)
   y = y xor (y >> 17)
   x[k] = y xor ((y << 5) mod 2^32)

which stays at 0 once it is 0, so a lane whose ``x[0]`` is 0 inverts every
``B`` bits.

The injector never inverts a pilot symbol bit, the FAW or the braided pad.
An inversion that falls on one of these bits is skipped, and the position
still counts. FAW errors would test the alignment hysteresis and pilot errors
the LOS check rather than the code, and the braided pad is not decoded, so
errors in it would never be counted. The staircase pad lies inside the inner
codewords (section 5.4), so it is FEC data and can be inverted, but the
receiver replaces it with known zeros, and these inversions are neither
decoded nor counted. The FEC data of each mode is given in section 3.2, and
``STATUS.TX_MODE`` gives the mode.

Each lane inverts one bit per mean gap ``M = B + (2^W - 1)/2``, so the bit
error rate on the FEC data is ``1/M``. ``M`` is set in steps of one bit,
which sets a rate near 1e-2 to within 0.5 percent and lower rates more
finely. The settings of the following table are examples.

======  ============  ==============  ===========
Rate    ``GAP_BASE``  ``GAP_SPREAD``  ``M``
======  ============  ==============  ===========
1e-2    68            6               99.5
1e-3    488           10              999.5
1e-4    5,904         13              9,999.5
1e-6    737,856       19              999,999.5
1e-7    5,805,696     23              9,999,999.5
======  ============  ==============  ===========

The injector restarts in every cycle in which ``ENABLE`` is 0 or the transmit
direction does not run. A restart sets ``t`` and ``k`` to 0 and takes
``INJECT_RATE`` and ``INJECT_SEED``, which are not read at any other time,
so a change of them while ``ENABLE`` is 1 takes effect at the next enable.
A write that sets ``ENABLE`` affects the line beats from the one on
``o_line_tx_data`` in the second cycle after its access phase, and a write
that clears it leaves that beat and every later one unchanged.

7.8 Alarm thresholds
--------------------

The fields of the alarm registers are given in the following table. Section
9.8 describes the alarms.

====================  =======  ==============  ==========  ====================================
Register              Bits     Field           Reset       Function
====================  =======  ==============  ==========  ====================================
``ALARM_INTERVAL``    23:0     ``CYCLES``      575,000     interval length, 0 acts as 2^24
``SD_SET``            31:0     ``BITS``        5,888       SD raised above this count
``SD_CLEAR``          31:0     ``BITS``        589         SD cleared at or below this count
``SF_SET``            23:0     ``BEATS``       483         SF raised above this count
====================  =======  ==============  ==========  ====================================

The reset values give intervals of 1 ms, an SD that is raised above a
pre-FEC bit error rate of 1e-5 and cleared at 1e-6 on a line sending a beat
in every cycle, and an SF that is raised when more than about one host beat
in a thousand fails. A threshold for a rate ``r`` is ``r * 1024 * CYCLES``.

8. Resets
=========

The only hardware reset is ``i_rst_n``. It returns every register to its
reset value, stops both directions and clears every counter. While it is low
no port accepts a transfer: ``o_apb_pready`` and ``o_tx_tready`` are low and
line beats are discarded. An APB access whose setup phase is in the first cycle after it rises
completes normally, and the transmit direction is stopped, because
``CTRL.TX_ENABLE`` is 0.

``CTRL.TX_SOFT_RESET`` holds the transmit direction in reset. The
configuration, the counters and the interrupt causes are kept, and APB keeps
working. The transmit direction stops in the cycle after the access phase of
the write, and ``o_tx_tready`` is low from that cycle. ``o_line_tx_valid`` is
low from the second cycle after the access phase. Clearing the bit starts the
transmit direction as in section 6.2, and ``o_tx_tready`` can rise from the
second cycle after the access phase. ``CTRL.TX_ENABLE`` set to 0 has the same
effect on the transmit direction.

``CTRL.RX_SOFT_RESET`` holds the receive direction in reset in the same way.

9. Receive direction
====================

9.1 Data flow
-------------

The receive direction runs while ``CTRL.RX_ENABLE`` is 1 and
``CTRL.RX_SOFT_RESET`` is 0. While it runs, every beat with
``i_line_rx_valid`` high is taken. Beats are counted as a stream, and LLR
``i`` of the ``b``-th beat taken since the start is stream position
``1024*b + i``. While ``CTRL.LOOPBACK`` is 1 the line RX inputs are ignored
and every transmitted line beat is taken instead, with LLR +15 for a 0 bit
and -15 for a 1 bit.

The receiver searches the stream for frames, decodes the frames it is
locked to, and delivers their information as host beats in order. The host
beats of a frame are the ``H`` beats of section 6.1 in the mode of
``CTRL.MODE``, descrambled, so an error-free link returns every transmitted
host beat. No host beat is produced while the receiver is unlocked.

9.2 Frame alignment
-------------------

A frame start is a stream position ``q`` at which the 128 LLRs of data bits
0 to 127 of a beat (section 3.1, counted from ``q``) match the FAW. An LLR
mismatches its FAW bit when it is zero or when its sign differs from the bit
(a negative LLR stands for 1). The candidate matches when at most
``ALIGN.FAW_TOLERANCE`` LLRs mismatch. A position ``q`` is found with the
beat that holds the last LLR of its FAW, stream position ``q + 135``. Every
position of every beat taken is tried.

While unlocked, the first match (the lowest stream position when several
are found together) becomes a candidate, and the candidate is checked again one frame
later, at ``q + 1190*1024`` in braided mode and ``q + 2268*1024`` in staircase
mode. The receiver locks when the candidate has
matched ``ALIGN.LOCK_COUNT`` times in a row. A miss drops the candidate, and
the lowest other match found in the same beat, if any, becomes the new
candidate. While locked, the FAW is checked at every expected frame
start, and ``ALIGN.LOSS_COUNT`` misses in a row declare loss of lock. The
search keeps running while locked, and a candidate at another position that
reaches ``ALIGN.LOCK_COUNT`` matches in a row replaces the locked position
with a loss of lock and a lock in the same cycle. A candidate survives a loss
of lock by FAW misses and is dropped by LOS, by a stop and by a change of
``CTRL.MODE``.

Decoding starts with the frame whose FAW completed the lock, and its block
row 0 is row ``R0`` of the decoder (section 9.5).

9.3 Loss of signal
------------------

While locked, the receiver checks the 32 pilot LLRs of every frame beat. A
pilot LLR is bad when it is zero or when its sign differs from the pilot bit
of section 3.3 (the amplitude bits are 0). The bad LLRs are counted over
windows of ``PILOT_CHECK.WINDOW`` beats, starting at the lock. When the count
of a window reaches ``PILOT_CHECK.THRESHOLD``, loss of signal (LOS) is
declared at once. The first window starts with beat 0 of the frame that
completed the lock. A ``WINDOW`` of 0 acts as 256. A ``THRESHOLD`` of 0
declares LOS on the first locked beat, so the receiver cannot hold a lock,
and software must not write it. LOS is also declared when ``i_line_rx_valid`` has been low
for ``LOS_TIMEOUT.CYCLES`` consecutive core clock cycles while locked (with
``CTRL.LOOPBACK`` the transmitted beats count as valid). LOS ends the lock
and is also counted as a loss of lock, and the search starts again. With the
reset values of ``ALIGN`` and ``PILOT_CHECK``, clean output resumes within
four frames after a bit slip or after the signal returns.

9.4 Flush
---------

A loss of lock, LOS or a change of ``CTRL.MODE`` flushes the receive
direction. Every row in the decoder windows and every host beat not yet
complete is discarded, so no incomplete host beat of the old lock leaves
afterwards. A host beat is complete when the row pair holding its last bits
has left the decoder window, and in staircase mode when the staircase window
has read out the tile row of 16 block rows that holds its last bits. The
window reads out each tile row at a fixed frame beat (staircase window
specification, section 4.3), so a complete host beat can still be waiting
inside it at the flush. Every complete host beat is delivered in order
with its flag, also one whose row pair left the decoder window just before
the flush and reaches the output after it, unless the output FIFO drops it
(section 9.6). Only the host beat still being assembled is discarded. A
flush by a loss of lock or LOS may also drop the frame beats that completed
fewer than 6 cycles before the loss, because the framer decides a loss a few
cycles after the line beat that causes it. A change of ``CTRL.MODE`` takes
effect in the cycle after the access phase of the write. The framer then
restarts, the line beats of that cycle and the next are not searched, and
the flush may also drop the frame beats that completed fewer than 11 cycles
before the change, which are still inside the framer. The next lock starts
from an empty decoder. In staircase mode no inner codeword of the old lock
is decoded after the flush, and block 0 of the next lock is the first block
of the frame that completed it.

A stop of the receive direction (``CTRL.RX_ENABLE`` cleared or
``CTRL.RX_SOFT_RESET`` set) holds it in reset. It discards everything inside
the direction, the output FIFO included, and ``o_rx_tvalid`` is low from the
second cycle after the access phase of the write. A stop or a mode change
ends the lock without a loss-of-lock event, and is not counted in
``CNT_LOCK_LOSSES``.

9.5 Decoding and fail flags
---------------------------

The braided decoder follows the braided window specification and the
decoder algorithm. Before row ``R0`` of a lock the decoder assumes zero rows
that it treats as certain. Because the transmitter need not have restarted,
every host beat holding bits of rows ``R0`` to ``R0+20`` is flagged, whatever
its syndromes.

A host beat is flagged with ``o_rx_tuser`` when any of its information bits
lies in a failed block row of either lane, when it holds bits of rows
``R0`` to ``R0+20``, or when it is the first beat that enters the output FIFO after a
drop.
A block row fails when one of its 16 back components has a non-zero syndrome
or an odd weight on its final decisions, or when the last hard decode of one
of its back components, or of a component that holds bits of the row as
front bits, failed. A failure flags only rows of the current lock, never
history rows.

The last decode of the back component of a bit runs before the last decode
of the component that holds the bit as a front bit, and the latter sets its
final value. A wrong bit can therefore leave unflagged only when both of its
components were decoded into other codewords: the back component holds
another codeword on its final decisions, and the last decode of the front
component passed with another codeword. This is the one error that the flag
can miss. Later decodes can still correct back bits of the front component,
but its final check is complete only when its own back row leaves, 7 to 21
slots after the row of the bit, and it flags that row only.

The staircase decoder follows the staircase window specification. It holds
six blocks, and after each new block it decodes the five block pairs from
the oldest, each with the t=3 rules of the staircase decoder specification.
Block 0 of a lock is the first block of the frame that completed the lock.
The decoder assumes a zero ``B(-1)``, and it treats ``B(-1)`` and the two
zero rows of section 5.2 as certain. A decode that would correct one of
these bits fails, and the component keeps its bits.

In staircase mode a host beat is flagged with ``o_rx_tuser`` when any of its
information bits lies in a flagged block row, or when it is the first beat
that enters the output FIFO after a drop. A bit of row ``r`` and column
``c`` of block ``j`` lies in two components, the row component ``(j, r)``
and the column component ``(j+1, c+2)``. The rows flagged are given in the
following table.

=================================================  ======================
Condition                                          Rows flagged
=================================================  ======================
the last decode of component ``(j, r)`` failed     row ``r`` of block
                                                   ``j``
the final decisions of component ``(j, r)`` have   row ``r`` of block
a non-zero syndrome or fail either parity check    ``j``
of section 5.1 when block ``j`` leaves the window
the last decode of a component ``(j+1, c)`` with   every row of block
``c`` from 2 to 479 failed                         ``j``
``j`` is 0, the first block of the lock            every row of block 0
=================================================  ======================

The last decode of component ``(j, r)`` is the fifth decode of pair ``j``.
Every row of block ``j`` holds a bit of each component ``(j+1, c)``, so one
failed column component flags the whole block, whether or not row components
of the block failed. A component that passes the checks of section 5.1 holds
either no error or at least eight, so a row component decoded into another
codeword passes with its errors, and only the failed column components
through them flag its row. A component ``(j+1, c)`` whose last decode passed
and whose final decisions fail the check flags row ``c`` of block ``j+1``
only, because its bits in block ``j`` are final after that decode. Block 0
is flagged whatever its syndromes, because the transmitter need not have
restarted its code at that frame.

Near the threshold most flagged rows hold no error, as the fixed-point run
of ``make ber-stc`` flags 72, 29, 9.4 and 0.74 percent of the rows at 13.9,
13.95, 14.0 and 14.1 dB while 0.31, 0.068, 0.018 and 0.0026 percent are in
error (``doc/staircase_decoder.rst`` section 6).

``EXT_SCALE`` is written while the receive direction is stopped. A change
while it runs takes effect at a slot that is not specified, and decoding
across the change is not compared with the model.

9.6 Host output
---------------

The host beats leave through an output FIFO of at least 64 beats. When the
FIFO is empty and ``i_rx_tready`` is high, host beat ``b`` of a frame leaves a
fixed number of frame beats after the line beat that completes the last block
row holding its bits, plus a fixed number of cycles that depends only on
``b``, whatever the error load. With ``i_line_rx_valid`` high in every cycle
the latency of every host beat in cycles is therefore the same on every run,
and every host beat leaves at most 512 cycles in braided mode, and 2,304
cycles in staircase mode, after the line beat carrying its first bit. A
completed host beat that finds 64 beats in the FIFO is dropped, even
when the host takes a beat in the same cycle. The drop is counted in
``CNT_FIFO_DROPS`` and raises the ``FIFO_DROP`` cause, and the next host beat
that enters the FIFO after the drop is flagged.

9.7 Rules for the decoder windows
---------------------------------

The rules below bind the braided and staircase decoders. They are stated
here because they decide what the reference model computes.

- A decode writes back only the bits that it corrected, with a bit enable,
  and writes the corrected value, never a toggle. A bit that no decode
  corrected keeps its stored value.
- When two decodes write the same bit in one beat, the later stage in
  decoding order wins (stage 5 over stage 4, and in staircase mode the newer
  pair over the older).
- Every window bank is a one-port RAM that performs at most one access, a
  read or a write, per beat. The banking and the schedule of each window are
  chosen so that no beat asks for two accesses to one bank.

9.8 Alarms
----------

The signal degrade (SD) and signal fail (SF) alarms are decided at the end
of every measurement interval of ``ALARM_INTERVAL.CYCLES`` core clock cycles.
The interval is counted in core clock cycles rather than in line beats, so
it also ends while the line sends no valid beat. Intervals follow each other
without a gap while the receive direction runs. The first begins in the
cycle in which the receive direction starts, and a write to
``ALARM_INTERVAL`` ends the running interval without a decision and starts
the next one in the cycle after its access phase.

The events are registered before they are counted, so an interval
collects the events that reach the register block from the cycle before its
first cycle up to the cycle before its last. It keeps the following counts:

- ``C``, the corrected bits, which are the increments of
  ``CNT_CORRECTED_ONES`` and ``CNT_CORRECTED_ZEROS`` (section 7.6);
- ``F``, the failed host beats, which are the increments of
  ``CNT_FAILED_BEATS``;
- whether the receiver was unlocked in any of its cycles, and whether LOS
  was declared in it.

``C`` stops at 2^32-1 and ``F`` at 2^24-1. At the end of the interval the
alarms are decided by the rules of the following table, in which a
threshold is compared with ``>`` or ``<=`` as shown.

=====  ================================================  ====================================
Alarm  Condition at the end of the interval              Result
=====  ================================================  ====================================
SF     ``F > SF_SET``, or unlocked time, or LOS          raised
SF     none of these                                     cleared
SD     SF raised by this interval                        unchanged
SD     otherwise ``C > SD_SET``                          raised
SD     otherwise ``C <= SD_CLEAR``                       cleared
SD     otherwise                                         unchanged
=====  ================================================  ====================================

An interval that held an outage therefore raises SF even though nothing was
decoded in it, and it leaves SD as it was, because its count of corrected
bits says nothing about the line. A ``SD_CLEAR`` at or above ``SD_SET``
removes the hysteresis. ``STATUS.SD`` and ``STATUS.SF`` take the decision in
the second cycle after the last cycle of the interval, and the ``SD`` and
``SF`` causes are set in the same cycle when a bit changes (section 7.4).

While the receive direction is stopped, no interval runs and both alarms
are 0. A stop clears them without setting a cause. The events of the
receive direction reach the register block a fixed number of cycles after
the line beat that decides them, and this delay is not specified, so a test
that places an event in an interval must leave a margin of 100 cycles to
its ends.

10. Requests that meet
======================

The cases below are the places where two requests can meet on one register
or resource, with the outcome of each.

=========================================  ==========================================
Case                                       Outcome
=========================================  ==========================================
Cause event and W1C write in one cycle     cause stays set
Counter event and snapshot in one cycle    event counted after the snapshot
Counter event and snapshot with clear      event is the first count after the clear
Counter near its maximum and an event      counter stops at its maximum
Check of the locked position and a         one count in ``CNT_RX_FRAMES``
replacement lock in one beat
Soft reset write and host transfer         a transfer in the access phase of the
                                           write is accepted and then discarded by
                                           the stop (section 8)
Alarm change and W1C of its cause          cause stays set
``ALARM_INTERVAL`` write at the end of an  the interval ends without a decision and
interval                                   the next one starts
Threshold write near the end of an         a write whose access phase is in the
interval                                   last cycle of the interval or earlier
                                           decides it, and one in the two cycles
                                           after may or may not
Stop of the receive direction and the end  no decision, both alarms are 0
of an interval
``INJECT_RATE`` or ``INJECT_SEED`` write   taken at the next enable (section 7.7)
while injecting
Two decodes write one bit in one beat      later stage wins (section 9.7)
Pair flush events from both instances in   one flush of both halves, ``FLUSH`` set
one cycle                                  once (section 11.5)
Partner reset while the pair is forming    the pair breaks, no frame is paired and
                                           both decoders stay empty
Pair state change in the cycle of the      the change wins, the pair does not lock
frame start that would lock the pair       on that frame
Lead beyond 32 beats in the cycle of a     one flush, ``FLUSH`` only, because the
loss of lock                               loss removes the position of its line
                                           in that cycle
Soft reset of one direction of each        both directions of both instances stop
instance in one cycle                      in the same cycle
=========================================  ==========================================

11. 800G gang
=============

11.1 Pair and ports
-------------------

Two instances, a primary and a secondary, can carry one 800G braided stream
as a pair. Half the bits of every component of either code travel on each
line, so a line that is worse than its partner lowers the margin of both
codes a little instead of failing one. The instances are joined by their gang
ports, which are given in the following table. An instance whose
``GANG.ENABLE`` is 0 ignores ``i_gang_link`` and behaves as in sections 1 to
10, so a single instance ties ``i_gang_link`` to 0.

=================  =====  =====  ====================================================
Port               Dir    Width  Function
=================  =====  =====  ====================================================
``o_gang_link``    out    3126   ``gang_link_t`` to the partner, driven from registers
``i_gang_link``    in     3126   ``gang_link_t`` from the partner, taken into registers
=================  =====  =====  ====================================================

The fields of ``gang_link_t`` are defined in ``yf_pkg``. Every field is
registered at the sender and again at the receiver, so a field takes two
cycles from one instance to the other, and an instance takes its own fields
through two registers of the same kind. Both instances therefore see every
field of both in the same cycle, two cycles after it was formed. This is
called the pair view below, and every decision of the pair is made on it by
the same logic in both instances.

The companion top ``yf_gang_pair`` holds two ``yf_top`` (``u_primary`` and
``u_secondary``) with their gang ports joined. Its ports are given in the
following table. The two APB ports and interrupts are those of the two
instances, which software configures one by one.

=======================  =====  ======  =====================================================
Port                     Dir    Width   Function
=======================  =====  ======  =====================================================
``i_clk``, ``i_rst_n``   in     1       clock, and the reset of both instances
``i_rst_n_secondary``    in     1       reset of the secondary, ANDed with ``i_rst_n``
``i_apb_*``, ``o_apb_*`` both   as 2.1  APB4 of the primary
``i_apb2_*``, ``o_apb2_*`` both as 2.1  APB4 of the secondary
``o_irq``, ``o_irq2``    out    1       interrupts of the primary and the secondary
``i_tx_tvalid``          in     1       host TX stream valid
``o_tx_tready``          out    1       AND of the two ``o_tx_tready``
``i_tx_tdata``           in     2048    primary's host beat in bits 1023:0, secondary's above
``o_rx_tvalid``          out    1       AND of the two ``o_rx_tvalid``
``i_rx_tready``          in     1       host RX stream ready
``o_rx_tdata``           out    2048    primary's host beat in bits 1023:0, secondary's above
``o_rx_tuser``           out    2       fail flags of the primary (bit 0) and the secondary
``o_line_tx_*``          out    as 2.1  line TX of the primary
``o_line2_tx_*``         out    as 2.1  line TX of the secondary
``i_line_rx_*``          in     as 2.1  line RX of the primary
``i_line2_rx_*``         in     as 2.1  line RX of the secondary
=======================  =====  ======  =====================================================

``i_rst_n`` resets both instances and ``i_rst_n_secondary`` the secondary
alone. ``yf_gang_pair`` gives each instance ``i_tx_tvalid`` only while the
other instance is ready, and ``i_rx_tready`` only while the other instance
has a beat, so neither instance takes or delivers a host beat alone. The
two ``o_tx_tready`` are equal, and so are the two ``o_rx_tvalid``, except in
the three cycles after the ``i_rst_n`` of either instance falls, and
assertions check this.

11.2 Pair state
---------------

Each instance forms the pair fields given in the following table from its
own registers. All of them are 0 while its ``i_rst_n`` is low.

=============  ======================================================
Field          Value
=============  ======================================================
``present``    ``GANG.ENABLE``
``primary``    ``GANG.PRIMARY``
``braided``    ``CTRL.MODE`` is 0
``tx``         ``CTRL.TX_ENABLE`` is 1 and ``CTRL.TX_SOFT_RESET`` is 0
``rx``         ``CTRL.RX_ENABLE`` is 1 and ``CTRL.RX_SOFT_RESET`` is 0
=============  ======================================================

In the pair view the pair is formed while both instances have ``present``
and ``braided`` set and different ``primary`` values. The pair transmit
direction runs while the pair is formed and both have ``tx`` set, and the
pair receive direction runs while the pair is formed and both have ``rx``
set. Every change therefore acts on both instances in the same cycle, two
cycles after it was written, and only in its own direction:

- ``CTRL.TX_ENABLE`` or ``CTRL.TX_SOFT_RESET`` of either instance starts or
  stops the transmit direction of both, and leaves both receive directions
  running;
- ``CTRL.RX_ENABLE`` or ``CTRL.RX_SOFT_RESET`` of either instance stops or
  starts the receive direction of both, and leaves both transmit directions
  running;
- ``GANG.ENABLE``, ``GANG.PRIMARY`` and ``CTRL.MODE`` of either instance,
  and the ``i_rst_n`` of either, break or form the pair, which stops or
  starts both directions of both.

While its ``GANG.ENABLE`` is 1 an instance runs only as a half of the pair.
Its transmit direction runs exactly while the pair transmit direction runs,
and its framer searches its own line only while its own ``rx`` field is set
and the pair is formed. Without a formed pair, its line TX is therefore
invalid, ``o_tx_tready`` is low, its receiver is unlocked and it delivers
nothing. ``GANG_STATUS.FORMED`` is then 0 and the ``PARTNER`` cause of
section 11.8 is set. A change of ``GANG.ENABLE`` stops both directions of the
instance, after which each direction starts by the rules of the new setting.
A change to 0 stops them for four cycles, and a change to 1 until the pair
forms.

11.3 Transmit
-------------

Both transmit directions start in the same cycle, the first cycle in which
the pair transmit direction runs, and hold the same state in every cycle
after it. They accept host beats in the same cycles and insert underrun
beats at the same frame positions. A start, the code and the frames of
each instance follow section 6 with its own half of the host stream.

Each line beat keeps its own FAW, pad and pilots. Of its data bits, the
exchanged groups are swapped with the partner's line beat of the same
frame beat. Data group ``j`` (0 to 30) of a beat holds data bits ``32*j`` to
``32*j+31``. In frame beat ``k`` the group is exchanged when ``k + j`` is odd,
except for groups 0 to 25 of beat 0, which hold the FAW and the pad. These
are exactly the FEC data bits of the odd block columns of both lanes
(section 4.3: lane coded bit ``n`` with ``floor(n/16)`` odd), so the back
row and the front columns of every component each put 64 bits on each line.
Beat 0 exchanges groups 27 and 29, and later beats 15 or 16 groups in turn.
The kept groups are delayed to meet the exchanged ones, so the line beats of
frame beat ``k`` leave both instances in the same cycle, two cycles later
than a single instance would send them. A stop of the pair can therefore
discard up to 9 counted zero beats of each instance before their last bit
reaches the line (section 6.1). The error injector and the loopback act on
each line after the exchange.

In the pair the pad of every braided frame carries a frame counter. The
counter is 0 in the first frame after a start and counts frames modulo
2^16. Pad bit ``128 + 16*i + b`` (``i`` from 0 to 43) is bit ``b`` of the
counter, so every bit is sent 44 times. The secondary sends the complement
of the FAW of section 3.2 (``FAW_SECONDARY``), and the primary the FAW
itself.

11.4 Receive
------------

Each instance searches its own line for the FAW of its role, with the rules
of sections 9.2 and 9.3. The search for the complement is the search of
section 9.2 with every LLR negated. Swapped lines therefore leave both
receivers unlocked, which ``STATUS.RX_LOCKED`` shows as 0 on both instances
with ``GANG_STATUS.FORMED`` at 1. With the secondary's line on the primary's
port and the reset value of ``ALIGN.FAW_TOLERANCE``, no receiver locks, because
the FAW and its complement differ in all 128 bits.

The framer reads the frame counter from the first beat of every frame. Bit
``b`` is 1 when more than 22 of its 44 LLRs are negative.

A locked line delivers its frame beats into a deskew buffer of 64 beats,
whatever the pair does. In the pair view each line has a position, the
counter of its last frame start and the number of beats it has delivered
since, known from its first frame start after its lock. While both lines
have a position, the lead of the primary's line over the secondary's is

::

   lead = 1190 * d + p_primary - p_secondary

where ``p`` is the frame beat of the last beat delivered and ``d`` is the
difference of the counters, primary minus secondary, as a 16-bit two's
complement number. With ``d`` outside -1 to 1 the lead is beyond any limit
and reads as the saturated value of its sign. The lead counts skew and
differences in line valid together. Its limit S_MAX is 32 beats.

The pair locks in the first cycle of the pair view in which the pair receive
direction runs, both lines have a position, the lead is at most 32 beats in
either direction, and the later line (the secondary when the lead is
positive, the primary when it is negative, either at 0) delivers the first
beat of a frame. That frame is the first frame of the pair, and both
buffers are read from its beat 0. The buffers keep the beats of the earlier
line, so this is the frame in which the second line locks when the lines are
locked one after the other. A skew of a whole number of frames gives a
counter difference and never locks.

While the pair is locked, a beat leaves both buffers in the same cycle once
both lines have delivered it. Each instance then sends its exchanged groups
to the partner and delays its kept groups to meet the partner's, so its
decoder takes frame beat ``k`` made of its own line's kept groups and the
partner line's exchanged groups, which together are its own code. Both
decoders take the same frame beat in the same cycle and advance together.
The first frame of the pair starts each decoder with zero history, as a lock
does in section 9.5, so every host beat of rows ``R0`` to ``R0+20`` is
flagged on both halves.

11.5 Pair flush
---------------

The events given in the following table, each in the pair view, flush the
decoders, the egress and the deskew reads of both instances in the same
cycle, and the pair searches again by the rule of section 11.4.

============================================  ==========================
Event                                         Cause set
============================================  ==========================
loss of lock or LOS on either line            ``FLUSH``
relock of either line at another position     ``FLUSH``
lead beyond 32 beats in either direction      ``LEAD`` and ``FLUSH``
pair receive direction stops                  ``FLUSH``
pair broken                                   ``FLUSH`` and ``PARTNER``
============================================  ==========================

A flush acts on the host output as in section 9.4. The ``LEAD`` cause is
also set while the pair is not locked, whenever both lines have a position
and the lead goes beyond 32 beats, and it is set again only after the lead
has been back within the limit. The ``FLUSH`` cause is set only by a flush of
a locked pair.

A stop of the pair receive direction empties both output FIFOs in the same
cycle, as a stop does in section 9.4. In the pair the beats that a FIFO held
are added to ``CNT_FIFO_DROPS`` of its instance, one per cycle in the cycles
after the stop, and set the ``FIFO_DROP`` cause. The ``i_rst_n`` of one
instance empties its own FIFO at once, and its partner's two cycles later.

11.6 Resets
-----------

The ``i_rst_n`` of one instance resets that instance as in section 8. Its
pair fields are 0, so the partner sees the pair broken two cycles later and
stops both directions, and the partner keeps its own configuration. The pair
forms again only after software has set ``GANG.ENABLE`` and ``GANG.PRIMARY``
of the reset instance again. Soft resets act by direction as section 11.2
gives, and a soft reset of one direction of each instance in the same cycle
stops both directions of both instances in the same cycle.

11.7 Counters and alarms by line
--------------------------------

In the pair, ``CNT_CORRECTED_ONES`` and ``CNT_CORRECTED_ZEROS`` of an
instance count the corrected bits of its own line: the even block columns
of its own decoder and the odd block columns of its partner's, which the
partner returns across the link. Each row pair of both decoders is counted
two cycles after it leaves the decoders. The SD and SF alarms of section 9.8
take these counts, so each describes its own line. ``CNT_UNCORRECTABLE`` and
``CNT_FAILED_BEATS`` belong to the code and the host half of the instance.
``CNT_RX_FRAMES``, ``CNT_LOCK_LOSSES``, ``STATUS.RX_LOCKED`` and the
``RX_LOCK``, ``RX_LOCK_LOSS`` and ``RX_LOS`` causes describe its own line.

11.8 Gang registers
-------------------

The gang registers are given in the following table. An access to an
address from 0x200 to 0x2FF that the table does not list completes with
``o_apb_pslverr`` high, as section 2.4 gives.

=======  ======================  ======  ==========  ==========================================
Offset   Name                    Access  Reset       Function
=======  ======================  ======  ==========  ==========================================
0x200    ``GANG``                RW      0x00000000  gang enable and role
0x204    ``GANG_STATUS``         RO      0x00000000  pair state
0x208    ``GANG_LEAD``           RO      0x00000000  lead of the primary's line, in beats
0x210    ``GANG_INT_STATUS``     W1C     0x00000000  sticky gang interrupt causes
0x214    ``GANG_INT_ENABLE``     RW      0x00000000  gang interrupt cause enables
=======  ======================  ======  ==========  ==========================================

The fields of ``GANG`` and ``GANG_STATUS`` are given in the following
table. The status bits are those of the pair view.

================  =====  ==============  ==============================================
Register          Bits   Field           Function
================  =====  ==============  ==============================================
``GANG``          0      ``ENABLE``      the instance runs as half of a pair
``GANG``          1      ``PRIMARY``     1 for the primary, 0 for the secondary
``GANG_STATUS``   0      ``PARTNER``     the partner has ``GANG.ENABLE`` set
``GANG_STATUS``   1      ``FORMED``      the pair is formed (section 11.2)
``GANG_STATUS``   2      ``LOCKED``      the pair is locked (section 11.4)
``GANG_STATUS``   3      ``LEAD_VALID``  both lines have a position
``GANG_STATUS``   4      ``TX_RUN``      the pair transmit direction runs
``GANG_STATUS``   5      ``RX_RUN``      the pair receive direction runs
``GANG_LEAD``     15:0   ``LEAD``        lead of section 11.4, two's complement,
                                         saturated at -32768 and 32767, while
                                         ``LEAD_VALID`` is 1, else 0
================  =====  ==============  ==============================================

``GANG_INT_STATUS`` and ``GANG_INT_ENABLE`` share the cause bits given in
the following table, with the rules of section 7.4. ``o_irq`` is high in
every cycle in which either ``INT_STATUS`` and ``INT_ENABLE`` or
``GANG_INT_STATUS`` and ``GANG_INT_ENABLE`` have a common bit set.

=====  ============  =================================================================
Bit    Cause         Event
=====  ============  =================================================================
0      ``PARTNER``   ``GANG.ENABLE`` is 1 and the pair is not formed, set when this
                     begins
1      ``LEAD``      the lead goes beyond 32 beats, or the counters differ (11.5)
2      ``FLUSH``     a flush of the locked pair (section 11.5)
3      ``LOCK``      the pair locks
=====  ============  =================================================================

11.9 Throughput and latency
---------------------------

The pair takes a line beat on both lines in every cycle and delivers a
2048-bit host beat for every pair of host beats of section 9.6. The latency
of a host beat is counted from the later of the two line beats that carry
its first bit, and is that of section 9.6 plus at most 8 cycles for the pair
view, the buffer and the exchange, so it stays within 512 cycles and is
fixed for each host beat position of a frame while the lead is constant. A
beat of the earlier line waits in the buffer for at most 32 more cycles.

12. Not implemented
===================

The release implements every section of this specification in both modes.
With ``CTRL.MODE`` set to 1 the receiver searches for the staircase frames
of section 5 and decodes them, and with 0 it searches for braided frames.
Failing tests and targets not yet met are listed among the known issues of
the release.
