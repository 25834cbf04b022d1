Design review
=============

The plan was reviewed once before design work, against the requirements and
the plan alone, and its STS, slot-timer and test-mode sections were reviewed
once more before those were built. Rows marked Specification record three
further faults whose fixes are in the specification. Each row below is a
fault shown with a concrete case, the change that answers it, and the test
or run that covers it. Test names are make targets, with the case name of
the top-level testbench after a colon.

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
       already covered by being high (see the Specification row on aborts).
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
       and is taken after it (see the Specification row on the address
       phase).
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
       preamble_lengths, psdu_shapes, long_payloads, sts_long_preamble
   * - An immediate frame defined through its scheduled time starts 24
       preamble symbols in the past, so every immediate frame is late.
     - minor
     - ``T_first`` is the first cycle boundary at least
       ``(LEAD_FIXED + N) * 80`` after the decision, where ``N`` is the
       frame's lead need (Interface specification, Arm and the late rule),
       and ``T_r`` follows from it with no antenna delay.
     - ``test-top``: immediate; ``test-sched``; ``test-top-random``
       (immediate frames in the random schedules)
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
   * - Specification: only this block is in reset while the bus runs. The
       previous data phase belongs to another slave, so HREADY is high and a
       write's address phase completes into a slave whose address register is
       held in reset. The write is lost and answered OKAY.
     - major
     - The address phase is captured in reset whenever ``i_hready`` is high.
       Its data phase is held with HREADYOUT low until reset ends and the
       transfer is then performed.
     - ``test-host`` (the other slave drives ``i_hready``); ``test-top``:
       reset
   * - Specification: frame A's lo_en (4,000-cycle lead) rises and A is
       aborted 10 cycles later. lo_en stays high for its lag, so queued frame
       B, 200 cycles away, passes a rule that waives the lead of any enable
       high at arm, and is sent with 210 cycles of LO settling.
     - major
     - Each enable counts its consecutive high cycles ``h_e``. An enable high
       at the decision waives only ``h_e`` of its lead, so B is LATE.
     - ``test-top``: abort_in_lead; ``test-sched``
   * - Specification: repeated-frame mode always has a frame armed, so an exit
       is either never allowed or drops the buffer's only reference while an
       armed repeat has still to read it.
     - major
     - Exit is a stop request taken at any time. No further repeat is armed,
       the frames already armed finish or are aborted, and only then is the
       mode left and the buffer released.
     - ``test-top``: repeat_exit_armed, repeat_abort, repeat_stop_sweep;
       ``test-fctrl``
   * - STS review: repeated-frame mode keeps descriptor D (buffer 0) at the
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
   * - STS review: a 50 us frame repeats every 10 us. Each late try takes a
       few cycles and its LATE record waits behind the frame on the air, so
       about nine tags need a tag FIFO of five, and records are lost or carry
       the wrong sequence number and timestamp.
     - major
     - A repetition is armed only after the previous one is decided and
       while no LATE record waits behind an earlier record. A push whose
       interval is below the frame's airtime is refused.
     - ``test-top``: repeat_on_time, repeat_late, repeat_interval;
       ``test-host`` (airtime at every PSDU length); ``test-fctrl``

Review of the beacon receiver plan
----------------------------------

