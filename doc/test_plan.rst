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
       phase captured in reset, a write cancelled by IDLE in the second cycle
       of an ERROR from this block or from the other slave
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
       underrun, record backpressure, reset, repeat stops with the last
       record held back (stop before its first offer, while it is held and
       in its write cycle, and a reset after the stop)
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
       short preambles and payloads weighted, and some lone frames cut by a
       reset. The run fails when no reset has come up over all seeds.
     - the reference model
   * - ``formal-gearbox``
     - unbounded, by chip position: every chip, zero chips included, leaves
       at its own sample slot and lane, none dropped, duplicated or moved, 5
       positions per 4 cycles, first chip on its lane, an empty FIFO at a
       chip's time ends that frame with no later chip of it, flags and frame
       parity, with the start parity driven as frame control drives it (tasks
       ``formal-gearbox-prove``, ``formal-gearbox-bmc`` to depth 30 and
       ``formal-gearbox-cover``, 13 cover points to depth 30)
     - proof
   * - ``formal-late``
     - a frame is emitted at exactly its time, on its lane, or is decided
       late and emits nothing, with free arm times, leads, distances, slot
       candidates, poll times, cancels and reply delays, wraps, aborts and
       back-to-back arms of all four timing modes, and a cancelled response
       is decided late with no start and no enable rise, unbounded by
       k-induction at scaled sizes (tasks ``formal-late-small`` with a 16-bit
       time and ``formal-late-lead`` with an 18-bit time and the shipped fixed
       lead), with 19 cover points to depth 30 in ``formal-late-cover`` (14)
       and ``formal-late-cover_response`` (5)
     - proof
   * - ``budgets``
     - every net between the two blocks (``o_time``, ``o_tx_en``,
       ``o_poll_*`` and the bus's ``hready`` through the system bench's
       decoder) has a minimum output delay of minus the largest minimum input
       delay of its loads in the two constraint files, and every line and
       port pattern of both files is read
     - the constraint files and the port lists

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
of 0 and 4095, merged windows), sqnr_frame (a 1,000-symbol frame with an STS
at full gain, dumped for ``make sqnr``, which ``test-top`` deletes before it
runs), bus (write and read bursts on one
buffer with BUSY beats), irq, registers, record_latency and meeting_requests.

The reset cases are reset, reset_owned_write, reset_other_slave,
reset_wait_read, reset_wait_buffer, reset_sts, reset_full and, among the
test-mode cases, reset_modes and reset_wait_push. In reset, a reset in
mid-frame holds a ``SEQ_NEXT`` write presented in its last cycle, and a
``DESC_PUSH`` held the same way gets the ``PUSH_INVALID`` ERROR of the reset
staging values. In reset_owned_write, a write to the TX buffer of the frame
that the reset cuts is held over the last reset cycle and completes OKAY,
and a read in the first cycle after returns the word, which the next frame
sends. In reset_other_slave, another slave holds ``i_hready`` low for one or
three wait states over the last reset cycles, and the block takes the
``SYSTIME_LO`` read behind it when that data phase ends, in the last reset
cycle or the first after. The time the read returns (0 or 80) fixes the cycle
of its data phase. In reset_wait_read, a reset of 1 or 4 cycles begins in the
wait state of a buffer read that meets a write. The read must then complete
with the written word in the second cycle after reset, because its RAM read
starts only when reset ends. In reset_wait_buffer, a reset begins in the wait state
of a byte or halfword buffer write, which is then performed with its wait
state again, and a read shows that only its byte lanes changed. Wherever a
register transfer is held over reset, it must be performed in the first cycle
after it and the next address phase must be taken in that cycle (the second
cycle of an ERROR response instead).

The cases ahb_error_cancel and ahb_other_error_cancel cancel a transfer in
the second cycle of an ERROR response, as AHB-Lite allows. In
ahb_error_cancel the ERROR is the block's own, to a write of the unmapped
address 0x08C (in one step a read of 0x7FC). In ahb_other_error_cancel it
comes from another slave while ``i_hsel`` is low, in one step after two wait
states. The transfer waiting behind the ERROR is a write or read of
``D_TAG`` or a word access to a TX buffer. In the second ERROR cycle the bus
model drives HTRANS IDLE, with the address and control unchanged or moved (a
word write of ``D_TIME_LO``, a halfword write of the other buffer, a byte
read of an unmapped address), and then presents the transfer again in the
next cycle or drops it. Each step checks that the IDLE falls in the second
ERROR cycle and the next address phase in the cycle after it. Neither the
cancelled transfer nor the IDLE may change ``D_TAG``, ``D_TIME_LO`` or the
buffer words, and a transfer presented again must complete OKAY with its
effect read back. ``ERROR`` must hold ``BAD_ACCESS`` alone after the block's
own ERROR and read 0 after another slave's, with ``IRQ_STATUS.ERROR`` and the
enabled ``o_irq`` following it. Three more steps place the ERROR and the
cancel in the first two cycles after reset, a reset in the cycle after the
cancel, and a reset from the second ERROR cycle on. In the second of these
the transfer presented again waits through the reset and is taken in the
first cycle after it. In the third the block's own ERROR transfer is held
through the reset and answered with ERROR again after it, so the cancel
follows in that second ERROR cycle, while another slave's ERROR ends as
usual.

At every reset the bench checks that ``o_hreadyout``, ``o_hresp`` and
``o_hrdata`` are low from the first reset cycle and that every other
output, ``o_rmarker_lane`` and ``o_time`` included, is low from the second.
``o_time`` must read 0 in the first two cycles after reset and then the
system time of the previous cycle. The register cases follow time loads only
in their own model, so they check ``o_time`` in and just after reset.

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
last record or the stop), repeat_release_behind_flush (a blink repeated at
exactly its airtime with three descriptors on buffer 1 queued behind it, and
a flush with a stop write two cycles later swept from 48 cycles before to 3
after the lane-bus cycle of a repetition's last sample, at every cycle for
repetition 0 and at every fourth cycle below 12 before it for repetition 2.
``STATUS`` is read in each remaining cycle until ``ACTIVE`` falls. The first
read that counts the repeated descriptor's last record must show buffer 0
free with ``ACTIVE`` still set, and buffer 1 must be free once the three
FLUSHED records are written. Two further runs of each point write buffer 0
with the address phase in the release cycle, which must get ERROR with
``BUF_OWNED``, and in the cycle after it, which must get OKAY. The case fails
unless some point writes SENT, three FLUSHED and a last LATE record in that
order), reset_modes (reset in CW, PN and repeated-frame mode, each
with a transfer held over the last reset cycle and an access in the first
cycle after reset) and reset_wait_push (a reset of 1 to 3 cycles in each of
the four wait states of a repeated push, which is then answered at once with
the ``PUSH_INVALID`` ERROR of the reset staging values, the mode left and the
queue empty, and the mode used again afterwards).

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
Beside the rows, it runs every test that the rows name once on an unchanged
copy, built the same way. A row counts as killed only when its test fails on
the mutated copy, a cycle watchdog included, and passed on the unchanged copy.
A build error or a wall-clock time-out of a mutated copy is no kill, and a
test that stops before its summary kills only when its bench had printed a
case heading or a line stamped with a cycle and then reported a failure. When a
test fails, times out, runs no cases or does not build on the unchanged copy,
each row that names it is reported as undecided with the reason, and the run
fails. The test field is a make command line, so a row can set make variables
after its target, and ``MUTANT_ROWS`` (row ids, comma-separated) runs only the
rows given. The first 30 rows were drawn across the transmit path, and later
draws added rows from the STS generator, the slot timer, the test-mode unit
and the units that changed with them. A row whose line moved keeps its fault
at the line's new place. Rows M85 to M89 were drawn, with the draw's
``--since`` option, only from the lines that the move of the search's
memories into macros added or changed, where read and write enables count as
control. Rows M90 to M101 were drawn in the same way from the lines of the
poll response, and M102 to M109 from those of the second synchronisation
revision. Four drawn rows have left the table: M26, whose line in the
scheduler was rewritten for slot frames, M50, whose out-of-range select in
the test-mode unit does not build in slang or synthesis, M73, whose line in
the RS decoder is gone, and M10, whose line in the register file was
rewritten for the response push check. In CI six survivors are proved
equivalent by eqy (M14, M15, M18, M38, M41 and M75), M83 by a property proof
(``make equiv-M83``), and two are waived as equivalent with their reasons in
the table (M03 and M09). M84 and M104 run outside CI, by eqy (``make
equiv-M84`` and ``make equiv-M104``): M84 was proved on release 1.2 in 27
minutes and M104 on release 1.3 in about 14. M91, M95, M102, M105 and M107
survive their tests and stay out of CI (Known issues, Planted faults of the
poll response not resolved, and of the synchronisation rework). The
trigger latch's rows would run ``make test-top-response``, the response
cases of ``test-top`` alone.

Beacon receiver
---------------

The receiver is checked against what was sent, never against the design. A
C++ channel model builds the anchor's frame with the transmitter's reference
model, passes it through a channel and quantises it to the ADC words that
``al_uwb_rx`` takes, and it gives the PSDU that was sent and the true arrival
of the RMARKER. The decoders are checked against reference decoders written
from the decoding rules of the receiver's microarchitecture document, and the
RS reference also against galois and reedsolo. The hardest units have
benches of their own, the preamble path and the demodulator are checked as
chains on the channel model's words, and the top-level testbench drives the
whole receiver through its AHB-Lite port. The benches of ``test-rx-host``,
``test-rx-search``, ``test-rx-bank`` and ``test-rx-sync`` were written
together with the RTL they check, so they are not independent of the design.
Every RTL bench starts from random initial state
with assertions on, runs on fixed seeds, and ends with a line of the form
``N passed, M failed``.

