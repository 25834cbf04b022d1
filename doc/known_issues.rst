Known issues
============

This list holds every missed target, every failing or missing test and every
weakness found in the code on the main line, one line and a reason each.
``dv/known_failures.txt`` names the test targets that are expected to fail,
at present ``test-rx-sync-edges`` (First path at the rake window's edges,
below) and ``test-rx-top-known`` (Lost-preamble check after a weight reload,
below). Every feature of the transmitter's requirements and of the
beacon receiver's plan is built. Release 1.2 misses the receiver's AWGN
target in the 512-chip, 124.8 MHz mode, and its lost-preamble check misses a
fade after the weight reloads unless the beacon is strong, as listed under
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
       over 6 minutes, so the shipped sizes are checked by the scheduler's
       concurrent assertions in simulation only. The late-rule tasks run
       with no time limit, and ``formal-late-lead``, the longest proof task,
       took 4.6 minutes in the release 1.2 CI run, slot waits left out.
       The proofs apply reset in the first cycle only and leave out
       ``al_afe_seq``.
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
   * - Release of a repeated buffer after a stalled record
     - A stop that meets a record held back by the record FIFO's flush
       records releases the buffer one cycle after that record. This path is
       exercised in ``test-fctrl`` only. The release with no record left
       (``test-top``: repeat_stop_sweep) is covered at the top level.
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
     - ``make ci`` runs every stage side by side in shared slots, and the
       time of each target is listed under Building and testing in the
       overview. A top-level case or random seed stops after 90 minutes, a
       mutant's test after 60, a gearbox or receiver host proof task after
       30, and the late-rule tasks have no limit. Each limit is at least
       five times the longest time seen under a full CI load, and a mutant's
       equivalence proof stops at the proof's own limit. The last run for
       release 1.2 took 22.2 minutes on an idle 8-core machine, within the
       requirements' aim of half an hour. The slots were full for most of
       the 18 minutes after the builds, so the run needs about two and a
       half CPU hours, and a 2-core machine would take about 80 minutes,
       well inside CI's limit of two hours but not the aim. This was
       estimated from the 8-core run and not measured.