Before the beacon receiver was built, its plan was reviewed once against the
requirements, the transmitter's plan and specification and the receiver plan,
and the plan's budgets were recomputed. The five faults found are below, in
the form of the table above. Test names are make targets, with the case name
of the receiver's top-level testbench (``test-rx-top``) after a colon.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A beacon at 512 chips in the 124.8 MHz mode arrives at Eb/N0 8 dB with
       offsets of 40 ppm. A preamble symbol then holds about 6.7 dB Es/N0,
       the best single ADC sample carries only 46 to 65% of a pulse's energy,
       and the carrier offset costs 1.6 dB within a symbol. Sweeping 8
       windows of 128 hypotheses with dwells of 4 symbols, at a threshold
       that keeps noise-only windows clean, detects the path in 0.1 to 8.5%
       of the visits, so most beacons with a 128-symbol preamble are missed.
     - critical
     - Acquisition tests all 508 chip hypotheses in every symbol with a fast
       m-sequence transform (a permutation, a 128-point Walsh-Hadamard
       transform and a second permutation), integrates each over 24 symbols
       in an energy memory and verifies over 8 more symbols. The plan adds
       the neighbouring hypotheses at the peak. Chip-rate sums put a path
       almost wholly on one hypothesis, so the peak is taken on one
       hypothesis and the verify ranks the five nearest the detected one
       (Receiver microarchitecture, Acquisition, sections Integration and
       Verify and lock).
     - ``test-rx-search`` (noisy preambles with carrier offsets);
       ``test-rx-sync`` (+-40 ppm in every pairing, acquisition time
       printed); ``test-rx-top``: offsets_plus_40_512,
       offsets_minus_40_512, offsets_mixed_512, offsets_plus_40_128,
       offsets_minus_40_128, offsets_mixed_128 (clean channel, lock within
       64 symbols); ``test-rx-link`` (outside CI): the AWGN frame-error
       target at Eb/N0 8 dB over every rate and burst mode, the 512-chip,
       124.8 MHz mode at +40 and -40 ppm with its acquisition time and
       losses before the SFD, and 1,000 noise-only windows, which all ended
       TIMEOUT. The run's set at exactly +40 and -40 ppm covers the 512-chip,
       124.8 MHz mode only. Acquisition now locks in that mode, but the
       frame-error target is still missed after lock (Known issues, AWGN
       target missed).
   * - A clean single-path beacon. The transmitter's ``T_r`` is tap 0 of the
       RMARKER chip and both pulse shapes peak 240 units later, while the
       earliest tap above a fraction of the peak lies 1 to 1.5 samples before
       the peak. Timestamps taken at that tap are 192 to 240 units late
       against a 32-unit target, and the slot frame that the host derives
       from them carries the error.
     - major
     - The fraction only chooses the path. The timestamp is taken at the
       first path's own peak tap, less the specified pulse delay of 240
       units and the RX antenna delay.
     - ``test-rx-top``: clean_512_62, clean_512_124, clean_128_62,
       clean_128_124, arrival_sweep_0 to arrival_sweep_7 (every ADC sample
       phase and 1/16 fraction), first_path_shape0, two_path_clean (a
       later path 1.8 times as strong);
       ``test-rx-sync`` (every fraction and sample phase, two paths, a first
       path 25 samples ahead of a stronger one);
       ``test-sys``: slot_from_beacon, slot_across_wrap (the slot frame
       exact at the transmitter's lane bus)
   * - A 1,024-symbol preamble, the window opened before the frame and lock by
       symbol 6. The SFD ends at symbol 1,032, more than 1,024 symbols after
       lock, so a good beacon ends SFD_TIMEOUT.
     - major
     - The SFD limit is counted from the first symbol of the integration that
       detected the preamble and is 1,040 symbols. This fix was itself wrong
       and is replaced by the SFD limit of the synchronisation revision below.
     - ``test-rx-top``: preamble_1024_before, sfd_timeout_limit,
       sfd_timeout_stop; ``test-rx-host`` (the limit with no SFD, an SFD in
       the limit cycle, a 1,024-symbol preamble from before the frame);
       ``test-rx-sync`` (two 1,024-symbol preambles at +-40 ppm, a preamble
       that stops without an SFD)
   * - The host pops the record of buffer 0 and starts the next window at
       once. That window may take buffer 0, so the PSDU that the host was
       about to read is refused or overwritten. Before the pop the buffer
       could not be read at all.
     - major
     - Hardware ownership ends when the record is written. After an OK or
       CRC_ERROR record the buffer is held for the host, readable and never
       given to a window, until the record is popped or dropped.
     - ``test-rx-top``: buffer_ownership, record_overflow; ``test-rx-host``
       (ownership to the cycle, the hold until the pop, bytes read before the
       pop, a held buffer behind a popped record)
   * - A window armed 400 us ahead ends BLOCKED when a blink 100 us ahead
       raises tx_en. A beacon that has been received in full ends BLOCKED when
       a slot frame's lead raises tx_en during the 2,000-cycle decode tail.
     - major
     - ``i_tx_en`` acts only in the cycle before ``o_rx_en`` would rise and
       while it is high. ``o_rx_en`` falls after the frame's last chip, the
       decoders finish without it, and a pending window stays pending across
       a blink. Only the PHR tells whether a payload follows, so a request
       between the PHR's last chip and the PHR is held. Without a payload the
       window goes on to ``DECODE``, and with one it ends BLOCKED when the
       PHR is decided.
     - ``test-rx-top``: blink_pending, blocked_before_rise, blocked_phases,
       decode_tail_tx_en, tx_en_phr_hold; ``test-sys``: slot_from_beacon
       (the next beacon's window pending across the blink);
       ``test-rx-host`` (``i_tx_en`` while pending, in the decision cycle, at
       and after the rise, in every phase, and held between the PHR's last
       chip and the PHR)

Review of the synchronisation and memory revision
-------------------------------------------------

After release 1.1 the receiver missed its AWGN target in the 512-chip,
124.8 MHz mode, and its search and acquisition memories were flop banks. The
plan was revised (a window channel estimate kept until the SFD, noise
thresholds, drift from the carrier estimate, the final first-path decision
after the SFD, memories in macros) and reviewed once against the
requirements, the receiver plan and the receiver's documents. The memory
arrangement, the relation of 4 units of drift per turn of carrier offset and
the symbol budget before the SFD search held. Four faults were found.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 1,024-symbol preamble at 40 ppm makes the symbol grid step about 38
       times before the SFD. If the running channel sum is shifted one tap at
       every step, it becomes a row of 25-symbol pieces one tap apart, the
       reloaded weights lose 6 to 14 dB and the clean-channel timestamp is 64
       to 75 units off.
     - critical
     - The sum is never shifted. The grid steps keep the path on its window
       tap, so every new symbol lands on the old ones within half a sample.
       The timestamp adds the timing loop's offset at the SFD against its
       mean over the summed symbols.
     - ``test-rx-top``: sync_1024_plus_40, sync_1024_minus_40 (clean
       channel, timestamp within one sample, PSDU exact),
       edge_half_sample_1024_plus and edge_half_sample_1024_inverse (within
       half a sample); ``test-rx-link`` (outside CI): the link run's
       1,024-symbol set (``LINK_LONG``). In its run of 40 beacons at 8 dB
       every timestamp was within two samples, but 5 were lost in the
       512-chip, 124.8 MHz mode (Known issues, AWGN target missed)
   * - Two paths, the first at half the amplitude of the later one and 10
       samples earlier, at Eb/N0 10 dB. If the final first-path rule also
       places the window after ``E`` = 16 symbols, the first path misses it
       in about 18% of windows, the window starts 4 taps before the later
       path, and the final decision can never see the first path (320 units
       late).
     - major
     - The window is placed by a looser rule (a lower fraction and no noise
       multiple). Only the final decision, on the full sum, applies the
       first-path fraction and the noise multiple.
     - ``test-rx-top``: sync_first_path_full_sum, sync_noise_tap,
       edge_first_path_27, edge_fp_full, edge_noise_extremes;
       ``test-rx-link`` (outside CI): two-path beacons at 10 dB with the
       first path at half the later one, timestamps within two samples
       reported. On release 1.2 only 498 of 998 were within two samples of
       the first path (Known issues, First-path timestamps in the two-path
       channel), so this fault is not resolved.
   * - Clean channel, 1,024-symbol preamble, window opened well before the
       frame, ``N`` = 24. The detecting integration may hold the first
       preamble symbol ``F`` as its last symbol, so ``d = F - 23``, and the
       limit ``d + 1,040`` ends the window 15 symbols before the SFD ends at
       ``F + 1,032``. About two thirds of such beacons end SFD_TIMEOUT.
     - critical
     - The SFD limit is counted from the end of the detecting integration:
       SFD_TIMEOUT at window symbol ``d + N + 1,040``.
     - ``test-rx-top``: sync_limit_first_last, sync_limit_first_first,
       sync_limit_no_sfd, sfd_timeout_limit, edge_sfd_limit_found and edge_sfd_limit_late (an
       SFD decided just before and just after the limit); ``test-rx-host`` (the limit with no SFD, an SFD
       in the limit cycle, 1,024-symbol preambles whose first symbol is the
       first and the last of the detecting integration)
   * - The candidate bursts of PHR symbol 0 leave the bank 65 to 150 cycles
       into the symbol, while the SFD decision, the final first path and a
       32-cycle weight load finish later. Symbol 0 cannot be raked with the
       final weights, and an amplitude reference taken from it would be on
       the wrong scale.
     - minor
     - Symbol 0 is raked with the weights in use. New weights apply from
       the first symbol whose bank results start after their last beat, and
       the amplitude reference is taken again on that symbol.
     - ``test-rx-demod`` (weight loads during the search, final weights
       larger and smaller than those in use); ``test-rx-top``: the
       clean-channel cases at both rates and burst modes,
       sync_reload_in_sfd, edge_reload_32, edge_reload_64 and
       edge_reload_128 (the SFD's last symbol two symbols either side of a
       reload); ``test-rx-link`` (outside CI), with PHR_ERROR records
       counted for each set. The ports do not tell the PHR's symbol errors
       apart from the payload's RS corrections, so the record count stands
       in for them. Every clean-channel case requires 0 RS corrections.

Review of the second synchronisation revision
---------------------------------------------

Release 1.2 still missed the AWGN target in the 512-chip, 124.8 MHz mode.
The receiver plan was revised again (the carrier estimate on the path's taps
over at least 24 symbol pairs, the first CIR from the same symbols, a
second-order phase loop, the SFD rule judged per polarity-byte distance, the
lost-preamble reference, the window's end taps and the two-path first path)
and reviewed once against the requirements, the plan and the receiver's
specification and known issues. Four faults were found.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Hardest mode, first estimate 0.03 turns per symbol off, the bound
       the plan allows in 99% of windows. A phase carried over from the
       estimate's symbols starts the loop about 9.5 x 0.03 = 0.29 turns
       off, beyond a data-aided loop's reach, so the first decisions flip
       and the SFD is missed.
     - critical
     - The loop's phase starts from the angle of its first rake outputs,
       which are preamble symbols, and its frequency from the estimate. The
       loop is second order and pulls in from at least 0.06 turns per
       symbol.
     - ``test-rx-top``: loop_step_0p06 (a carrier step of 0.06 turns a
       symbol right after the estimate's symbols, received);
       ``test-rx-top-known``: loop_step_0p03 (a step of -0.03 turns at 8 dB
       in one of its two beacons ends in a false SFD, Known issues);
       ``test-rx-sync-estimate`` (the estimate's error over 1,000 windows);
       ``test-rx-link`` (outside CI)
   * - Lock at symbol 87 (measured at -40 ppm in the hardest mode), then
       about 43 symbols for 24 pairs and a separate 16-symbol CIR: raking
       starts near symbol 130, after a 128-symbol beacon's SFD has begun.
     - major
     - The first CIR is read back from the estimate's own symbols, kept in
       RAM macros, so lock to the first rake symbol takes 28 symbols and
       one more for the next symbol start.
     - ``test-rx-top``: late_lock_87 cases (a 128-symbol beacon locked at
       preamble symbol 87, received); ``test-rx-sync-budget`` (28.0 symbols
       from lock to the estimate's hand-over in every payload mode)
   * - A cut of the air 6 symbols before or after a weight reload: a
       reference retaken on the next block measures noise or a partly faded
       block, so the check stays silent and the window runs to the SFD limit
       or a false SFD.
     - major
     - The reference is predicted at each reload from the window sum (the
       new weights' response to the summed path, less the noise floor's
       share), and the last 32 rake outputs projected on the loop's phase
       are judged against it.
     - ``test-rx-top``: cut_before_reload_8db, cut_at_reload_8db,
       cut_after_reload_8db (SFD_TIMEOUT within 40 symbols of the cut),
       edge_lost_after_reloads_12db, lost_partial_fade; ``make test-rx-sync
       RX_SYNC_RUN_ARGS=".. --cuts 6 8 .."`` (Receiver interface
       specification, Lost preamble)
   * - 1,024-symbol set: the SFD rule may miss 1%, fire early 1% and declare
       a preamble lost some more, each within its own figure, and still lose
       2% against the row's 1%.
     - minor
     - The row's 1% is shared: at most 0.3% missed or misplaced, 0.3% early
       and 0.2% declared lost.
     - The rates per polarity-byte distance of ``make test-rx-sync
       RX_SYNC_RUN_ARGS=".. --rates .."`` in the receiver interface
       specification, and the 1,024-symbol set of ``test-rx-link`` (outside
       CI). Both miss the shared figures (Known issues, SFD rule rates).

Review of the poll response plan
--------------------------------

Before the poll response was built, its plan was reviewed once against the
requirements, both blocks' plans and specifications, and the poll response
plan. Two faults were found.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A tag whose transmit path (lane bus to antenna) takes 3 ns. The poll
       timestamp is an antenna time but the response's ``T_r`` was the
       lane-bus time, so the anchor is told a turnaround 3 ns short and every
       range reads about 45 cm long, which no register can remove.
     - major
     - In response mode ``D_ANTD`` is the transmit path. The RMARKER is
       placed on the lane bus at ``T_p + D - T_antd``, and the recorded and
       inserted ``T_r`` is ``T_p + D``, the antenna time, so the turnaround
       is exactly ``D`` at the antenna.
     - ``test-sys``: poll_response_offsets, poll_response_plus_40,
       poll_response_minus_40 (nonzero transmit and receive paths, time of
       flight within 32 units of the channel's delay); ``test-top``:
       response_random_1 to response_random_4; ``test-sched`` (response
       frames)
   * - The least reply delay left out the receiver's antenna delay (up to
       2 us, by which the poll time is back-dated), the transmit path and
       the poll airtime's stretch at 40 ppm (up to about 12,400 units), and
       the record latency varies by frame, so no exact end-to-end boundary
       exists.
     - minor
     - The interface specification gives a sufficient bound with every term
       (Poll response, Least reply delay). The exact boundary is checked
       inside the transmitter with the event inputs driven directly.
     - ``test-top``: response_boundary (on time with no unit to spare, LATE
       one unit below); ``test-sched`` (response frames);
       ``test-sys``: poll_response_least_delay (on time at the stated bound)
