Interface specification
=======================

Alloa-UWB is the transmit baseband of an impulse-radio UWB tag. You give it a
frame descriptor and a payload in one of its two TX buffers, and it places a
stream of shaped pulses on a five-lane DAC bus at the time you asked for, to
one sixteenth of a DAC sample. This page specifies everything that can be seen
at the ports and in the registers. Where a rule names a constant in capitals
(for example ``PIPE``), its value is given in the constants table and in the
package ``al_pkg``.

Clock, reset and ports
----------------------

The block has one clock, ``i_clk`` at 399.36 MHz, and one synchronous
active-low reset, ``i_rst_n``. The AHB-Lite port runs on the same clock.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``i_clk``
     - in
     - 1
     - clock, 399.36 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_hsel``, ``i_haddr``, ``i_htrans``, ``i_hwrite``, ``i_hsize``,
       ``i_hburst``, ``i_hprot``, ``i_hwdata``, ``i_hready``
     - in
     - 1, 12, 2, 1, 3, 3, 4, 32, 1
     - AHB-Lite slave, 4 KiB window
   * - ``o_hrdata``, ``o_hreadyout``, ``o_hresp``
     - out
     - 32, 1, 1
     - AHB-Lite slave
   * - ``o_irq``
     - out
     - 1
     - level interrupt, active high
   * - ``o_dac_data``
     - out
     - 5 x 8
     - signed samples, ``o_dac_data[l]`` is lane ``l``, lane 0 earliest
   * - ``o_rmarker``, ``o_rmarker_lane``
     - out
     - 1, 3
     - cycle and lane of tap 0 of the RMARKER chip
   * - ``o_tx_en``, ``o_pa_en``, ``o_lo_en``
     - out
     - 1 each
     - AFE enables
   * - ``o_time``
     - out
     - 40
     - system time of the previous cycle, for the beacon receiver's ``i_time``
   * - ``i_poll_valid``
     - in
     - 1
     - a receive window ended in this cycle (the beacon receiver's ``o_poll_valid``)
   * - ``i_poll_match``
     - in
     - 1
     - that window received a poll that passed the receiver's poll filter
   * - ``i_poll_time``
     - in
     - 40
     - that window's timestamp ``T_p``, an antenna time on this block's system time
   * - ``i_poll_cfo``
     - in
     - 12
     - that window's carrier-offset estimate, signed

The four ``i_poll_*`` inputs are read only in cycles with ``i_poll_valid``
high. A transmitter used without the beacon receiver ties ``i_poll_valid``
low, and a response pushed there waits until it is flushed.

Every output other than the AHB-Lite read path comes from a flop. Every input
other than ``i_clk`` must hold its value until 50 ps after the rising edge of
``i_clk``. ``o_time`` and ``o_tx_en`` hold their values until at least 180 ps
after the edge, as the beacon receiver's inputs need (Receiver interface
specification, section Clock, reset and ports).

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``LEAD_FIXED``
     - 128 cycles
     - fixed part of the minimum time from arm to the first chip
   * - ``PIPE``
     - 6 cycles
     - from the scheduler's start decision to tap 0 of the first chip on the lane bus (internal, given for reference)
   * - ``ARM_LATENCY``
     - 1 cycle
     - from the data phase of a ``DESC_PUSH`` write to the arm cycle, with the transmitter idle
   * - ``DECIDE_LATENCY``
     - 4 cycles
     - from the arm cycle to the decision cycle, in which the late rule is applied
   * - ``POLL_ARM_LATENCY``
     - 1 cycle
     - from a window outcome on ``i_poll_valid`` to the arm cycle of the response waiting for it, with the transmitter idle and the response at the head of the queue
   * - ``ABORT_TAIL``
     - 12 cycles
     - from the cycle an abort is applied to the last cycle that can carry a sample of an aborted frame
   * - ``ABORT_HOLD``
     - 16 cycles
     - from the cycle an abort is applied to the first cycle in which a frame can be armed again
   * - ``RECORD_LATENCY``
     - 4 cycles
     - a frame's completion record is readable at most this many cycles after the lane-bus cycle that carries its last sample
   * - ``SLOT_PERIOD_MIN``
     - 65,536 units
     - smallest slot period accepted (2.05 us)
   * - ``SLOT_ENABLE_LEAD``
     - 64 cycles
     - smallest distance from the enabling write to the first slot start
   * - ``SLOT_READY_LATENCY``
     - 40 cycles
     - from the data phase of the enabling write to the first cycle in which the slot timer offers its starts
   * - ``SLOT_STEP_LATENCY``
     - 2 cycles
     - from the cycle in which the system time reaches a slot start to the cycle in which the next pair of starts is offered
   * - ``CW_LATENCY``
     - 2 cycles
     - from the data phase of a ``TEST_CTRL`` write to the lane-bus cycle in which CW starts or stops
   * - ``PN_START_DELAY``
     - 32 cycles
     - from the data phase of the write that enters PN mode to the lane-bus cycle of tap 0 of the first PN chip
   * - ``PN_STOP_BOUND``
     - 24 cycles
     - latest lane-bus cycle, after the data phase of the write that leaves PN mode, of tap 0 of the last PN word's first chip
   * - ``REPEAT_PUSH_WAIT``
     - 4 cycles
     - wait states of each ``DESC_PUSH`` word write in repeated-frame mode until a push is accepted

Time and the lane bus
---------------------

The system time is a 40-bit count in units of 1/16 DAC sample (31.3 ps). It
reads 0 in the first cycle after reset and advances by 80 every cycle, so it
wraps after 34.4 s. Its low four bits are always zero. ``o_time`` is a copy of
the system time one register stage late, so from the second cycle after reset
on it reads the system time of the previous cycle (the current time less 80,
unless a load was taken in the current cycle).

The lane bus is defined against the system time. The sample on lane ``l`` in
the cycle in which the system time reads ``T`` is the sample at time
``T + 16*l``, which is absolute sample index ``(T >> 4) + l``. A testbench can
therefore tag every sample with its index by counting cycles from reset or from
a time load.

You load the system time by writing ``TIME_LOAD_LO`` and ``TIME_LOAD_HI`` and
then any value to ``TIME_LOAD``. The load is taken only while the transmitter
is idle (``STATUS.BUSY`` is 0) and the slot timer is off. Otherwise the load
is ignored and ``ERROR.TIME_LOAD_BUSY`` is set. The transmitter is busy while
the descriptor queue is not empty, while a frame is armed, in flight or waiting
for its record (the enable lag after its record does not count), and while a
test mode is on or still winding down (``TEST_CTRL.ACTIVE``). An abort
applied in cycle ``c_a`` also makes it busy in cycles ``c_a + 1`` to
``c_a + ABORT_HOLD - 1``. A taken load makes the system time read
``{TIME_LOAD_HI[7:0], TIME_LOAD_LO[31:4], 4'b0}`` in the cycle after the
data phase of the ``TIME_LOAD`` write.

Frame timing
------------

A chip at time ``t`` drives samples ``(t >> 4) + j`` for taps ``j = 0..31``
with the coefficients of phase ``t mod 16``. Chips are four samples apart, so
every chip of a frame has the same phase. The RMARKER is the first chip after
the SFD.

For a frame with ``R`` preamble symbols:

* At time (``D_TIMING.MODE`` = 1): the RMARKER time is
  ``T_r = T_s + T_antd`` (modulo 2^40), where ``T_s`` is ``D_TIME`` and
  ``T_antd`` is ``D_ANTD``. The first chip is at
  ``T_first = T_r - (R + 8) * 32512``.
* Immediate (``D_TIMING.MODE`` = 0): ``T_first = T_dec + (LEAD_FIXED + N) * 80``
  and ``T_r = T_first + (R + 8) * 32512``. The antenna delay is not applied.
* At slot (``D_TIMING.MODE`` = 2): the slot timer offers two slot starts
  ``S_a`` and ``S_b`` with their jitters ``J_a`` and ``J_b`` in the arm
  cycle (section TDMA slot timer). Each gives a candidate
  ``T_r = S + D_SLOT_OFFSET + J + T_antd`` (modulo 2^40), and ``T_first``
  follows as for an at-time frame. The frame takes the first candidate that
  is not late. When both are late the frame is LATE, with the second
  candidate's ``T_r`` as its timestamp.
* Response (``D_TIMING.MODE`` = 3): ``D_TIME`` holds the reply delay ``D``,
  and the poll's time ``T_p`` comes from the trigger (section Poll
  response). The RMARKER is placed on the lane bus at
  ``T_p + D - T_antd`` (modulo 2^40), and the first chip is at
  ``T_first = T_p + D - T_antd - (R + 8) * 32512``. Here ``D_ANTD`` is the
  transmit path from the lane bus to the antenna, so the RMARKER leaves the
  antenna at ``T_r = T_p + D`` (modulo 2^40), and that antenna time is the
  timestamp reported and inserted.