Receiver test targets
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Expected values from
   * - ``test-rx-channel``
     - the channel model: a matched filter over the preamble and SFD at 20
       random fractional delays, Eb/N0 at 4, 8 and 12 dB over both rates and
       burst modes, the phase advance per preamble symbol at carrier offsets
       up to 40 ppm with and without a clock offset, symbol times on the
       receiver's clock at 40 ppm clock offset, the rounding and clamp rule on
       every code of clean frames, clamp counts against the Gaussian tail,
       repeatable and seeded noise, and the sum over paths
     - the bench's own correlator on the pulse definition, the set Eb/N0,
       the offsets and the normal distribution
   * - ``test-rx-channel-py``
     - the pulse against the coefficient generator's, and two whole frames
       with two paths, fractional delay, carrier and clock offsets against a
       NumPy waveform within 1e-9: Eb, ``P_pre``, gain, ``N0``, arrival,
       PSDU, word times and every ADC code
     - a NumPy model of the channel written from the section Channel model
       below, with the reference model's chips and PSDU
   * - ``test-rx-search``
     - the search for every code index on random full-range samples, every
       result of every symbol bit for bit, words every second cycle and with
       random gaps, constant full-scale samples and the code at the sample
       limits, a window that stops inside a symbol, and the schedule (cycles
       per transform, latency to the last beat). Acquisition through the
       search on noisy preambles with known even and odd delays, carrier
       offsets and random codes, integrations of 1 to 63 symbols and
       thresholds of 18 to 40, with every decision (pass, ``p*``, ``P``,
       ``S``) and all 508 energies at every decision, the lock hypothesis,
       lock and detect symbols, the lock within one hypothesis of the true
       delay, noise alone without a lock, a path that moves between
       acquisition and verify, and abort, restart and reset in
       mid-integration followed by a clean window. Windows of twelve codes
       back to back at the full word rate, each restart in the cycle after
       the previous window's last word, and a reset in the middle of a
       transform or of its readout with a new window from the first cycle
       after reset, every result exact. Acquisition alone on
       random full-scale beats with the -8192 limit, random peaks at their
       critical threshold (passes) and one step above it (fails), flat beats
       that tie at every hypothesis (the lowest wins, threshold 15 passes and
       16 does not), and planted peaks that move by 2 and 3 across the
       wrap-around. Under a cycle watchdog.
     - the bench's direct circular correlation with the reference model's
       preamble symbol, and the bench's own model of the acquisition rules
   * - ``test-ram``
     - ``al_ram_sp`` on each macro shape and as a flop bank: every word
       written whole and read back, complements and walking bits, 3,000
       random reads, writes and idle cycles, read data in the next cycle and
       held until the next access. Separate runs with an unknown enable,
       write enable or address and an address past the depth, each of which
       must fail through the wrapper's assertion, and one run whose shapes
       (64 x 30 and 128 x 20) have no macro and must stop elaboration. In
       four states.
     - a model memory in the bench
   * - ``test-rx-search-py``
     - the search's transform rules (input states, Walsh-Hadamard transform,
       output indices and the backward readout step) for every code index on
       random, constant full-scale and code-aligned chip sums, and the bound
       of 8,128 on a result
     - direct correlation with the sequence built from the transmitter's
       recurrence, with SciPy's Hadamard matrix
   * - ``test-rx-bank``
     - every tap of every group of the correlator bank, bit exact, and the
       first beat 5 or 6 cycles after the word with the group's last sample
       whenever the stream is free. Two back-to-back wide symbols for each of
       the 80 residues of the base modulo 5 and 16, which covers every code
       index, on uniform and full-scale samples; pulse trains matched to the
       code on taps 0 and 127, the latter wrapping past the symbol end; data
       symbols of 512 and 128 chips in both burst modes with random slots and
       polarities, one-sample timing steps and full-scale bursts that reach
       the -4096 limit; the SFD search use (wide symbols, a held start into
       rake symbols, PHR hypotheses on every later symbol with random steps,
       then a stop and data symbols); held starts that change code and width
       with bases from ``E - 4`` to ``E + 700``, a start that replaces
       another, a stop in mid-symbol, and a stop and start in one cycle;
       abort and reset in every phase of the bank followed by exact results;
       indices that pass 2^32 and words two or three cycles apart.
       ``o_error`` stays low except in the last case, where a burst completes
       while a wide symbol still leaves and a start's base has left the
       window, and ``i_abort`` clears it.
     - the bench's direct correlation of its own samples
   * - ``test-rx-bank-py``
     - every group of the same run, recomputed from the recorded samples
     - NumPy, the preamble by an FFT circular correlation with the code from
       the transmitter's recurrence and the bursts by dot products
   * - ``test-rx-sync``
     - the preamble path (front, search, acquisition, bank, channel estimate,
       SFD unit) under one bench top on the channel model's words: clean
       windows at every 1/16 sample fraction and every sample phase, all 18
       codes, SFD bytes with a single negated symbol in each position and
       eight more, carrier and clock offsets of 0 and +-40 ppm in every
       pairing, windows opened before the frame and 40 and 60 symbols into
       the preamble, a system-time wrap in the preamble, two 1,024-symbol
       preambles at +-40 ppm clock offset, two paths with the first at half
       the second's amplitude, a preamble that stops without an SFD, and
       abort and reset in the estimate followed by a clean window. Every
       window checks one SFD at the right symbol, the RMARKER within one ADC
       sample (32 units) of the true arrival, the offset within 2^-10 turn per
       symbol, the PHR start with the first path's tap, fraction and timing
       within a quarter sample of the RMARKER chip's peak, the phase of
       ``h[f_r]`` with ``o_sfd_phase`` within 1/64 turn of the carrier, the net
       grid steps within 1.5 of the path's drift, the 32-beat CIR stream,
       candidates at least 64 cycles ahead, no bank error and no lost event.
       Every window also checks the window start against the placement rule,
       and the final first path's tap, fraction and peak field exactly
       against the final rule applied to the window sum's magnitudes and
       noise floor as the bench reads them after the decision.
       Stopped windows check that nothing is output after the stop. Every
       grid stop must come with an SFD or lost event, reset and abort
       included. Two-path windows also check the first path's peak field
       against the paths' gains, one with the first path 25 samples ahead of
       a stronger one and one 27 samples ahead, decided on rake tap 0. Paths
       that clear during the preamble reach the window's other edges: one
       27 samples after the placed path, 1.5 times as strong and cleared
       after the estimate, is decided on rake tap 31 (run only by
       ``test-rx-sync-edges``), and a stronger path
       that clears between lock and estimate clamps the window start at bank
       tap 0 (with the first path on rake tap 0) or, 93 samples after the
       acquired path, at bank tap 96. Sixteen noisy windows at Eb/N0 11 dB
       with 32 estimate symbols must give a median offset error of at most
       0.007 turn, the refined estimate's figure. The acquisition time is
       printed. Under a cycle watchdog, about 30 s.
     - the channel model's truth: the true arrival on the receiver clock, the
       carrier and clock offsets, the carrier phase and the delay and gain of
       the path that the final rule must find. The bench's own model of the
       placement and final first-path rules gives the window start, tap,
       fraction and peak field.
   * - ``test-rx-sync-edges``
     - the windows of ``test-rx-sync`` and its four window-edge cases at eight
       arrival draws, among them the first path on rake tap 31, which
       ``test-rx-sync`` leaves out. It runs in ``make ci`` and is listed as a
       known failure (Known issues, First path at the rake window's edges).
     - as ``test-rx-sync``
   * - ``test-rx-demod``
     - the bank, the demodulator and the decode path on the channel model's
       words, with the SFD unit's values computed from the channel's truth,
       25 frames: clean frames in both burst modes and both payload lengths at
       carrier and clock offsets of 0 and +-40 ppm, eight arrival phases a
       quarter sample apart, estimates with a timing error of up to 0.4 sample
       and the drift left unknown, PHR-only frames, two paths, an abort in the
       payload and a frame after it, 1,023-byte payloads at 512 and 128 chips
       at 40 ppm, and AWGN at Eb/N0 6 and 8 dB. Every hard decision equals the
       coded bit and the PHR decodes without a correction (clean), the PSDU
       in the buffer is exact with a good FCS, the payload's sign error rate
       stays below the ideal receiver's at 1 dB less Es/N0, the grid stays
       within 1.5 samples and the timing offset within 0.6 sample of the path,
       the end event comes with the word that holds the last symbol's end,
       the PHR end event comes once, with the word that holds the PHR's end,
       and nothing leaves after an abort. Two more frames get a drift far
       from the truth from the SFD unit and must decode with the timing
       offset within its bound. Three take new weights at about twice or
       half the amplitude of the set in use, one during the SFD search and
       two into PHR symbol 0, and two windows run back to back with a lone
       candidate claimed before its results, 32 frames in all. About 60 s.
     - the transmitter's model (coded bits, PSDU), the channel's truth
       (arrival, last chip, offsets), a coherent matched filter on the
       unquantised samples and the statistics of an ideal receiver
   * - ``test-rx-demod-sweep``
     - 200 random frames over every mode, offsets within +-40 ppm, estimate
       timing errors within half a sample, a third with the drift unknown, and
       half of the frames with a PSDU at Eb/N0 8 dB
     - as ``test-rx-demod``
   * - ``test-rx-viterbi``
     - 40 noise-free sections (decoded bits equal to the sent bits, values of
       random magnitude, saturated at +7 and -8), 800 PHR sections and 160
       payload sections of 1 to 1,564 symbols (9,390 pairs) at ten noise
       levels with erasures and saturation, every decided bit compared;
       random, one-sided, burst and sparse (one pair per 100 cycles)
       backpressure on both sides; one pair per cycle at full rate; last pair
       to last symbol within 16 cycles; a start in mid-section ignored;
       ``o_idle`` after the start and after the last symbol; abort in
       mid-section and while the last symbols drain; reset in mid-traffic with
       pair 0 offered in the first cycle after reset, with and without the
       start in that cycle
     - the bench's own encoder and soft-decision Viterbi decoder, written from
       the code and the decoder's metric and decision rules
   * - ``test-rx-rs``
     - every ``k`` from 1 to 55 with 0 to 8 symbol errors at random positions
       and values, errors at the first and last positions and in the parity
       only, words at distance 5 to 8 from the sent codeword and 1 to 4 from
       another, data, ``fail`` and ``corrections`` on every beat,
       backpressure on both sides, the command before, with and after the
       first symbol, streaming latency within 200 cycles, isolated-block
       latency within ``n + k + 25``, abort in mid-block, and reset under
       traffic with a command and a symbol waiting in the first cycle after
       it
     - the bench's own decoder (Peterson-Gorenstein-Zierler, error values
       from the syndrome equations, full check of the corrected word)
   * - ``test-rx-rs-py``
     - the bench's RS encoder and decoder on 3,000 random blocks of every
       length with 0 to 8 errors: parity, outcome, corrected data and
       correction count
     - galois and reedsolo
   * - ``test-rx-decode``
     - frames of the transmitter's reference model sent as soft pairs through
       the decode path. Clean frames (+-7, and with -8) for ``P`` = 0, 2, 3,
       5, 42 (last block of one symbol), 43, 100 and 1023 at 512 and 128 chips
       in both burst modes, and ``P`` = 1. Pair spacing of the real symbol
       rate, the minimum of 100 cycles, bursts of up to 32 back-to-back pairs
       and fast feeds. Noise with erasures and flipped values, inverted
       windows that make the Viterbi decoder fail on a few symbols, and 0 to
       4 symbol errors injected into every RS block and the PHR, with the
       corrections counted. Uncorrectable blocks, a failed block whose data
       symbols are intact, a wrong FCS and a changed body byte (CRC error,
       bytes kept). Every checked PHR field alone, the unchecked segment code,
       a configured length of 32 chips, and PHR blocks beyond the RS code
       (PHR error, payload pairs dropped). The PHR of every length from 0 to
       1023. Abort in the start cycle, in the PHR, during the PHR check, in
       the payload, while the last blocks drain and in the cycle of each
       event. Reset in mid-traffic with a pair, with and without a start, in
       the first cycle after reset. Starts in mid-frame and the demodulator's
       ``last`` mark ignored. Every buffer write, every event field, the PHR
       deadline and the frame event latency.
     - the transmitter's reference model and what was sent, the reference
       decoders of ``test-rx-viterbi`` and ``test-rx-rs`` for noisy and
       corrupted frames, and the frame format for the PHR and FCS rules
   * - ``test-rx-host``
     - the host port, window control and front under one bench top, with the
       C++ harness playing the signal-processing units' events and the
       deframer's writes. Every register's reset value and fields, read-only
       registers, bad accesses, W1C and the interrupt level, buffer words and
       narrow accesses with IDLE and BUSY beats and other-slave waits.
       Immediate windows with leads 0 to 4095 (``o_rx_en`` rise, phases,
       timeout, front words exact to the cycle), 60 windows at a time with
       the rise on its boundary, late starts, every start lane, both ADC word
       parities and the 40-bit wrap. Every refused start and its precedence,
       a refused START with STOP, START with STOP while idle, a stop while
       idle. ``i_tx_en`` while pending, over and in the decision cycle, at and
       after the rise, in ``LEAD``, ``SEARCH``, ``SFD``, ``DATA`` and
       ``DECODE``, and in the cycle of seven other events. ``i_tx_en``
       between the PHR's last chip and the PHR: held over a late PHR with and
       without payload, rising with the last chip, a short pulse in the gap,
       rising in the PHR's cycle, a cycle before the last chip, after a
       payload was announced, a stop and a PHR error while held, and PHRs
       decided before the last chip. The SFD limit with no SFD (limit sample
       on lane 4 of a word), an SFD in the limit cycle and a 1,024-symbol
       preamble from before the frame, and a lost preamble.
       Every status with random record fields, records in order, bytes read
       before the pop, ownership at the start and end of a window to the
       cycle, the hold until the pop, a held buffer behind a popped record,
       overflow of TIMEOUT and OK records, a pop and a W1C in the record write
       cycle, the record readable two cycles after the ending cycle. RX_STOP in
       every phase, in the ending cycle and after it, events meeting in one
       cycle, reset in three phases with a transfer held over the last reset
       cycle and the next one's address phase in the first cycle after, a
       start in the record write cycle, and configuration writes during a
       window.
     - the bench's own model of the specification's window, record and buffer
       rules, and ADC samples tagged with their absolute time
   * - ``test-rx-top``
     - the directed top-level cases below, one process each. A case that
       fails and stands in the known-issues list runs under
       ``test-rx-top-known`` instead, which ``dv/known_failures.txt`` names
       (at present edge_lost_after_reloads_12db)
     - the channel model, the reference model's frames and the receiver's
       interface specification
   * - ``test-sys``
     - both blocks on one bus and one system time: a beacon's slot
       assignment programs the slot timer, and the tag's slot frame is exact
       at the lane bus (section System test below)
     - the reference model, the channel model's truth, and the two interface
       specifications
   * - ``formal-rx-host``
     - unbounded (abc pdr) on the host port and the window control together,
       at the shipped sizes (two RX buffers, four records, 40-bit time), with
       the bus, the system time, ``i_tx_en`` and every event of the signal
       units free: a start is taken only with no window open and a buffer
       free, and gets buffer 0 when it is free; the owned and held bits equal
       the specification's in every cycle and at ``STATUS``; no host RAM
       request reaches an owned buffer, and an access to one gets ERROR and
       reads 0; every window ends in at most one record, which names its
       buffer and is held exactly for OK and CRC_ERROR; a stop ends an open
       window within a cycle of being applied; ``DONE`` and ``RECORD_OVF``
       follow stored and dropped records; ``REC_COUNT`` and ``VALID`` follow
       the FIFO, and a freely picked record is read back whole at the head
       after exactly the records stored before it. Tasks
       ``formal-rx-buffers``, ``formal-rx-records``,
       ``formal-rx-order-status``, ``formal-rx-order-time``,
       ``formal-rx-order-path`` and ``formal-rx-cover`` (15 cover points,
       depth 30). The same checks are bound into ``al_rx_host`` in
       ``test-rx-host`` and ``test-rx-top``.
     - a model of the windows, buffers and record FIFO written from the
       specification
   * - ``coverage``
     - both blocks' tests on coverage builds, then one report a block: 90% of
       the lines and of the branch arms of each block's RTL, every exclusion
       with a reason and still matching, every bench's counts present, every
       test passed (section Coverage of the receiver below)
     - the simulator's line and branch counters

