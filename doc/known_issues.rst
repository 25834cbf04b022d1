Known issues
============

This list holds every missed target, every failing or missing test and every
weakness found in the code on the main line, one line and a reason each.
``dv/known_failures.txt`` names the test targets that are expected to fail,
at present ``test-rx-sync-edges`` (First path at the rake window's edges,
below) and ``test-rx-top-known`` (the cases named under First path at the
rake window's edges, Loop start at the estimate's bound and First-path case
written for the old fraction, below). Every feature of the transmitter's
requirements, of the beacon receiver's plan and of the poll response plan is
built. Release 1.4 misses the SFD rule's rates per polarity-byte distance
and the 1,024-symbol preamble target of the receiver plan, as listed under
Beacon receiver.

Transmitter weaknesses
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Late-rule proofs at scaled sizes
     - ``formal-late-small`` and ``formal-late-lead`` prove the late rule
       unbounded on a 16-bit and an 18-bit time with 5-bit and 7-bit leads.
       At the shipped 40-bit time and 12-bit leads each timing mode took
       over 6 minutes, and response frames were not tried there, so the
       shipped sizes are checked by the scheduler's concurrent assertions in
       simulation only. The late-rule tasks run with no time limit. The
       proofs apply reset in the first cycle only and leave out
       ``al_afe_seq``. They do not check ``o_t_r`` or ``o_phase`` of a
       cancelled response, because frame control writes the ``NO_POLL``
       record's timestamp 0 itself. The trigger latch, ``POLL_ARM_LATENCY``
       and the least reply delay are outside the proof and are checked by the
       response cases of ``test-top``. The cover tasks arm only the timing
       modes that their cover points need, because one task with all 19
       points took 13.4 minutes.
   * - Limits of the gearbox proof
     - ``formal-gearbox`` replaces frame control, the scheduler and the
       test-mode multiplexer by a model of their rules. It assumes that no go
       comes before a starved frame's last word has been dropped, which the
       scheduler's lead guarantees. Frame control carries no assertion that
       ties the go parity to the frame that the go starts; the link holds by
       construction and is checked by the gearbox bench.
   * - Unit testbenches written with their RTL
     - ``test-host`` and the timing model of ``test-sched`` were written
       together with the RTL they check, so they are not independent of the
       design. The top-level tests check both units against the reference
       model, and the host port's registers also against the register model
       of ``test-top`` (regs_random_1 to regs_random_4), which was written
       from the specification alone.
   * - No unit testbench for the test modes
     - CW and PN are checked at the top level only (``test-top``: cw, pn,
       reset_modes, pn_stop_sweep_early, pn_stop_sweep_steady).
   * - Frame ends matched by one parity bit
     - Frame control matches a frame end to its tag by a single parity bit
       and one completion register. This holds because every start follows
       the previous frame's last tap by the fixed lead, and two assertions
       catch a violation, but no test can drive it.
   * - Status and record checks that allow a cycle
     - Some older top-level checks accept a read one cycle late: the trace
       check of the test-mode cases, the enable bits of the bench's STATUS
       check, and record_latency, which allows ``RECORD_LATENCY`` + 1 after
       tap 31 of the last chip. A fault that moves a status bit or a record
       by one cycle can pass them. repeat_release_behind_flush checks the
       release and the records around a flush to the exact cycle, and it
       allows a SENT record one cycle for each FLUSHED record ahead of it, as
       the specification gives. The top-level runner's summary of a case
       that stops at a design assertion gives only its exit status, and the
       assertion's message is in the case's log.
   * - Decision cycle of a queued frame
     - The decision cycle of a frame armed behind another, of repetition 0
       and of a frame held back by a test mode is not visible at the ports,
       so the top-level tests check late verdicts of such frames exactly only
       outside a window of a few tens of cycles around the threshold. The
       exact boundary is checked for an idle transmitter and in
       ``test-sched``.
   * - Slot exactness at the top level
     - ``test-top`` follows slot frames up to about slot 155. The
       10^6-slot target rests on ``test-slot``, which drives the slot
       sequence directly.
   * - SQNR margin of the STS
     - The STS section of the measured frame reaches 41.5 dB (``sqnr``), and
       the worst STS-like case of ``test-pulses`` is 41.5 dB (shape 0,
       phase 3), 1.5 dB above the target.
   * - Gate-level reset checks known outputs only
     - The gate-level reset benches of both blocks, which ``make pnr`` runs
       on the synthesized netlists, check that every output is known in and
       after reset, not that it is low. That outputs are low in reset is
       checked on the RTL by the top-level benches only.
   * - Run time
     - ``make ci`` runs every stage side by side in shared slots, and the time
       of each target is listed under Building and testing in the overview. A
       top-level case or random seed stops after 90 minutes, a mutant's test
       after 60, a gearbox or receiver host proof task after 30, and the
       late-rule tasks have no limit. Each limit is at least five times the
       longest time seen under a full CI load, and a mutant's equivalence proof
       stops at the proof's own limit. The last run for release 1.4 took 12.6
       minutes on an 8-core machine (2.0 GHz) with nothing else running and
       used 88 minutes of processor time, within the requirements' aim of half
       an hour. An earlier run of release 1.4 on the same machine took 26.3
       minutes and 176 minutes of processor time; why that run took twice as
       long was not traced. A 2-core machine would take about 45 minutes,
       inside CI's limit of two hours but not the aim. This was estimated from
       the 8-core run's processor time and not measured.
   * - Least reply delay is a loose bound
     - The least reply delay of the interface specification (Poll response)
       counts the receiver's whole record latency bound of 2,000 cycles. In
       ``test-sys`` the receiver's event came at most 203 cycles after the
       poll's last chip reached the ADC, so a response at the bound is
       decided with 4.5 to 5.9 us to spare.
   * - Limits of the response cases
     - The random responses of ``test-top`` start on an idle transmitter with
       the response at the head of the queue, and responses queued behind
       other frames are covered by directed cases only. The random register
       traffic cancels responses but never triggers one. A push held over a
       reset sees the reset staging values, so it can only show
       ``PUSH_INVALID``. ``STATUS.RESPONSE`` falling is pinned to its cycle
       for NO_POLL records only.
   * - Planted faults of the poll response not resolved
     - Of the 12 rows drawn from the poll response's lines, M91 and M95 in
       frame control survive their tests and are left out of CI. M91 ORs the
       cancel into the tag of any frame in its arm cycle, but that tag is
       pushed in the arm cycle only with an abort, whose ABORTED record does
       not read the bit. M95 resets the armed frame's response flag to 1,
       but every path that reads it passes an arm that loads it first. Both
       were read as equivalent from the code. An eqy proof over the frame
       control's tag FIFO did not close, so neither is proved.
   * - Register file size
     - ``al_regfile`` holds about 830 lines of logic with its ports and
       declarations, past the house limit of about 600, and grew with the
       response staging register and push checks.