``T_dec`` is the system time in the frame's decision cycle and ``N`` is the
lead need, both defined below. The timestamp reported in the frame's completion record
is ``T_r``. In every mode but response mode the RMARKER is on the lane bus at
``T_r``. ``o_rmarker`` is high in the single cycle whose lane bus carries
tap 0 of the RMARKER chip, and ``o_rmarker_lane`` gives its lane in that
cycle (0 otherwise).

Arm and the late rule
---------------------

A frame is armed when the transmitter is idle and the queue holds a
descriptor, or when the previous frame's last chip has been produced by the
frame sources. Nothing is armed while CW or PN mode is on or winding down. A
slot frame at the head of the queue is not armed before the slot timer
offers its starts, which is from ``SLOT_READY_LATENCY`` cycles after the
enabling write. A response at the head of the queue is not armed before the
trigger latch holds a window outcome, and the descriptors behind it wait with
it. Repetitions in repeated-frame mode follow their own rule
(section Test modes). Nothing is armed either while eight decided frames wait
for their records. In the arm cycle ``c_arm`` the descriptor leaves the queue
and its sequence number is taken from ``SEQ_NEXT``, which then increments by one
modulo 256. With the transmitter idle, ``c_arm`` is exactly ``ARM_LATENCY``
cycles after the data phase of the ``DESC_PUSH`` write. With the
transmitter idle and a response at the head, ``c_arm`` is exactly
``POLL_ARM_LATENCY`` cycles after the cycle of the outcome that the latch
takes (or after the push, when the latch already holds one). The late rule is
applied in the decision cycle ``c_dec = c_arm + DECIDE_LATENCY``, and
``T_dec`` is the system time in that cycle.

For each AFE enable ``e`` (tx, pa, lo), let ``lead_e`` be the frame's lead and
``h_e`` the number of consecutive cycles, up to and including ``c_dec``, in
which the enable output was high (0 if it is low in ``c_dec``, saturating at
4095). The enable's need is ``lead_e`` when it is low and
``max(0, lead_e - h_e)`` when it is high. The frame's need is
``N = max_e need_e``.

With ``d = (T_first - T_dec) mod 2^40``, an at-time frame or a triggered
response is late when ``d >= 2^39`` (the start is in the past) or
``d < (LEAD_FIXED + N) * 80``.
An immediate frame is never late, and a slot frame is late only when both of
its candidates are. A late frame emits nothing, does not move
the AFE enables, releases its buffer reference, and gets a LATE record in arm
order. The next descriptor is then armed in the cycle after the decision,
unless one of the holds above keeps it.

The need rule counts how long an enable has been high, so that an enable left
high by the lag of an earlier or an aborted frame waives only the part of the
lead that it has already covered.

AFE enables
-----------

For a frame that is not late, let ``c0`` be the lane-bus cycle that carries
tap 0 of its first chip and ``c31`` the lane-bus cycle that carries tap 31 of
its last chip. Enable ``e`` is high from cycle ``c0 - lead_e`` through cycle
``c31 + lag_e``. Where ``c0 - lead_e`` is not after ``c_dec`` (possible only
for an enable that is high in ``c_dec``), the window starts at ``c_dec + 1``
instead, so the enable stays high without a gap. The output
is the OR of the windows of all frames, so overlapping or touching windows
merge. Leads and lags are 12-bit cycle counts, 0 to 4095.

After an abort applied in cycle ``c_a``, the window of every aborted frame
whose ``c31`` is not before ``c_a`` ends at cycle ``c_a + ABORT_TAIL + lag_e``.
A window that has not opened by ``c_a`` never opens. A window whose ``c31`` is
before ``c_a`` keeps its end.

Frame format
------------

Without STS a frame is the preamble, the SFD, the PHR and, unless the PSDU
length is zero, the payload. With ``D_STS.MODE`` = 1 the STS comes between
the SFD and the PHR, and with ``D_STS.MODE`` = 2 it comes last, after the
payload or, for a PHR-only blink, after the PHR. The RMARKER stays the first
chip after the SFD in every mode, so with the STS before the PHR it is the
first (zero) chip of the STS. Every section is a whole number of 4-chip
words.

.. list-table::
   :header-rows: 1

   * - Section
     - Content
     - Chips
   * - preamble
     - ``R`` symbols of the frame's m-sequence
     - 508 R
   * - SFD
     - 8 symbols of the m-sequence, symbol ``i`` negated where ``D_PHY.SFD`` bit ``i`` is 1
     - 4064
   * - PHR
     - 78 data symbols at ``L_PHR = min(4 L, 512)`` chips
     - 78 L_PHR
   * - payload
     - ``6 S + 6`` data symbols at ``L`` chips, ``S`` the coded payload symbols
     - (6 S + 6) L
   * - STS
     - ``n`` segments (``n`` = 1, 2 or 4 for ``D_STS.SEGMENTS`` = 0, 1, 2), each
       after a 512-chip gap, and a 512-chip gap after the last
     - 32768 n + 512 (n + 1)

Preamble symbol
~~~~~~~~~~~~~~~

Code index ``c`` (0 to 17) selects the ``c``-th primitive polynomial of degree
7 in increasing numeric order, with bit ``i`` the coefficient of ``x^i``:
0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF, 0xC1, 0xCB, 0xD3, 0xD5,
0xE5, 0xEF, 0xF1, 0xF7, 0xFD. The sequence ``a`` starts with
``a_0 = ... = a_6 = 1`` and follows ``a_{n+7} = XOR of p_i a_{n+i}`` over
``i = 0..6``, where ``p_i`` is bit ``i`` of the polynomial. A preamble symbol
is ``a_0 .. a_126``, each element as one chip (+1 for ``a = 1``, -1 for
``a = 0``) followed by three zero chips.

PHR and PSDU
~~~~~~~~~~~~

The PHR is 24 bits: PSDU length in 9:0, rate (``D_PHY.SYMLEN``) in 11:10,
burst mode in 12, STS mode in 14:13, STS segment code in 16:15, and zero in
23:17. PHR symbol ``i`` (0 to 3) is PHR bits ``6i+5 .. 6i``.

