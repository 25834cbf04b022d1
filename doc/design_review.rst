Design review
=============

The plan was reviewed twice before design work, by reviewers who had only the
requirements and the plan, and its STS, slot-timer and test-mode sections
were reviewed once more before those were built. Each row below is a fault
they could show with a concrete case, the change that answers it, and the
test or run that covers it. Test names are make targets, with the case name of the top-level
testbench after a colon.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Frame 8 is armed on buffer B while frame 7 (buffer A) is still on the
       air. With one frame context, frame 7's record carries frame 8's sequence
       number and timestamp and releases B, so A stays owned and the host can
       overwrite B under frame 8. A LATE record for frame 8 also overtakes
       frame 7's record.
     - critical
     - Every armed frame pushes a tag (sequence number, ``T_r``, buffer,
       status) into an in-flight tag FIFO. Records and buffer releases come
       from each frame's own tag, in arm order.
     - ``test-top``: back_to_back, late; ``test-fctrl``
   * - An abort lands while the tail of frame N and the first words of frame
       N+1 are both in the chip FIFO. Both are cut, one record is written, and
       N+1's buffer is never released.
     - major
     - Chip words carry a frame parity bit, and an abort writes an ABORTED
       record for the frame on the air and for the armed frame behind it.
     - ``test-top``: abort_overlap; ``test-fctrl``
   * - A frame ends with STS after its payload, and the next frame is due 2 us
       later with a 1 us lo_en lead. With the lead charged in full, the late
       rule refuses it although lo_en is still high from the first frame.
     - critical
     - The late rule charges only the part of an enable's lead that it has not
       already covered by being high (see the second-review row on aborts).
     - ``test-top``: back_to_back_long_lead (after a 512-chip payload),
       sts_back_to_back (after an STS after the payload, 5 us lo_en lead);
       ``test-sched``
   * - Repeated-frame mode writes a record per repetition, so the first record
       releases the buffer while later repetitions still read it, and the
       reference count goes below zero.
     - major
     - A repeated descriptor holds its one reference until the mode is left.
     - ``test-top``: repeat_owned_buffer, repeat_exit_armed; ``test-fctrl``;
       ``test-host``
   * - With HREADYOUT high in reset, a DESC_PUSH presented in the last reset
       cycle completes its address phase unseen and then OKAY, so the push is
       lost.
     - major
     - HREADYOUT is low in reset, and a transfer presented during reset waits
       and is taken after it (see the second-review row on the address phase).
     - ``test-top``: reset; ``test-host``
   * - Stepping 10^6 slots of 100 us in the top-level simulation takes
       4 x 10^10 cycles, hours against a ten-minute CI.
     - major
     - The slot timer is a slot sequence stepped once per slot and a
       comparator against the system time, and its testbench steps the
       sequence every cycle.
     - ``test-slot`` (10^6 slots at +200, -200 and 0 ppm, about 0.5 s
       each); ``test-top``: slot_drift, slot_candidates, slot_wrap
   * - 2,000 random schedules with full preamble and PSDU ranges need about
       2.3 x 10^9 cycles, far beyond the CI budget.
     - major
     - Random schedules weight preamble and PSDU lengths short. Directed
       frames take the longest preamble and payload.
     - ``test-top-random`` (reports its run time); ``test-top``:
       preamble_lengths, psdu_shapes
   * - An immediate frame defined through its scheduled time starts 24
       preamble symbols in the past, so every immediate frame is late.
     - minor
     - ``T_first`` is the first cycle boundary at least
       ``(LEAD_FIXED + N) * 80`` after the decision, and ``T_r`` follows from
       it with no antenna delay.
     - ``test-top``: immediate; ``test-sched``
   * - A word write's data phase and the next read's address phase meet on
       the single-port TX buffer macro, so zero-wait reads and writes cannot
       both hold.
     - minor
     - Registers take no wait state. A buffer read that meets a write on the
       same macro waits one cycle, and a narrow write takes one wait state.
     - ``test-top``: bus; ``test-host``
   * - A root-raised-cosine pulse scaled not to saturate a dense burst at
       gain 63 falls to about 41 dB SQNR on the STS and 42.6 dB on the
       preamble.
     - minor
     - The pulses and the ROM scale were chosen with the SQNR of every
       section type measured first.
     - ``test-pulses`` (per section); ``sqnr`` (top-level frame, per section)
   * - Second review: only this block is in reset while the bus runs. The
       previous data phase belongs to another slave, so HREADY is high and a
       write's address phase completes into a slave whose address register is
       held in reset. The write is lost and answered OKAY.
     - major
     - The address phase is captured in reset whenever ``i_hready`` is high.
       Its data phase is held with HREADYOUT low until reset ends and the
       transfer is then performed.
     - ``test-host`` (the other slave drives ``i_hready``); ``test-top``:
       reset
   * - Second review: frame A's lo_en (4,000-cycle lead) rises and A is
       aborted 10 cycles later. lo_en stays high for its lag, so queued frame
       B, 200 cycles away, passes a rule that waives the lead of any enable
       high at arm, and is sent with 210 cycles of LO settling.
     - major
     - Each enable counts its consecutive high cycles ``h_e``. An enable high
       at the decision waives only ``h_e`` of its lead, so B is LATE.
     - ``test-top``: abort_in_lead; ``test-sched``
   * - Second review: repeated-frame mode always has a frame armed, so an exit
       is either never allowed or drops the buffer's only reference while an
       armed repeat has still to read it.
     - major
     - Exit is a stop request taken at any time. No further repeat is armed,
       the frames already armed finish or are aborted, and only then is the
       mode left and the buffer released.
     - ``test-top``: repeat_exit_armed, repeat_abort, repeat_stop_sweep;
       ``test-fctrl``
   * - Third review: repeated-frame mode keeps descriptor D (buffer 0) at the
       queue head with E (buffer 1) queued behind it. A flush drops D with a
       FLUSHED record while a repetition still reads buffer 0, the host then
       writes the payload in mid-frame, and the release at the end of the
       mode drives the count below zero.
     - critical
     - D moves at its arm into a repeat context outside the queue and keeps
       its one reference. Flush touches only the queue. Repetitions' records
       keep the buffer, and it is released once, with the last record after
       the mode is left. An abort in the mode aborts the armed repetitions
       and is a stop request.
     - ``test-top``: repeat_flush, repeat_abort, repeat_exit_armed;
       ``test-fctrl``
   * - Third review: a 50 us frame repeats every 10 us. Each late try takes a
       few cycles and its LATE record waits behind the frame on the air, so
       about nine tags need a tag FIFO of five, and records are lost or carry
       the wrong sequence number and timestamp.
     - major
     - A repetition is armed only after the previous one is decided and
       while no LATE record waits behind an earlier record. A push whose
       interval is below the frame's airtime is refused.
     - ``test-top``: repeat_on_time, repeat_late, repeat_interval;
       ``test-host`` (airtime at every PSDU length); ``test-fctrl``