The targets below run outside ``make ci``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
     - Expected values from
   * - ``test-rx-sync-sweep``
     - the windows of ``test-rx-sync`` and 64 random ones (preambles of 128,
       256 and 1,024 symbols, any code, byte, delay, offset and opening up to
       60 symbols into the preamble). ``--noise N EBN0`` adds ``N`` windows
       with white noise, which are measured and not judged.
     - as ``test-rx-sync``
   * - ``test-rx-link``
     - ``LINK_BEACONS`` beacons (1,000) at Eb/N0 8 dB with offsets drawn across
       +-40 ppm: frame-error rate at most 1% and at least 99% of the received
       timestamps within two samples (64 units), also given per mode.
       ``LINK_EDGE`` beacons (100) in the 512-chip 124.8 MHz mode at exactly
       +40 ppm and as many at -40 ppm, reported apart: frame errors, beacons
       lost before the SFD (TIMEOUT and SFD_TIMEOUT) and after it (PHR_ERROR,
       CRC_ERROR or a wrong PSDU), and lock after the first preamble symbol
       inside the window (mean and maximum, from the cycle before
       ``STATUS.PHASE`` reads ``SFD``). ``LINK_LONG`` beacons (100) with a
       1,024-symbol preamble at 8 dB, each rate and burst mode in turn, at
       exactly +40 ppm and -40 ppm in alternate rounds of the four modes,
       reported apart per offset and per mode with the same figures and the
       AWGN targets.
       ``LINK_TWO_PATH`` two-path beacons (1,000) at 10 dB whose first path
       has half the later one's amplitude and comes 5 to 25 samples (160 to
       800 units) before it, inside the rake window: frame-error rate at
       most 1%, and the share of timestamps within two samples of the first
       path is reported.
       ``LINK_NOISE`` windows (1,000) of 100 us on noise alone at the
       8 dB noise level of each mode in turn: no record other than TIMEOUT.
       Every window that runs to the decoders ends within 2,000 cycles of
       the ADC word that holds the last chip, and the latest is reported.
       PHR_ERROR records are counted per set. PHR symbol errors are not
       told apart, because the record counts the RS corrections of the PHR
       and the payload together. A set whose count is 0 is not run and its
       targets are not judged. The run fails when a target is missed, a set
       has fewer beacons than asked, or a shard does not report.
     - the channel model and the targets of the receiver plan
   * - ``test-rx-curves``
     - ``CURVE_BEACONS`` beacons (200) at each Eb/N0 of ``CURVE_EBN0``
       (4, 6, 8, 10 and 12 dB), offsets across +-40 ppm: frame-error rate,
       share of the received timestamps within one and within two samples,
       and their rms error, per point over all modes and per mode. The
       tables are written as text (``rx_curves.txt``) and as a list-table
       (``rx_curves.rst``) into the build folder. The run fails only when a
       shard does not report or a window check fails.
     - the channel model

The link figures of the receiver plan and the curves over Eb/N0 run on the
top-level testbench, outside ``make ci``, because they take hours at their
full counts. Both split their beacons over ``LINK_SHARDS`` processes (``JOBS``
by default), ``JOBS`` at a time, and sum the shards' figures. Every beacon is
a 20-byte PSDU with a 128-symbol preamble (1,024 symbols in the
``LINK_LONG`` set), a random code index, SFD byte, scrambler seed and
payload, a delay of 0 to 64 units, a random carrier phase, equal carrier and
clock offsets, and a window that opens 1 to 8 symbols before the first chip
with ``W_ACQ`` and ``W_CIR`` at their reset values (``LINK_ARGS`` can pass
``--acq`` and ``--cir``). The modes take turns
over the beacons, so every rate and burst mode gets a quarter. A frame error
is any record other than OK, or an OK record whose PSDU differs from the one
sent. Timestamp errors are taken against the true arrival, for OK records.
The window checks of ``test-rx-top`` run on every window, and any failure
of them fails the shard, except a lock later than 64 symbols after the first
preamble symbol inside the window and a fall of ``o_rx_en`` before the ADC
word of the last chip, which are counted and reported.

Both targets print each set's figures with its time and simulated cycles,
the wall time and the simulated cycles a second, and end with
``N passed, M failed``. A 20-byte beacon takes about 180,000 cycles at
512 chips and 110,000 at 128 chips (540,000 and 480,000 with a 1,024-symbol
preamble), and a noise-only window 40,000. At the
full counts ``test-rx-link`` simulated 369 million cycles in 58,938 s of
shard time (16.4 hours of one core, 6,263 cycles a second a shard on a
loaded machine), and ``test-rx-curves`` at its default of 200 beacons a
point needs about 150 million cycles, about 34,000 s or 9.5 hours of one core.
That is an estimate, ten times the 3,417 s of shard time that the release 1.2
run at 20 beacons a point took, and was not measured.

The receiver's lint (``lint-rx``) and its design read with the latch, loop
and driver rules (``elab-rx``) run in ``make ci`` as part of ``make lint`` and
``make elab``. The per-unit design reads (``elab-rx-bank``, ``elab-rx-sync``
and ``elab-rx-demod``) and the synthesis at the slow corner (``synth-rx``) run
outside ``make ci``.

Channel model
~~~~~~~~~~~~~

The channel model in ``dv/rx_channel`` drives the ADC bus of every receiver
bench. It builds the anchor's frame with the transmitter's reference model,
passes it through a channel with a fractional arrival time, multipath, a
carrier offset, a sample-clock offset and complex white noise, and quantises
the result to 6-bit ADC words. Nothing in it depends on the receiver's
design. A ``Channel`` object is built from a ``Config`` and is then a pure
function of the sample index. The words of a window can be asked for in any
order, and the same seed always gives the same noise.

Times are in the transmitter's units of 1/16 DAC sample. A chip is 64 units,
an ADC sample 32 units and an ADC word of five samples 160 units. The model
keeps times as 64-bit integers and doubles without the 40-bit wrap, and a bench
takes them modulo 2^40 when it compares them with ``i_time`` or a timestamp.
The anchor's clock is taken as true time. The receiver's ADC starts at
``adc_start``, where both clocks read the same, and its sample ``k`` is taken
at true time ``adc_start + 32 k (1 + eps)``, with
``eps = clock_ppm * 1e-6``. The receiver's clock reads ``adc_start + 32 k`` at
that sample, and this is the sample's tag. Word ``m`` holds samples ``5m`` to
``5m + 4`` and is tagged ``adc_start + 160 m``. A positive ``clock_ppm`` is a
receiver clock that runs slow, and a true instant ``t`` reads
``adc_start + (t - adc_start) / (1 + eps)`` on the receiver's clock.

The frame comes from an ``al::Desc`` without STS and the TX buffer bytes, by
the reference model's frame chips ``c_n`` (+1, 0 or -1). It is placed by the
at-time rule. ``T_r = D_TIME + D_ANTD`` is tap 0 of the RMARKER chip,
``T_first = T_r - (R + 8) * 32512`` is tap 0 of the first chip, and chip ``n``
has its tap 0 at ``t_n = T_first + 64 n``. The noise-free sample at true time
``t`` is

``s(t) = exp(j (2 pi df (t - T_first) + phi)) * sum over paths p of g_p * sum over n of c_n h((t - t_n - tau - d_p) / 16)``

where ``tau`` is the arrival delay in units, ``d_p`` (at least 0) and ``g_p``
are the delay and complex gain of path ``p``, and ``h`` is the unit-peak
continuous pulse of the frame's shape (document Pulse shapes) at a time in
DAC samples after tap 0, in double precision. It is centred on 15 DAC samples
(240 units) and nonzero only strictly inside 3 to 27 DAC samples. The model
leaves out the transmitter's coefficient rounding, gain and output rounding,
whose SQNR is above 40 dB. The default channel is one path with ``d = 0`` and
``g = 1``. The carrier offset is ``df = carrier_ppm * 1e-6 * 7987.2 MHz``,
and the carrier turns a quarter cycle per unit, so the phase advances by
``2 pi * carrier_ppm * 1e-6 * 0.25 * 32512`` between consecutive preamble
symbols (2.043 rad at 40 ppm). For a receiver whose LO and ADC share one
crystal, set ``carrier_ppm`` equal to ``clock_ppm``. The true RMARKER arrival
is ``arrival = T_r + tau + min d_p``, and ``arrival_rx`` is the same instant
on the receiver's clock, which a receiver should report less its RX antenna
delay.

Eb/N0 is set per PSDU bit at the ADC input on the unquantised samples of the
frame, ``Eb = (sum over k of |s_k|^2) / (8 P)``, where ``s_k`` runs over the
samples of the payload section alone (all its ``6 S + 6`` data symbols, RS
parity and tail included) as far as its pulses reach, and ``P`` is the PSDU
length in bytes. ``N0 = Eb / 10^(EbN0/10)`` is ``E|n_k|^2`` per complex sample,
so I and Q each carry white Gaussian noise of variance ``N0/2``. A frame
without a payload cannot set a noise level. Sample ``k`` draws its noise from
``a = splitmix64(key + G (2k + 1))`` and ``b = splitmix64(key + G (2k + 2))``,
with ``G = 0x9E3779B97F4A7C15`` and
``key = splitmix64(seed XOR 0x6A09E667F3BCC908)``. With
``u1 = ((a >> 11) + 1) 2^-53`` and ``u2 = (b >> 11) 2^-53``, the noise is
``sqrt(N0/2) sqrt(-2 ln u1) (cos 2 pi u2 + j sin 2 pi u2)``. At Eb/N0 8 dB
with a 20-byte PSDU, 512-chip symbols and the 124.8 MHz mode, a preamble
symbol arrives at 6.66 dB Es/N0, as the receiver plan assumes.

The ADC gain is fixed for a window, as an AGC settled on the preamble would
leave it, ``G = adc_rms * sqrt(2 / (P_pre + N0))``. ``P_pre`` is the mean of
``|s_k|^2`` over one period (1,016 samples) of an endless repetition of the
frame's preamble symbol, noise-free, all paths included, on the window's
sample phase ``(adc_start - T_first) mod 32``. ``adc_rms`` is therefore the rms
of I and of Q over the preamble. Each of I and Q is quantised as
``code = clamp(floor(G x + 1/2), -32, 31)``, and clamped values are counted,
high and low apart. A noise-only window keeps the noise level and gain that
its frame would set. At the default scale the noise at Eb/N0 8 dB is 5.9 LSB
rms per part, and clean frames of both rates and burst modes reach codes of
22 and never clamp (``test-rx-channel``). With ``adc_rms`` at 9 a clean frame
in the 124.8 MHz mode clamps 882 of its 260,000 values
(``test-rx-channel-py``).

.. list-table:: Configuration (``Config``)
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``desc``, ``seq``, ``txbuf``
     - set by the bench
     - the anchor's descriptor (STS off), sequence number and TX buffer
   * - ``send_frame``
     - true
     - false gives noise alone, at the frame's level and gain
   * - ``tau``
     - 0
     - arrival delay in units
   * - ``paths``
     - one path, delay 0, gain 1
     - delay in units and complex gain of each path
   * - ``carrier_ppm``, ``carrier_phase``
     - 0, 0
     - carrier offset, and the phase in radians at ``T_first``
   * - ``clock_ppm``
     - 0
     - sample-clock offset in ppm
   * - ``noise``, ``ebn0_db``
     - false, 10
     - complex white noise at the given Eb/N0 in dB
   * - ``adc_rms``
     - 6
     - rms of I and of Q over the preamble, in LSB
   * - ``adc_start``
     - 0
     - time of sample 0
   * - ``seed``
     - 1
     - noise seed