The PSDU length ``P`` counts every PSDU byte. For ``P > 0`` the PSDU is the
automatic header if ``D_FRAME.AUTOHDR`` is set (``D_TAG`` bits 7:0, bits 15:8,
then the frame's sequence number), then ``P - 2 - H`` bytes of the frame's TX
buffer starting at byte 0 (``H`` is 3 with the header and 0 without), then the
FCS. The FCS is the CRC-16 with polynomial x^16+x^12+x^5+1 over all preceding
PSDU bytes, bit-reflected, initial value 0 and no final inversion (CRC-16/KERMIT,
0x2189 for the ASCII string 123456789), sent low byte first. Byte ``k`` of a
TX buffer is byte lane ``k mod 4`` of word ``k / 4``, little-endian.

The PSDU bytes are taken as a bit stream, each byte LSB first, and packed into
6-bit symbols, the first bit of the stream in bit 0 of the first symbol. The
last symbol is padded with zero bits. The ``ceil(8P/6)`` data symbols are cut
into blocks of 55, the last block holding the remainder (1 to 55).

Reed-Solomon code
~~~~~~~~~~~~~~~~~

Each block of ``k`` data symbols ``m_0 .. m_{k-1}`` is a shortened systematic
RS(63,55) codeword over GF(64) built with x^6+x+1, symbol bit ``i`` being the
coefficient of alpha^i. With ``m(x) = m_0 x^{k-1} + ... + m_{k-1}`` and
``g(x) = (x - alpha^1) ... (x - alpha^8)``, the parity is
``r(x) = x^8 m(x) mod g(x)``. The codeword is sent as ``m_0 .. m_{k-1}``
followed by ``r_7 .. r_0``. The PHR is one codeword with ``k = 4`` (12
symbols). The payload has ``S`` coded symbols in all, data and parity.

Convolutional code
~~~~~~~~~~~~~~~~~~

The PHR's 12 symbols and the payload's ``S`` symbols are each serialised LSB
first into bits ``u``, and six zero tail bits are appended, giving 78 bits for
the PHR and ``6 S + 6`` for the payload. Each section starts in state zero.
For input ``u_n``, with ``v = {u_n, u_{n-1}, ..., u_{n-6}}`` (``u_n`` in bit
6, earlier bits taken as zero at the start of the section),
``g0 = XOR(v & 0o133)`` and ``g1 = XOR(v & 0o171)``.

Data symbols
~~~~~~~~~~~~

Each encoder input bit gives one data symbol of ``Ls`` chips (``L_PHR`` in the
PHR and ``L`` in the payload), made of two halves of ``Ls/2`` chips. ``g0``
selects the half that holds the burst (0 the first, 1 the second) and ``g1``
is its polarity. Chips outside the burst are zero.

* 62.4 MHz mode (``D_PHY.BURST`` = 0): each half has four slots of ``Ls/8``
  chips. The symbol's first scrambler output ``h`` puts the burst in slot
  ``h`` of its half. The burst's ``Ls/8`` chips then take the next ``Ls/8``
  scrambler outputs.
* 124.8 MHz mode (``D_PHY.BURST`` = 1): the burst is the first ``Ls/4`` chips
  of its half and takes ``Ls/4`` scrambler outputs. No hop bit is drawn.

A burst chip is +1 when ``g1 XOR s`` is 0 and -1 when it is 1, with ``s`` its
scrambler output. The scrambler is the LFSR 1+x^14+x^15: a 15-bit state ``x``
loaded with ``D_SCRAMBLER`` at the first PHR symbol, output
``s = x[13] XOR x[14]`` and next state ``{x[13:0], s}``. It advances once per
drawn output only and runs on from the PHR into the payload.

Scrambled timestamp sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each STS segment is 4096 pulse positions of 8 chips. Chip 0 of a position
carries a pulse and chips 1 to 7 are zero, and every gap is 512 zero chips.
Pulse ``m`` (0 to ``4096 n - 1``, counted across the segments) is +1 where
bit ``m`` of the keystream is 1 and -1 where it is 0.

The keystream is AES-128 (FIPS-197) in counter mode under the frame's key.
Block ``j`` is ``AES_K(IV || j)``, with the 96-bit IV in bytes 0 to 11 of the
counter block and ``j`` a 32-bit big-endian count in bytes 12 to 15, starting
at 0 in every frame. The stream is the blocks in order, read byte 0 first and
each byte most significant bit first. Key byte 0 is ``D_STS_KEY3`` bits 31:24
and key byte 15 is ``D_STS_KEY0`` bits 7:0. IV byte 0 is ``D_STS_IV2`` bits
31:24 and IV byte 11 is ``D_STS_IV0`` bits 7:0. This is the stream of the
usual AES-CTR with the 16-byte initial counter block ``IV || 00000000``.
Four segments use 128 blocks.

Key and IV are latched at push with the rest of the descriptor, so a key
written while an earlier frame is in its STS reaches only later pushes.

Pulse shaper
~~~~~~~~~~~~

The frame's chips are placed on a sample grid: ``chip(x)`` is the value of the
chip whose tap-0 sample is ``x``, or 0 where no chip starts at ``x``. With
``C[shape][p][j]`` the coefficient ROM (signed 10 bits), ``p`` the frame's
phase and ``g`` its 6-bit gain, the sample at index ``s`` is

``A = sum over j = 0..31 of C[shape][p][j] * chip(s - j)``

``y = clamp((A * g + 128) >>> 8, -128, 127)``

where ``>>>`` is an arithmetic shift (rounding half up). Samples with no chip
in their window are 0. Frames never overlap on the lane bus, so every sample
uses one frame's configuration only. The ROM contents are a generated table,
described in the document Pulse shapes, and the generated table file is the
reference for the model.

Registers
---------

All registers are 32 bits wide at word addresses. Reserved bits read 0 and
ignore writes. A read of any size, of a register or of a TX buffer, returns
the whole addressed word on all four byte lanes. Register writes must be 32
bits wide. Writes to read-only registers are ignored with OKAY. A write-only
register reads 0, and a read that gets OKAY has no effect other than the copy
that a ``SYSTIME_LO`` or ``SLOT_NEXT_LO`` read makes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x414C5558
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010004
     - 15:0 minor, 31:16 major
   * - 0x008
     - ``CTRL``
     - WO
     - 0
     - 0 ``ABORT``, 1 ``FLUSH`` (write 1 to issue, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 ``BUSY``, 3:1 queue count, 7:4 record count, 8 ``TX_EN``,
       9 ``PA_EN``, 10 ``LO_EN``, 11 buffer 0 owned, 12 buffer 1 owned,
       13 ``SLOT_ON`` (slot timer enabled), 14 ``TEST_ACTIVE`` (as
       ``TEST_CTRL.ACTIVE``), 15 ``RESPONSE`` (a response is queued or armed)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``DONE`` (a record was stored in the FIFO), 1 ``LATE`` (a LATE
       record was stored), 2 ``ERROR`` (an event set a bit of ``ERROR``,
       whether or not that bit was already set)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 2:0 enables for the ``IRQ_STATUS`` bits
   * - 0x018
     - ``ERROR``
     - W1C
     - 0
     - 0 ``PUSH_INVALID``, 1 ``PUSH_FULL``, 2 ``TIME_LOAD_BUSY``,
       3 ``BUF_OWNED``, 4 ``BAD_ACCESS``, 5 ``RECORD_OVF``, 6 ``UNDERRUN``,
       7 ``SLOT_REFUSED``, 8 ``MODE_REFUSED``, 9 ``RESPONSE_BUSY``
   * - 0x020
     - ``SYSTIME_LO``
     - RO
     - 0
     - system time 31:0; a read copies 39:32 into ``SYSTIME_HI``
   * - 0x024
     - ``SYSTIME_HI``
     - RO
     - 0
     - 7:0 system time 39:32 as copied by the last ``SYSTIME_LO`` read
   * - 0x028
     - ``TIME_LOAD_LO``
     - RW
     - 0
     - 31:4 load value bits 31:4
   * - 0x02C
     - ``TIME_LOAD_HI``
     - RW
     - 0
     - 7:0 load value bits 39:32
   * - 0x030
     - ``TIME_LOAD``
     - WO
     - 0
     - any write loads the system time
   * - 0x034
     - ``SEQ_NEXT``
     - RW
     - 0
     - 7:0 sequence number of the next armed frame
   * - 0x040
     - ``SLOT_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``JITTER``, 12:8 ``JITTER_WIDTH`` (0 to 16)
   * - 0x044
     - ``SLOT_START_LO``
     - RW
     - 0
     - first slot start ``S_0`` 31:0
   * - 0x048
     - ``SLOT_START_HI``
     - RW
     - 0
     - 7:0 ``S_0`` 39:32
   * - 0x04C
     - ``SLOT_PERIOD``
     - RW
     - 0
     - slot period ``P`` in time units
   * - 0x050
     - ``SLOT_CORR``
     - RW
     - 0
     - frequency correction ``c``, signed, in units of 2^-32
   * - 0x054
     - ``SLOT_JITTER_SEED``
     - RW
     - 0
     - 15:0 jitter LFSR seed
   * - 0x058
     - ``SLOT_NEXT_LO``
     - RO
     - 0
     - next slot start ``S_k`` 31:0; a read copies bits 39:32 and ``k`` into
       ``SLOT_NEXT_HI``
   * - 0x05C
     - ``SLOT_NEXT_HI``
     - RO
     - 0
     - 7:0 ``S_k`` 39:32, 31:8 slot index ``k`` modulo 2^24, as copied by the
       last ``SLOT_NEXT_LO`` read since the timer was enabled
   * - 0x060
     - ``TEST_CTRL``
     - RW
     - 0
     - 1:0 ``MODE`` (0 off, 1 CW, 2 PN, 3 repeated frame), 4 ``ACTIVE`` (RO)
   * - 0x064
     - ``TEST_CW``
     - RW
     - 0
     - 7:0 CW sample, signed
   * - 0x068
     - ``TEST_PN``
     - RW
     - 0
     - 14:0 ``SEED``, 16 ``SHAPE``, 29:24 ``GAIN``
   * - 0x06C
     - ``TEST_REPEAT``
     - RW
     - 0
     - repetition interval in time units
   * - 0x100
     - ``D_TIMING``
     - RW
     - 0
     - 1:0 ``MODE`` (0 immediate, 1 at time, 2 at slot, 3 response)
   * - 0x104
     - ``D_TIME_LO``
     - RW
     - 0
     - scheduled time ``T_s`` 31:0, or reply delay ``D`` 31:0 in response mode
   * - 0x108
     - ``D_TIME_HI``
     - RW
     - 0
     - 7:0 ``T_s`` 39:32, or ``D`` 39:32 in response mode
   * - 0x10C
     - ``D_SLOT_OFFSET``
     - RW
     - 0
     - slot offset in time units (slot mode)
   * - 0x110
     - ``D_FRAME``
     - RW
     - 0
     - 9:0 ``PSDU_LEN``, 12 ``BUFFER``, 16 ``AUTOHDR``
   * - 0x114
     - ``D_PHY``
     - RW
     - 0
     - 1:0 ``SYMLEN`` (0: 512, 1: 128, 2: 32 chips), 4 ``BURST``
       (0: 62.4 MHz, 1: 124.8 MHz), 12:8 ``CODE``, 23:16 ``SFD``
   * - 0x118
     - ``D_PREAMBLE``
     - RW
     - 0
     - 10:0 preamble symbols ``R``
   * - 0x11C
     - ``D_STS``
     - RW
     - 0
     - 1:0 ``MODE`` (0 off, 1 before PHR, 2 after payload), 5:4 ``SEGMENTS``
       (0: 1, 1: 2, 2: 4)
   * - 0x120 to 0x12C
     - ``D_STS_KEY0`` to ``D_STS_KEY3``
     - WO
     - 0
     - STS key, ``KEY0`` holds bits 31:0; reads return 0
   * - 0x130 to 0x138
     - ``D_STS_IV0`` to ``D_STS_IV2``
     - RW
     - 0
     - STS IV, ``IV0`` holds bits 31:0
   * - 0x140
     - ``D_SHAPE``
     - RW
     - 0
     - 0 ``SHAPE``, 13:8 ``GAIN``
   * - 0x144
     - ``D_ANTD``
     - RW
     - 0
     - 15:0 antenna delay in time units (in response mode the transmit path
       from the lane bus to the antenna)
   * - 0x148
     - ``D_TAG``
     - RW
     - 0
     - 15:0 tag ID
   * - 0x14C
     - ``D_SCRAMBLER``
     - RW
     - 0
     - 14:0 scrambler seed
   * - 0x150, 0x154, 0x158
     - ``D_TX_EN``, ``D_PA_EN``, ``D_LO_EN``
     - RW
     - 0
     - 11:0 lead, 27:16 lag, in cycles
   * - 0x15C
     - ``D_RESPONSE``
     - RW
     - 0
     - 0 ``ENABLE`` (insert the response block), 25:16 ``OFFSET`` (PSDU byte
       of the block's first byte, counted from the first PSDU byte with the
       automatic header included)
   * - 0x160
     - ``DESC_PUSH``
     - WO
     - 0
     - any write pushes the staged descriptor
   * - 0x164
     - ``QUEUE_STATUS``
     - RO
     - 0
     - 2:0 queued descriptors (0 to 4)
   * - 0x180
     - ``REC_STATUS``
     - RO
     - 0
     - head record: 0 ``VALID``, 3:1 status, 4 buffer, 15:8 sequence
       number, all 0 while the FIFO is empty
   * - 0x184
     - ``REC_TS_LO``
     - RO
     - 0
     - head record timestamp 31:0, 0 while the FIFO is empty
   * - 0x188
     - ``REC_TS_HI``
     - RO
     - 0
     - 7:0 head record timestamp 39:32, 0 while the FIFO is empty
   * - 0x18C
     - ``REC_POP``
     - WO
     - 0
     - any write removes the head record (ignored when empty)
   * - 0x800 to 0xBFF
     - TX buffer 0
     - RW
     - 
     - 1 KiB payload buffer
   * - 0xC00 to 0xFFF
     - TX buffer 1
     - RW
     - 
     - 1 KiB payload buffer

Any other address in 0x000 to 0x7FF is unmapped.

Read and write timing
~~~~~~~~~~~~~~~~~~~~~

A transfer takes effect in its data-phase cycle. For an OKAY response this is
the cycle in which ``o_hreadyout`` is high, and for an ERROR response it is
the first of its two cycles, so a push with wait states counts from the cycle
that ends them. Every rule on this page that names the data phase of a
transfer means this cycle.

A register read returns the state in its data-phase cycle ``c``. It sees every
write with an earlier data phase, including a write in cycle ``c - 1`` to any
register. ``SYSTIME_LO`` returns the system time of cycle ``c``, and the
``STATUS`` enable bits return the enable outputs of cycle ``c``. Internal
events and status bits follow two rules:

* An event said to happen in cycle ``c`` (an arm, a decision, a record
  written, a buffer reference released, an abort or flush applied) is seen
  by reads from cycle ``c + 1`` on. A read in cycle ``c`` returns the state
  before it.
* A status bit said to rise or fall in cycle ``c`` reads its new value from
  cycle ``c`` on.

For example, a push with data phase ``w`` on an idle transmitter is counted by
``QUEUE_STATUS`` from cycle ``w + 1``. It is armed in ``w + 1``, so
``QUEUE_STATUS`` no longer counts it and ``SEQ_NEXT`` has moved on from
``w + 2``. ``o_irq`` is high in exactly the cycles in which the
``IRQ_STATUS`` and ``IRQ_ENABLE`` values that a read would return share a set
bit, so it follows a change of either register with no further delay.

Descriptor push
~~~~~~~~~~~~~~~

The staging registers ``D_*`` keep their values after a push, so you write
only what changes. A write to ``DESC_PUSH`` checks the staged values and, if
they pass, copies all of them into the next queue entry and takes a reference
on the named TX buffer. It completes OKAY with no wait state, except in
repeated-frame mode until a push is accepted, where every push has
``REPEAT_PUSH_WAIT`` wait states (section Test modes). A refused push gets an
ERROR response, sets one ``ERROR`` bit and changes nothing. The checks are
made in this order, and only the first that fails sets its bit:

#. The queue is full: ``PUSH_FULL``.
#. A field is invalid: ``PUSH_INVALID``.
#. ``D_TIMING.MODE`` is 3 while a response is queued or armed
   (``STATUS.RESPONSE`` is 1): ``RESPONSE_BUSY``.

A field is invalid when:

* ``D_TIMING.MODE`` is 2 while the slot timer is off, or 3 while
  ``TEST_CTRL.MODE`` is 3 (repeated frame),
* ``D_RESPONSE.ENABLE`` is set and ``D_TIMING.MODE`` is not 3,
* ``D_RESPONSE.ENABLE`` is set and the block does not end before the FCS
  (``OFFSET + 12 > PSDU_LEN - 2``, which includes ``PSDU_LEN`` 0), or
  ``AUTOHDR`` is set and the block overlaps the automatic header
  (``OFFSET < 3``),
* ``PSDU_LEN`` is 1, or 1 to 4 with ``AUTOHDR`` set (a PSDU must have room
  for the FCS and, when enabled, the header),
* ``SYMLEN`` is 3, ``CODE`` is above 17, or ``SFD`` is 0,
* ``R`` is below 16 or above 1024,
* ``D_STS.MODE`` is 3, or ``D_STS.SEGMENTS`` is 3,
* ``D_SCRAMBLER`` is 0,
* it is a push in repeated-frame mode before one has been accepted, and the
  repetition interval is shorter than the frame's airtime.

A frame uses only the values it latched at push. A staging register write
never reaches a descriptor already pushed.

Completion records
~~~~~~~~~~~~~~~~~~

Every pushed descriptor ends in exactly one record, except the descriptor
of repeated-frame mode, which ends in one record per repetition.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Written
   * - ``SENT``
     - 0
     - readable within ``RECORD_LATENCY`` cycles after the frame's last sample is on the lane bus
   * - ``LATE``
     - 1
     - after its predecessor's record, or in the cycle after its decision when there is none
   * - ``ABORTED``
     - 2
     - one per cycle from the cycle after the abort is applied, in the order
       of section Abort and flush
   * - ``FLUSHED``
     - 3
     - one per cycle from the cycle after the flush is applied, in the order
       of section Abort and flush
   * - ``UNDERRUN``
     - 4
     - when the chip path ran dry (never expected)
   * - ``NO_POLL``
     - 5
     - a response whose window outcome was a cancel, written as a LATE record

The timestamp of a ``SENT``, ``LATE``, ``ABORTED`` or ``UNDERRUN`` record is the
frame's ``T_r``, and its sequence number is the one taken at arm. A frame
aborted before its decision cycle has ``T_s + T_antd`` as its timestamp when
it is an at-time frame, ``T_p + D`` when it is a triggered response, and 0
when it is immediate, a slot frame or a cancelled response. A ``NO_POLL``
record has timestamp 0 and the sequence number taken at arm. A
``FLUSHED`` record has sequence number 0 and timestamp 0. Records of armed
frames are written in arm order. The buffer reference of a frame is released
in the cycle its record is written (repetitions keep theirs, see section
Test modes). ``IRQ_STATUS.DONE`` (and ``LATE`` for a LATE record, but not for
``NO_POLL``) is set with the record, so it reads 1 and, when enabled,
``o_irq`` rises from the next cycle. The record FIFO holds 8 records. A record
that finds it full is dropped. It sets ``ERROR.RECORD_OVF``, and so
``IRQ_STATUS.ERROR``, but neither ``DONE`` nor ``LATE``, and its buffer
reference is still released.

Abort and flush
~~~~~~~~~~~~~~~

A write of ``CTRL.ABORT`` is applied in cycle ``c_a``, one cycle after its data
phase. Every armed frame (the one on the air and one armed behind it) ends with
an ABORTED record, written in arm order with any LATE or SENT records still
pending.
No chip whose tap 0 would reach the lane bus in cycle ``c_a + PIPE`` or later
is emitted. Chips with tap 0 in earlier cycles are emitted in full, so the
lane bus returns to 0 by cycle ``c_a + ABORT_TAIL``. Queued descriptors are
kept. The first of them is armed in cycle ``c_a + ABORT_HOLD``, or later only
while a test mode holds the queue, a slot frame at its head waits for the
slot timer's first starts, or a response at its head waits for its window
outcome. A queued response keeps waiting for its outcome, and an outcome
latched before the abort is kept. An armed response ends ABORTED like any
armed frame.

A write of ``CTRL.FLUSH`` is applied in the same cycle ``c_a``. Every
descriptor still in the queue in that cycle is dropped with a FLUSHED record,
in queue order, and its buffer reference released. A descriptor armed in that
cycle is not in the queue and is not flushed. A flushed response ends its
response state in ``c_a``: ``STATUS.RESPONSE`` reads 0 from ``c_a + 1``, and
a latched outcome is dropped with it. ``QUEUE_STATUS`` and the queue count of
``STATUS`` read 0 from ``c_a + 1``, or 1 when a push with data phase ``c_a`` is
taken. FLUSHED records are written from the cycle after the flush is applied
and can therefore precede the record of a frame that is still on the air.
Pending FLUSHED records are written ahead of every other record, which waits
behind them, except after a write with both bits (below), so a SENT record
can then become readable up to one cycle later than ``RECORD_LATENCY`` for
each FLUSHED record written ahead of it. With both bits set in one write, the
abort is applied and then the flush, and the ABORTED records and any LATE or
SENT records still pending go first, also ahead of FLUSHED records still
pending from an earlier flush.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - staging register write while frames are queued or on the air
     - taken; affects only later pushes
   * - ``DESC_PUSH`` to a full queue
     - ERROR, ``PUSH_FULL``, no change
   * - push in the same cycle as an arm that frees an entry
     - the push sees the queue count before the arm, so it is refused if the queue was full
   * - host access to a TX buffer referenced by a queued, armed or on-air
       descriptor
     - ERROR, ``BUF_OWNED``, no effect; reads return 0
   * - TX buffer access in whose address phase or first data-phase cycle
       ``STATUS`` would show the buffer owned, while it is free in the other
     - ERROR, ``BUF_OWNED``, as for an owned buffer
   * - ``TIME_LOAD`` while busy
     - ignored, ``TIME_LOAD_BUSY``
   * - ``TIME_LOAD`` whose data phase follows a ``DESC_PUSH`` data phase
       on an idle transmitter (the arm cycle), or falls between that arm and
       its decision
     - the push is seen first, so the load is ignored with ``TIME_LOAD_BUSY``
   * - abort in the same cycle as an arm, between an arm and its decision, or
       in its decision cycle
     - the armed frame is aborted; aborted in its decision cycle, it counts as
       aborted before its decision (which sets its timestamp)
   * - flush in the same cycle as an arm
     - the armed descriptor is not flushed
   * - ``SEQ_NEXT`` write in an arm cycle
     - the armed frame takes the old value, and ``SEQ_NEXT`` then holds the written value
   * - W1C of an ``IRQ_STATUS`` or ``ERROR`` bit in the cycle it is set again
     - the bit stays set
   * - event that sets an ``ERROR`` bit that is already set
     - ``IRQ_STATUS.ERROR`` is set again
   * - ``DESC_PUSH`` whose data phase is the cycle ``c_a`` in which an abort
       or a flush is applied
     - taken and queued (checked against the queue count before the flush),
       not flushed, and after an abort on an otherwise idle transmitter armed
       in ``c_a + ABORT_HOLD``
   * - ``TIME_LOAD`` or a write that enters a test mode, with its data phase
       in ``c_a``, on an otherwise idle transmitter
     - taken, because the abort holds the transmitter busy only from
       ``c_a + 1``
   * - ``REC_POP`` in the cycle a record is written
     - both take effect: on an empty FIFO the pop is ignored and the new
       record is kept, and on a full FIFO the pop frees the entry that the
       record takes, with no ``RECORD_OVF``
   * - read of a TX buffer whose address phase meets a write's data phase on the same buffer
     - the read waits one cycle
   * - byte or halfword write to a TX buffer
     - one wait state (read-modify-write)
   * - ``D_STS_KEY0`` to ``D_STS_KEY3`` read
     - OKAY, reads 0
   * - ``TIME_LOAD`` while the slot timer is on
     - ignored, ``TIME_LOAD_BUSY``
   * - write to ``SLOT_START_LO``, ``SLOT_START_HI``, ``SLOT_PERIOD``,
       ``SLOT_CORR`` or ``SLOT_JITTER_SEED`` while the slot timer is on
     - ERROR, ``SLOT_REFUSED``, no change
   * - ``SLOT_CTRL`` write while the timer is on that keeps ``ENABLE`` at 1
     - OKAY with no effect when ``JITTER`` and ``JITTER_WIDTH`` are unchanged,
       otherwise ERROR, ``SLOT_REFUSED``, no change
   * - ``SLOT_CTRL`` write of ``ENABLE`` = 0 while a slot frame is queued or
       armed and not yet decided
     - ERROR, ``SLOT_REFUSED``, the timer stays on
   * - slot start reached between a slot frame's arm and its decision
     - the frame uses the two starts offered in its arm cycle
   * - ``TEST_CTRL`` write of a nonzero ``MODE`` while ``STATUS.BUSY`` is 1,
       or while another nonzero mode is set
     - ERROR, ``MODE_REFUSED``, no change
   * - ``TEST_CTRL`` write of the mode already set
     - OKAY, no effect
   * - ``DESC_PUSH`` while CW or PN runs, or behind the repeated descriptor
     - taken and queued, and armed when the mode is left (section Test modes)
   * - ``CTRL.FLUSH`` in repeated-frame mode
     - the queued descriptors are flushed, the repeated descriptor is not
   * - ``CTRL.ABORT`` in repeated-frame mode
     - the armed repetitions end ABORTED, and the abort is also a stop request
   * - ``CTRL.ABORT`` in CW or PN mode
     - no effect on the test mode, which has no armed frame
   * - stop request in the cycle a repetition is armed
     - that repetition is sent, and no later one is armed
   * - host access to the repeated descriptor's TX buffer before its release is seen
     - ERROR, ``BUF_OWNED``, no effect
   * - window outcome (``i_poll_valid``) in the data-phase cycle ``w`` of
       a taken response push
     - not latched; the first outcome from ``w + 1`` on is latched
   * - response push while a response is queued or armed, including the
       cycle its record is written and the cycle a flush that drops it is
       applied
     - ERROR, ``RESPONSE_BUSY``, no change
   * - window outcome while no response is queued or armed, or while the
       latch already holds one
     - ignored
   * - response queued behind other descriptors
     - its outcome is latched while it waits, and it is armed in queue order
       once it reaches the head; a late arm makes it LATE by the usual rule
   * - descriptors queued behind a response that waits for its outcome
     - they wait, so frame order never changes
   * - ``TIME_LOAD`` while a response is queued or armed
     - ignored, ``TIME_LOAD_BUSY``, because the transmitter is busy
   * - ``CTRL.FLUSH`` with a response queued and waiting
     - FLUSHED record, the response state ends, and a later outcome is
       ignored
   * - ``CTRL.FLUSH`` in the arm cycle of a response
     - the response is armed and not flushed
   * - ``CTRL.ABORT`` with a response queued and waiting
     - kept, still waiting for (or holding) its outcome
   * - ``CTRL.ABORT`` with a response armed
     - ABORTED record, timestamp ``T_p + D`` (0 for a cancelled response
       aborted before its decision)
   * - reset with a response queued or armed
     - the response is dropped without a record, the latch is cleared, and
       ``STATUS.RESPONSE`` reads 0 from the first cycle after reset

TDMA slot timer
---------------

The slot timer keeps a sequence of slot starts on the system-time grid, so
that a tag can blink in its TDMA slot with the crystal drift corrected.
Slot ``k`` (``k = 0, 1, ...``) starts at

``S_k = S_0 + k P + floor(k P c / 2^32)`` (modulo 2^40)

where ``S_0`` is ``SLOT_START``, ``P`` is ``SLOT_PERIOD`` (unsigned) and
``c`` is ``SLOT_CORR`` (signed). The timer keeps this exactly, with a 32-bit
fraction, so no error builds up over any number of slots. A correction of
+/-200 ppm is about +/-859,000.

With ``SLOT_CTRL.JITTER`` set, slot ``k`` also has a jitter ``J_k``, drawn
from a 16-bit LFSR. Its state ``x_0`` is ``SLOT_JITTER_SEED`` and
``x_{k+1} = {x_k[14:0], XOR of (x_k AND 0xB400)}`` (the polynomial
x^16+x^14+x^13+x^11+1, period 65,535). ``J_k`` is ``x_k`` with all but its
``JITTER_WIDTH`` low bits cleared. Without ``JITTER``, ``J_k`` is 0. The
jitter is added to a frame's start and never to the slot sequence.

The timer always offers the next two slot starts. When the system time in
cycle ``c`` first reads at or past ``S_k`` (``(T - S_k) mod 2^40 < 2^39``),
the timer offers ``S_{k+1}`` and ``S_{k+2}`` from cycle
``c + SLOT_STEP_LATENCY`` on, and ``S_k`` is still offered before that. A
slot frame takes the pair offered in its arm cycle (section Frame timing).
``SLOT_NEXT_LO`` reads the first start of the offered pair, and a read of it
copies the start's bits 39:32 and its index ``k`` into ``SLOT_NEXT_HI``.

You set ``SLOT_START``, ``SLOT_PERIOD``, ``SLOT_CORR`` and
``SLOT_JITTER_SEED`` while the timer is off, then write ``SLOT_CTRL`` with
``ENABLE`` set. The enabling write is refused with ERROR and
``ERROR.SLOT_REFUSED``, and changes nothing, when:

* ``SLOT_PERIOD`` is below ``SLOT_PERIOD_MIN``,
* ``(S_0 - T) mod 2^40`` is below ``SLOT_ENABLE_LEAD * 80`` or at least
  2^39, where ``T`` is the system time in the write's data phase (``S_0``
  must lie ahead),
* ``JITTER`` is set and ``SLOT_JITTER_SEED`` is 0 or ``JITTER_WIDTH`` is
  above 16.

Otherwise the timer starts with slot 0. It offers its first pair, ``S_0``
and ``S_1``, from cycle ``w + SLOT_READY_LATENCY``, where ``w`` is the data
phase of the enabling write, and a slot frame queued before that is armed in
that cycle when nothing else holds the queue. While the timer is on, the
slot registers are read-only, a system-time load is refused, and the timer
can be turned off (``SLOT_CTRL`` with ``ENABLE`` clear) only while no slot
frame is queued or armed and undecided. A write that turns it off takes
effect at once. A push in slot mode while the timer is off is refused.

A ``SLOT_CTRL`` write with ``ENABLE`` clear while the timer is off only
stores ``JITTER`` and ``JITTER_WIDTH``, and so does a taken disabling write.
``JITTER_WIDTH`` holds all five bits, and a width above 16 is refused only
when an enabling write also sets ``JITTER``. A write to a slot register while
the timer is on is refused even when it writes the value already there.
Writes to ``SLOT_NEXT_LO`` and ``SLOT_NEXT_HI`` are ignored with OKAY. A
``TIME_LOAD`` refused because the timer is on completes OKAY, as one refused
while busy does.

``SLOT_NEXT_LO`` reads 0 while the timer is off and before it offers its
first pair, and a read in that time copies 0. ``SLOT_NEXT_HI`` reads 0 while
the timer is off, and after each enabling write until the first
``SLOT_NEXT_LO`` read that follows it, so it never returns a copy taken in an
earlier run of the timer.

Poll response
-------------

A response is a frame sent a fixed reply delay ``D`` after a poll that the
beacon receiver recognised, for two-way ranging. You prepare it as an
ordinary descriptor with ``D_TIMING.MODE`` = 3 and ``D`` in ``D_TIME``, and
push it. It goes through the queue in order with every other descriptor. At
most one response can be queued or armed at a time, and ``STATUS.RESPONSE``
is 1 from the cycle after its push is taken to the cycle its record is
written, or to the cycle ``c_a`` of a flush that drops it.

Trigger latch
~~~~~~~~~~~~~

The trigger latch holds the outcome of one receive window. A taken response
push with data phase ``w`` clears it. From cycle ``w + 1`` on, the first cycle
with ``i_poll_valid`` high loads it, and it ignores every later outcome until
the next response push. An outcome in cycle ``w`` itself is not taken, and
neither is an outcome while no response is queued or armed.

* With ``i_poll_match`` high the outcome is a trigger. The latch keeps
  ``T_p = i_poll_time`` and the carrier estimate ``i_poll_cfo``.
* With ``i_poll_match`` low (a timeout, a frame that failed its FCS or the
  poll filter, a stopped or blocked window) the outcome is a cancel.

A response at the head of the queue is armed only once the latch holds an
outcome, and the other arm conditions of section Arm and the late rule hold.
A triggered response is then timed as in section Frame timing and judged by
the late rule like an at-time frame. A late response emits nothing and gets a
LATE record with timestamp ``T_p + D``.

A cancelled response is armed in the same way and takes its sequence number
from ``SEQ_NEXT``, but it emits nothing and does not move the AFE enables. It
releases its buffer reference and gets a ``NO_POLL`` record with timestamp 0,
written as a LATE record would be: after its predecessor's record, or in the
cycle after its decision when there is none. The record sets
``IRQ_STATUS.DONE`` but not ``LATE``. The next descriptor is armed in the
cycle after the decision, as after a late frame.

Response block
~~~~~~~~~~~~~~

With ``D_RESPONSE.ENABLE`` set, 12 bytes of the PSDU starting at byte
``OFFSET`` are replaced by the response block as the frame is built. The TX
buffer is not changed. The FCS, the RS parity and everything after them are
computed over the PSDU with the block in place.

.. list-table::
   :header-rows: 1

   * - PSDU bytes
     - Content
   * - ``OFFSET`` to ``OFFSET + 4``
     - ``T_p``, least significant byte first
   * - ``OFFSET + 5`` to ``OFFSET + 9``
     - ``T_r = T_p + D`` (modulo 2^40), least significant byte first
   * - ``OFFSET + 10`` to ``OFFSET + 11``
     - ``i_poll_cfo`` sign-extended to 16 bits, least significant byte first

The estimate is the receiver's carrier-offset estimate as the Receiver
interface specification, section Records, defines it: phase turns per
preamble symbol in units of 2^-12, positive when the poll's carrier lies above
the tag's own. Both ends derive their carrier and their time from one crystal,
and a carrier cycle is 4 time units, so a preamble symbol holds 8,128 carrier
cycles and the anchor's clock runs at ``1 + cfo / (2^12 * 8128)`` times the
tag's. An anchor multiplies the tag's turnaround ``T_r - T_p`` by that
factor to express it in its own time.

PSDU byte ``k`` is the automatic header byte ``k`` for ``k < 3`` when
``AUTOHDR`` is set, and TX buffer byte ``k - H`` otherwise (section PHR and
PSDU), so the block always replaces buffer bytes ``OFFSET - H`` to
``OFFSET - H + 11``.

Least reply delay
~~~~~~~~~~~~~~~~~

A response is on time when its ``T_first`` meets the late rule in its
decision cycle, so the exact boundary depends on when the receiver reports
the poll. The receiver's record latency varies from frame to frame, so a
reply delay is given here as a sufficient bound. With the transmitter idle
and the response at the head of the queue when the outcome arrives, a
triggered response is on time when

``D >= A' + W_ANTD + E + 80 * (RX_RECORD_LATENCY_MAX + RX_END_LATENCY + POLL_ARM_LATENCY + DECIDE_LATENCY + LEAD_FIXED + N) + (R + 8) * 32512 + T_antd``

and ``D`` is below 2^39. The terms are:

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - ``A'``
     - the poll's airtime from its RMARKER to its last chip, ``A = 64 * (78 L_PHR + (6 S + 6) L)``
       for the poll's own rate and length (section Frame format), stretched by the largest clock offset:
       ``A' = A + ceil(A / 25000)`` (40 ppm)
   * - ``W_ANTD``
     - the receiver's antenna delay, by which ``T_p`` is back-dated from the ADC to the antenna
   * - ``E``
     - how much earlier than the poll's true arrival ``T_p`` may read, at most half an ADC sample
       (16 units) in a clean channel; in noise or multipath use the error of the channel at hand
   * - ``RX_RECORD_LATENCY_MAX``
     - 2,000 cycles, the receiver's bound from the cycle that presents the ADC word holding tap 0
       of the poll's last chip to the cycle ``c_e`` that ends its window; that word is presented no
       later than the cycle whose system time reaches the chip's arrival at the ADC
   * - ``RX_END_LATENCY``
     - 2 cycles, which covers the outcome on ``i_poll_valid`` in cycle ``c_e + 1`` with one cycle
       to spare
   * - ``POLL_ARM_LATENCY``, ``DECIDE_LATENCY``
     - 1 and 4 cycles, from the outcome to the arm and from the arm to the decision
   * - ``LEAD_FIXED + N``
     - the lead of the late rule, ``N`` the response's lead need (its largest AFE lead when every
       enable is low)
   * - ``(R + 8) * 32512``
     - the response's preamble and SFD, ``R`` its preamble symbols
   * - ``T_antd``
     - the response's ``D_ANTD``, the transmit path

