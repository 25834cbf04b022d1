Receiver interface specification
================================

The beacon receiver ``al_uwb_rx`` is the receive half of an Alloa-UWB tag. It
sits beside the transmitter ``al_uwb_tx`` on the same clock and system time.
You open a receive window, immediately or at a time, and the receiver looks
for an anchor's frame in the ADC samples, decodes its PHR and PSDU into one
of its two RX buffers, and leaves a record with the arrival time of the
frame's RMARKER on the transmitter's time grid. The frames it takes are
ordinary frames of the transmitter's air interface without an STS, as
specified in the transmitter's interface specification from "Frame format"
on. This page specifies everything that can be seen at the ports and in the
registers. Where a rule names a constant in capitals (for example
``RX_START_LATENCY``), its value is given in the constants table and in the
package ``al_rx_pkg``.

Clock, reset and ports
----------------------

The receiver has one clock, ``i_clk`` at 399.36 MHz, and one synchronous
active-low reset, ``i_rst_n``, both shared with the transmitter. The AHB-Lite
port runs on the same clock.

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
   * - ``i_time``
     - in
     - 40
     - the transmitter's ``o_time``, a registered copy of its system time
   * - ``i_tx_en``
     - in
     - 1
     - the transmitter's ``o_tx_en``, which has priority over reception
   * - ``i_adc_valid``
     - in
     - 1
     - an ADC word is present
   * - ``i_adc_i``, ``i_adc_q``
     - in
     - 5 x 6 each
     - signed I and Q samples, ``[l]`` is lane ``l``, lane 0 earliest
   * - ``o_rx_en``
     - out
     - 1
     - enable of the receive AFE and ADC
   * - ``o_poll_valid``
     - out
     - 1
     - a window's outcome, high for one cycle as its record is written
   * - ``o_poll_match``
     - out
     - 1
     - the window matched the poll filter (the record's ``POLL`` bit)
   * - ``o_poll_time``
     - out
     - 40
     - the record's timestamp
   * - ``o_poll_cfo``
     - out
     - 12
     - the record's carrier-offset estimate, signed

The four ``o_poll_`` outputs are the event port (section Poll filter and
event port), which is joined to the transmitter's ``i_poll_`` inputs on the
same clock. Every output other than the AHB-Lite read path comes from a flop.

Every input other than ``i_clk`` must hold its value until 180 ps after the
rising edge of ``i_clk``. ``i_time`` and ``i_tx_en`` meet this when they come
straight from the transmitter's ``o_time`` and ``o_tx_en``. The event port
``o_poll_*`` holds its values for at least 50 ps after the edge, which is what
the transmitter's ``i_poll_*`` inputs need. Both figures assume that the edge
reaches the ``i_clk`` pins of the two blocks at the same time.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``RX_TIME_OFFSET_UNITS``
     - 80 units
     - the system time in a cycle minus ``i_time`` in that cycle
   * - ``RX_SAMPLE_UNITS``
     - 32 units
     - one ADC sample (998.4 MS/s)
   * - ``RX_START_LATENCY``
     - 5 cycles
     - from the data phase of a start to the first cycle in which ``o_rx_en`` can be high
   * - ``RX_END_LATENCY``
     - 2 cycles
     - from the cycle that ends a window to the first cycle in which its record is readable
   * - ``RX_RECORD_LATENCY_MAX``
     - 2,000 cycles
     - from the cycle in which the ADC word holding the frame's last chip is presented to the cycle that ends its window
   * - ``RX_EN_FALL_MAX``
     - 128 cycles
     - from the cycle in which the ADC word holding the frame's last chip is presented to the first cycle in which ``o_rx_en`` is low
   * - ``PHR_DECISION_MAX``
     - 3,276 cycles
     - from the cycle ``c_p`` that takes the PHR's last chip to the cycle ``c_h`` that decides the PHR (the time of 32 payload symbols of 128 chips)
   * - ``PULSE_PEAK_UNITS``
     - 240 units
     - from tap 0 of a chip to the peak of its pulse, for both pulse shapes
   * - ``SFD_LIMIT_SYMBOLS``
     - 1,040 symbols
     - longest search for the SFD, counted from the end of the detecting integration
   * - ``SYMBOL_SAMPLES``
     - 1,016 samples
     - one preamble symbol (508 chips of two samples)
   * - ``RX_RECORD_DEPTH``
     - 4 records
     - depth of the record FIFO

Time and the ADC bus
--------------------

The receiver uses the transmitter's 40-bit system time, in units of 1/16 DAC
sample (31.3 ps), which advances by 80 every cycle. ``i_time`` is one register
stage late, so in the cycle in which ``i_time`` reads ``T`` the system time is
``T + RX_TIME_OFFSET_UNITS``. Every time on this page is a system time, and
``S(c)`` is the system time in cycle ``c``. A time ``A`` is at or past a time
``B`` when ``(A - B) mod 2^40`` is below 2^39.

The ADC samples complex baseband at 998.4 MS/s, two samples per chip. A word
of five samples covers two cycles, so ``i_adc_valid`` is high in every second
cycle while the ADC runs and never in two consecutive cycles. The sample on
lane ``l`` of a word presented in the cycle in which ``i_time`` reads ``T`` is
the sample at time ``T + 80 + 32 l``. A testbench can therefore tag every
sample with its absolute time. The ADC must run without a gap while
``o_rx_en`` is high and the lead has passed, and words presented while
``o_rx_en`` is low are ignored.

Do not load the transmitter's system time while a window is pending or open,
because the window's times would then refer to the old count.

Registers
---------

All registers are 32 bits wide at word addresses. Reserved bits read 0 and
ignore writes. Register reads of any size return the addressed word on the
bus lanes. Register writes must be 32 bits wide. Writes to read-only
registers are ignored.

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
     - 0x414C5552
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
     - 0 ``START``, 1 ``STOP``, 4 ``AT_TIME`` (write 1 to issue, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 2:0 ``PHASE``, 3 ``RX_EN`` (``o_rx_en`` of the same cycle), 4 buffer 0
       owned, 5 buffer 1 owned, 6 buffer 0 held, 7 buffer 1 held
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``DONE`` (a record was stored), 1 ``ERROR`` (a bit of ``ERROR`` was
       set, whether or not it was already set)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 1:0 enables for the ``IRQ_STATUS`` bits
   * - 0x018
     - ``ERROR``
     - W1C
     - 0
     - 0 ``START_BUSY``, 1 ``NO_BUFFER``, 2 ``CONFIG_INVALID``,
       3 ``BUF_OWNED``, 4 ``BAD_ACCESS``, 5 ``RECORD_OVF``
   * - 0x100
     - ``W_OPEN_LO``
     - RW
     - 0
     - ``T_open`` 31:0
   * - 0x104
     - ``W_OPEN_HI``
     - RW
     - 0
     - 7:0 ``T_open`` 39:32
   * - 0x108
     - ``W_TIMEOUT``
     - RW
     - 0
     - window timeout ``W`` in time units
   * - 0x10C
     - ``W_PHY``
     - RW
     - 0x00170000
     - 1:0 ``SYMLEN`` (0: 512, 1: 128 chips), 4 ``BURST`` (0: 62.4 MHz,
       1: 124.8 MHz), 12:8 ``CODE``, 23:16 ``SFD``
   * - 0x110
     - ``W_SCRAMBLER``
     - RW
     - 0
     - 14:0 scrambler seed
   * - 0x114
     - ``W_ANTD``
     - RW
     - 0
     - 15:0 RX antenna delay in time units
   * - 0x118
     - ``W_ACQ``
     - RW
     - 0x00081818
     - 7:0 ``THRESHOLD`` (4 fractional bits), 13:8 ``SYMBOLS`` (``N``),
       21:16 ``VERIFY`` (``N_v``)
   * - 0x11C
     - ``W_CIR``
     - RW
     - 0x00305010
     - 5:0 ``SYMBOLS`` (``E``), 15:8 ``FP`` (first-path fraction in units
       of 1/256), 23:16 ``NOISE`` (noise multiple in units of 1/16)
   * - 0x120
     - ``W_LEAD``
     - RW
     - 0
     - 11:0 ``o_rx_en`` lead ``L`` in cycles
   * - 0x124
     - ``W_POLL``
     - RW
     - 0
     - 0 ``ENABLE``, 25:16 ``OFFSET`` (PSDU byte offset, 0 to 1023)
   * - 0x128
     - ``W_POLL_VALUE``
     - RW
     - 0
     - 31:0 value of the four filter bytes
   * - 0x12C
     - ``W_POLL_MASK``
     - RW
     - 0
     - 31:0 mask of the compared bits
   * - 0x180
     - ``REC_STATUS``
     - RO
     - 0
     - head record: 0 ``VALID``, 3:1 status, 4 buffer, 5 ``HELD``,
       6 ``POLL``, 25:16 PSDU length
   * - 0x184
     - ``REC_TS_LO``
     - RO
     - 0
     - head record timestamp 31:0
   * - 0x188
     - ``REC_TS_HI``
     - RO
     - 0
     - 7:0 head record timestamp 39:32
   * - 0x18C
     - ``REC_PATH``
     - RO
     - 0
     - 6:0 first-path index, 31:16 peak magnitude
   * - 0x190
     - ``REC_CFO``
     - RO
     - 0
     - 11:0 carrier-offset estimate (signed), 23:16 RS corrections
   * - 0x194
     - ``REC_POP``
     - WO
     -
     - any write removes the head record (ignored when empty)
   * - 0x198
     - ``REC_COUNT``
     - RO
     - 0
     - 2:0 records in the FIFO (0 to 4)
   * - 0x800 to 0xBFF
     - RX buffer 0
     - RW
     -
     - 1 KiB receive buffer
   * - 0xC00 to 0xFFF
     - RX buffer 1
     - RW
     -
     - 1 KiB receive buffer

Any other address in 0x000 to 0x7FF is unmapped. The record registers read 0
while the FIFO is empty.

Window configuration
~~~~~~~~~~~~~~~~~~~~

The ``W_`` registers hold the configuration of the next window. A start takes
all of them together, so a write during a window reaches only the next one.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``CODE``, ``SFD``, ``SYMLEN``, ``BURST``, ``W_SCRAMBLER``
     - the frame's code index, SFD polarity byte, payload symbol length,
       burst mode and scrambler seed, with the transmitter's meanings
   * - ``W_ANTD``
     - subtracted from the RMARKER's arrival to give the timestamp
   * - ``W_ACQ``
     - acquisition threshold (a multiple of the mean hypothesis energy),
       integration ``N`` and verify integration ``N_v`` in preamble symbols
   * - ``W_CIR``
     - ``E``, the preamble symbols of the channel estimate, the first-path
       fraction of the strongest tap, and the multiple of the noise floor
       that a first path must also reach
   * - ``W_LEAD``, ``W_OPEN``, ``W_TIMEOUT``
     - the window's timing (section Windows)
   * - ``W_POLL``, ``W_POLL_VALUE``, ``W_POLL_MASK``
     - the poll filter (section Poll filter and event port)

A start is refused with ``CONFIG_INVALID`` when ``CODE`` is above 17,
``SYMLEN`` is 2 or 3, ``SFD`` is 0, ``W_SCRAMBLER`` is 0, or ``N``, ``N_v``
or ``E`` is 0. The poll filter's fields never make a start invalid. How the acquisition, channel-estimate and first-path fields
are used is given in the receiver's microarchitecture document.

``FP`` resets to 0x50, a first path of 0.31 times the strongest tap. In a
two-path channel whose first path is half as strong as the later one and 5
to 25 samples earlier, at Eb/N0 10 dB in the 512-chip, 124.8 MHz mode, the
first path was timed within two samples in 200 of 200 windows with ``FP`` of
0x50. With 0x80, which sits at the first path's own amplitude, the later path
was taken in 87 of the same 200 windows. These figures come from ``make
test-rx-sync RX_SYNC_RUN_ARGS="+verilator+rand+reset+2 +verilator+seed+31
--two-path 200 10 --fp 0x50 --rates-seed 21"``, and with ``--fp 0x80``.

``NOISE`` resets to 0x30, three times the noise floor, which is the mean
magnitude of a noise tap of the window sum. With a single path at Eb/N0 8 dB
in the same mode and ``FP`` of 0x50, the largest tap of the sum at least 4
taps from the path reached 2.22 times the floor in half of the 297 windows
that found the SFD, 2.77 times in one of ten and 3.79 times at most, and 295
of the 297 timestamps were within two samples (``make test-rx-sync`` with
``--noise 300 8 --fp 0x50`` in ``RX_SYNC_RUN_ARGS``). A noise tap must reach
both ``NOISE`` times the floor and ``FP`` times the strongest tap to be taken
as the first path. A higher ``NOISE`` costs weak first paths, which must
reach it too.

Commands
--------

A write to ``CTRL`` with ``START`` set opens a window, at ``T_open`` from
``W_OPEN`` when ``AT_TIME`` is set and immediately otherwise. The start is
refused with an ERROR response, sets one bit of ``ERROR`` and changes
nothing when, in this order of precedence:

#. a window is pending or open (``START_BUSY``), which includes a start
   whose data phase was in the previous cycle,
#. neither buffer is free (``NO_BUFFER``),
#. the configuration is invalid (``CONFIG_INVALID``).

A refused write has no effect at all, so a ``STOP`` in the same write is not
applied. A write with ``STOP`` set ends the open or pending window with an
ABORTED record. The stop is applied in the cycle after its data phase, and a
stop that finds no window is ignored. A write with both bits set while no
window is open starts a window and ignores the stop.

Windows
-------

Let ``c_d`` be the data-phase cycle of a taken start and ``L`` the lead from
``W_LEAD``. For an immediate window ``T_open = S(c_d + RX_START_LATENCY) + 80 L``.
The window then runs as follows.

#. It is pending until ``o_rx_en`` rises. ``o_rx_en`` rises in cycle ``c_r``,
   the first cycle from ``c_d + RX_START_LATENCY`` on in which ``S(c) + 80 L``
   is at or past ``T_open``. An immediate window rises in exactly
   ``c_d + RX_START_LATENCY``, and an at-time window whose ``T_open`` is
   nearer than that, or already past, rises then too, with a shorter lead.
#. Sampling starts at ``T_open``. Window sample 0 is the first ADC sample at
   or after ``T_open`` in the words presented while ``o_rx_en`` is high,
   and the samples after it follow without a gap.
#. The receiver acquires the preamble, estimates the carrier offset and the
   channel, finds the SFD and fixes the RMARKER time.
#. It demodulates the PHR and the payload, with its tracking loops started
   from the carrier phase, carrier offset, timing offset and drift that the
   preamble left. ``o_rx_en`` falls after the frame's last chip while the
   decoders finish. For a frame without payload it falls when the PHR is
   decided.
#. It writes the PSDU into its RX buffer and ends with a record.

``STATUS.PHASE`` gives the window's phase.

.. list-table::
   :header-rows: 1

   * - Phase
     - Code
     - From
   * - ``IDLE``
     - 0
     - reset, and the cycle after a window ends
   * - ``PENDING``
     - 1
     - cycle ``c_d + 1``
   * - ``LEAD``
     - 2
     - ``c_r``, while the system time is before ``T_open``
   * - ``SEARCH``
     - 3
     - the first cycle from ``c_r`` on whose time is at or past ``T_open``
   * - ``SFD``
     - 4
     - the cycle after the preamble is locked
   * - ``DATA``
     - 5
     - the cycle after the SFD is found
   * - ``DECODE``
     - 6
     - the cycle after the window takes the frame's last chip, or after the
       PHR of a frame without payload is decided, with ``o_rx_en`` low

``o_rx_en`` is high exactly in ``LEAD``, ``SEARCH``, ``SFD`` and ``DATA``.

Let ``c_t`` be the first cycle from ``c_r + 1`` on whose time is at or past
``T_open + W``. A window that has not locked the preamble in a cycle before
``c_t`` ends with TIMEOUT, and ``o_rx_en`` is low from ``c_t``. After lock the
timeout no longer applies.

Window symbol ``m`` covers window samples ``1016 m`` to ``1016 m + 1015``. Let
``d`` be the first symbol of the integration that detected the preamble and
``N`` its length (``W_ACQ.SYMBOLS``), so that the integration ends with symbol
``d + N - 1``. A window that has not found the SFD when it takes window sample
``1016 (d + N + 1040)`` ends with SFD_TIMEOUT. A 1,024-symbol preamble and its
SFD fit within this limit with room for the decision wherever the preamble's
first symbol falls in the detecting integration, from symbol ``d`` to symbol
``d + N - 1``.

A window is meant for a frame of its own code index whose preamble it meets
before the SFD. Its outcome on a beacon of another code, or on a frame whose
SFD has already passed, is not specified, because another code's beacon can
lock the window through the cross-correlation of the two codes.

End of a window
~~~~~~~~~~~~~~~

Every taken start ends in exactly one record. The cycle that ends a window,
``c_e``, is the cycle of the event in the table. ``o_rx_en`` is low from
``c_e + 1``. In cycle ``c_e + 1`` the record is written, the window's units
are stopped and the buffer leaves hardware ownership. From
``c_e + RX_END_LATENCY`` the record is readable, ``IRQ_STATUS.DONE`` is set
and ``PHASE`` has been ``IDLE`` for a cycle.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Event in cycle ``c_e``
   * - ``OK``
     - 0
     - the decoders end, every RS block decoded and the FCS right
   * - ``TIMEOUT``
     - 1
     - cycle ``c_t - 1`` without lock
   * - ``SFD_TIMEOUT``
     - 2
     - the SFD limit is reached, or the preamble is lost before the SFD
   * - ``PHR_ERROR``
     - 3
     - the PHR is not decodable, or announces a length above 1023, a rate or
       burst mode other than the configured one, or an STS, or has a bit of
       23:17 set (the segment code is ignored when the STS is off)
   * - ``CRC_ERROR``
     - 4
     - the decoders end with an RS block not decodable or a wrong FCS
   * - ``BLOCKED``
     - 5
     - ``i_tx_en`` acts (section Transmitter priority)
   * - ``ABORTED``
     - 6
     - a stop is applied

When several events meet in one cycle, the window's own outcome (timeout, SFD
limit or loss, PHR error, decoders' end) comes first, then the stop, then
``i_tx_en``. A lock in the cycle ``c_t - 1`` and an SFD in the cycle the limit
is reached are taken, so they prevent the timeouts. The frame's last chip in
the cycle of a stop does not prevent the ABORTED record.

The decoders end within ``RX_RECORD_LATENCY_MAX`` cycles of the ADC word that
holds the frame's last chip.

Timestamp
~~~~~~~~~

The first path is decided once the SFD is found, on the rake window's channel
estimate summed over every preamble symbol from the first rake symbol to the
SFD's last. It is the earliest local peak of that sum that reaches both
``FP`` times its strongest tap and ``NOISE`` times its noise floor. The
RMARKER's arrival is the time of the end of the SFD's last symbol at the
peak tap of that first path, on the ADC sample grid, less
``PULSE_PEAK_UNITS``. Because the sum places the path where it lay on average
over its symbols, the arrival adds the path's timing offset at the SFD less
its mean over the summed symbols. A first path on the rake window's first or
last tap is placed with the sum's taps on either side of the window. A path
whose peak lies past the window's end keeps the end tap as its index, which
therefore stays within 0 to 127, and the timestamp places it up to 31/32 of a
sample beyond. The timestamp is that arrival less ``W_ANTD``, modulo 2^40.
The transmitter's ``T_r`` is tap 0 of the RMARKER chip and both pulse
shapes peak 240 units later, so a beacon whose RMARKER left the anchor at
``T_r`` and reached this tag's ADC through a delay ``t + W_ANTD`` reads
``T_r + t``, within half an ADC sample in a clean channel.

Records
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - status
     - 3
     - the window's outcome
   * - buffer
     - 1
     - the RX buffer the window used
   * - ``HELD``
     - 1
     - set for OK and CRC_ERROR, whose buffer is held until the record is popped
   * - ``POLL``
     - 1
     - set when the window matched the poll filter, which needs an OK record
   * - PSDU length
     - 10
     - from the PHR once a good PHR is decoded, else 0 (a PHR that decodes but
       announces a mode the receiver does not take is not good, and its
       PHR_ERROR record reads 0)
   * - timestamp
     - 40
     - as above once the SFD is found, else 0
   * - first-path index
     - 7
     - tap of the first path in the correlator window (0 to 127), once the SFD is found, else 0
   * - peak magnitude
     - 16
     - magnitude of the summed channel estimate at the first path's peak tap divided by the number of
       summed symbols (rounded down), once the SFD is found, else 0: unsigned,
       ``max(L, L - floor(L / 8) + floor(S / 2))`` of the larger and smaller part (``L``, ``S``) of
       that tap's sum of derotated bank results, so in the units of one bank result
   * - carrier-offset estimate
     - 12
     - signed phase turn per preamble symbol in units of 2^-12 cycle, once the SFD is found, else 0.
       It is positive when the frame's baseband phase (``atan2(Q, I)``) advances from one preamble
       symbol to the next, that is when the frame's carrier lies above the receiver's own.
   * - RS corrections
     - 8
     - symbols corrected in the PHR and payload (at most 104), once the decoders end, else 0

A value found in the cycle that ends the window is still recorded.
``o_irq`` is high in exactly the cycles in which the ``IRQ_STATUS`` and
``IRQ_ENABLE`` values that a read would return share a set bit, so it rises
in cycle ``c_e + RX_END_LATENCY`` with ``IRQ_STATUS.DONE`` when ``DONE`` is
enabled. The
record FIFO holds ``RX_RECORD_DEPTH`` records and ``REC_COUNT`` gives how many
it holds. The head record is read from ``REC_STATUS`` to ``REC_CFO`` and
removed by ``REC_POP``. A record written in the cycle of a pop is stored
even when the FIFO was full, because the pop frees its place. A record that
finds the FIFO full otherwise is dropped, sets
``ERROR.RECORD_OVF`` and releases its buffer, and ``IRQ_STATUS.DONE`` is not
set for it.

Poll filter and event port
--------------------------

The poll filter tells you which windows received a poll for this tag, and the
event port hands every window's outcome to the transmitter, which can answer a
poll with a response timed from the poll's timestamp (transmitter's interface
specification, section Poll response). The filter compares four PSDU bytes
with a value under a mask, for example a frame-type byte and the tag's 16-bit
ID.

A window matches when all of these hold:

* ``W_POLL.ENABLE`` is set in the configuration the window took at its start,
* the window's record is OK,
* the four bytes ``OFFSET`` to ``OFFSET + 3`` lie in the PSDU before its FCS,
  that is ``OFFSET + 4 <= P - 2`` for a PSDU of ``P`` bytes with its FCS,
* ``((B XOR W_POLL_VALUE) AND W_POLL_MASK) = 0``, where ``B`` holds byte
  ``OFFSET`` in bits 7:0, byte ``OFFSET + 1`` in bits 15:8, byte
  ``OFFSET + 2`` in bits 23:16 and byte ``OFFSET + 3`` in bits 31:24.

``B`` reads as the RX buffer holds the bytes, so with ``OFFSET`` a multiple
of 4 it is the buffer word ``OFFSET / 4``. Any ``OFFSET`` is allowed, and the
four bytes may then span two buffer words. The bytes are the decoded ones
that the buffer receives, after RS correction. A mask of 0 matches every OK
frame whose PSDU holds the four bytes. The record's ``POLL`` bit is set when
the window matched and is 0 in every other record, so it is never set with a
status other than OK.

Event port
~~~~~~~~~~

``o_poll_valid`` is high for exactly one cycle per taken start, the cycle
``c_e + 1`` in which the window's record is written. This holds for every
status, and also when the record is dropped because the FIFO is full. In that
cycle ``o_poll_match`` is the record's ``POLL`` bit, ``o_poll_time`` its
timestamp and ``o_poll_cfo`` its carrier-offset estimate, the values that
``REC_STATUS``, ``REC_TS_LO``, ``REC_TS_HI`` and ``REC_CFO`` give for that
record. A timestamp or estimate that the window did not reach reads 0, as in
the record. In every other cycle all four outputs are 0. The port has no
handshake and the outcome is given once, so the receiving block must take it
in that cycle. The record itself is readable one cycle later, from
``c_e + RX_END_LATENCY``. A window ended by reset gives neither a record nor
an event.

For a response to a poll, the event is bounded against the poll's arrival.
Let ``c_w`` be the cycle in which the ADC word that holds tap 0 of the frame's
last chip on its earliest path is presented. A word presented in cycle ``c``
holds the samples from ``S(c)`` to ``S(c) + 128``, so a chip whose tap 0
reaches the ADC at time ``t`` lies in the word with
``t - 160 < S(c_w) <= t``. The window ends within ``RX_RECORD_LATENCY_MAX``
cycles of ``c_w``, so

``S(c_e + 1) <= S(c_w) + 80 (RX_RECORD_LATENCY_MAX + 1)``

in both payload symbol lengths and both burst modes. The timestamp ``T_p``
is the time of tap 0 of the RMARKER chip at the ADC less ``W_ANTD``
(section Timestamp), which is its time at the antenna when ``W_ANTD`` holds
the delay from the antenna to the ADC. With ``A`` the time at the ADC from
tap 0 of the RMARKER chip to tap 0 of the last chip (the poll's airtime as
the tag's clock sees it, so stretched or shrunk by the clock offset), and
``e`` the amount by which ``T_p`` is early against the true arrival (at most
half an ADC sample in a clean channel), the event comes no later than

``S(c_e + 1) <= T_p + W_ANTD + A + e + 80 (RX_RECORD_LATENCY_MAX + 1)``

modulo 2^40, which is 160,080 units after ``T_p + W_ANTD + A + e``.

RX buffers
----------

A window takes RX buffer 0 when it is free and buffer 1 otherwise. Byte ``k``
of the PSDU, its FCS included, is byte lane ``k mod 4`` of word ``k / 4``.
The bytes of the last word that follow the PSDU read 0, and later words keep
their previous contents. A CRC_ERROR record keeps the bytes as decoded.

A buffer is owned by the hardware from cycle ``c_d + 1`` of the window that
takes it through cycle ``c_e + 1`` of that window. A host access whose address
phase or first data-phase cycle falls in a cycle in which its buffer is owned
gets an ERROR response, sets ``ERROR.BUF_OWNED``, has no effect and reads 0.
The other buffer can be accessed as usual meanwhile.

After an OK or CRC_ERROR record is stored, its buffer is held: readable and
writable by the host, but never taken by a window, until that record is
popped. Every other record, and a dropped one, releases the buffer when it
is written. You can therefore read a received PSDU before or after you pop
its record, and start the next window before you read it.

Transmitter priority
--------------------

``i_tx_en`` acts only in the cycle before ``o_rx_en`` would rise (cycle
``c_r - 1``) and in every cycle in which ``o_rx_en`` is high. If it is high
in ``c_r - 1``, ``o_rx_en`` never rises and the window ends BLOCKED in that
cycle. If it is high in a later cycle ``c`` with ``o_rx_en`` high, the window
ends BLOCKED in ``c`` and ``o_rx_en`` is low from ``c + 1``, except between
the PHR's last chip and the PHR's decision (below). A pending window
ignores ``i_tx_en`` before ``c_r - 1``, so it stays pending across a blink,
and a window in ``DECODE`` ignores it, so a slot frame whose lead starts
while the decoders finish does not disturb the reception.

Only the PHR tells whether a payload follows, and it is decided some cycles
after the PHR's last chip. Let ``c_p`` be the cycle in which the window takes
the PHR's last chip: after the PHR's last burst, and at most 4 cycles after
the cycle in which the ADC word holding the PHR's last chip is presented. Let
``c_h`` be the cycle in which the PHR is decided, at most ``PHR_DECISION_MAX``
cycles after ``c_p``. If ``c_h`` is after ``c_p``,
``i_tx_en`` in the cycles ``c_p`` to ``c_h - 1`` is held: ``o_rx_en`` stays
high and the window goes on. In ``c_h`` the held request acts as follows.

* A PHR without payload moves the window to ``DECODE``, so ``o_rx_en`` is low
  from ``c_h + 1`` and the window ends with its decoders, OK for a good
  frame. The request is not acted on, whether or not ``i_tx_en`` is still
  high.
* A PHR with a payload ends the window BLOCKED in ``c_h``, as does
  ``i_tx_en`` high in ``c_h`` itself.
* A PHR error in ``c_h`` gives PHR_ERROR and a stop in ``c_h`` ABORTED, as
  in any cycle, and a stop while the request is held ends the window
  ABORTED.

A PHR decided before ``c_p`` leaves nothing to hold, and from ``c_h + 1`` on
``i_tx_en`` acts as in the rest of ``DATA``. For every frame, with or without
payload, ``o_rx_en`` is low within ``RX_EN_FALL_MAX`` cycles of the ADC word
that holds the frame's last chip, and from then on ``i_tx_en`` no longer ends
the window BLOCKED. With the hold above, a slot frame whose ``tx_en`` lead
starts after the PHR's last chip therefore never ends a received beacon
without payload BLOCKED.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``W_`` register write while a window is pending or open
     - taken; affects only later windows
   * - ``W_POLL``, ``W_POLL_VALUE`` or ``W_POLL_MASK`` write while a window
       is pending or open
     - taken; the window's ``POLL`` bit and event use the filter it took at
       its start
   * - record dropped on a full FIFO
     - ``o_poll_valid`` in ``c_e + 1`` with the dropped record's values,
       ``POLL`` bit included, and ``ERROR.RECORD_OVF`` set
   * - ``REC_POP`` in the cycle ``c_e + 1`` of an event
     - both take effect; the event's values are those of the new record,
       whatever the pop removes
   * - start whose data phase is the cycle ``c_e + 1`` of an event
     - the event is the ended window's; the new window's event comes in the
       cycle its own record is written
   * - reset while a window is pending or open
     - no record and no event; the event port is low through reset
   * - reset whose first cycle is the cycle ``c_e + 1`` of an event
     - the event is given in ``c_e + 1``, and the record is lost with the
       FIFO
   * - start whose data phase is the cycle ``c_e + 1`` of a window, when its
       record is written
     - the window counts as ended, but its buffer is still owned, so the start
       takes the other buffer, or is refused with ``NO_BUFFER`` when that one
       is held
   * - ``REC_POP`` in the cycle a record is written
     - both take effect: on an empty FIFO the pop is ignored and the new
       record is kept, and on a full FIFO the pop frees the entry that the
       record takes, with no ``RECORD_OVF``
   * - stop applied in the cycle ``c_e`` a window ends by its own event
     - the window's own record, the stop has no effect
   * - stop applied in cycle ``c_r - 1``
     - ABORTED, ``o_rx_en`` never rises
   * - host access to a buffer in the cycle its ownership starts or ends
     - ERROR when the address phase or first data-phase cycle is in
       ``c_d + 1`` to ``c_e + 1``; a read whose address phase is ``c_d`` gets
       ERROR, one whose address phase is ``c_e + 2`` is served
   * - W1C of an ``IRQ_STATUS`` or ``ERROR`` bit in the cycle it is set again
     - the bit stays set
   * - ``i_tx_en`` rising in cycle ``c_r``
     - ``o_rx_en`` is high in ``c_r`` alone, BLOCKED
   * - ``i_tx_en`` high in cycle ``c_r - 1``
     - ``o_rx_en`` never rises, BLOCKED
   * - ``i_tx_en`` high in the cycle in which the window takes the frame's
       last chip
     - the window goes on to ``DECODE`` and ends with its decoders
   * - ``i_tx_en`` high in the cycle ``c_p`` of the PHR's last chip, or
       later before the PHR is decided
     - held: no payload, the window goes on to ``DECODE``; a payload,
       BLOCKED in the cycle of the PHR
   * - ``i_tx_en`` high in the cycle a PHR without payload is decided
     - the window goes on to ``DECODE`` and ends with its decoders
   * - ``i_tx_en`` high in the cycle of a timeout, a PHR error or a stop
     - TIMEOUT, PHR_ERROR or ABORTED
   * - read of an RX buffer whose address phase meets a write's data phase on the same buffer
     - the read waits one cycle
   * - byte or halfword write to an RX buffer
     - one wait state (read-modify-write)

AHB-Lite port
-------------

The port accepts every ``HSIZE`` up to a word and every ``HTRANS``. IDLE and
BUSY transfers get a zero-wait OKAY. ``HBURST`` and ``HPROT`` are ignored.
An access is answered ERROR, with no effect and ``ERROR.BAD_ACCESS`` set, when
it is unaligned, when ``HSIZE`` is above 2, when it addresses an unmapped
register, or when it writes a register with fewer than 32 bits. This check
comes before every other one, so such an access sets ``BAD_ACCESS`` alone,
also on an owned RX buffer. An ERROR is the usual two-cycle response:
``o_hreadyout`` low with ``o_hresp`` high, then both high. Register accesses
have no wait state.

Reset
-----

From the first clock edge with ``i_rst_n`` low until reset ends, every output
is low, including ``o_hreadyout`` (the AHB-Lite outputs are low from the first
reset cycle itself). The AHB-Lite address phase is still captured during reset
whenever ``i_hready`` is high. Such a transfer's data phase is held with
``o_hreadyout`` low until reset ends, and the transfer is then performed on
the reset state. A data phase that is still waiting when reset begins is held
in the same way, and its transfer is then performed from its start on the
reset state. This includes a data phase in the second cycle of an ERROR
response, which is then checked again on the reset state, so a ``BAD_ACCESS``
is answered ERROR again and an access refused with ``BUF_OWNED`` is performed.
A held read of an RX buffer starts its RAM read only when reset ends, so it
waits one cycle after reset. A transfer whose address phase is in the first
cycle after reset is taken normally. At power-up, ``i_hready`` must be high in
at least one reset cycle, which it is where the bus resets its data-phase
select, because the port keeps ``o_hreadyout`` low in reset and takes its
data-phase state from the bus only while ``i_hready`` is high. Reset ends any
window without a record or an event, clears the records and the poll filter,
and frees both buffers. RX buffer contents are not cleared.

Signal processing
-----------------

The acquisition, carrier-offset and channel estimation, SFD search,
demodulation and decoding units are specified in the receiver's
microarchitecture document, together with the exact use of the ``W_ACQ`` and
``W_CIR`` fields and the scales of the record's first-path, peak and
carrier-offset fields.

Signal level and Eb/N0
~~~~~~~~~~~~~~~~~~~~~~

The receiver's link figures are given at an Eb/N0 per PSDU bit, measured at
the ADC input on the complex baseband samples (998.4 MS/s) before
quantisation. The bit energy is the energy of the payload section divided by
the PSDU's bits:

``Eb = (sum over k of |s_k|^2) / (8 P)``

where ``s_k`` are the noise-free samples of the payload section alone, that
is every one of its ``6 S + 6`` data symbols with the RS parity and the tail
included, as far as their pulses reach, and ``P`` is the PSDU length in
bytes with its FCS. The preamble, SFD and PHR add nothing to ``Eb``.
``N0`` is the noise power per complex sample, ``E|n_k|^2``, so I and Q each
carry white Gaussian noise of variance ``N0/2``. A frame without a payload
has no Eb/N0 of its own, and a window of noise alone is specified by the
noise level of the frame it stands for.

Eb/N0 counts the parity and tail energy against the PSDU bits, so it
depends on the payload length and the payload symbol length. At Eb/N0 8 dB
a 20-byte beacon with 512-chip symbols in the 124.8 MHz mode gives a
preamble symbol an Es/N0 of 6.66 dB. The figures assume an ADC gain that is
fixed for the window, as a settled AGC leaves it, with an rms of 6 LSB in
each of I and Q over the preamble (signal and noise together), which leaves
a clean frame of any mode unclamped.

Carrier estimate
~~~~~~~~~~~~~~~~

After lock the receiver estimates the carrier offset from 24 pairs of
successive preamble symbols, summed over the taps that carry the path, and
refines it over the first half of the symbols of its first CIR. The SFD
unit's phase loop starts its frequency from the refined estimate. Its error
must stay within 0.03 turns per preamble symbol in 99% of locked windows in
the 512-chip, 124.8 MHz mode at Eb/N0 8 dB. The table gives the error against
the channel's offset over 1,000 windows in that mode, with carrier and clock
offsets drawn across +/-40 ppm, of which 999 locked (``make
test-rx-sync-estimate``). Every locked window counts. The refined estimate is
within the bound in 995 of the 999.

.. list-table::
   :header-rows: 1

   * - Estimate (turns per symbol)
     - Median
     - 90%
     - 99%
     - Largest
   * - first, from the products
     - 0.0067
     - 0.0172
     - 0.0290
     - 0.0573
   * - refined, as handed on
     - 0.0069
     - 0.0174
     - 0.0263
     - 0.0369

Lock to the first rake symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After lock the receiver places its symbol grid on the next preamble symbol,
takes 25 estimate symbols, forms the first CIR from the stored correlations
of the last 16 of them, and places the rake window. Every step runs on the
symbol grid, so the time from lock to the hand-over of the estimate is a
fixed 28.0 symbols in every payload mode. The first rake symbol is the next
symbol to start after the hand-over, so raking begins about 29 symbols after
lock. Lock itself comes later where a preamble symbol is weaker, and the
table gives the time from the first preamble symbol inside the window to the
hand-over, in symbols, over 100 windows a mode at Eb/N0 8 dB with the window
opened 4 symbols before the preamble (``make test-rx-sync-budget``).

.. list-table::
   :header-rows: 1

   * - Payload mode
     - Lock to hand-over
     - First symbol to hand-over, median
     - 99%
     - Largest
   * - 512 chips, 124.8 MHz
     - 28.0
     - 56.8
     - 88.8
     - 104.8
   * - 512 chips, 62.4 MHz
     - 28.0
     - 56.8
     - 56.9
     - 56.9
   * - 128 chips, 124.8 MHz
     - 28.0
     - 56.9
     - 56.9
     - 56.9
   * - 128 chips, 62.4 MHz
     - 28.0
     - 56.9
     - 56.9
     - 56.9

SFD rule
~~~~~~~~

The receiver finds the SFD by matching the soft values of the last nine
preamble-correlated symbols (the SFD and the preamble symbol before it)
against the pattern of the programmed polarity byte, and against every
alternative that could explain the same symbols: the bare preamble, the
pattern ending one to eight symbols later, and the preamble negated by a
slipped phase loop. The nine symbols must also reach half of the rake
response that the receiver predicts for its weights. The rule is given in the
receiver's microarchitecture document.

How reliably a byte is told from its alternatives depends on its distance,
the least number of the nine symbols in which its pattern differs from any
alternative. SFD symbol ``i`` is negated where bit ``i`` of the byte is set.
Of the 255 bytes that ``SFD`` accepts, 36 have distance 1, 91 distance 2, 105
distance 3 and 23 distance 4, among them the reset value 0x17 and 0x1B. A
byte of distance 1 cannot be told from its nearest alternative reliably at
the rake output of about 4 dB a symbol that the hardest mode gives at Eb/N0
8 dB, so you should choose a byte of distance 3 or 4.

The table gives the rule's outcome per distance in the 512-chip, 124.8 MHz
mode at Eb/N0 8 dB, with carrier and clock offsets drawn across +/-40 ppm,
over windows that locked and estimated with room for the search before the
SFD. A window is missed when it ends without an SFD or lost event, late or
early when the SFD is found at another symbol, and declared lost when the
lost-preamble check ends it while the beacon goes on. The 128-symbol rows
come from ``make test-rx-sync RX_SYNC_RUN_ARGS="+verilator+rand+reset+2
+verilator+seed+31 --rates 500 8 --rates-seed 1"`` and the same with
``--rates-seed 2``, the 1,024-symbol rows from ``--rates 150 8 --preamble
1024 --least-distance 3`` with ``--rates-seed 11`` and ``12``. The
specification's targets are, for 128-symbol preambles and bytes of distance
2 or more, at most 1% missed or misplaced, and for 1,024-symbol preambles and
bytes of distance 3 or more, at most 0.3% missed or misplaced, 0.3% early
and 0.2% declared lost. The measured rates miss both targets (Known issues).

.. list-table::
   :header-rows: 1

   * - Preamble
     - Distance
     - Locked windows
     - At its symbol
     - Missed
     - Late
     - Early
     - Declared lost
   * - 128
     - 1
     - 250
     - 216
     - 9
     - 10
     - 14
     - 1
   * - 128
     - 2
     - 250
     - 245
     - 2
     - 0
     - 0
     - 3
   * - 128
     - 3
     - 250
     - 243
     - 2
     - 1
     - 0
     - 4
   * - 128
     - 4
     - 249
     - 244
     - 2
     - 0
     - 2
     - 1
   * - 1,024
     - 3
     - 150
     - 146
     - 1
     - 0
     - 1
     - 2
   * - 1,024
     - 4
     - 150
     - 149
     - 0
     - 0
     - 0
     - 1

Lost preamble
~~~~~~~~~~~~~

From the first reload of its rake weights (32 summed symbols) on, the
receiver compares each rake output, projected on its tracked phase, with the
response predicted for the weights that raked it, and ends the window with
``SFD_TIMEOUT`` when the last 32 symbols together fall below half of it. The
prediction comes from the window sum at each reload, so no symbol after a
reload is needed and a cut of the air just before or after a reload is found
like any other. A beacon whose air stops before its SFD should end
``SFD_TIMEOUT`` within 40 symbols of the cut at Eb/N0 8 dB and above. In the
hardest mode at Eb/N0 8 dB, with the cut placed about 8 to 136 symbols after
the first rake symbol, around each of the first three reloads, 99 of 102
windows ended lost, 22.4 symbols after the cut at the median and 31.4 at the
latest. The other three found an SFD in the noise after the cut, one of them
with the cut before the first rake symbol, and would end ``PHR_ERROR``
(``make test-rx-sync RX_SYNC_RUN_ARGS="+verilator+rand+reset+2
+verilator+seed+31 --cuts 6 8 --rates-seed 31"``). How often a continuing
beacon is declared lost is given in the table of section SFD rule and counts
against the AWGN target.