.. list-table:: Expected values (``Truth``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``psdu``, ``chips``, ``rmarker_chip``
     - PSDU bytes as sent (header and FCS included), frame chips, RMARKER
       chip index
   * - ``t_first``, ``t_r``
     - anchor time of tap 0 of the first and of the RMARKER chip
   * - ``arrival``, ``arrival_rx``
     - true RMARKER arrival in true and in receiver time
   * - ``last_chip_rx``, ``signal_end_rx``
     - receiver time of tap 0 of the last chip on the earliest path, and of
       the end of the last pulse on the latest path
   * - ``eb``, ``n0``, ``preamble_power``, ``gain``
     - ``Eb``, ``N0``, ``P_pre`` and ``G``

.. list-table:: Methods of ``Channel``
   :header-rows: 1

   * - Method
     - Result
   * - ``word(m)``
     - ADC word ``m`` with its time, counting clamps in ``stats()``
   * - ``word_time(m)``, ``word_index(time)``
     - tag of word ``m``, and the word that holds a receiver time
   * - ``first_signal_word()``, ``last_signal_word()``
     - first and last word with a sample inside a pulse (may be negative)
   * - ``signal(k)``, ``noise(k)``, ``sample(k)``
     - unquantised sample ``k`` before the gain
   * - ``true_time(k)``, ``rx_time(k)``, ``to_rx(t)``, ``to_true(t)``
     - the two clocks
   * - ``pulse(shape, t)``
     - unit-peak pulse at ``t`` DAC samples

A bench that presents one word every second cycle gives word
``word_index(T)`` in the cycle whose ``i_time``, after its specified offset,
reads ``T``, and ``adc_start`` must then lie a multiple of 160 units from the
times of those cycles.

``make rx-channel`` also builds ``channel_cli``, which writes one frame's ADC
words to a text file for unit benches. It takes ``key=value`` words: the
descriptor fields (``psdu_len``, ``sym_len``, ``burst_mode``,
``preamble_len``, ``code_index``, ``sfd``, ``shape``, ``antd``, ``scr_seed``,
``sched_time``, ``auto_hdr``, ``tag_id``, ``seq``), ``txbuf`` in hex or
``payload_seed``, ``frame``, ``tau``, ``paths`` as ``DELAY:RE:IM`` items
separated by commas, ``carrier_ppm``, ``carrier_phase``, ``clock_ppm``,
``ebn0`` (which turns noise on), ``adc_rms``, ``seed``, ``start``, ``words``,
``out`` and ``format``. Without ``sched_time`` the first chip is at 2^20
units, without ``start`` the window opens 50 words before the signal, and
without ``words`` it ends 50 words after it. The file starts with lines
``# key value`` that give ``adc_start``, ``words``, ``t_first``, ``t_r``,
``arrival``, ``arrival_rx``, ``last_chip_rx``, ``signal_end_rx``,
``psdu_len``, ``psdu`` (hex, or ``-``), ``gain``, ``eb``, ``n0`` and
``preamble_power``. Each word is then one line of eleven decimal numbers, the
time and then I of lanes 0 to 4 and Q of lanes 0 to 4. A last line
``# clamped HIGH LOW of SAMPLES`` gives the clamp counts. With
``format=float`` each line is instead a sample index and the unquantised
sample before the gain.

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The receiver's top-level testbench in ``dv/rx_tb`` drives ``al_uwb_rx``
alone. A C++ harness plays the transmitter's side of the ports. It drives
``i_time`` one register stage behind a 40-bit system time that advances by 80
units a cycle, raises ``i_tx_en`` when a case asks for it, and presents one ADC
word every second cycle from the channel model, each word carrying the
samples at its absolute time. An AHB-Lite bus-functional model reads
``STATUS`` back to back while a window runs, so the phase, the buffer bits and
``RX_EN`` are known in every cycle, and a case can put a write or a buffer
access into that stream at a chosen cycle. The host driver is written from the
receiver's interface specification alone. It configures a window, starts it
immediately or at ``T_open``, waits for the interrupt, reads the record and
the PSDU, and pops the record. It keeps its own model of the record FIFO and
the held buffers, from which it predicts the buffer each window takes,
``REC_COUNT``, ``HELD`` and overflow. Every window writes all its ``W_``
registers, with the reset values of ``W_ACQ`` and ``W_CIR`` unless a case says
otherwise.

Frames that the transmitter never sends (a PHR announcing 32-chip symbols, an
STS or the other burst mode, a PHR or an RS block with too many symbol errors,
a wrong FCS, a preamble of 1,150 symbols without an SFD) are built by the
bench from the transmitter's data-symbol rules. The case composer_check shows
that this composer gives the reference model's chips and the channel model's
ADC words for ordinary frames. For each window the bench computes ``c_r``,
the first ``SEARCH`` cycle and ``c_t`` from the start's data phase and the
configuration, and checks:

* ``o_rx_en`` rises in ``c_r``, is high exactly in ``LEAD`` to ``DATA`` and
  equals ``STATUS.RX_EN`` in every cycle, and falls in ``c_e + 1`` for a window
  that ends with it high;
* ``PENDING`` from ``c_d + 1``, ``LEAD`` until the first cycle at or past
  ``T_open``, phases in order, ``IDLE`` in ``c_e + 1``, and the window's buffer
  shown owned from ``c_d + 1`` through ``c_e + 1`` and the other never;
* a TIMEOUT window ends in ``c_t - 1``, a stop ends the window in the cycle
  after its data phase, ``i_tx_en`` ends it in its own cycle, and ``o_rx_en``
  is never high in the cycle after one with ``i_tx_en`` high, except where a
  case holds the request across the PHR decision;
* ``o_irq`` rises ``RX_END_LATENCY`` cycles after ``c_e`` (one cycle more is
  accepted, because the specification does not tie ``o_irq`` to
  ``IRQ_STATUS``), ``IRQ_STATUS.DONE`` is set unless the record was dropped,
  and ``REC_COUNT`` and the held bits follow the model;
* the record's status, buffer and ``HELD``, zero timestamp, path and
  carrier-offset fields without an SFD, zero corrections without the
  decoders' end, and the PSDU length of the frame;
* for every received beacon, the PSDU bytes exact in the buffer, the bytes
  after it in its last word zero and every later word unchanged, the
  timestamp within one ADC sample (32 units) of the true arrival less
  ``W_ANTD``, the window's end within ``RX_RECORD_LATENCY_MAX`` cycles of the
  ADC word that holds the last chip, ``o_rx_en`` not falling before that word,
  and lock within 64 preamble symbols of the first preamble symbol inside the
  window;
* for every window that finds the SFD of a frame of its own code, with or
  without payload, ``o_rx_en`` low within ``RX_EN_FALL_MAX`` cycles of the ADC
  word that holds the frame's last chip, whatever the record's status. A
  PHR_ERROR window is left out, because it ends at the PHR decision, whose
  bound this bench does not check;
* in a clean channel, the carrier-offset estimate within 0.03 turn per
  preamble symbol of the channel's, and no RS correction.

Receiver top-level cases
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - What it does
   * - composer_check
     - the bench's frame composer against the reference model and the channel
       model
   * - clean_512_62, clean_512_124, clean_128_62, clean_128_124
     - two beacons in a clean channel for each rate and burst mode, random
       code, SFD, seed and arrival, one with an RX antenna delay
   * - codes_0_2 to codes_15_17
     - a PHR-only beacon for each of the 18 code indices, the window opened 40
       symbols into the preamble
   * - sfd_single_inverted, sfd_patterns
     - SFD bytes 0x01 and 0x80 (a single inverted symbol), then 0xFE, 0xFF
       and 0x5A
   * - arrival_sweep_0 to arrival_sweep_7
     - four beacons each, so that ``T_r mod 32`` takes all 32 values (every
       ADC sample phase and 1/16 fraction), with a sub-unit delay
   * - offsets_plus_40_512, offsets_minus_40_512, offsets_mixed_512, and the
       same for 128
     - carrier and clock offsets at +40 ppm, at -40 ppm, and at +40 and
       -40 ppm, for both burst modes of each rate
   * - two_path_clean
     - two beacons in a clean channel with a second path 320 units late at
       0.7 of the first, and 150 units late at 1.8 times the first
   * - preamble_1024_before
     - a 1,024-symbol preamble with the window opened before the frame, which
       must not end SFD_TIMEOUT
   * - window_mid_preamble
     - windows that open 900 symbols into a 1,024-symbol preamble and 62
       symbols into a 128-symbol one
   * - phr_only, psdu_shortest, psdu_42, psdu_1023_plus_40, psdu_400_minus_40
     - PSDU lengths 0, 2, 42, 1,023 and 400 bytes, the two longest with
       offsets of +40 and -40 ppm
   * - first_path_shape0
     - beacons of pulse shape 0 at the sample phases where its sidelobe
       before the peak is largest (0.124 of the peak), which a first-path
       fraction below it takes for the first path
   * - time_wrap, gated_adc
     - a window across the 40-bit wrap with the largest antenna delay, and an
       ADC that runs only while ``o_rx_en`` is high
   * - timeout
     - TIMEOUT in noise for an immediate and an at-time window, a timeout of
       0 with no lead (``o_rx_en`` high for one cycle), and a ``T_open``
       already past
   * - sfd_timeout_stop, sfd_timeout_limit
     - a preamble that stops without an SFD, and a 1,150-symbol preamble whose
       SFD_TIMEOUT must come when the window takes sample
       ``1016 (d + N + 1040)``, for every ``d`` that the first preamble symbol
       and the lock symbol allow
   * - phr_error_modes, phr_error_fields, phr_error_rate
     - PHRs announcing 32-chip symbols and an STS in each position, then the
       other burst mode and a PHR with five symbol errors, and a 128-chip
       frame received by a window set for 512 chips
   * - crc_error
     - a wrong FCS under good RS blocks (bytes kept as sent) and six symbol
       errors in one RS block
   * - rs_corrections
     - a 60-byte PSDU at 128 chips with two RS symbols of the PHR and three
       and four of the payload's two RS blocks inverted before the
       convolutional code, which must be received OK with the PSDU exact and
       nine corrections in the record
   * - blocked_before_rise, blocked_phases, decode_tail_tx_en
     - ``i_tx_en`` in ``c_r - 1``, from before the rise, and rising in
       ``c_r``, then in ``LEAD``, ``SEARCH``, ``SFD`` and ``DATA``, and in
       ``DECODE``, where it must not disturb the reception
   * - tx_en_phr_hold
     - ``i_tx_en`` rising 4 and 40 cycles after the ADC word of the PHR's last
       chip of a frame without payload (received OK), and 4 cycles after it
       for a frame with a payload (BLOCKED, not before the enable)
   * - aborted_phases, aborted_before_rise
     - a stop in each phase from ``PENDING`` to ``DECODE``, and one applied in
       ``c_r - 1``
   * - record_overflow, record_pop_meet
     - a fifth record dropped with ``RECORD_OVF`` and no ``DONE``, a received
       beacon dropped with its buffer released, the four records read back in
       order, and ``REC_POP`` in the cycle a record is written on a full and on
       an empty FIFO
   * - registers
     - reset values, identification, bad accesses, reserved bits and W1C
   * - start_refused
     - every invalid configuration, a start while pending and in the cycle
       after a taken start, a start with ``STOP`` while open, a stop while
       idle, ``START`` with ``STOP`` while idle, and ``NO_BUFFER`` with both
       buffers held, in the order of precedence
   * - buffer_ownership
     - accesses to an owned buffer (address phase in ``c_d``, during the
       window, and either side of ``c_e + 1``), the PSDU read before the pop,
       windows started before and after the pop, and a start whose data phase
       is the cycle the record is written
   * - blink_pending
     - two blinks while a window waits for ``T_open``, the second ending in
       ``c_r - 2``, and the beacon then received
   * - reset_mid_frame
     - reset in the PHR in ``DATA`` with a record stored, and in
       ``SEARCH``, each with a ``STATUS`` read held over the last reset cycle,
       which must read 0. After the reset in ``DATA`` a ``REC_COUNT`` read in
       the first cycle after reset reads 0, an ``IRQ_ENABLE`` write right
       after it takes effect, ``o_rx_en`` and ``o_irq`` stay low, and the
       buffers keep their contents outside the PSDU. After the one in
       ``SEARCH`` a start in the first cycle after reset is refused with
       ``CONFIG_INVALID`` alone, because the ``W_`` registers are back at
       their reset values, and a beacon is then received.
   * - config_latched
     - ``W_`` writes during a window leave it alone and take effect in the next
       window
   * - ahb_error_cancel, ahb_other_error_cancel
     - the transfer behind an ERROR (the block's own to 0x08C or 0x7FC, or
       another slave's with ``i_hsel`` low, once after two wait states)
       cancelled with IDLE in the second ERROR cycle, with the address and
       control unchanged or moved, then presented again or dropped. It is a
       write or read of ``W_LEAD`` or a word access to an RX buffer. The
       cancelled transfer and the IDLE change nothing, the transfer presented
       again completes OKAY with its effect read back, and ``ERROR`` holds
       ``BAD_ACCESS`` alone after the own ERROR and reads 0 after the other
       slave's, with ``IRQ_STATUS.ERROR`` and ``o_irq`` following it. The
       ERROR and cancel are also placed in the first cycles after reset, a
       reset in the cycle after the cancel, and a reset from the second ERROR
       cycle on, which holds the block's own ERROR transfer until it is
       answered again after reset.
   * - rs_four_corrections
     - four symbol errors in a full payload codeword (41-byte PSDU, 63
       coded symbols), in a shortened one (20-byte PSDU, two errors at each
       end) and in the PHR codeword, each received OK with the PSDU exact
       and the record counting exactly 4 RS corrections
   * - rs_five_errors
     - five symbol errors in the one payload codeword of a 20-byte PSDU at
       128 chips and of a 41-byte PSDU at 512 chips, each ending CRC_ERROR
       with the length of the PHR and the words after the PSDU unchanged
   * - timing_step_early, timing_step_late
     - a 30-byte PSDU at 128 chips and 124.8 MHz with carrier and clock at
       +40 ppm, and a 20-byte PSDU at 512 chips and 62.4 MHz at -40 ppm, the
       window opened 60 symbols into the preamble. The path moves 6 samples
       early and 12 samples late after the RMARKER and 3 before it.
   * - offsets_inverse_512, offsets_inverse_128
     - carrier at -40 ppm with the clock at +40 ppm, for both burst modes of
       each rate
   * - tx_en_end_events
     - ``i_tx_en`` rising in the cycle of a timeout (TIMEOUT in ``c_t - 1``),
       of an applied stop (ABORTED), of a PHR error (PHR_ERROR in that
       cycle) and of the decision of a PHR without payload (OK, ``o_rx_en``
       low from the next cycle)
   * - tx_en_last_chip
     - ``i_tx_en`` rising in the cycle in which the window takes the frame's
       last chip (OK, PSDU exact) and one cycle earlier (BLOCKED in that
       cycle)
   * - reset_phases
     - with a record stored and an error bit set, reset in ``SEARCH``, in
       ``SFD``, in the payload in ``DATA`` and in ``DECODE``. The first
       access has its address phase in the first cycle after reset: a
       ``STATUS`` read (0), an ``IRQ_ENABLE`` write, a read of the buffer the
       window owned (OKAY) and a start (refused with ``CONFIG_INVALID``
       alone, because the ``W_`` registers are back at their reset values).
       IDLE transfers then get zero-wait OKAY, ``o_rx_en`` and ``o_irq``
       stay low, the records, ``STATUS``, ``IRQ_STATUS``, ``ERROR`` and the
       ``W_`` registers read their reset values, and both buffers keep their
       contents outside the PSDU being written. A beacon is then received.
   * - sync_noise_tap
     - four single-path beacons of pulse shape 1 at 10 dB with a first-path
       fraction of 1/16 and ``NOISE`` at its reset value, so that noise taps
       before the path stand above the fraction in the window sum but below
       the noise multiple (timestamps within two samples)
   * - sync_first_path_full_sum
     - four two-path beacons with 512-symbol preambles, two clean and two at
       10 dB, the first path 10 samples before the later one at 0.375 of it
       until two symbols into the window sum and at 0.6 from then on. It lies
       below the reset fraction of one half in the first estimate and above
       it in the full sum, which the ideal sums confirm for both clean beacons
       (timestamps within one sample clean, two samples at 10 dB).
   * - sync_1024_plus_40, sync_1024_minus_40
     - a 1,024-symbol preamble in a clean channel at +40 ppm (512 chips,
       124.8 MHz) and at -40 ppm (128 chips, 62.4 MHz), about 41 grid steps
       before the SFD (timestamp within one sample, PSDU exact)
   * - sync_limit_first_last, sync_limit_first_first
     - a 1,024-symbol preamble whose first chip lies 40 samples into window
       symbol ``N - 1`` (``d = 0``, SFD end near symbol 1,055) or on the first
       sample of symbol ``N`` (``d = N``). Both must be received, and the lock
       symbol must give the ``d`` the case is built on.
   * - sync_limit_no_sfd
     - a 1,150-symbol preamble without an SFD from window symbol ``N - 1``,
       which must end SFD_TIMEOUT when the window takes sample
       ``1016 (N + 1040)``
   * - sync_reload_in_sfd, sync_reload_in_sfd_noise
     - four beacons each, clean and at 10 dB, with the SFD's first symbol
       three symbols before the weight reload at a count of 32, 64, 128 and
       192 raked symbols
   * - sync_sfd_inverted_low_snr
     - SFD bytes 0xFF, 0x7E, 0xDB and 0xA5 at 8 dB in the 512-chip, 124.8 MHz
       mode (timestamps within two samples)
   * - sync_mid_preamble_few
     - windows opened late in a 128-symbol preamble so that about 4, 8 (clean)
       and 6 (10 dB) symbols are raked before the SFD
   * - edge_sfd_limit_found, edge_sfd_limit_late
     - a composed preamble of about 1,050 symbols from before the window, with
       ``N`` = 12 and ``N_v`` = 6, whose SFD ends so that it is decided 20
       cycles before or 20 cycles after the word that holds sample
       ``1016 (d + N + 1040)`` (``d = 0``, and the decision latency measured
       first on a 128-symbol beacon with the same arrival). The first must be
       received with its timestamp, PSDU and peak magnitude, the second must
       end SFD_TIMEOUT within 64 cycles after that word.
   * - edge_reload_32, edge_reload_64, edge_reload_128
     - five beacons each, the SFD's last symbol on raked symbols ``c - 2`` to
       ``c + 2`` of a weight reload at count ``c``, so that the reload falls
       on the symbol before, on and after the deciding symbol whatever the
       first raked symbol is to within one. Every beacon must be received,
       with lock in window symbol ``N + N_v`` and the peak magnitude checked.
   * - edge_noise_extremes
     - two paths 10 samples apart at 13 dB with about 20 summed symbols, the
       later path near 24 times the noise floor and ``FP`` at 0x50: ``NOISE``
       at 0 and 0x80 must take the first path (near 12 times the floor), and
       0xFF must take the later one. The channel model's window sums give the
       ratios and the expected path, which must clear every threshold by 20%.
       Then ``NOISE`` 0xFF on a clean single path, with its peak magnitude.
   * - edge_noise_written_open
     - three windows of edge_noise_extremes's channel with ``W_CIR`` written
       and read back in ``SFD``: each must take the path of the ``NOISE`` it
       started with (0xFF, then 0x80, then 0xFF), and the next window the
       written one
   * - edge_reset_window_sum, edge_stop_window_sum
     - a 512-symbol preamble reset or stopped with about 45 symbols in the
       window sum. After the reset the first configuration write has its
       address phase in the last reset cycle and the next in the first cycle
       after it, and the start follows within ten cycles. After the stop the
       next start's data phase is the ABORTED record's write cycle, so it
       takes buffer 1. Each next window sums about 10 symbols of a clean
       beacon, whose timestamp and peak magnitude show that nothing of the
       first window's sum, count or offset remained.
   * - edge_first_path_27
     - two clean paths, the first at 0.6 of the later one and 27 samples
       (864 units) before it, the farthest that the window placement
       searches, at 0 ppm and at +40 ppm. The first path must give the
       timestamp.
   * - edge_fp_full
     - two clean paths 10 samples apart, the first at 0.6 of the later one:
       ``FP`` at 0xFF must take the later path, and at 0x80 the first
   * - edge_half_sample_1024_plus, edge_half_sample_1024_inverse
     - a 1,024-symbol preamble in a clean channel with carrier and clock at
       +40 ppm, and with the carrier at -40 ppm against the clock at +40 ppm,
       whose timestamp must lie within half an ADC sample (16 units) of the
       arrival, as the interface specification gives it for a clean channel
   * - edge_estimate_extremes
     - ``E`` at 1 on a 128-symbol preamble at -40 ppm and at 63 on a
       256-symbol preamble at +40 ppm, both clean and received with their
       timestamp and peak magnitude
   * - edge_acquisition_one
     - ``N`` and ``N_v`` at 1, so that lock comes two symbols into the
       preamble, at 0 ppm and at +40 ppm, each received with its timestamp
       and peak magnitude
   * - edge_stop_at_sfd
     - a clean beacon received once to find the cycle in which its SFD is
       found, then sent twice more so that the receiver repeats that window
       cycle for cycle (lock in the same cycle), with RX_STOP applied in the
       cycle that finds the SFD and in the cycle before. The first ABORTED
       record must carry the timestamp, first path, peak and carrier offset
       of the reference, the second none of them.
   * - edge_lost_before_reload
     - a beacon at 20 dB with a 256-symbol preamble whose air stops about 19
       raked symbols after the first, past the first block of 16 and before the
       first weight reload, while the receiver's noise goes on. The window must
       end SFD_TIMEOUT within 34 symbols of the cut, which covers the block that
       holds the cut and the next one, the symbol across the cut and the
       decision, with no SFD found and no other record. The lock must place the
       cut between the latest end of the first block and the earliest reload.
   * - edge_lost_after_reloads
     - the same with a 1,024-symbol preamble cut about 195 raked symbols in,
       after the reload at a count of 192
   * - edge_lost_before_reload_12db, edge_lost_after_reloads_12db
     - the same two cuts at Eb/N0 12 dB. The cut before the first reload
       passes (SFD_TIMEOUT 13.4 symbols after the cut). The cut after four
       reloads fails, with SFD_TIMEOUT only at the SFD limit, 810 symbols
       after the cut (a known failure, run by ``test-rx-top-known``)
   * - reset_acquisition
     - a window opened 60 symbols before a 128-symbol preamble, reset 10
       symbols into the preamble, with ``STATUS`` reading ``SEARCH`` in the
       cycle before the reset, then a beacon received straight away
   * - reset_estimate
     - reset 14 symbols after lock, in the channel estimate, with ``STATUS``
       reading ``SFD`` in the cycle before, then a beacon received straight
       away
   * - reset_phr, reset_payload
     - reset at the ADC word of the middle chip of the PHR, and of the
       payload of a 60-byte PSDU, with ``STATUS`` reading ``DATA`` in the
       cycle before, then a beacon received straight away and the other
       buffer unchanged
   * - reset_data_first, reset_data_phr0
     - a clean beacon received once to find its first ``DATA`` cycle, then
       sent again from a cycle of the same parity and reset in that cycle
       (``STATUS`` reads ``SFD`` in the cycle before), or 1, 40, 120, 250 and
       400 cycles after it, across the final weight load and PHR symbol 0.
       The case fails if the repeated window's lock or first ``DATA`` cycle
       moved. Each reset is followed by a beacon received straight away.
   * - reset_held_records
     - two OK records hold both buffers (a start is refused with
       ``NO_BUFFER``), then reset with a ``STATUS`` read held over the last
       reset cycle. That read and ``STATUS``, ``REC_COUNT``, ``REC_STATUS``
       and ``IRQ_STATUS`` from the first cycle after reset read 0, and both
       PSDUs read as received. The next beacon must take buffer 0 and the one
       after it buffer 1, and the PSDU in buffer 1 is still readable between
       them.
   * - reset_subword_write
     - byte and halfword writes to both RX buffers, with reset from the
       first cycle of the data phase, the read-modify-write's wait state.
       ``o_hreadyout``, ``o_hresp`` and ``o_hrdata`` must be low in that
       cycle, and the data phase held until reset ends and then performed
       from its start: OKAY after one wait state, the word holding the
       written lanes over its old contents, and ``ERROR`` at 0.
   * - reset_read_after_write
     - a word write to an RX buffer followed by a read of the same word,
       whose data phase waits a cycle, with reset from that cycle. The bus
       outputs are low in the first reset cycle, and the read is held
       through the reset and returns the written word with OKAY.
   * - reset_other_slave
     - another slave's read whose data phase waits through every reset
       cycle, from its first cycle or from two cycles before reset, and ends
       in the first cycle after reset. The receiver's ``W_ACQ`` read has its
       address phase in that cycle and returns the reset value, and a
       ``W_LEAD`` write and read back follow.

After each reset in reset_acquisition to reset_data_phr0, the ``W_PHY``
write has its address phase in the last reset cycle, so its data phase is
held over it, ``W_SCRAMBLER`` follows in the first cycle after reset, then
``W_TIMEOUT`` and the start of an immediate window, whose data phase must be
the third cycle after reset. A start in the first cycle after reset would be
refused with ``CONFIG_INVALID``, because ``SFD`` and ``W_SCRAMBLER`` reset
to 0. ``STATUS`` then reads ``PENDING`` with buffer 0 owned, and the beacon,
on the air across the reset, gets every check of a received beacon. Its record
must be the only one in the FIFO.

Where an edge case checks the record's peak magnitude, the expected value is
the window sum of the path's strongest tap taken from the channel's quantised
ADC samples: each symbol's 127 pulses with their signs, derotated by the
channel's carrier at the symbol's centre, summed from the nominal first raked
symbol to the SFD's last (the last 128 in a longer sum) and divided by their
number. The record must lie between 0.92 and 1.01 times that value at 0 ppm,
where ``cmag`` alone moves it, and down to 0.82 times with a carrier and clock
offset, where the grid keeps the path only within half a sample. A count that
is wrong by one symbol in a sum of 10 moves it by about 10%.

Receiver cover points
~~~~~~~~~~~~~~~~~~~~~

Each cover point of the receiver is reached by a directed case of
``test-rx-top`` and checked there against what was sent and against the
receiver's interface specification. A case that needs a frame the
transmitter never sends builds it from the reference model's functions
(PHR bits, RS parity, coded payload symbols and the convolutional encoder),
with chosen RS symbols inverted before the encoder.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - every record status
     - OK in every received beacon; TIMEOUT in timeout; SFD_TIMEOUT in
       sfd_timeout_stop and sfd_timeout_limit; PHR_ERROR in phr_error_modes,
       phr_error_fields and phr_error_rate; CRC_ERROR in crc_error and
       rs_five_errors; BLOCKED in blocked_before_rise, blocked_phases,
       tx_en_phr_hold and tx_en_last_chip; ABORTED in aborted_phases and
       aborted_before_rise; a dropped record in record_overflow
   * - every payload rate and burst mode
     - clean_512_62, clean_512_124, clean_128_62, clean_128_124
   * - carrier and clock offsets at +40 ppm and at -40 ppm
     - offsets_plus_40_512, offsets_plus_40_128, offsets_minus_40_512,
       offsets_minus_40_128; the mixed corners in offsets_mixed_512 and
       offsets_mixed_128 (carrier +40 ppm, clock -40 ppm) and in
       offsets_inverse_512 and offsets_inverse_128 (carrier -40 ppm, clock
       +40 ppm)
   * - a timing step early and a timing step late
     - timing_step_early, timing_step_late
   * - an RS codeword with exactly four corrections
     - rs_four_corrections
   * - five symbol errors in one RS codeword
     - rs_five_errors (CRC_ERROR); phr_error_fields (PHR_ERROR)
   * - a window that meets ``i_tx_en``
     - blink_pending, blocked_before_rise, blocked_phases,
       decode_tail_tx_en, tx_en_phr_hold, tx_en_end_events, tx_en_last_chip
   * - reset in mid-traffic in each phase, an access in the first cycle after
       reset, every output idle
     - reset_phases (``SEARCH``, ``SFD``, payload in ``DATA``, ``DECODE``);
       reset_mid_frame (``SEARCH`` and the PHR in ``DATA``, with a transfer
       held over the last reset cycle); reset_acquisition, reset_estimate,
       reset_phr, reset_payload, reset_data_first and reset_data_phr0, each
       followed by a beacon received straight away
   * - reset with records held, and reset while a data phase waits
     - reset_held_records; reset_subword_write, reset_read_after_write and
       reset_other_slave

For a timing step the case works out, from the channel's placement of every
pulse, how many samples a grid kept on the ADC sample nearest to the first
path's peak must move between two chips, and prints it. The case fails
unless the frame needs at least two steps in the wanted direction after the
RMARKER. What it checks in the receiver is the PSDU exact and the timestamp
within one ADC sample, because the number of steps the receiver made is not
visible at its ports.

Cases that place ``i_tx_en`` in a cycle that only the design fixes (the
decision of a PHR, or the cycle in which the frame's last chip is taken)
first receive the frame without it and read that cycle from the first
``DECODE`` cycle or from the window's end. The same frame is then sent again
with the ADC words, the window and the cycles in the same phase, so that it
reaches the receiver sample for sample as before, and ``i_tx_en`` rises in
that cycle. The case fails if the repeated frame's cycle moved.

System test
~~~~~~~~~~~

The system test in ``dv/sys`` joins both blocks as a tag carries them. Its
testbench top ``al_sys_tb`` holds one ``al_uwb_tx`` and one ``al_uwb_rx`` on
one clock and reset. The transmitter's ``o_time`` drives the receiver's
``i_time`` and its ``o_tx_en`` drives ``i_tx_en``. A small AHB-Lite decoder
puts both blocks on one host bus, the transmitter at 0x0000 and the receiver
at 0x1000. The C++ harness keeps its own count of the system time from reset
and from each time load, and it feeds the ADC bus from the channel model with
one word every second cycle while ``o_rx_en`` is high.

An anchor's beacon is a frame of the reference model, separate from the tag's
transmitter, with the automatic header and a PSDU of 20 bytes. After the
header it carries a slot assignment, with every field little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 3
     - type, 0xA5
   * - 4 to 5
     - tag ID
   * - 6 to 9
     - slot offset, in time units from the beacon's RMARKER to the tag's slot
       0
   * - 10 to 13
     - slot period, in time units
   * - 14 to 17
     - beacon interval, in time units from one beacon's RMARKER to the next

The host code is written from the two interface specifications, as the tag's
firmware would use them. It opens an at-time window, sleeps until the
receiver's interrupt, reads the record and the PSDU and pops the record. It
then takes ``S_0`` as the timestamp plus the slot offset, modulo 2^40, and
checks through ``SYSTIME`` that ``S_0`` lies far enough ahead for the slot
frame's preamble and leads. It writes ``SLOT_START``, ``SLOT_PERIOD`` and
``SLOT_CORR`` = 0, enables the slot timer, writes the payload into TX buffer 0
and pushes a slot-mode descriptor. Where a case asks for it, the firmware then
opens the window for the next beacon at the timestamp plus the beacon
interval, less the beacon's preamble and SFD and four symbols, before the slot
frame goes out. The bench checks:

* ``o_time`` in every cycle against its own count (the system time of the
  previous cycle, and 0 in reset and in the first cycle after it), and a
  ``SYSTIME`` read against the same count;
* the beacon's PSDU as sent, and its timestamp within one ADC sample (32
  units) of the true arrival less ``W_ANTD``;
* the slot frame at ``T_r = timestamp + slot offset + D_SLOT_OFFSET +
  D_ANTD`` modulo 2^40, which must lie within 32 units of the ``T_r`` that the
  true arrival gives;
* every lane sample of the run against the reference model's frame at that
  ``T_r`` (and 0 outside it), one ``o_rmarker`` at the RMARKER chip's tap 0,
  a SENT record with that timestamp and sequence number 0, and tx_en, pa_en
  and lo_en high from ``c0 - lead`` through ``c31 + lag`` with no other edge;
* with the next beacon's window opened before the blink, that tx_en is high
  only while that window is ``PENDING`` (``STATUS`` is read every 48 cycles
  meanwhile), that ``o_rx_en`` then rises in ``c_r``, and that the next beacon
  is received as above;
* that ``o_rx_en`` is never high in the cycle after a cycle with tx_en high,
  which is also a concurrent assertion in the testbench top, together with
  the rule that the shared time advances by 80 a cycle between loads.

.. list-table::
   :header-rows: 1

   * - Case
     - Set-up
   * - slot_from_beacon
     - beacon at 128-chip symbols and 124.8 MHz with ``W_ANTD`` = 10,768, slot
       frame at 32-chip symbols and 124.8 MHz (32 preamble symbols, pulse
       shape 1, gain 40, ``D_ANTD`` = 16,436), next beacon's window pending
       across the blink
   * - slot_across_wrap
     - beacon at 62.4 MHz with pulse shape 1, carrier offset +20 ppm and
       clock offset -15 ppm, the system time loaded so that the 40-bit wrap
       falls after the beacon's record and before the slot frame (``S_0``
       wraps), slot frame at 128-chip symbols and 62.4 MHz (16 preamble
       symbols, ``D_SLOT_OFFSET`` = 0x3000)
   * - reset_in_slot_frame
     - slot_from_beacon with the beacon's record kept, and a reset of 6
       cycles in the middle of the slot frame while the next beacon's window
       is pending. A ``W_CIR`` read presented in the last reset cycle must
       return its reset value once reset ends. Reads of both blocks from the
       first cycle after reset must find the slot timer off, no window and no
       record, the interrupts clear and ``SYSTIME`` at the count from reset.
       A second reset of 3 cycles holds a ``D_SCRAMBLER`` write across its
       end, which must read back. Every output and ``o_time`` stay 0 in reset
       (the AHB-Lite outputs of both blocks from the first reset cycle),
       ``o_time`` also in the first cycle after it, and no output moves while
       the reads run. The whole flow then passes again from time 0

Coverage of the receiver
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` measures both blocks in one pass. It builds every bench
again with Verilator's line and branch counters, runs the transmitter's tests
and the receiver's (the unit benches, the directed cases of ``test-rx-top``
and ``test-sys``) JOBS at a time, and then writes two reports. Each report
merges only its own benches' counts, counts only its own RTL (``rtl/*.sv`` of
``rtl/al_uwb_tx.f`` for the transmitter, ``rtl/rx/*.sv`` of
``rtl/al_uwb_rx.f`` for the receiver) and reads its own exclusion list
(``dv/cov/exclusions.txt`` and ``dv/cov/exclusions_rx.txt``). The target fails
if either block is below 90% of its lines or of its branch arms, if any of
its tests fails, if a bench wrote no counts, if an RTL file was built by no
bench, or if an exclusion no longer matches a point. It fails as well when
the tests' make exits with an error, or a report lists no RTL file, counts no
line or branch arm, or finds a file's points under another path. Exclusions
are keyed by patterns on the source text, so they follow their lines when the
RTL moves.
The receiver's report and the list of what no test reached are written to
``build/cov/rx``.

The receiver's cover points are checked as the transmitter's are, by the
cases that reach them, which fail when they do not. The report does not count
them by name.

Only lines that no run can reach or count are excluded: the assertion and
checker blocks, constant functions evaluated at elaboration, default items of
state registers whose values all have items, a code-index fallback that the
window start check rules out, an energy saturation that 63 symbols cannot
reach, a free-slot test of the Chien search that a degree-8 locator always
passes, the window unit's flat-curve arm and negative weight saturation,
which no sum that finds the SFD can reach, and points that Verilator declares
but never counts (an item of a package function, and if arms that end in a
return).

Targets of the receiver plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Target of the receiver plan
     - Make target
   * - clean channel, single path, any arrival phase, carrier and clock
       offsets across +-40 ppm, both rates and burst modes: every beacon
       received, PSDU exact, timestamp within 32 units
     - ``test-rx-top``: clean_512_62 to clean_128_124, arrival_sweep_0 to
       arrival_sweep_7, offsets_plus_40_512 to offsets_mixed_128;
       ``test-rx-sync``
   * - AWGN at Eb/N0 8 dB over both rates and burst modes, 1,000 beacons:
       at most 1% frame errors and 99% of timestamps within two samples
     - ``test-rx-link`` (outside CI), run at the full count
   * - AWGN as above, reported per payload mode and per polarity-byte
       distance
     - ``test-rx-link`` (outside CI), run at the full count
   * - two-path channel within the rake window at Eb/N0 10 dB: at most 1%
       frame errors and 99% of timestamps within two samples of the first
       path
     - ``test-rx-link`` (outside CI), run at the full count
   * - 1,024-symbol preambles in the hardest mode at Eb/N0 8 dB, polarity
       bytes of distance 3 or more, 200 beacons: at most 1% frame errors
     - ``test-rx-link`` (outside CI), run at the full count
   * - carrier estimate within 0.03 turns per symbol in 99% of locked
       windows in the hardest mode at Eb/N0 8 dB
     - ``test-rx-sync-estimate`` (outside CI)
   * - SFD rule in the hardest mode at Eb/N0 8 dB: 128-symbol preambles,
       distance 2 or more, at most 1% missed or misplaced; 1,024-symbol
       preambles, distance 3 or more, at most 0.3% missed or misplaced, 0.3%
       early and 0.2% declared lost
     - ``make test-rx-sync`` with ``--rates`` (outside CI), and the
       1,024-symbol set of ``test-rx-link``
   * - a cut of the air ends SFD_TIMEOUT within 40 symbols at Eb/N0 8 dB
       and above, wherever it falls against the reloads
     - ``test-rx-top``: cut_before_reload_8db, cut_at_reload_8db,
       cut_after_reload_8db; ``make test-rx-sync`` with ``--cuts``
   * - noise only, 1,000 windows of 100 us: no record but TIMEOUT
     - ``test-rx-link`` (outside CI), run at the full count
   * - record within 2,000 cycles of the frame's last chip
     - ``test-rx-top``, ``test-rx-link`` and ``test-rx-curves``: every
       window with a beacon that runs to the decoders, whatever its status
   * - frame-error and timestamp curves over Eb/N0 4 to 12 dB
     - ``test-rx-curves`` (outside CI)
   * - system test: the tag's slot frame, programmed from a beacon's
       timestamp and PSDU, exact at the transmitter's lane bus
     - ``test-sys``: slot_from_beacon, slot_across_wrap
   * - 399.36 MHz at the slow corner, after synthesis and after layout
     - ``synth-rx``, ``pnr-rx`` (outside CI)

Measured figures of the receiver benches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows of ``test-rx-sync`` and ``test-rx-sync-sweep`` were measured on
release 1.2. The noisy windows come from the bench's noise mode, which you run
as ``make test-rx-sync RX_SYNC_RUN_ARGS="+verilator+rand+reset+2
+verilator+seed+31 --noise N EBN0"``, with ``--fp`` added where the row gives
``FP``. The rows of ``test-rx-demod`` were first measured before release
1.1, and ``make test-rx-demod`` on release 1.2 gave the same figures.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Result
   * - ``test-rx-channel``
     - matched-filter peak against ``arrival``, noise-free, no offsets
     - within 0.80 units on ADC words and 0.11 before the ADC
   * - ``test-rx-channel``
     - Eb/N0 from 2,000,000 generated noise samples
     - within 0.0023 dB of the set value, and 0.0104 dB from the ADC words of
       a noise-only window (quantisation noise included)
   * - ``test-rx-channel``
     - phase advance per preamble symbol
     - within 3e-15 rad, 5.1e-6 rad with a clock offset, 0.0066 rad on ADC
       words
   * - ``test-rx-channel``
     - symbol times at 40 ppm clock offset
     - within 0.51 units of the prediction, with the SFD's end 98 units off
       its true time
   * - ``test-rx-channel``
     - clamps of noise at 13.75 LSB rms
     - 39,748 of 2,000,000 values, 40,087 expected
   * - ``test-rx-channel-py``
     - NumPy waveform
     - within 1.5e-11
   * - ``test-rx-sync``
     - RMARKER against the true arrival, clean, 34 windows
     - within 5.7 units
   * - ``test-rx-sync-sweep``
     - RMARKER against the true arrival, clean, 98 windows
     - within 6.5 units. The target failed: in one window (sweep 16, opened
       39.7 symbols into a 128-symbol preamble) the peak field was 1.12 times
       the estimate's strongest tap a symbol, beyond the bench's 1.1 (Known
       issues, Peak field in one sweep window).
   * - ``test-rx-sync``, ``test-rx-sync-sweep``
     - carrier offset and phase at the PHR start, clean
     - within 0.00052 turns per symbol and 0.0092 turns
   * - ``test-rx-sync``, ``test-rx-sync-sweep``
     - lock and first rake symbol after the first preamble symbol in the
       window
     - at most 32.4 and 58.9 symbols (34 windows), 32.9 and 58.9 (98
       windows)
   * - ``test-rx-sync``, ``test-rx-sync-sweep``
     - SFD event after the last bank beat of the SFD's last symbol, and
       candidate ahead of the word that carries its start
     - at most 220 cycles, and at least 230 cycles
   * - ``test-rx-sync`` with ``--noise 30 11``
     - Eb/N0 11 dB (preamble Es/N0 9.7 dB), 30 windows, ``FP`` 0x60
     - SFD found in 30, RMARKER within two samples in 30, the channel
       estimate's first offset estimate 0.008 turns rms (from the windows'
       printed lines)
   * - ``test-rx-sync`` with ``--noise 40 8 --fp 0xA0``
     - Eb/N0 8 dB, 40 windows, ``FP`` 0xA0
     - acquisition locked in 40, SFD found in 39, RMARKER within two samples
       in 38
   * - ``test-rx-demod``
     - timing offset against the path, clean frames
     - within 0.05 sample (rms 0.03) once settled, 0.52 at most in the first
       symbols after an estimate 0.4 sample off with the drift unknown
   * - ``test-rx-demod``
     - 1,023-byte payloads at 40 ppm
     - 388 slips at 512 chips and 99 at 128 chips, no hard error, grid within
       0.71 sample of the path
   * - ``test-rx-demod``
     - sign error rate at Eb/N0 6 dB (Es/N0 5.4 and 5.2 dB), erasures
       counted half
     - 0.059 and 0.062, against 0.046 and 0.050 for an ideal receiver and
       0.049 and 0.043 for the matched filter on the unquantised samples
   * - ``test-rx-demod``
     - soft values at zero in AWGN at Eb/N0 6 dB
     - 5 to 7% of the payload's values
   * - ``test-rx-demod-sweep``
     - 200 frames, 78 of them in AWGN at Eb/N0 8 dB
     - every frame decoded, every PHR end event after the PHR's last burst
       and with a word before the one that holds the last chip's tap 0

Sampling at two samples a chip aliases a little of the pulse, which moves its
sampled matched-filter peak by up to 0.11 units, and a clean channel repeats
the same quantisation error on every pulse, which moves the peak on ADC words
by up to 0.8 units. Both are properties of the signal and not of the model.
On release 1.1, on the synchronisation path that release 1.2 replaced, the
noise mode of ``test-rx-sync`` (600 windows at Eb/N0 8 dB in the 512-chip,
124.8 MHz mode, preambles of 256 symbols) showed the SFD detector on soft
values missing or misplacing the SFD in 27 of 240 locked windows, against 45
of 240 for the earlier rule of hard signs on the same windows. This was not
repeated on release 1.2.

The link figures of release 1.3 come from one run of ``test-rx-link`` at the
plan's full counts (``make test-rx-link LINK_SHARDS=8 JOBS=4``), four shards
at a time on an 8-core machine shared with other runs: 470 million cycles
and 5,707 s of shard time. The AWGN set draws a random polarity byte for
each beacon and reports it by the byte's distance, which the bench computes
from the plan's definition (36, 91, 105 and 23 bytes at distances 1 to 4).

.. list-table::
   :header-rows: 1

   * - Target of the receiver plan
     - Result
   * - AWGN 8 dB, 1,000 beacons, frame-error rate at most 1%
     - met: 3 of 1,000 lost (0.3%, 1,899 s of shard time), all in the
       512-chip 124.8 MHz mode (3 of its 250, all before the SFD). The other
       three modes received 750 of 750.
   * - AWGN 8 dB, 99% of timestamps within two samples
     - met: 997 of 997 received
   * - AWGN 8 dB per polarity-byte distance
     - distance 1: 144 beacons, 0 lost; distance 2: 374, 1 lost (a missed
       SFD); distance 3: 381, 0 lost; distance 4: 101, 2 lost (missed SFDs),
       all three in the 512-chip 124.8 MHz mode
   * - 512-chip 124.8 MHz mode at +40 and -40 ppm, 100 beacons at each
     - 100 and 98 locked, lock 35.5 and 36.4 symbols after the first
       preamble symbol in the window on average, 62.4 and 86.9 at most; 8
       and 9 lost, 4 and 6 of them before the SFD; 89 of 92 and 90 of 91
       received timestamps within two samples (399 s)
   * - 1,024-symbol preambles in the 512-chip 124.8 MHz mode, offsets across
       +-40 ppm, bytes of distance 3 or more, 200 beacons, at most 1%
     - missed: 5 lost (2.5%, 1,296 s), SFD early in 1 (0.5% against 0.3%),
       declared lost in 4 (2.0% against 0.2%), missed or misplaced in none
       (0.3% allowed); 195 of 195 timestamps within two samples; lock 32.2
       symbols on average and 81.0 at most
   * - two-path 10 dB, 1,000 beacons, first path at half the later one and
       5 to 25 samples earlier, at most 1% frame errors and 99% of
       timestamps within two samples of the first path
     - met: 0 lost, 1,000 of 1,000 timestamps within two samples of the
       first path (1,671 s)
   * - noise only, 1,000 windows, no record but TIMEOUT
     - met: 1,000 of 1,000 TIMEOUT (441 s)
   * - record within 2,000 cycles of the ADC word of the last chip
     - met: 2,375 windows ran to the decoders, the latest ended 204 cycles
       after the word

The release 1.2 figures below are kept for comparison.

The link figures below come from one run of ``test-rx-link`` at the plan's
full counts on release 1.2, in 28 shards (``LINK_SHARDS=28``), seven and
later up to twelve at a time on an 8-core machine shared with layout and
other test runs: 369 million cycles, 58,938 s of shard time, 2 hours 14
minutes of wall time. Four of the 28 shards ran beside the others, and
``run_link.sh`` with ``SUMMARY=1`` summed the 28 logs. ``dv/rx_tb/link_losses.py``
sorts the lost beacons of such a run by cause from the same logs.

.. list-table::
   :header-rows: 1

   * - Target of the receiver plan
     - Result
   * - AWGN 8 dB, 1,000 beacons, frame-error rate at most 1%
     - missed: 30 of 1,000 lost (3.0%, 28,082 s of shard time), all in the
       512-chip 124.8 MHz mode (30 of its 250, 12.0%, 3 before the SFD and
       27 after it). The other three modes received 750 of 750.
   * - AWGN 8 dB, 99% of timestamps within two samples
     - met: 970 of 970 received
   * - 512-chip 124.8 MHz mode at +40 and -40 ppm, 100 beacons at each
     - 100 and 98 locked, lock 34.9 and 36.1 symbols after the first
       preamble symbol in the window on average, 62.4 and 86.9 at most; 22
       and 27 lost, 6 and 5 of them before the SFD (SFD_TIMEOUT, but for
       two TIMEOUT records at -40 ppm that never locked); 77 of 78
       and 73 of 73 received timestamps within two samples (6,006 s)
   * - two-path 10 dB, 1,000 beacons, first path at half the later one and
       5 to 25 samples earlier, frame-error rate at most 1%
     - met: 2 lost (0.2%, 19,902 s); 498 of 998 timestamps within two
       samples of the first path, every other one 5 to 25 samples late (a
       known issue)
   * - noise only, 1,000 windows, no record but TIMEOUT
     - met: 1,000 of 1,000 TIMEOUT (4,948 s)
   * - record within 2,000 cycles of the ADC word of the last chip
     - met: 2,119 windows ran to the decoders, the latest ended 204 cycles
       after the word

The 81 lost beacons of the run, by cause (``link_losses.py``): 63 took a
false SFD, 8 in the preamble, 34 in the PHR or payload and 21 after the
frame; 3 took the SFD a few symbols from the right one; 12 ended
SFD_TIMEOUT and 2 TIMEOUT; and one two-path beacon ended PHR_ERROR with the SFD right. No
beacon ended CRC_ERROR, and no OK record carried a wrong PSDU. The
known-issues list gives the traced mechanism.

The ``LINK_LONG`` set ran on its own on release 1.2 with 40 beacons instead
of its default of 100, five of each rate and burst mode at each offset
(``make test-rx-link LINK_BEACONS=0 LINK_EDGE=0 LINK_TWO_PATH=0
LINK_NOISE=0 LINK_LONG=40 LINK_SHARDS=8 JOBS=4``). On a machine loaded well
beyond its eight cores a received long beacon took 120 to 450 s of shard
time, 320 s in the median, so 100 would have needed about two hours on four
processes. The run simulated 18.8 million cycles in 11,894 s of shard time
and 3,071 s of wall time (1,579 cycles a second a shard). One lost beacon is
already 2.5% of 40, so the run can show a miss of the frame-error target but
cannot show it met. Before it, one beacon of each mode at +40 ppm and Eb/N0
20 dB was received with the PSDU exact and the timestamp within 1.1 units
of the true arrival.

.. list-table::
   :header-rows: 1

   * - 1,024-symbol preamble, Eb/N0 8 dB
     - Result
   * - frame-error rate at most 1%, 40 beacons
     - missed: 5 lost (12.5%), all in the 512-chip 124.8 MHz mode, 2 of 5
       at +40 ppm and 3 of 5 at -40 ppm. The other three modes received 30
       of 30.
   * - 99% of timestamps within two samples
     - met: 35 of 35 received, all within one sample, 14.6 units at most
       and 4.6 rms
   * - lost before the SFD
     - 1, an SFD_TIMEOUT at -40 ppm in the 512-chip 124.8 MHz mode after
       lock
   * - lost after an SFD was taken
     - 4 PHR_ERROR records, each a false SFD 299 to 931 symbols before the
       true one, inside the preamble (``link_losses.py``)
   * - lock after the first preamble symbol in the window
     - 31.6 symbols on average and 54.4 at most at +40 ppm, 29.4 and 49.3
       at -40 ppm, every window locked. The 512-chip 124.8 MHz mode locked
       latest, 38.8 symbols on average at +40 ppm and 32.2 at -40 ppm, and
       every window of the other modes within 31.7 symbols.
   * - PHR errors
     - 4 PHR_ERROR records, no decoded record with a wrong PSDU length, no
       RS correction in any received beacon. PHR symbol errors cannot be
       counted apart from the payload's at the ports.
   * - record after the ADC word of the last chip
     - 35 windows ran to the decoders, the latest ended 203 cycles after the
       word

On release 1.3, ``test-rx-curves`` with ``CURVE_BEACONS=20`` (13.7 million
cycles, 103 s of shard time, 33 s on four processes) lost 14, 2, 0, 0 and 0
of 20 beacons at 4, 6, 8, 10 and 12 dB, and placed every received timestamp
within one sample (rms 9.9, 4.9, 5.0, 3.5 and 4.4 units).

``test-rx-curves`` with ``CURVE_BEACONS=20`` on release 1.2 (five beacons of
each rate and burst mode at each point, offsets across +-40 ppm, 15.0
million cycles, 3,417 s of shard time, 1,085 s on four processes) gave the
curves below. Timestamp shares and the rms error are taken over the received
beacons, in time units. Five beacons a mode at a point give only a coarse
curve. At 6 dB, 4 of the 5 beacons of the 512-chip 124.8 MHz mode were
lost and none of the other modes'. Release 1.1 at the same count lost 18,
7 and 1 beacons at 4, 6 and 8 dB, and placed one of its 19 received
timestamps at 8 dB more than two samples off.

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - Beacons
     - Frame-error rate
     - Timestamps within one sample
     - Timestamps within two samples
     - Timestamp error rms (units)
   * - 4
     - 20
     - 0.550 (11)
     - 1.000
     - 1.000
     - 9.1
   * - 6
     - 20
     - 0.200 (4)
     - 1.000
     - 1.000
     - 5.4
   * - 8
     - 20
     - 0.000 (0)
     - 1.000
     - 1.000
     - 4.2
   * - 10
     - 20
     - 0.000 (0)
     - 1.000
     - 1.000
     - 3.8
   * - 12
     - 20
     - 0.000 (0)
     - 1.000
     - 1.000
     - 5.5

The directed cases of ``test-rx-top`` gave the figures below on release 1.1
or earlier, on the synchronisation path that release 1.2 replaced. They were
not repeated on release 1.2, except where a row gives a release 1.2 figure.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - beacons received in the directed cases (clean channel)
     - 97 of 97, PSDU exact
   * - timestamp error against the true arrival less ``W_ANTD``
     - 3.5 units at most (two_path_clean included)
   * - first preamble symbol inside the window to lock
     - 26.9 to 32.9 symbols
   * - window end after the ADC word of the last chip
     - 236 cycles at most; on release 1.2, 244 at most in the directed
       cases (reset_held_records) and 204 at most over the 2,119 windows of
       the ``test-rx-link`` run above
   * - carrier-offset estimate at +-40 ppm
     - within 0.0001 turn per preamble symbol
   * - ``o_irq`` after the cycle that ends the window
     - 2 cycles
   * - SFD_TIMEOUT of the 1,150-symbol preamble
     - 5 cycles after the ADC word of window sample ``1016 x 1040``
   * - run time of ``test-rx-top``
     - 10.0 minutes for 131 cases in the last release 1.4 CI run, slot
       waits included (overview, Building and testing)

On release 1.1 or earlier, on the synchronisation path that release 1.2
replaced, a first-path fraction of 1/16, which lies below the sidelobe of
pulse shape 0, placed the first path 3 samples early (timestamp error -90.7
units), which is why ``W_CIR`` resets to a fraction of one half. This was not
repeated on release 1.2.

Synchronisation of release 1.3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.3 estimates the carrier on the path's taps over 24 symbol pairs,
reads the first CIR back from the same symbols, starts a second-order phase
loop from the estimate, judges the SFD without its energy test, checks a lost
preamble against the response predicted at each reload, and keeps one tap
beyond each end of the rake window. These cases of ``test-rx-top`` cover it.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - late_lock_87, late_lock_87_8db
     - a 128-symbol beacon in the 512-chip, 124.8 MHz mode at -40 ppm, the
       window opened so that lock comes at preamble symbol 87 (read from
       ``STATUS.PHASE``), received with its PSDU exact and its timestamp
       within the clean-channel limit, clean and at Eb/N0 8 dB
   * - cut_before_reload_8db, cut_at_reload_8db, cut_after_reload_8db
     - the air cut 6 symbols before, at and 6 symbols after the reload at 64
       summed symbols, at Eb/N0 8 dB: SFD_TIMEOUT within 40 symbols of the
       cut
   * - first_path_tap_31, lost_partial_fade
     - a first path on rake tap 31 timed within half a sample, and a first
       path that fades after the first reload leaving nine tenths of the
       rake output, received
   * - first_path_tap_0
     - a first path on rake tap 0 whose peak leans toward the tap outside
       the window (a known failure, run by ``test-rx-top-known``)
   * - loop_step_0p06, loop_step_0p03
     - the carrier stepped by 0.06 and by 0.03 turns a symbol right after
       the estimate's 25 symbols, both signs, received (loop_step_0p03 is a
       known failure, run by ``test-rx-top-known``)
   * - edge_lost_after_reloads_12db
     - a cut after four reloads at 12 dB ends SFD_TIMEOUT (a known failure
       in release 1.2, now in ``test-rx-top``)

The preamble-path bench measures the figures below. Each ran on the
synchronisation RTL of release 1.3 in the hardest mode (512 chips,
124.8 MHz) at Eb/N0 8 dB, except where the row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Make target
   * - carrier estimate error over 1,000 windows at offsets across
       +-40 ppm (999 locked), turns per symbol
     - first estimate 0.0067 median, 0.0290 at the 99th percentile, 0.0573
       at most; handed on (refined) 0.0069, 0.0263 and 0.0369
     - ``test-rx-sync-estimate``
   * - lock to the estimate's hand-over, 100 windows in each payload mode
     - 28.0 symbols in every mode, the first rake symbol within one more
       symbol; first preamble symbol in the window to hand-over 56.8 to 56.9
       median, 88.8 at the 99th percentile and 104.8 at most in the hardest
       mode
     - ``test-rx-sync-budget``
   * - SFD rule per polarity-byte distance, 128-symbol preambles
     - missed or misplaced: distance 2, 2 of 250 locked windows (0.8%);
       distance 3, 3 of 250 (1.2%); distance 4, 4 of 249 (1.6%); declared
       lost 3, 4 and 1
     - ``test-rx-sync RX_SYNC_RUN_ARGS=".. --rates 500 8 --rates-seed 1"``
       and ``--rates-seed 2``
   * - SFD rule per polarity-byte distance, 1,024-symbol preambles
     - distance 3: 1 missed, 1 early and 2 declared lost of 150; distance
       4: 1 declared lost of 150
     - ``test-rx-sync RX_SYNC_RUN_ARGS=".. --rates 150 8 --preamble 1024
       --least-distance 3 --rates-seed 11"`` and ``--rates-seed 12``
   * - air cut with the receiver's noise going on, 102 windows
     - 99 end lost within 40 symbols of the cut (22.4 median, 31.4 at most),
       3 take a false SFD after the cut
     - ``test-rx-sync RX_SYNC_RUN_ARGS=".. --cuts 6 8 --rates-seed 31"``
   * - two paths, the first at half the later one and 5 to 25 samples
       earlier, Eb/N0 10 dB, 200 windows
     - 200 of 200 timed on the first path with the reset ``FP`` of 0x50,
       113 of 200 with 0x80
     - ``test-rx-sync RX_SYNC_RUN_ARGS=".. --two-path 200 10 --fp 0x50
       --rates-seed 21"``
   * - single path, 300 windows, largest noise tap against the floor
     - 295 of 297 timestamps within two samples, largest noise tap 3.79
       times the floor
     - ``test-rx-sync RX_SYNC_RUN_ARGS=".. --noise 300 8 --fp 0x50"``
   * - edge cases, eight arrival draws
     - 62 of 73 checks pass (Known issues, First path at the rake window's
       edges)
     - ``test-rx-sync-edges``

In every row ``..`` stands for ``+verilator+rand+reset+2
+verilator+seed+31``. These runs are outside CI.

Poll response
-------------

The poll response joins the receiver's poll filter and event port to the
transmitter's response mode. The transmitter's reference model gives the
response's samples from its descriptor, the trigger time and the carrier
estimate, the inserted block included, so every response sample is checked
exact as for any frame.

Transmitter cases
~~~~~~~~~~~~~~~~~

The response cases of ``test-top`` drive the poll inputs directly from the
bench. ``make test-top-response`` runs them alone, for the planted faults.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - response_random_1 to response_random_4
     - 72 outcomes each, 240 triggers on time, 15 late and 32 cancels in
       all, over every symbol length, burst mode, STS mode, shape, gain and
       code, preambles of 16 to 1,024 symbols, antenna delays and leads,
       reply delays from the least on-time value up, the block at any legal
       offset and estimates at +-2048; 22 or 23 a case cross 2^40 inside the
       frame. Every sample, RMARKER, enable and record against the model
   * - response_boundary
     - on time with no unit to spare and LATE one unit below, four variants,
       the LATE interrupt only when late
   * - response_cancel
     - NO_POLL in the cycle after the decision, ``STATUS``, buffer release,
       ``DONE`` alone and ``SEQ_NEXT`` around it, a frame behind it sent
       after it, a late frame after it still LATE, a second response refused
       in the record's cycle and taken after it
   * - response_latch
     - an outcome in the push's own cycle or before it ignored, later
       outcomes ignored, an outcome between two responses ignored, noise on
       the poll inputs while ``i_poll_valid`` is low
   * - response_busy
     - ``STATUS.RESPONSE`` from the cycle after the push, ``RESPONSE_BUSY``
       with ``PUSH_FULL`` and ``PUSH_INVALID`` taking precedence, three
       frames behind sent in order
   * - response_refused_modes
     - a response refused in repeated-frame mode, a block refused outside
       response mode, a response taken after leaving the mode
   * - response_block_limits
     - 16 variants: the last legal offset and one byte past it, over the
       automatic header, PSDUs of 13 and 14 bytes, a 1,023-byte PSDU, blinks
   * - response_queue_order
     - a trigger latched while waiting behind a frame and at the head, a
       cancel, a response made LATE by a late arm, frames behind in order
   * - response_abort_flush
     - abort with the response waiting and with its outcome latched, flush
       while waiting and in the arm cycle, abort on the air and between arm
       and decision
   * - response_time_load
     - ``TIME_LOAD`` refused while a response waits, taken after a flush
   * - response_reset
     - reset while waiting and on the air, a push held over reset into the
       first cycle after it, a new response after it

The register-model cases regs_random_1 to regs_random_4 also push and cancel
responses and check NO_POLL, its arm, ``RESPONSE_BUSY`` and
``STATUS.RESPONSE`` against the register model. They now run 16,000
accesses each, because the new staging register moved the random stream and
8,000 no longer reached every required outcome. ``test-sched`` (response
frames), ``test-fctrl``, ``test-coding`` (24 response-block frames) and
``test-host`` check the units on their own.

Receiver cases
~~~~~~~~~~~~~~

A bus monitor in ``test-rx-top`` checks the event port in every case: one
``o_poll_valid`` a taken start in cycle ``c_e + 1``, all four outputs 0
outside it and in reset, no match when the start latched the filter off, and
the POLL bit, timestamp and estimate of each record read back equal to its
event, dropped records and pops in the record's cycle included.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - poll_match_first_bytes, poll_match_last_bytes
     - a match at offset 0, on the four bytes before the FCS and on the only
       four bytes of a 6-byte PSDU
   * - poll_offset_past_end
     - no match when the bytes reach the FCS, at offset 1020, on a PHR-only
       frame or on a 5-byte PSDU
   * - poll_mask, poll_disabled
     - a bit that differs under the mask, bytes that differ outside it, the
       filter off, an empty mask
   * - poll_bad_fcs, poll_after_correction
     - matching bytes with a wrong FCS (CRC_ERROR, no match), and three
       RS-corrected symbols in the filter's bytes (a match)
   * - poll_written_in_window
     - a filter written during SEARCH reaches only the next window
   * - poll_event_statuses, poll_event_blocked_aborted, poll_event_dropped
     - the event for TIMEOUT, SFD_TIMEOUT, PHR_ERROR, CRC_ERROR, BLOCKED and
       ABORTED, and for a matching record dropped on a full FIFO
   * - poll_reset_in_window
     - reset in DATA gives no event, a start in the first cycle after reset,
       the filter registers read after reset

``test-rx-host`` runs every status with and without a match, a matched
record dropped on a full FIFO and a pop in ``c_e + 1``, and resets in
``c_e`` and ``c_e + 1``. ``test-rx-decode`` draws a filter for every frame
and takes the expected match from its reference decoders' bytes.
``formal-rx-host`` proves that POLL comes only with OK and four properties of
the event port.

System cases
~~~~~~~~~~~~

In ``test-sys`` the receiver's event port drives the transmitter's poll
inputs. The anchor's poll is a frame of the reference model sent through the
channel model, and the tag's response is checked exact at the lane bus
against the model's response for the reported ``T_p`` and estimate. The tag's
transmit and receive paths are modelled by the bench and calibrated in
``D_ANTD`` and ``W_ANTD``. The bench computes the time of flight as an anchor
does: with ``T1`` the poll's RMARKER and ``T4`` the response's arrival at the
anchor, both on the channel's time, and the clock ratio
``1 + cfo / (2^12 x 8128)`` from the inserted estimate, the flight is
``((T4 - T1) - (T_r - T_p)(1 + cfo / (2^12 x 8128))) / 2``.

.. list-table::
   :header-rows: 1

   * - Case
     - Conditions
   * - poll_response_offsets
     - -17.5, 0 and +23 ppm, three poll modes and three response modes
   * - poll_response_plus_40, poll_response_minus_40
     - +40 and -40 ppm
   * - poll_response_least_delay
     - ``D`` at the specification's least reply delay, at -40 ppm with
       nonzero paths and leads, and the specification's example at +40 ppm
   * - poll_response_other_tag
     - a poll for another tag cancels the response, the next poll is
       answered
   * - poll_response_reset
     - reset with the response armed and in its preamble, accesses from the
       last reset cycle on, a clean exchange after it
   * - poll_response_across_wrap
     - the 40-bit wrap in the reply delay and in the response's preamble
   * - poll_response_8db, poll_response_8db_512_124
     - six polls at Eb/N0 8 dB at 128 chips and three in the 512-chip,
       124.8 MHz mode, offsets within +-40 ppm

Every poll was received and answered exact. The largest time-of-flight error
was 2.66 units in a clean channel and 5.3 units at 8 dB, against 32, and
the receiver's event came at most 203 cycles after the poll's last chip
reached the ADC, against 2,001 in the least reply delay.

.. list-table::
   :header-rows: 1

   * - Target of the poll response plan
     - Make target
   * - response RMARKER exactly at ``T_p + D - T_antd``, ``T_r = T_p + D``,
       over at least 200 random triggers across the wrap
     - ``test-top``: response_random_1 to response_random_4
   * - response PSDU exact, block holds ``T_p``, ``T_r`` and the estimate
     - ``test-top``, ``test-sys``
   * - on time at the least ``D``, LATE one unit below
     - ``test-top``: response_boundary; ``test-sched``
   * - cancel by a timeout, a failed filter or FCS, a stopped window
     - ``test-top``: response_cancel, response_latch; ``test-sys``:
       poll_response_other_tag
   * - system test, time of flight within 32 units
     - ``test-sys``
   * - system test at Eb/N0 8 dB, every received poll answered exact
     - ``test-sys``: poll_response_8db, poll_response_8db_512_124