The receiver's constants and its timing of the outcome are those of the
Receiver interface specification, section Poll filter and event port. The
receiver takes polls at 512 and 128 chips only. A poll at 32 chips ends
PHR_ERROR there, which is a cancel here. For a 20-byte poll at 128 chips in
the 62.4 MHz mode (``A`` = 4,325,376 units), a response with ``R`` = 64,
``N`` = 0, both antenna delays 0 and ``E`` = 16, the bound is 6,837,230
units (214.0 us). A response
that waits behind other descriptors is armed later, and the bound does not
cover it.

Test modes
----------

``TEST_CTRL.MODE`` selects CW, PN or repeated-frame mode. A mode is entered
by writing it while the transmitter is idle (``STATUS.BUSY`` is 0) and no
mode is set. Any other write of a nonzero mode that differs from the one set
gets ERROR, sets ``ERROR.MODE_REFUSED`` and changes nothing. Writing 0 leaves
the mode at any time. ``MODE`` reads the mode last written, and ``ACTIVE`` is
1 from the cycle after the entering write until the mode has been left, which
can be later than the leaving write, as given below. Writes to ``ACTIVE`` are
ignored.

Every entry takes ``TEST_CW``, ``TEST_PN`` and ``TEST_REPEAT`` together, so a
later write to them reaches only the next entry. Reset clears them and the
values taken. ``CTRL.ABORT`` does not end CW or PN. No CW or PN output
writes a completion record. Pushes during CW and PN are queued. The first of
them is armed in the cycle in which ``ACTIVE`` falls, or in
``c_a + ABORT_HOLD`` when the hold of an abort ends later.

