Test plan
=========

Verification rests on one C++ transaction-level model that turns a
descriptor and a TX buffer into the frame's chips and samples. It is written
from the interface specification alone. The top-level testbench drives the
block through an AHB-Lite bus-functional model, tags every lane-bus sample
with its absolute index, and compares every sample, record and enable with
the model. The hardest units also have testbenches of their own, and two
properties are proved formally. Every bench starts from random initial
state with assertions on, runs on fixed seeds under a cycle watchdog, and
ends with a line of the form ``N passed, M failed``.

Test targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Expected values from
   * - ``test-host``
     - AHB-Lite protocol, every register, push checks, queue, buffer
       ownership, narrow writes, record FIFO, flush, reset with the address
       phase captured in reset
     - the bench's own register model
   * - ``test-sched``
     - late rule and its boundary, lead need with high enables, go cycle and
       lane for every lane and phase, 40-bit wrap, AFE windows and merges,
       abort in the lead, reset in the countdown, slot frames on both
       candidates at the exact boundary and across the wrap with every
       jitter width, forced enables
     - the bench's own model of the timing rules
   * - ``test-fctrl``
     - arm, tags, records in arm order, abort in every phase of a frame,
       underrun, record backpressure, reset
     - the bench's own model of the tag and record rules
   * - ``test-preamble``
     - all 18 m-sequences, preamble lengths 16 and 1024, SFD patterns,
       backpressure, abort
     - the bench's own m-sequence generator and the reference model
   * - ``test-gearbox``
     - every start lane, every position of the 5-in-4 pattern, frame lengths,
       back-to-back frames, abort, underrun, reset
     - the bench's own placement model
   * - ``test-rs``
     - RS(63,55) blocks of 1 to 55 symbols with backpressure, zero syndromes
     - the bench's own RS encoder
   * - ``test-coding``
     - builder, RS, convolutional encoder and mapper together, all symbol
       lengths and burst modes, PSDU lengths 0 to 1023, header on and off,
       abort and reset
     - the bench's own bit-level chain and the reference model
   * - ``test-shaper``
     - both shapes, all phases, gains 0, 1, 32 and 63, worst-case patterns,
       back-to-back frames with new configurations, RMARKER and last tap
     - the bench's own output formula over the generated table
   * - ``test-sts``
     - AES-128 against FIPS-197 and random blocks, abort in every round;
       the STS generator for 1, 2 and 4 segments with backpressure and
       long stalls, abort in every part of the STS, restart under a new key,
       reset with a start in the first cycle after it
     - the bench's own AES and STS framing
   * - ``test-slot``
     - the slot sequence stepped every cycle over 10^6 slots of 100 us at
       +200, -200 and 0 ppm with jitter at its widest across 40-bit wraps,
       extreme periods and corrections, every jitter width, disable and
       re-enable, reset; the slot timer's step cycle, slot starts with
       nonzero low bits and across the wrap
     - closed form with 128-bit integers, the bench's own LFSR
   * - ``test-model``
     - the reference model against values known from the specification
     - the specification
   * - ``test-py``
     - model RS parity against galois and reedsolo, CRC and convolutional
       code against separate Python code, pulse spectra against SciPy, the
       STS keystream against the cryptography package's AES-CTR over all
       128 blocks for ten keys and IVs, slot starts against Python integers
     - galois, reedsolo, SciPy, cryptography, Python
   * - ``test-pulses``
     - SQNR of each section type from the table, bandwidths, no saturation
     - NumPy double-precision pulses
   * - ``test-top``
     - directed top-level cases, listed below
     - the reference model
   * - ``test-top-modes``
     - the test-mode cases of ``test-top`` alone, for the mutants of the
       test-mode unit
     - the reference model
   * - ``test-top-random``
     - 2,000 random schedules over every mode, lane, phase, timing mode
       (slot frames included) and wrap, every STS mode and segment count, with
       short preambles and payloads weighted
     - the reference model
   * - ``formal-gearbox``
     - unbounded, by chip position: every chip, zero chips included, leaves
       at its own sample slot and lane, none dropped, duplicated or moved, 5
       positions per 4 cycles, first chip on its lane, an empty FIFO at a
       chip's time ends that frame with no later chip of it, flags and frame
       parity, with the start parity driven as frame control drives it (tasks
       ``formal-gearbox-prove``, ``formal-gearbox-bmc`` and
       ``formal-gearbox-cover``)
     - proof
   * - ``formal-late``
     - a frame is emitted at exactly its time, on its lane, or is decided
       late and emits nothing, with free arm times, leads, distances, slot
       candidates, wraps, aborts and back-to-back arms of every timing mode,
       unbounded by k-induction at scaled sizes (tasks ``formal-late-small``
       with a 16-bit time and ``formal-late-lead`` with an 18-bit time and the
       shipped fixed lead, and ``formal-late-cover``)
     - proof

