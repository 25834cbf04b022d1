Known issues
============

This list holds every missed target, every failing or missing test and every
weakness found in this release, one line and a reason each.
``dv/known_failures.txt`` names the test targets that are expected to fail,
and it names none at present. Every feature of the transmitter's
requirements and of the beacon receiver's plan is built. The receiver misses
its link targets in noise, as listed at the end.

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
       over 6 minutes, past the proof budget, so the shipped sizes are
       checked by the scheduler's concurrent assertions in simulation only.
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
       the worst STS-like case of the table is 41.5 dB (shape 0, phase 3),
       1.5 dB above the target.
   * - Run time
     - ``make ci`` now runs both blocks. On an 8-core machine shared with
       layout and link runs, lint, elab, the tests and ``sqnr`` took 47
       minutes, of which the random schedules (35 minutes), the receiver's
       top-level cases (29 minutes) and the transmitter's (31 minutes) ran
       side by side; formal, coverage and the mutants took 26 minutes more. This
       is well past the half hour the requirements aim at, and on 2 cores it
       would take about three times as long.

Beacon receiver
---------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - AWGN target missed
     - ``test-rx-link`` at reduced counts (80 beacons at Eb/N0 8 dB
       with offsets across +/-40 ppm, 20 of each rate and burst mode) lost 6,
       a frame-error rate of 7.5% against at most 1%. All six were in the
       512-chip, 124.8 MHz mode (6 of its 20), and the other three modes
       received 60 of 60. At exactly +40 and -40 ppm in that mode every one
       of 20 beacons locked (31.9 and 40.9 symbols after the first preamble
       symbol on average, 62.1 at most), but 12 and 9 were lost, 7 and 5 of
       them before the SFD (SFD_TIMEOUT) and the rest after it. The curves
       over Eb/N0 show the same mode as the weakest at every point.
   * - Losses after lock at the AWGN operating point
     - Most frames lost at Eb/N0 8 dB in the 512-chip, 124.8 MHz mode are lost
       after acquisition has locked. Traced on single beacons: the channel
       estimate over ``E`` = 16 symbols holds only 1 to 6 dB of SNR over its
       32 rake taps, which costs the rake 1 to 2.5 dB, and in most PHR_ERROR
       windows its peak is weak or misplaced. The SFD detector on soft values
       misses or misplaces the SFD in 11% of the locked windows of
       ``test-rx-sync``'s noise mode (45 of 240 before the soft rule). The
       drift handed to the demodulator is often off by the whole clock
       offset, and the demodulator's timing loop needs about 70 symbols to
       absorb it, so the first third of the PHR carries most sign errors.
       Among the traced beacons, some windows locked far from the true
       arrival and ended PHR_ERROR with the timestamp far off.
   * - Two-path target at a reduced count
     - Met at a reduced count: 40 two-path beacons at Eb/N0 10 dB, 0
       frame errors and 40 of 40 timestamps within two samples. The plan's
       count is not stated, and 40 beacons bound the frame-error rate only
       loosely.
   * - Timestamps at Eb/N0 8 dB
     - Missed narrowly: 73 of 74 received beacons at Eb/N0 8 dB had their
       timestamp within two samples (98.6% against 99%). The one outside was
       in the 512-chip, 124.8 MHz mode, where a noise tap of the channel
       estimate can be taken as the first path. At exactly +40 and -40 ppm in
       that mode 6 of 8 and 8 of 11 received timestamps were within two
       samples.
   * - First-path threshold in noise
     - With ``W_CIR`` at its reset fraction of one half, the largest noise
       tap of the channel estimate at Eb/N0 8 dB in the 512-chip, 124.8 MHz
       mode reaches 0.34 of the path in half of the windows and 0.51 in one
       of ten, so about 7% of locked windows take a noise tap as the first
       path. No fraction meets both that case and a first path of 0.5 of a
       later stronger path at every sample phase. A longer estimate would
       lower the noise but breaks the plan's budget of 64 symbols before the
       SFD search.
   * - Full counts of the link figures
     - The noise-only figure was run at its full count of 1,000 windows.
       The AWGN, offset-limit and two-path figures were run at reduced
       counts (80 beacons at 8 dB, 20 at each offset limit in the 512-chip,
       124.8 MHz mode and 40 two-path beacons), because the full counts take
       about 10 hours of one core (``test-rx-link`` at its defaults). The
       curves over Eb/N0 were run with 20 beacons a point, five of each rate
       and burst mode.
   * - Acquisition rule refines the plan
     - The plan adds the neighbouring hypotheses at the peak and verifies
       over all 508 hypotheses. Chip-rate sums put a path almost wholly on
       one hypothesis, so the neighbours add only noise, and the peak is
       now one hypothesis's energy. A verify passes when one of the five
       hypotheses within two of the detected one passes the threshold again.
       A false detection on noise therefore has about a 1 to 4% chance to
       pass its verify, which is safe only while detections on noise stay as
       rare as they are at the reset threshold (10 in 4,000 decisions of the
       acquisition model). A lower threshold needs a longer verify.
   * - Drift limit of the demodulator
     - The demodulator limits the drift it takes from the SFD unit to 61 ppm,
       which covers +/-40 ppm between anchor and tag. If both ends may be
       40 ppm off in opposite directions, the limit must double. The bound
       of the timing offset that the limit keeps is argued from the depth of
       the symbols in flight and checked by an assertion, not proved.
   * - Sweep of the demodulator bench
     - ``test-rx-demod-sweep`` (outside CI) fails 4 of its 200 frames, all
       PHR-only frames (sweep-39, sweep-75, sweep-115 and sweep-137): the
       PHR end event does not come with the ADC word that holds the point
       four chips before the PHR's end. The frames decode, and the same four
       fail without this release's drift limit in the demodulator. The
       cause is not known.
   * - Host proofs end in at most one record
     - ``formal-rx-host`` proves that every window ends in at most one
       record or one counted overflow and that a stop ends an open window
       within a cycle. It does not prove that a window that is never stopped
       ends by itself, because that depends on the signal units and the
       system time, which the proof leaves free. It applies reset in the
       first cycle only and does not look at buffer contents.
   * - Planted faults outside CI
     - Two rows drawn in the channel estimate do not run in ``make mutants``.
       M84 survives its test, because it changes the code port only while
       the unit is idle, where the correlator bank does not read it, and
       ``make equiv-M84`` proves it equivalent in that context, but the proof
       takes about 25 minutes. M83 (a reset value of the measure flag) also
       survives, and its proof ``make equiv-M83`` was stopped undecided after
       45 minutes with two partitions open, so it is neither killed nor
       proved.
   * - Hold requirement on the inputs
     - The receiver's constraints take every input as held for 180 ps after
       the clock edge, as a register on a clock tree like the receiver's own
       holds it (Synthesis and layout, Receiver). With 50 ps, hold buffers
       behind the inputs made the system time's sum in the window control
       miss setup. A system that launches the inputs from an earlier clock
       leaf must meet this.
   * - Memories built from flops
     - The search and acquisition units keep about 41,000 bits in flop banks
       below the RAM wrapper's macro threshold, about half of the receiver's
       area.
   * - Receiver benches written with their RTL
     - ``test-rx-host``, ``test-rx-search`` and ``test-rx-bank`` were written
       by the designers of the units they check. The top-level cases, the
       link and curve targets and the host proof's model were written from
       the specification alone.
   * - Timing tracking before the rake
     - Tracking of the path starts at the first rake symbol rather than at
       lock. The drift before it, at most about 1.1 samples, is absorbed by
       the channel estimate.
   * - Timing steps not visible at the ports
     - timing_step_early and timing_step_late check the PSDU and the
       timestamp of frames whose path must move by several samples, but the
       number of steps the receiver made is not visible at its ports and is
       not checked.