CW
~~

Let ``c_w`` be the data-phase cycle of the entering write and ``c_l`` that of
the leaving write. In lane-bus cycles ``c_w + CW_LATENCY`` to
``c_l + CW_LATENCY - 1``, every lane carries ``TEST_CW`` and tx_en, pa_en and
lo_en are high. From ``c_l + CW_LATENCY`` the lanes carry 0 and the enables
are low, unless a frame's window (section AFE enables) still runs, and
``ACTIVE`` falls in that cycle.

PN
~~

PN mode sends a pulse on every chip, through the chip path and the pulse
shaper, with phase 0 and the shape and gain of ``TEST_PN``. Chip ``i`` has
tap 0 on lane 0 of lane-bus cycle ``c_s = c_w + PN_START_DELAY`` when ``i``
is 0 and four samples after chip ``i - 1`` otherwise, so the samples follow
the frame formula of section Pulse shaper from sample ``(T(c_s) >> 4)`` on.
Its polarity comes from the scrambler LFSR of section Data symbols, loaded
with ``TEST_PN.SEED`` at entry: chip ``i`` is +1 when output ``i`` is 0 and
-1 when it is 1, output 0 being the first one drawn after the load. The enables are high from lane-bus cycle
``c_w + CW_LATENCY``.

After the leaving write in cycle ``c_l``, the stream ends with a whole 4-chip
word (chips ``4K - 4`` to ``4K - 1``, ``K`` at least 1). The first chip of
that last word has tap 0 on the lane bus no later than cycle
``max(c_s, c_l + PN_STOP_BOUND)``, and no word whose first chip has tap 0 on
the lane bus by cycle ``c_l`` is dropped. The shaper's tail then drains, the
enables fall in the cycle after the one that carries tap 31 of chip
``4K - 1``, unless a frame's window still runs, and ``ACTIVE`` falls in that
cycle. Entering PN with ``TEST_PN.SEED`` = 0 is refused with
``MODE_REFUSED``.

