Microarchitecture
=================

The block is one clock domain. A frame descriptor goes from the host port's
queue into the frame context in ``al_frame_ctrl``, the scheduler decides
whether it can start on time, and the frame sources then fill an 8-word chip
FIFO that the gearbox drains at exactly 1.25 chips per cycle from the start
cycle on. The pulse shaper turns the chips into five samples a cycle.

.. code-block:: text

   AHB-Lite --> al_host_port --desc--> al_frame_ctrl --arm--> al_scheduler --go--> al_gearbox
                   ^   |                  |  ^   ^                 |                  |
                   |   +-- TX buffer --> frame_builder -> rs_enc -> conv_enc -> bpm_mapper
                   |                      |  |   +---- al_preamble_gen              |
                   +------ records -------+  +--> chip FIFO -----------------------+
                                                                                    v
                         al_afe_seq <-- rises --  al_scheduler     al_pulse_shaper --> lane bus
                             |  <------------- last tap -------------------+

The signal names below are the module ports. A pulse is high for one cycle.
``desc_t``, ``record_t``, ``chip_t``, ``chip_word_t``, ``sym_beat_t`` and
``coded_beat_t`` are defined in ``al_pkg``. Every valid/ready link transfers
a beat in a cycle in which both are high. A valid never falls and its data
never changes until the beat is taken, except on ``i_abort``.

Units and modules
-----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - host port
     - ``al_host_port`` over ``al_ahb_slave``, ``al_regfile`` (``al_irq_bank``),
       ``al_desc_queue``, ``al_txbuf``, ``al_status_fifo``; ``al_ram_sp``
   * - timebase and scheduler
     - ``al_timebase``, ``al_scheduler``
   * - frame control
     - ``al_frame_ctrl``
   * - poll trigger latch
     - ``al_poll_latch``
   * - coding chain
     - ``al_frame_builder``, ``al_rs_enc``, ``al_conv_enc``, ``al_bpm_mapper``
   * - preamble and SFD
     - ``al_preamble_gen``
   * - chip path
     - ``al_gearbox``, ``al_pulse_shaper``, ``al_coef_rom``
   * - AFE
     - ``al_afe_seq``
   * - STS generator
     - ``al_sts_gen`` over ``al_aes128``
   * - TDMA slot timer
     - ``al_slot_timer`` over ``al_slot_seq``
   * - test modes
     - ``al_test_modes``
   * - top
     - ``al_uwb_tx``

Shared interfaces
-----------------

Abort
~~~~~

``o_abort`` of the host port is a pulse in cycle ``c_a``. Every unit that
holds frame state takes it as ``i_abort`` and is idle in cycle ``c_a + 1``.
The frame sources drop their outputs in ``c_a``, the chip FIFO is emptied,
and the gearbox places no chip from ``c_a + 1`` on, so nothing reaches the
lane bus from cycle ``c_a + PIPE``.