Top-level cases
---------------

The directed cases of ``test-top`` are modes (each symbol length and burst
mode), lanes_phases (every lane and phase, lane 4 with phase 15 included),
antenna_delay, immediate, time_wrap (a 40-bit wrap in mid-frame, reached by a
time load), late (too soon, in the past, behind a frame on the air),
late_boundary (one time unit either side of the threshold), back_to_back
(different buffers 2 us apart with a mode, shape and gain change queued),
back_to_back_long_lead (lo_en lead longer than the gap), abort_in_lead (a
frame 200 cycles away after an abort in a 4,000-cycle lead must be late),
queue_full_invalid, owned_buffer, time_load_busy, abort_mid_frame,
abort_overlap, flush, psdu_shapes (PHR-only blink, a final RS block of one
symbol, header on and off), long_payloads (330 bytes at 128-chip symbols and
1,023 bytes with header at 512-chip symbols), code_index, preamble_lengths, afe (leads and lags
of 0 and 4095, merged windows), reset (reset in mid-frame with a transfer in
the last reset cycle and in the first cycle after it, while another slave
drives ``i_hready``), sqnr_frame (a 1,000-symbol frame with an STS at full
gain, dumped for ``make sqnr``), bus (write and read bursts on one buffer
with BUSY beats), irq, registers, record_latency and meeting_requests.

The STS cases are sts_modes (each position with 1, 2 and 4 segments),
sts_long_preamble (four segments before the PHR after 1,024 preamble
symbols), sts_blink (an STS after a PHR-only blink), sts_wrap (a 40-bit wrap
inside the STS), sts_lane4_phase15, sts_abort (inside a segment and inside a
gap in both positions, then a frame under another key), sts_key_change,
sts_back_to_back (the 2 us target after an STS after the payload, with a
mode, shape, gain and key change queued and a 5 us lo_en lead) and
reset_sts. The slot cases are slot_enable, slot_drift (+200 and -200 ppm
with jitter), slot_candidates (the first slot late, then both late),
slot_wrap and slot_refused. The test-mode cases are cw, pn (both shapes,
two gains), repeat_on_time (an interval just above the airtime),
repeat_late, repeat_owned_buffer, repeat_flush, repeat_abort,
repeat_exit_armed, repeat_interval (below the airtime refused, at it
accepted), repeat_stop_sweep (a stop write and an abort at 16 consecutive
cycles around the repetition arms, with the release checked against the
last record or the stop) and reset_modes (reset in CW, PN and repeated-frame mode, each
followed by an access in the first cycle after reset).

The cases of requests that meet place the two requests in one cycle and in
the cycle either side of it, and check from an event whose cycle the
specification fixes that the meeting happened. They are push_meets_arm (a
push to a full queue before, in and after the arm of a slot frame held until
the slot timer offers its starts, the head frame on the late boundary so that
a later arm would move it to the next slot), time_load_meets_push (a
``TIME_LOAD`` in the arm cycle, two cycles after it and in the decision
cycle, behind at-time and immediate frames), w1c_meets_set (a W1C of
``DONE`` and ``LATE`` against a LATE record with ``o_irq`` sampled in every
cycle, and of ``RECORD_OVF`` against a record that finds the FIFO full with
``ERROR`` read in every cycle), rec_pop_meets_record (a ``REC_POP`` against
a record write with 3, 0 and 8 records held, the record count read in every
cycle and the records read back in order, where an empty FIFO keeps the new
record and a full one takes it in place of the popped head) and reset_full
(reset in mid-frame with the queue full, records held, the slot timer on and
interrupts pending, a ``REC_POP`` held over it and reads in the first cycle
after it). pn_stop_sweep_early leaves PN in each of the 64 cycles after the
entering write, and pn_stop_sweep_steady in 20 consecutive cycles about 400
cycles in and at three later points. Both check the start, the word count
against ``PN_STOP_BOUND``, every sample, the enables and ``TEST_CTRL``.