Repeated frame
~~~~~~~~~~~~~~

Repeated-frame mode sends one descriptor again and again, each time as a full
frame with its own sequence number, record and timestamp. The first
descriptor pushed after entry is the repeated descriptor. Every word write
to ``DESC_PUSH`` from entry until a push is accepted (a refused one included)
has ``REPEAT_PUSH_WAIT`` wait states, in which its airtime

``A = 64 * (508 (R + 8) + C_STS + 78 L_PHR + C_PAY)``

is compared with ``TEST_REPEAT``, where ``C_STS`` is the STS's chip count (0
without STS) and ``C_PAY`` is ``(6 S + 6) L`` (0 for a blink). A push whose
interval is below ``A`` is refused with ``PUSH_INVALID``. At its arm, the
repeated descriptor leaves the queue as usual but keeps its buffer reference
until its release after a stop request.

Repetition 0 is timed by its descriptor like any frame. Repetition ``k``
then has ``T_r(k) = T_r(0) + k * TEST_REPEAT`` (modulo 2^40), where
``T_r(0)`` is repetition 0's timestamp, and is judged by the late rule as an
at-time frame with ``T_s = T_r(k)`` and no antenna delay. A repetition is
armed only after the previous one has been decided, once that one's last
chip has been produced if it is not late, and while no LATE record waited
behind the record of an earlier frame in the previous cycle (a FLUSHED record
belongs to no frame). It is armed in the first cycle these conditions allow,
no earlier than two cycles after the previous decision, and never in the
cycle an abort is applied. Each repetition takes its sequence number from
``SEQ_NEXT`` at its arm and gets its own SENT, LATE or ABORTED record. A late
repetition sends nothing, and the next one is tried. Every record of a
repetition leaves the buffer owned.