Beacon receiver
---------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - 1,024-symbol preamble target missed
     - ``test-rx-link`` at the plan's full counts on release 1.3 lost 5 of 200
       beacons with 1,024-symbol preambles in the 512-chip, 124.8 MHz mode at
       Eb/N0 8 dB, with offsets across +/-40 ppm and polarity bytes of
       distance 3 or more, a frame-error rate of 2.5% against at most 1%. The
       SFD fired early in 1 (0.5% against 0.3%), the preamble was declared
       lost in 4 (2.0% against 0.2%), and none was missed or misplaced.
       Every received timestamp (195 of 195) was within two samples. Two
       attempts were made against the miss (the pattern's response test and
       the lost check on coherent ratios of the rake outputs to their
       predicted response). The link run's losses were not traced. In the
       preamble bench's rate runs, one declared-lost window was the timing
       loop running away where clock and carrier offsets differ, and the
       other misses there were false SFDs a few symbols early.
   * - SFD rule's rates per polarity-byte distance
     - In the preamble bench's rate mode (Test plan, Synchronisation of
       release 1.3), the SFD rule missed or misplaced the SFD in 0.8% of
       locked windows of 128-symbol preambles at distance 2, 1.2% at
       distance 3 and 1.6% at distance 4, against at most 1% for distance 2
       or more. The receiver interface specification gives the rates. All
       but one of the misses traced there were false SFDs a few symbols
       early. In the link run the AWGN set, over all modes, lost 1 of 374
       beacons at distance 2 and 2 of 101 at distance 4, and none at
       distances 1 and 3.
   * - Edge of the clock offset in the hardest mode
     - At exactly +40 and -40 ppm in the 512-chip, 124.8 MHz mode at Eb/N0
       8 dB, ``test-rx-link`` lost 8 and 9 of 100 beacons (4 and 6 before
       the SFD), with lock at 35.5 and 36.4 symbols on average and 62.4 and
       86.9 at most. The plan sets no target for this set, and the AWGN
       set across +/-40 ppm met its 1% (3 of 1,000 lost).
   * - Lost preamble after a cut before the first reload
     - The lost check judges the last 32 rake outputs, projected on the
       loop's phase, against the response predicted at each reload, and the
       first 16 raked symbols count as full strength. A cut before the 16th
       raked symbol is therefore found only at or after the first reload, and
       a cut before the first rake symbol waits for a false SFD or the SFD
       limit. With the receiver's noise going on after a cut, 3 of 102 windows
       took a false SFD after the cut (``make test-rx-sync
       RX_SYNC_RUN_ARGS="+verilator+rand+reset+2 +verilator+seed+31 --cuts 6
       8 --rates-seed 31"``), and 99 ended lost within 40 symbols.
   * - Pattern's response test
     - Besides the match of its nine symbols, the SFD rule needs them to
       reach half the response predicted for the weights in use. Without it,
       27 of 102 cut windows ended in a false SFD. It is not a test on the
       candidate's share of the symbols' energy, but it can reject a true SFD
       while the phase loop is not locked. How often it does so at the
       operating point was not measured apart from the rates below.
   * - Phase loop opens on one rake symbol
     - The plan starts the loop's phase from the angle of the first two to
       four rake outputs. The loop opens on the first rake output alone,
       because a longer opening took SFD symbols from a 128-symbol beacon
       whose rake starts late, and the opening symbol's soft value is kept
       on its own phase estimate so that the rule can read it. The pull-in
       of 0.06 turns per symbol rests on loop_step_0p06 in ``test-rx-top``
       and on a model of the loop, not on a sweep of the RTL.
   * - Loop start at the estimate's bound
     - loop_step_0p03 steps the carrier by 0.03 turns a symbol right after
       the estimate's symbols at Eb/N0 8 dB. Its beacon at -0.03 turns (byte
       0x4F, distance 4, -26.7 ppm) takes a false SFD 34 symbols early and
       ends PHR_ERROR; the one at +0.03 turns is received. The cause was not
       traced. The case is a known failure run by ``test-rx-top-known``.
   * - Timing loop with unequal clock and carrier offsets
     - One declared-lost window of the SFD rule's rate runs was the timing
       loop running away (its detector saturated and the offset reached 4
       samples) in a channel whose clock and carrier offsets differ.
   * - Noise multiple from a short measurement
     - The reset ``NOISE`` of 3.0 was chosen before release 1.2 from 53
       windows of ``test-rx-sync``'s noise mode at an Eb/N0 that was not
       recorded, in which the largest tap away from the path reached 2.20
       times the noise floor at the median, 2.53 at the 90th percentile and
       3.97 at most. On release 1.2, ``make test-rx-sync
       RX_SYNC_RUN_ARGS="+verilator+rand+reset+2 +verilator+seed+31 --noise
       53 8"`` gave 2.27, 2.71 and 3.36 over the 48 windows that found the
       SFD, and ``--noise 53 11`` gave 2.37, 2.79 and 3.65 over all 53. A
       noise tap above 3.0 times the floor can still be taken as the first
       path in a few percent of windows.
   * - Window placement refines the plan
     - At ``E`` = 16 half the first-path fraction was almost always met by a
       noise tap, which placed the window so early that the strongest path
       sat on its last tap. The window therefore starts no earlier than 27
       taps before the strongest path, so at least 4 taps follow it.
   * - No reload on the SFD's last symbol
     - If the symbol that completes the SFD also reaches a reload count,
       the final decision replaces that reload.
   * - Amplitude reference after a reload
     - The demodulator takes its amplitude reference again on the first
       symbol raked with new weights, from that one symbol, so it is noisy at
       low SNR.
   * - Timing margin of the receiver
     - Synthesis meets 399.36 MHz with +55.9 ps (``make synth-rx``), above the
       30 ps kept for every receiver path. The carrier-offset multiplier of
       the channel estimate and the path from the first-path index to the
       SFD unit's position register are pipelined.
   * - Size of the synchronisation units
     - ``al_rx_sfd_window`` holds about 790 lines with its ports and
       declarations, ``al_rx_chest`` about 870 and ``al_rx_sfd`` about 690,
       of which about 570, 565 and 400 are logic, near or past the house
       limit of about 600. ``test-rx-sync`` reads registers of the window
       unit by hierarchical path, which ties its structure to the bench.
   * - Channel estimate's refinement and CIR length
     - The refinement over 8 symbols can move a good first estimate by up to
       0.02 turns per symbol in a single window, although it lowers the 99th
       percentile and the largest error. The first CIR takes at most 16
       stored symbols, so a ``W_CIR.SYMBOLS`` above 16 acts as 16.
   * - Window unit lines not reached
     - ``test-rx-sync`` decides first paths on rake tap 0, and only
       ``test-rx-sync-edges`` also on rake tap 31. Tap 31
       needs a path that clears after the estimate, because the window
       starts no earlier than 27 taps before the strongest path. Two arms
       of ``al_rx_sfd_window`` stay unreached because no input can reach
       them. The flat-curve arm of the final fraction needs a zero
       curvature, which only an end tap whose two neighbours equal it can
       give (coverage exclusion list). The negative saturation of a reloaded weight needs a part
       below -2048 after the shift, which the shift taken from the largest
       part's magnitude never leaves. Both are excluded from the coverage
       figures with this reason.
   * - First path at the rake window's edges
     - The window sum keeps one tap beyond each end, and the final first
       path is placed between its true neighbours, but the local-peak test
       still takes the taps beyond the ends as zero and the timing detector
       sees no result outside the window. ``test-rx-sync-edges`` passes 62
       of its 73 checks and is listed as a known failure. A path on rake tap
       31 is now timed within 7 units, but its peak field fails in 5 of 8
       draws because the timing loop lets the path drift to about tap 31.7.
       A path on bank tap 127 of a window at 96 is still reported lost in 2
       of 8 draws. A first path on rake taps 0 to 2 behind a stronger path
       that clears between lock and estimate starts about 0.27 sample late
       in 4 draws. A timing detector that also read the edge results fixed
       the first two and broke the third, so it was not kept. In
       ``test-rx-top``, first_path_tap_31 passes, and first_path_tap_0 (a
       peak 15 units before rake tap 0) takes the later path and is a known
       failure run by ``test-rx-top-known``.
   * - First-path case written for the old fraction
     - sync_first_path_full_sum needs a first path that lies below the
       first-path fraction at ``E`` = 16 and above it in the full sum. Its
       path at 0.375 of the strongest clears the new reset fraction of
       0x50 (0.31) already at ``E`` = 16, so the case's premise fails. It is
       run by ``test-rx-top-known`` until it is drawn again for the new
       fraction.
   * - Peak field in one sweep window
     - ``test-rx-sync-sweep``, outside CI, failed one of its 98 clean
       windows on release 1.2: a single path, the window opened 39.7 symbols
       into a 128-symbol preamble, gave a peak field 1.12 times the
       estimate's strongest tap a symbol, beyond the bench's limit of 1.1.
       The timestamp was 3.2 units off. The cause was not looked into.
   * - Drift limit of the demodulator
     - The demodulator limits the drift it takes from the SFD unit to 61 ppm.
       Since the timing loop starts from the drift that the carrier estimate
       gives, the handed-over drift is no longer off by the whole clock
       offset, and the limit leaves 21 ppm above the 40 ppm maximum. If both
       ends may be 40 ppm off in opposite directions, the limit must double.
       The bound of the timing offset that the limit keeps is argued from the
       depth of the symbols in flight and checked by an assertion, not
       proved.
   * - Fall of o_rx_en after a refused PHR
     - ``test-rx-top`` checks ``RX_EN_FALL_MAX`` on every window that finds
       the SFD of a frame of its own code, except windows that end
       PHR_ERROR, which end at the PHR's decision. Nothing in the benches
       checks ``PHR_DECISION_MAX``. In ``test-rx-top`` the 9 PHR_ERROR windows
       that found the SFD saw ``o_rx_en`` fall at most 83 cycles after the ADC
       word of the frame's last chip, and the other 233 windows at most 83
       without payload and 17 with payload.
   * - Beacon of another code
     - The receiver interface specification leaves open what a window does
       with a beacon of another code index, or with a frame whose SFD has
       passed. Another code's preamble can lock a window through the
       cross-correlation of the two codes. The window can then end PHR_ERROR
       or, because the PHR and payload do not depend on the code, receive the
       frame at a high signal level. No test sends another code's beacon into
       a window, so neither outcome was measured.
   * - Acquisition rule refines the plan
     - The plan adds the neighbouring hypotheses at the peak and verifies
       over all 508 hypotheses. Chip-rate sums put a path almost wholly on
       one hypothesis, so the neighbours add only noise, and the peak is
       now one hypothesis's energy. A verify passes when one of the five
       hypotheses within two of the detected one passes the threshold again.
       A false detection on noise therefore has about a 1 to 4% chance to
       pass its verify, which is safe only while detections on noise stay as
       rare as they are at the reset threshold (10 in 4,000 decisions of the
       acquisition model on 1,000 noise windows, ``make rx-acq-figures
       ACQ_MODEL_ARGS="beacons=0 noise=1000"``, none of which locked). A
       lower threshold needs a longer verify.
   * - Host proofs end in at most one record
     - ``formal-rx-host`` proves that every window ends in at most one
       record or one counted overflow and that a stop ends an open window
       within a cycle. It does not prove that a window that is never stopped
       ends by itself, because that depends on the signal units and the
       system time, which the proof leaves free. It applies reset in the
       first cycle only and does not look at buffer contents.
   * - Planted faults outside CI and the measure-flag proof
     - M84 survives its test, because it changes the code port only while
       the unit is idle. ``make equiv-M84`` runs outside ``make mutants``,
       because it took 27 minutes, and proved M84 equivalent on release 1.2.
       It was not run again on the channel estimate of release 1.3. M83 (the
       measure flag's reset value) is proved by ``make equiv-M83`` with a
       property proof that the unit is idle in the cycle after every reset or
       abort and clears the measure sum before it is read. That the flag has
       no other reader was read from the code, not proved.
   * - Planted faults of the synchronisation rework not resolved
     - Of the 8 rows drawn from the rework's lines, M102 (the loop's gain
       step one symbol later), M105 (the read-back slot of the stored
       symbols, which gives the same slot at the reset ``E`` of 16) and M107
       (the opening symbol's phase for the window sum) survive
       ``test-rx-sync`` and are left out of CI, with no new test or proof.
       M104 (a limit that gives the same value at its edge) is proved
       equivalent by ``make equiv-M104``, outside CI because it took about 14
       minutes.
   * - Mutant runner trusts one clean run of each test
     - ``make mutants`` runs each test once on the unchanged design and counts
       a later failure on a mutated copy as a kill. A test whose result varies
       between runs of the same build could pass its clean run and then fail
       on a mutated copy for a reason of its own, which would count as a kill.
   * - Hold requirement on the inputs
     - Every input of the receiver must hold its value until 180 ps after
       the clock edge (Receiver interface specification, Clock, reset and
       ports), and its hold checks use 20 ps of uncertainty against the
       transmitter's 50 ps. The transmitter's constraints hold ``o_time``,
       ``o_tx_en`` and ``o_hreadyout`` that long, and ``make budgets`` checks
       that the two constraint files agree on every net between the blocks.
       The AHB-Lite inputs, the ADC bus and the reset come from the system,
       which must meet the 180 ps itself. This figure was kept because with
       the transmitter's 50 ps and 50 ps the receiver's layout missed setup at
       WC by 30.5 ps (hold buffers between the AHB-Lite write data and the RX
       buffer macros).
   * - Setup budget of the bus's hready between the blocks
     - The maximum delays are not budgeted between the blocks as the minimum
       delays are. Each block's ``o_hreadyout`` follows ``i_rst_n`` through
       logic, and with reset at its full 750 ps input budget it arrives at
       1,633 ps (transmitter) and 1,561 ps (receiver) at WC, while both
       blocks time ``i_hready`` from 750 ps. Taken together, the path from
       reset through the transmitter's ``o_hreadyout`` and the decoder into
       its own ``i_hready`` is 76 ps short at WC before the decoder's own
       delay, and the path through the receiver's ``o_hreadyout`` into the
       transmitter's ``i_hready`` is 4 ps short (``make pnr-tx``,
       ``make pnr-rx``). Neither block's sign-off covers these paths. A
       system whose reset reaches the blocks well inside its 750 ps budget
       meets them.
   * - Memories left in flops
     - The correlator bank's 128 accumulators and 128 holding registers
       (3,584 bits each) stay in flops, because up to 20 taps add into them
       every sample and all 128 holding registers load in one cycle, while a
       macro takes one row a cycle. The channel estimate's CIR memory holds
       exactly 4,096 bits and the search's commutator delay lines 4,488 bits
       over two transforms, none of them one memory above the limit.
   * - RAM models assume what the macros do not state
     - The project's models of the ``fakeram7`` macros hold the read data
       while the macro is idle and return unknown-looking data (the written
       word inverted) after a write. The platform's files state neither, and
       the search and acquisition use read data only in the cycle after a
       read. The one-read, one-write ``fakeregfile`` macros are not used;
       their LEF and Liberty have a write-mask pin, which the plan says they
       lack.
   * - Receiver benches written with their RTL
     - ``test-rx-host``, ``test-rx-search``, ``test-rx-bank`` and
       ``test-rx-sync`` were written together with the units they check, so
       they are not independent of the design. The top-level cases, the
       link and curve targets, the RAM
       wrapper bench and the host proof's model were written from the
       specification alone. The RAM wrapper bench reads the macro model's
       array and names the wrapper's assertions.
   * - Top-level synchronisation cases lean on nominal timing
     - The ``sync_`` cases of ``test-rx-top`` place reloads, limits and the
       SFD against a lock about 0.87 symbol after the verify integration and
       the specification's 28 symbols from lock to the estimate's hand-over
       and one more to the first raked symbol. Each case checks its own
       premise and fails if the timing moves.
   * - Timing tracking before the rake
     - Tracking of the path starts at the first rake symbol rather than at
       lock. The drift before it, at most about 1.1 samples, is absorbed by
       the channel estimate.
   * - Timing steps not visible at the ports
     - timing_step_early and timing_step_late check the PSDU and the
       timestamp of frames whose path must move by several samples, but the
       number of steps the receiver made is not visible at its ports and is
       not checked.
   * - Limits of the synchronisation edge cases
     - The specification gives no cycle at which the SFD limit is taken, so
       edge_sfd_limit_late accepts an end 0 to 64 cycles after the limit
       word, as sync_limit_no_sfd does. The noise-multiple cases depend on
       the channel model's noise floor with 20% margins at fixed seeds. An
       SFD decided in exactly the limit cycle is checked only by
       ``test-rx-host``, with the signal units left free.
   * - Proof time limit of the planted faults
     - An equivalence proof of a surviving planted fault stops at its own
       limit of 40 minutes and runs with two jobs on one slot. The longest
       in CI, M18's (``make equiv-M18``), took 10 to 15 minutes with two jobs
       beside a CI run, so a machine far busier than that can still time it
       out, and a time-out fails ``make mutants``.
   * - A killed proof reads as a failed one
     - When a planted fault's equivalence proof is ended from outside (a
       signal to its process), ``make mutants`` reports it as not proved,
       the same as a disproof. The run fails either way, but its log does
       not tell the two apart.
   * - Correlator-bank bench on the slow engine
     - ``test-rx-bank`` switches three of the bank's RTL assertions off
       during the case that breaks the input rules on purpose, and that
       assertion-control call keeps its build on the simulator's slow
       engine (Microarchitecture, Assertions). The test takes about 2 s, so
       it was left as it is.
   * - Repeated code left
     - The receiver's reset-value table stands in both its host bench and
       the top-level host cases, the gearbox
       watch and the receiver host check each have the same 16-bit LFSR, and
       the saturating scale functions of ``al_rx_sfd_window`` and
       ``al_rx_chest_taps`` are alike (one rounds). The preamble-path
       bench's measurement modes (estimate, budget, rates, cuts, two paths)
       repeat their window set-up and result loops, and the response cases
       of ``test-top`` repeat the set-up of a cancelled response. The three ``fakeram7``
       models are thin named shims around one body, which keep the
       platform's pin names.