The register cases regs_random_1 to regs_random_4 send random register
traffic on the fixed seeds 101, 202, 303 and 404, 8,000 accesses each, and
predict every read value, every response and every ``ERROR`` bit from a
register model of their own, written from the register table and the push,
slot-timer and test-mode rules of the interface specification. The traffic
reads every register at every size and writes every writable one with
reserved bits set and fields out of range. It also sends narrow, unaligned,
too wide and unmapped accesses, writes to read-only registers, and writes
that the current state refuses, with IDLE and BUSY beats and transfers to
another slave in between. Descriptors are pushed with valid fields and with
one field out of range, to a full queue, in CW and PN mode and in
repeated-frame mode against the repetition interval. Every descriptor that is
taken lies far in the future, so no frame reaches the air. Abort and flush end
the frames with records, and the case fails if the lane bus, an enable or
``o_rmarker`` moves outside CW and PN. The slot timer is enabled on both sides
of each refusal limit, and the system time is loaded while idle and while
busy. Each case resets the block 2, 3, 8 or 4 times in mid-traffic. Some resets
hold an address phase in their last cycle, and the others have an access in the
first cycle after reset. regs_random_4 also lets the other slave insert wait
states. A read whose sampling cycle can see an internal event (a record, an
arm, the end of ``ABORT_HOLD`` or of a test mode) accepts the value on either
side of the event. Values that the specification leaves open are not checked.
A case also fails when any kind of outcome, such as ``PUSH_FULL`` or a taken
time load, has not come up.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - start on lane 4, phase 15
     - ``test-top``: lanes_phases; ``test-sched``
   * - a 40-bit time wrap in mid-frame
     - ``test-top``: time_wrap; ``test-top-random``; ``test-sched``
   * - a PHR-only blink
     - ``test-top``: psdu_shapes; ``test-coding``
   * - a final RS block of one symbol (42-byte PSDU)
     - ``test-top``: psdu_shapes; ``test-coding``
   * - an abort during the STS
     - ``test-top``: sts_abort; ``test-sts``; ``test-fctrl``
   * - exit from repeated-frame mode with a repeat armed
     - ``test-top``: repeat_exit_armed; ``test-fctrl``

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - Target of the requirements
     - Make target
   * - every RMARKER exact over 2,000 random schedules, timestamp equal
     - ``test-top-random``
   * - 10^6 slot starts bit for bit at +/-200 ppm
     - ``test-slot``
   * - a frame 2 us after the previous frame's last pulse starts on time with
       a mode, shape and key change queued
     - ``test-top``: sts_back_to_back
   * - SQNR of at least 40 dB at full gain over a 1,000-symbol frame
     - ``sqnr`` after ``test-top``

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs, one line each, as
old text, new text and the test that must catch it. ``make mutants`` applies
every row enabled for CI to its own copy of the tree and runs that test there.
A row counts as killed only when its test runs and fails, a cycle watchdog
included. The first 30 rows were drawn across the transmit path, and later
draws added rows from the STS generator, the slot timer, the test-mode unit
and the units that changed with them. A row whose line moved keeps its fault
at the line's new place. Two drawn rows have left the table: M26, whose line
in the scheduler was rewritten for slot frames, and M50, whose out-of-range
select in the test-mode unit does not build in slang or synthesis. Five
survivors are proved equivalent by eqy (``make equiv``), and two are waived
as equivalent with their reasons in the table.