Writing ``MODE`` = 0, or ``CTRL.ABORT``, is a stop request, and ``MODE``
reads 0 from the cycle after its data phase. No repetition is armed after the
cycle of the stop request's data phase (for ``CTRL.ABORT``, after ``c_a``).
The repetitions already armed finish (or end ABORTED after ``CTRL.ABORT``),
and the buffer reference is released in the cycle the last of their records
is written. When no repetition is armed or waiting for its record, the
reference is released in the cycle after the stop request's data phase.
With a release in cycle ``r``, ``ACTIVE`` falls in cycle ``r + 2``, one cycle
after the release is seen. The first queued descriptor is armed in cycle
``r + 1``, one cycle before ``ACTIVE`` falls, or in ``c_a + ABORT_HOLD`` after
``CTRL.ABORT``. A stop request before the repeated descriptor has been armed
leaves the mode at once, so ``ACTIVE`` falls in the cycle after its data
phase, and that descriptor is then sent once, as an ordinary frame.
``CTRL.FLUSH`` drops only the queued descriptors.

AHB-Lite port
-------------

The port accepts every ``HSIZE`` up to a word and every ``HTRANS``. IDLE and
BUSY transfers get a zero-wait OKAY. ``HBURST`` and ``HPROT`` are ignored.
An access is answered ERROR, with no effect and ``ERROR.BAD_ACCESS`` set, when
it is unaligned, when ``HSIZE`` is above 2, when it addresses an unmapped
register, or when it writes a register with fewer than 32 bits. This check
comes before every other one, so such an access sets ``BAD_ACCESS`` alone,
also on an owned TX buffer, at a full queue or at a slot register while the
timer is on. An ERROR is the usual two-cycle response: ``o_hreadyout`` low
with ``o_hresp`` high, then both high. Register accesses have no wait state,
except the word writes to ``DESC_PUSH`` in repeated-frame mode until a push
is accepted. A narrow or unaligned write to ``DESC_PUSH`` gets its
``BAD_ACCESS`` ERROR at once, also in that mode, and is not a push.