Host port (``al_host_port``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - AHB-Lite ports and ``o_irq``
     - as at the top level
   * - ``i_time[39:0]``
     - system time, for ``SYSTIME_LO``
   * - ``o_time_load``, ``o_time_load_value[39:0]``
     - high in the data-phase cycle of a taken ``TIME_LOAD`` write
   * - ``i_tx_busy``
     - frame control has a frame armed, deciding or in flight
   * - ``o_abort``
     - abort pulse in ``c_a``
   * - ``o_desc_valid``, ``o_desc`` (``desc_t``)
     - queue head, a registered value
   * - ``i_desc_pop``
     - the head leaves the queue in this cycle (``c_arm``)
   * - ``o_seq[7:0]``
     - ``SEQ_NEXT``, taken by frame control in the pop cycle
   * - ``i_rec_valid``, ``i_rec`` (``record_t``), ``o_rec_ready``
     - completion records from frame control; accepting one releases the reference on ``i_rec.buffer``
   * - ``i_underrun``
     - pulse, sets ``ERROR.UNDERRUN``
   * - ``i_afe_en[2:0]``
     - enable outputs, for ``STATUS``
   * - ``i_buf_rd_en``, ``i_buf_rd_sel``, ``i_buf_rd_addr[7:0]``, ``o_buf_rd_data[31:0]``
     - frame builder read port; data in the cycle after ``i_buf_rd_en``
   * - ``o_slot_enable``, ``o_slot_disable``, ``o_slot_cfg`` (``slot_cfg_t``)
     - pulses in the data-phase cycle of a taken ``SLOT_CTRL`` write, with the slot registers
   * - ``i_slot_next[39:0]``, ``i_slot_count[23:0]``
     - first offered slot start and its index, for ``SLOT_NEXT_LO`` and ``SLOT_NEXT_HI``
   * - ``i_slot_pending``
     - frame control holds a slot frame that is armed and not yet decided
   * - ``o_test_mode`` (``test_mode_e``)
     - ``TEST_CTRL.MODE``, registered, changed in the cycle after the data phase
   * - ``o_test_cw[7:0]``, ``o_test_pn_seed[14:0]``, ``o_test_pn_shape``, ``o_test_pn_gain[5:0]``, ``o_repeat_interval[31:0]``
     - test registers as taken at entry
   * - ``i_test_active``, ``i_repeat_active``
     - CW or PN still running, and the repeat context still held; with ``o_test_mode`` they make ``TEST_CTRL.ACTIVE``
   * - ``i_release``, ``i_release_buffer``
     - drops one reference on a buffer without a record (the end of repeated-frame mode)
   * - ``i_seq_take``
     - a frame or repetition is armed: ``SEQ_NEXT`` advances
   * - ``o_push_response``, ``o_flush``
     - a taken push of a response descriptor, and the flush applied in ``c_a``, for the trigger latch
   * - ``i_response_active``
     - a response is queued or armed: ``STATUS.RESPONSE``, and a response push is refused with ``RESPONSE_BUSY``

The transmitter is busy when the queue is not empty, ``i_tx_busy`` is high
or ``TEST_CTRL.ACTIVE`` is 1. A record with ``keep`` set leaves its buffer
reference in place. Every word write to ``DESC_PUSH`` from the entry into
repeated-frame mode until a push is accepted is held for
``REPEAT_PUSH_WAIT`` cycles, in which the register file computes the
staged descriptor's airtime in a short pipeline, because the division of the
symbol count into RS blocks does not fit one cycle. ``CTRL.ABORT`` in
repeated-frame mode also clears ``o_test_mode``.
The push checks run in the data-phase cycle on the staged registers. The
response block check compares ``OFFSET + 14`` with ``PSDU_LEN`` in 11 bits,
so a PSDU length of 0 fails it without a separate test, and the
``RESPONSE_BUSY`` check reads ``i_response_active``, which is a register of
the trigger latch, so it adds no path from the queue.
Flush is handled inside the host port: it drops the queue entries, writes
their FLUSHED records and releases their references. Records from frame
control and from a flush share the record FIFO; frame control waits on
``o_rec_ready``.

The AHB-Lite slave ``al_ahb_slave`` serves the receiver's host port as well.
It ignores ``HBURST`` and ``HPROT``, hands the write data to the register file
and checks that no host write reaches an owned buffer.

The interrupt status, interrupt enable and error registers are held in
``al_irq_bank``, which the receiver's register file uses with its own widths
(``IRQ_W``, ``ERR_W``). A status or error bit is set by its event and cleared
by a written one, and an event wins over a clear in the same cycle. ``o_irq``
is a register, high while a status bit and its enable are both set.

Timebase (``al_timebase``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_load``, ``i_load_value[39:0]`` and ``o_time[39:0]``. ``o_time`` is a
register, 0 in the first cycle after reset. It reads ``i_load_value`` with
bits 3:0 cleared in the cycle after ``i_load``, and otherwise adds 80 each
cycle. The top level registers it once more for its own ``o_time`` port, the
beacon receiver's ``i_time``.

Scheduler (``al_scheduler``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_time[39:0]``
     - system time
   * - ``i_arm``, ``i_arm_desc`` (``desc_t``)
     - pulse in ``c_arm`` with the descriptor that is armed
   * - ``i_arm_poll_time[39:0]``, ``i_arm_cancel``
     - the latched ``T_p`` and cancel of a response, taken in ``c_arm``
   * - ``i_slot_cand`` (``slot_cand_t [1:0]``)
     - the two offered slot starts, taken in ``c_arm`` for a slot frame
   * - ``i_afe_high[2:0]``, ``i_afe_high_cycles[2:0][11:0]``
     - each enable's output in this cycle and ``h_e``
   * - ``i_abort``
     - abort
   * - ``o_decide``, ``o_late``, ``o_t_r[39:0]``, ``o_phase[3:0]``
     - pulse in ``c_dec`` with the late decision, ``T_r`` and ``T_first mod 16``;
       for a slot frame the chosen candidate's, or the second one's when late
   * - ``o_busy``
     - from ``c_arm`` until the cycle of the frame's ``c0``, or ``c_dec`` for a late frame
   * - ``o_go``, ``o_go_lane[2:0]``
     - pulse in cycle ``c0 - PIPE``, with the lane of tap 0 of the first chip
   * - ``o_afe_rise[2:0]``
     - pulse per enable in cycle ``max(c0 - lead_e, c_dec + 1) - 1``, only for a frame that is not late

All 40-bit arithmetic is split so that no path holds more than one 40-bit
add or compare. The countdown holds ``d`` for the current cycle and compares
it against precomputed thresholds: ``o_go`` when ``d - PIPE*80`` lies in
``[0, 80)``, ``o_go_lane = (d - PIPE*80) >> 4``, and each rise when ``d``
lies in ``[(lead_e + 1)*80, (lead_e + 2)*80)``, or in ``c_dec`` when that
point has passed. ``(R + 8) * 32512`` is ``((R + 8) << 15) - ((R + 8) << 8)``.

Both slot candidates run through the arm pipeline side by side, and an
at-time frame uses the same path with its scheduled time as both starts and
no jitter. The arm cycle only registers the starts, jitters, offset and
antenna delay. Stage 1 forms the 34-bit sum of offset, jitter and antenna
delay and each start minus the decision time, stage 2 each ``T_r`` and its
distance, and stage 3 each distance minus the preamble span. The decision
cycle applies the late rule to both candidates with one need ``N``, and the
chosen candidate drives ``o_t_r``, ``o_phase``, the countdown and the rises.

A response keeps its delay ``D`` as the start and runs beside the at-time
path on registers of its own, so the at-time adders are unchanged. Stage 1
forms the antenna time ``T_p + D`` and ``T_p - T_antd``, and stage 2 the
distance of the lane-bus RMARKER time ``T_p + D - T_antd`` from the decision
time and its phase. Stage 3 takes that distance in place of the candidate's
before it subtracts the preamble span, and ``o_t_r`` gives the antenna time.
The two full-width adds are split into 20-bit halves with a carry select,
because a single 40-bit add of two registers missed the clock by up to 48 ps
in synthesis. A cancelled response is forced late in the decision cycle, so
it starts no countdown and raises no enable.

AFE sequencer (``al_afe_seq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_rise[2:0]``
     - from the scheduler; opens a window of the newest frame in the next cycle
   * - ``i_afe`` (``afe_timing_t [2:0]``)
     - the frame context's leads and lags; each lag is taken at its rise
   * - ``i_last_tap``
     - in the cycle ``c31`` of a frame, from the shaper
   * - ``i_abort``
     - abort
   * - ``i_force``
     - test modes: every enable is high in the cycle after ``i_force``
   * - ``o_tx_en``, ``o_pa_en``, ``o_lo_en``
     - enable outputs, from flops
   * - ``o_high[2:0]``, ``o_high_cycles[2:0][11:0]``
     - output state and ``h_e`` of the current cycle

Each enable keeps up to two windows, the frame on the air and the one armed
behind it. ``i_last_tap`` ends the older open window, whose enable then stays
high for ``lag`` more cycles. On abort every open window that has not seen its
``i_last_tap`` counts its lag from ``c_a + ABORT_TAIL``, and ``i_last_tap`` is
ignored from ``c_a`` to ``c_a + ABORT_TAIL``.

Frame control (``al_frame_ctrl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_desc_valid``, ``i_desc``, ``o_desc_pop``, ``i_seq[7:0]``
     - queue head, pop in ``c_arm``, sequence number
   * - ``i_abort``
     - abort
   * - ``o_tx_busy``
     - a frame is armed, deciding, in the chip path, or has an unwritten record
   * - ``o_arm``, ``o_arm_desc``, ``o_arm_poll_time[39:0]``, ``o_arm_cancel``
     - to the scheduler, in ``c_arm``
   * - ``i_decide``, ``i_late``, ``i_t_r[39:0]``
     - from the scheduler
   * - ``o_ctx`` (``desc_t``), ``o_ctx_seq[7:0]``, ``o_ctx_t_r[39:0]``
     - frame context, registered in ``c_arm``, stable until the next arm; ``o_ctx_t_r`` is a
       response's ``T_p + D`` (and the timestamp of a frame aborted before its decision)
   * - ``i_poll_ready``, ``i_poll_cancel``, ``i_poll_time[39:0]``
     - the trigger latch holds an outcome, whether it is a cancel, and ``T_p``
   * - ``o_response_arm``, ``o_response_done``
     - a response leaves the queue in ``c_arm``; its record is written
   * - ``o_src_start``
     - pulse to the preamble generator, the frame builder and the mapper, after a decision that is not late
   * - ``i_pre_chips``, ``i_pre_valid``, ``i_pre_last``, ``o_pre_ready``
     - preamble and SFD words
   * - ``i_map_chips``, ``i_map_valid``, ``i_map_last``, ``o_map_ready``
     - PHR and payload words from the mapper
   * - ``i_sts_chips``, ``i_sts_valid``, ``i_sts_last``, ``o_sts_ready``
     - STS words
   * - ``i_test_hold``
     - CW or PN is running: nothing is armed
   * - ``i_slot_ready``, ``o_slot_pending``
     - the slot timer offers its starts; a slot frame is armed and undecided
   * - ``i_repeat_mode``, ``i_repeat_interval[31:0]``
     - ``TEST_CTRL.MODE`` is 3, and the interval taken at entry
   * - ``o_repeat_active``, ``o_release``, ``o_release_buffer``
     - the repeat context is held; its buffer reference is dropped without a record
   * - ``o_seq_take``
     - pulse in every arm cycle, repetitions included
   * - ``o_go_parity``
     - parity of the next frame to start, for a gearbox start on an empty FIFO
   * - ``o_cw`` (``chip_word_t``), ``o_cw_valid``, ``i_cw_ready``
     - chip FIFO head to the gearbox
   * - ``i_frame_done``, ``i_frame_done_parity``
     - from the shaper, in ``c31`` of a frame
   * - ``i_underrun``, ``i_underrun_parity``
     - from the gearbox
   * - ``o_rec_valid``, ``o_rec``, ``i_rec_ready``
     - completion records, with ``keep`` on a repetition's record that does not release its buffer

The chip FIFO is 8 words deep. Frame control sets ``first`` on the first
preamble word, ``rmarker`` on the first mapper word, ``last`` on the mapper's
last word and ``parity`` on every word of the frame. The parity toggles for
every frame that starts (late frames do not count), and a frame end is taken
only with the parity of the oldest started frame. The next frame is armed
in the cycle after the last word of a frame enters the FIFO (or after a late
decision). Each armed frame pushes a tag into an 8-entry tag FIFO at its
decision; records are written from the tag FIFO head in arm order. A LATE tag
is written as soon as it reaches the head. An abort writes every tag as
ABORTED (LATE tags stay LATE), ignores ``i_frame_done`` and blocks arming for
``ABORT_HOLD`` cycles.

The section sequence is preamble and SFD, then the STS when it comes before
the PHR, then the mapper's PHR and payload, then the STS when it comes last.
``rmarker`` goes on the first word after the SFD and ``last`` on the last
word of the last section, whichever source sends it.

In repeated-frame mode the first descriptor armed from the queue stays in the
frame context as the repeat context. Each later repetition is armed from it
by frame control itself, as an at-time frame with ``T_s`` set to its
``T_r(k)`` and no antenna delay, and takes a new sequence number. Tags of
repetitions carry ``repetition``, so their records carry ``keep``, except the
last one after a stop request, which releases the buffer. When nothing is left
to record at the stop, ``o_release`` drops the reference instead, in the
first cycle that frame control sees the stop, and ``o_repeat_active`` stays
high through the cycle after the release. The ``keep`` of a record follows
the stop of each cycle, also while the record is held back by flush records
or a full record FIFO, so the last record releases the buffer in the cycle
it is written. A held record can therefore drop ``keep``, but it does not
take it back, and its other fields stay as offered. The late check of the
repetition arm rule is registered, and the decided ``T_r`` is registered
before the interval is added, because that path runs on into the
scheduler's first add. ``o_slot_pending`` is high from
the cycle after a slot frame's arm through its decision cycle.

A response at the queue head is armed only while ``i_poll_ready`` is high, so
the queue behind it waits. In ``c_arm`` frame control forms ``T_p + D`` for
the timestamp of an abort before the decision, in the adder that serves
``T_s + T_antd`` for an at-time frame, and marks the tag with ``response``
and, for a cancel, ``no_poll``. A cancel is decided late by the scheduler, so
its tag takes the LATE path through the tag FIFO, and the record shows
``NO_POLL`` with timestamp 0 in place of LATE. ``o_response_done`` is the
cycle the response's record is written, which ends its response state.

Poll trigger latch (``al_poll_latch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_poll_valid``, ``i_poll_match``, ``i_poll_time[39:0]``, ``i_poll_cfo[11:0]``
     - the receiver's window outcome, as at the top level
   * - ``i_push``, ``i_flush``
     - ``o_push_response`` and ``o_flush`` of the host port
   * - ``i_arm``, ``i_done``
     - ``o_response_arm`` and ``o_response_done`` of frame control
   * - ``o_ready``, ``o_cancel``, ``o_poll_time[39:0]``, ``o_poll_cfo[11:0]``
     - the latched outcome
   * - ``o_active``
     - a response is queued or armed

The latch keeps two state bits, ``queued`` (from the cycle after the push to
the arm or a flush) and ``armed`` (from the arm to the record). An outcome is
taken only while ``queued`` is set and nothing is held, so an outcome in the
push cycle itself is never taken and every later one is ignored. A push
clears the held outcome. The held trigger fields do not change while the
response is armed, so the frame builder reads ``T_p`` and the estimate
directly from the latch.

Preamble generator (``al_preamble_gen``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_start``, ``i_abort``, ``i_code_index[4:0]``, ``i_preamble_len[10:0]``,
``i_sfd_pol[7:0]`` (from the context, stable from start to last word), and
the word stream ``o_chips`` (``chip_t [3:0]``), ``o_valid``, ``o_last``,
``i_ready``. One word a cycle; ``o_last`` marks the last SFD word.

Coding chain
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
   * - ``al_frame_builder``
     - ``i_start``, ``i_abort``, ``i_ctx``, ``i_seq``, ``i_poll_time``, ``i_t_r``, ``i_poll_cfo``; read port ``o_buf_rd_en``, ``o_buf_rd_sel``,
       ``o_buf_rd_addr[7:0]``, ``i_buf_rd_data[31:0]``; output ``o_sym`` (``sym_beat_t``),
       ``o_valid``, ``i_ready``
   * - ``al_rs_enc``
     - ``i_abort``; ``i_sym``, ``i_valid``, ``o_ready``; ``o_sym``, ``o_valid``, ``i_ready``
   * - ``al_conv_enc``
     - ``i_abort``; ``i_sym``, ``i_valid``, ``o_ready``; ``o_coded`` (``coded_beat_t``), ``o_valid``, ``i_ready``
   * - ``al_bpm_mapper``
     - ``i_start``, ``i_abort``, ``i_sym_len``, ``i_burst_mode``, ``i_scr_seed``, ``i_blink``
       (PSDU length 0); ``i_coded``, ``i_valid``, ``o_ready``; ``o_chips`` (``chip_t [3:0]``),
       ``o_valid``, ``o_last``, ``i_ready``

With ``resp_enable`` in the context, the builder loads the 12-byte response
block into a shift register at ``i_start`` and counts PSDU bytes down from
``resp_offset``. From then on it takes the block's low byte in place of the
buffer byte for 12 bytes, while the buffer words are still read and consumed,
so the CRC and the symbols see the block and the buffer reads do not change.

The builder emits the 4 PHR symbols (``phr`` set, ``block_last`` and
``section_last`` on the fourth), then the payload symbols with ``block_last``
on the last data symbol of every block and ``section_last`` on the last one.
The RS encoder passes data symbols through and appends 8 parity symbols after
each ``block_last``, moving ``section_last`` to the last parity symbol of the
section. The convolutional encoder emits one coded pair per input bit, LSB of
each symbol first, then six tail pairs, with ``section_last`` on the last
tail pair. The mapper emits ``Ls/4`` words per coded pair.

Gearbox (``al_gearbox``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_cw``, ``i_cw_valid``, ``o_cw_ready``
     - chip FIFO head
   * - ``i_go``, ``i_go_lane[2:0]``
     - start of the frame at the FIFO head
   * - ``i_abort``
     - abort
   * - ``o_slots`` (``chip_t [4:0]``)
     - chip whose tap 0 falls on lane ``l`` of this cycle, or zero
   * - ``o_frame_start``
     - the first chip of a frame is in ``o_slots``
   * - ``o_rmarker``, ``o_rmarker_lane[2:0]``
     - the RMARKER chip is in ``o_slots``
   * - ``o_last``, ``o_last_lane[2:0]``, ``o_last_parity``
     - the frame's last chip is in ``o_slots``
   * - ``o_underrun``, ``o_underrun_parity``
     - pulse when a started frame needs a word and the FIFO is empty; the frame ends there, with ``o_last`` on the first missing slot

``i_go_parity`` gives the parity of the frame that ``i_go`` starts. The
gearbox reads it only when the FIFO is empty at the go, so that an underrun
at the start cycle ends that frame and no other.

``i_go`` in cycle ``c`` puts chip 0 in ``o_slots[i_go_lane]`` in cycle
``c + GEARBOX_LATENCY``; every following chip is four lanes later. A frame's
words wait at the FIFO head until its ``i_go``. After an underrun the gearbox
itself drops the rest of the starved frame's words, up to its ``last`` word or
the next ``first`` word.

Pulse shaper (``al_pulse_shaper``, ``al_coef_rom``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_load``, ``i_phase[3:0]``, ``i_shape``, ``i_gain[5:0]``
     - in ``c_dec`` of a frame that is not late: the next frame's configuration, copied during its lead
   * - gearbox outputs
     - ``i_slots``, ``i_frame_start``, ``i_rmarker``, ``i_rmarker_lane``, ``i_last``, ``i_last_lane``, ``i_last_parity``
   * - ``o_dac[4:0][7:0]``
     - lane bus, registered
   * - ``o_rmarker``, ``o_rmarker_lane[2:0]``
     - the lane-bus cycle carrying tap 0 of the RMARKER chip
   * - ``o_last_tap``, ``o_last_tap_parity``
     - the lane-bus cycle ``c31`` carrying tap 31 of the frame's last chip

A slot in cycle ``c`` reaches the lane bus as tap 0 in cycle
``c + SHAPER_LATENCY``. The shaper keeps the active frame's phase row, shape
and gain until that frame's last tap, and swaps in the loaded row at
``i_frame_start``. The gain travels down the pipeline with its samples, so
the tail of a frame keeps its own gain. Two timing rules follow from the lead
time and are asserted: ``i_frame_start`` comes at least 10 cycles after
``i_load``, and at a frame start in cycle ``c`` the previous frame's last
chip lies at sample ``5c - 32`` or earlier.

In test modes the shaper output register takes ``i_cw_en`` and
``i_cw_sample[7:0]``: in the cycle after ``i_cw_en`` every lane carries the
sample instead of the shaped output.

``al_coef_rom`` reads four taps per address: ``i_shape``, ``i_phase[3:0]``
and ``i_group[2:0]`` give ``o_coef[3:0][9:0]``, taps ``4 i_group`` to
``4 i_group + 3``. The shaper copies a phase row in eight reads during the
lead.

STS generator (``al_sts_gen``, ``al_aes128``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``al_sts_gen`` takes ``i_start`` (the source start of a frame with an STS),
``i_abort``, ``i_key[127:0]``, ``i_iv[95:0]`` and ``i_segments[1:0]`` from the
frame context, and offers the STS as chip words on ``o_chips``, ``o_valid``,
``o_last`` and ``i_ready``. It runs ``al_aes128`` on ``{IV, j}``, keeps the
block in use and the next one, and can offer a word every cycle. AES byte 0
is bit 127:120 of every 128-bit vector. ``al_aes128`` (``i_start``, ``i_key``,
``i_block``, ``o_busy``, ``o_done``, ``o_block``, ``i_abort``) is iterative,
with one round a cycle and the key schedule computed alongside the rounds, so
a block takes 11 cycles and a new start is taken in the done cycle. The next
block waits in the encryptor's output register, which holds it until the
next start, so no separate reserve register is needed. The first STS word is
offered two cycles after ``i_start``, and the generator reads the key and IV
at every block start, which relies on the frame context holding them until
the last word.

TDMA slot timer (``al_slot_timer``, ``al_slot_seq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``al_slot_seq`` holds ``(S, F)``, the jitter LFSR and a short look-ahead of
slot starts. ``i_enable`` with ``i_cfg`` starts it at slot 0 and forms the
step in a serial multiply, ``o_ready`` rises exactly ``SLOT_READY_LATENCY``
cycles later, and ``i_step`` moves it on one slot, at most once a cycle.
``o_cand[0]`` and ``o_cand[1]`` are ``(S_k, J_k)`` and ``(S_{k+1}, J_{k+1})``,
and ``o_count`` is ``k``. All three read 0 while ``o_ready`` is low, and an
enable while the sequence runs restarts it at slot 0. The step is formed by a
one-bit-a-cycle multiply of ``P`` by ``2^32 + c`` (33 cycles), and each
advance of the look-ahead is a 32-bit fraction add and a 40-bit add with the
fraction's registered carry. ``al_slot_timer`` compares the system time with
``o_cand[0]`` and steps the sequence, so that the next pair is offered
``SLOT_STEP_LATENCY`` cycles after the time reaches the slot start. Its unit
testbench drives ``i_step`` of the sequence directly, once a cycle.

Test modes (``al_test_modes``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``al_test_modes`` sits between frame control and the gearbox and between the
scheduler and the shaper's load. Outside CW and PN it passes the chip FIFO
head, ``go`` and the shaper load through. In PN it offers its own chip words
(``first`` on the first, ``last`` on the last), issues the shaper load with
phase 0 and the test shape and gain, and a ``go`` on lane 0 so that the first
chip reaches the lane bus ``PN_START_DELAY`` cycles after the entering write.
It holds the frame's abort away from the gearbox while PN runs, swallows the
PN frame's last tap so that frame control sees no frame end, and drives
``i_force`` of the AFE sequencer and the shaper's CW override. ``o_hold``
stops frame control from arming while CW or PN runs, and ``o_active`` feeds
``TEST_CTRL.ACTIVE``.

RAM wrapper (``al_ram_sp``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Parameters ``WIDTH`` and ``DEPTH``; ports ``i_clk``, ``i_en``, ``i_we``,
``i_addr``, ``i_wdata``, ``o_rdata``. A read returns data in the next cycle;
``o_rdata`` is undefined after a write. Up to 4,096 bits it is a flop array.
Above that it instantiates the ASAP7 one-port macro of that shape, with its
own simulation model in the testbench tree.

Assertions
----------

Every module ends with its checks in a block that synthesis leaves out
(```ifndef SYNTHESIS``), and the same modules serve both blocks. Write each
concurrent assertion with a plain expression as its consequent: one
``$stable`` term a property, and no repetition (``[* N]``) or ``until`` after
the implication. Where a rule spans a window after an event, count the window
in a small register inside the check block and assert the rule while the
count runs, as ``a_arm_hold`` in frame control and ``a_last_spacing`` in the
pulse shaper do. The simulator runs a design with any of those forms in a
general engine that is 10 to 15 times slower, so one such assertion slows
every test of the block that holds it. A repetition in the antecedent and a
fixed delay (``##N``) are fine.