Beacon receiver
---------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - AWGN target missed
     - ``test-rx-link`` at the plan's full counts on release 1.2 lost 30 of
       1,000 beacons at Eb/N0 8 dB with offsets across +/-40 ppm, a
       frame-error rate of 3.0% against at most 1%. All 30 were in the
       512-chip, 124.8 MHz mode (30 of its 250, 12.0%, 3 before the SFD and
       27 after it), and the other three modes received 750 of 750. Every
       received timestamp (970 of 970) was within two samples. At exactly
       +40 and -40 ppm in that mode 22 and 27 of 100 beacons were lost. Two
       changes to the revised synchronisation path were tried against the
       miss: the window sum with reloaded weights and the final first-path
       rule, and then the demodulator's timing hand-over at the SFD. The
       3.0% is the only figure at the full counts. A reduced run before the
       hand-over (``test-rx-link`` with ``LINK_BEACONS=120 LINK_EDGE=20
       LINK_TWO_PATH=60 LINK_NOISE=100``) lost 6 of 120 (5.0%), 6 of 30 in
       the same mode. The link run's set of 40 beacons with 1,024-symbol
       preambles at exactly +40 and -40 ppm (``LINK_LONG=40``, the other sets
       at 0) lost 5, all in the same mode (5 of its 10), 4 of them
       PHR_ERROR after a false SFD 299 to 931 symbols before the true one,
       and received the other three modes' 30 of 30, every timestamp within
       two samples. It is not mended in release 1.2. A fix must remove the
       causes that the next row names.
   * - Cause of the remaining losses
     - Of the 30 AWGN losses, 26 took a false SFD (17 in the PHR or payload,
       7 after the frame, 2 in the preamble), 1 took the SFD 4 symbols early
       and 3 ended SFD_TIMEOUT (``dv/rx_tb/link_losses.py`` on the run's
       logs). Ten lost beacons were traced in simulation with probes bound
       to the design, the RTL unchanged. The probes and the replay model
       used below are not in the repository, and no make target reproduces
       the traced or replayed figures of this row or the next. In seven,
       the channel estimate's
       first carrier-offset estimate (8 symbol pairs on taps 16 to 47, most
       of them noise) was 0.08 to 0.23 turns per symbol off, against about
       0.03 rms in the plan and 0.087 rms over 24 recorded windows. The
       refinement left 0.038 to 0.17, and the SFD unit's phase loop, which
       pulled in only below about 0.035, never locked, so the soft values
       were random and the true SFD was missed. In the other three the loop
       had locked, and the SFD rule's energy test (the candidate at least
       17/16 of the best alternative) rejected the right symbol. Replayed on
       the recorded values, a first estimate over 24 symbol pairs, or on the
       strongest taps only, left a refined error of 0.012 rms and at most
       0.03 in 24 windows, and an energy limit of 3/4 found the SFD in 28 of
       29 locked windows but fired one other SFD 28 symbols early. These
       are replays in a model, not runs of the RTL. Why the 512-chip, 62.4
       MHz mode loses nothing was not measured.
   * - Lost-preamble check after a weight reload
     - The SFD unit sums the rake output's magnitude in blocks of 16
       symbols and reports a lost preamble when a block falls below half the
       first block, which is raked with the estimate's weights. Every reload
       scales the weights to a fixed range, 5 to 30 times larger in windows
       traced with probes that are not in the repository, so after the
       reloads a block of noise alone reaches half the reference unless the
       beacon was strong. In ``test-rx-top``, a beacon whose air is cut about
       19 raked symbols in, before the first reload, ends SFD_TIMEOUT 13.4
       symbols after the cut at 20 dB and at 12 dB
       (``edge_lost_before_reload`` and ``edge_lost_before_reload_12db``).
       Cut after four reloads, the window ends 29.4 symbols after the cut at
       20 dB (``edge_lost_after_reloads``, within its bound of 34), but at
       12 dB it runs on to the SFD limit, 810 symbols after the cut
       (``edge_lost_after_reloads_12db``, a known failure that
       ``test-rx-top-known`` runs), and two trial draws at 12 dB ran on to a
       false SFD and a PHR_ERROR record. At 8 dB, two trial draws of the cut
       before the first reload also ran on, so at the link run's level even
       the first block's reference does not detect a fade. These trial draws
       are not a committed case. A missed SFD therefore runs on until the
       pattern matches by chance in the frame or after it (55 of the link
       run's 81 lost beacons ended PHR_ERROR that way) or until the SFD
       limit. It costs no beacon, since the SFD was already missed, and no OK
       record in the run carried a wrong PSDU, but the window stays open and
       the record's status is PHR_ERROR rather than SFD_TIMEOUT. The
       reference must be taken again after each reload or the magnitude
       scaled to the weights, and the rule needs a lower fraction at 8 dB.
       It is not mended in release 1.2.
   * - First-path timestamps in the two-path channel
     - Two-path beacons at Eb/N0 10 dB whose first path is half the later
       one, 5 to 25 samples earlier, met the frame-error target in
       ``test-rx-link`` at the plan's full counts (2 of 1,000 lost), but
       only 498 of 998 timestamps were within two samples of the first
       path, and every other one lay 5 to 25 samples late, the spread
       of the drawn spacing. The final decision thus took the later path in
       about half the windows. The reset first-path fraction (``W_CIR``
       ``FP`` of one half) sits exactly at the first path's amplitude, so
       noise decides. A lower ``FP`` finds it, at the cost of more noise
       taps, which the noise multiple then has to reject. This was read from
       the error distribution, and the decision itself was not probed. No
       reset value was chosen for this case.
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
     - Synthesis meets 399.36 MHz with +93.1 ps (``make synth-rx``) and the
       layout with +229.0 ps (``make pnr-rx``), but the channel estimate's
       carrier-offset multiplier has come within 1 ps after synthesis with
       unrelated edits elsewhere, and synthesis's estimate of the layout
       left only 8 ps on the path from the window unit's first-path index to
       the SFD unit's position register.
   * - Size of the window unit
     - ``al_rx_sfd_window`` holds about 570 lines of logic (670 with its
       ports and assertions), near the house limit of about 600.
       ``test-rx-sync`` reads three of its registers by hierarchical path,
       which ties its structure to the bench.
   * - Window unit lines not reached
     - ``test-rx-sync`` decides first paths on rake tap 0, and only
       ``test-rx-sync-edges`` also on rake tap 31. Tap 31
       needs a path that clears after the estimate, because the window
       starts no earlier than 27 taps before the strongest path. Two arms
       of ``al_rx_sfd_window`` stay unreached because no input can reach
       them. The flat-curve arm of the final fraction needs a zero
       curvature, but a qualifying tap exceeds its left neighbour and the
       strongest tap is the earliest of its value, so the curvature is zero
       only for an all-zero sum, which a window that finds the SFD does
       not hold. The negative saturation of a reloaded weight needs a part
       below -2048 after the shift, which the shift taken from the largest
       part's magnitude never leaves. Both are excluded from the coverage
       figures with this reason.
   * - First path at the rake window's edges
     - The final fraction takes the neighbour outside the window as zero,
       which moves a first path on rake tap 31 early and one on tap 0 late.
       Over eight arrival draws of ``test-rx-sync-edges``, a first path on
       tap 31 gave RMARKERs 12 to 27 units early and PHR starts 0.37 to 0.86
       sample early, and one on tap 0 (27 samples before a stronger path)
       gave PHR starts up to 0.60 sample late. These miss the bench's limit
       of a quarter sample in 8 and 4 of the draws. ``test-rx-sync-edges``
       runs these cases in ``make ci`` and is listed as a known failure.
       ``test-rx-sync`` runs the first draw of the other three edge cases,
       which pass. With a stronger path that
       clears between lock and estimate, a first path on rake taps 0 to 2
       started 0.10 to 0.30 sample late, beyond a quarter sample in 5 draws,
       and its peak field fell 20% short in one, for reasons not yet found.
       Where such a path lands on bank tap 127, the last tap of a window
       clamped at 96, the preamble was reported lost in 2 of 8 draws.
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
       because it takes 27 minutes, and proved M84 equivalent in that
       context on release 1.2. M83 (the measure
       flag's reset value) is now proved
       in seconds by ``make equiv-M83``, which shows with a property proof
       that the unit is idle in the cycle after every reset or abort and
       clears the measure sum before it is read. That the flag has no other
       reader was read from the code, not proved, so a change to its readers
       must repeat the argument.
   * - Mutant runner trusts one clean run of each test
     - ``make mutants`` runs each test once on the unchanged design and counts
       a later failure on a mutated copy as a kill. A test whose result varies
       between runs of the same build could pass its clean run and then fail
       on a mutated copy for a reason of its own, which would count as a kill.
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
       27 symbols from lock to the first raked symbol, which the
       specification does not give. Each case checks its own premise and
       fails if the timing moves.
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
   * - System bench without wait states
     - A bus master that ignores ``HREADY`` passes both ``test-sys`` cases,
       because no access in them meets a wait state (a planted fault in a
       copy of the bench). The shared bus model's own wait-state checks run
       in the host and top-level benches.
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
       the top-level host cases, the transmitter's field masks are written
       in the register bench's table and in the host model, the gearbox
       watch and the receiver host check each have the same 16-bit LFSR, and
       the saturating scale functions of ``al_rx_sfd_window`` and
       ``al_rx_chest_taps`` are alike (one rounds). The three ``fakeram7``
       models are thin named shims around one body, which keep the
       platform's pin names.