Reset
-----

From the first clock edge with ``i_rst_n`` low until reset ends, every output
is low, including ``o_hreadyout`` (the AHB-Lite outputs are low from the first
reset cycle itself). The AHB-Lite address phase is still captured during reset
whenever ``i_hready`` is high, because another slave can end the previous data
phase. Such a transfer's data phase is held with ``o_hreadyout`` low until
reset ends, and the transfer is then performed on the reset state. A data
phase that is still waiting when reset begins is held in the same way, and its
transfer is then performed from its start on the reset state. This includes a
data phase in the second cycle of an ERROR response, which is then checked
again on the reset state, so a ``BAD_ACCESS`` is answered ERROR again and an
access refused with ``BUF_OWNED`` is performed. A held read of a TX buffer
starts its RAM read only when reset ends, so it waits one cycle after reset. A
transfer whose address phase is in the first cycle after reset is taken
normally. At power-up, ``i_hready`` must be high in at least one reset cycle,
which it is where the bus resets its data-phase select, because the port keeps
``o_hreadyout`` low in reset and takes its data-phase state from the bus only
while ``i_hready`` is high. Reset clears the queue, the records, the buffer
references and every armed frame without writing records, clears the trigger
latch and the response state, turns the slot timer off and leaves any test
mode. TX buffer contents are not cleared.
