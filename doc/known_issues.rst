Known issues
============

This list holds every missed target, every failing or missing test and every
weakness found in this release, one line and a reason each.
``dv/known_failures.txt`` names the test targets that are expected to fail:
it holds one target of the beacon receiver, and none of the transmitter. Every feature of the transmitter's
requirements is built. The beacon receiver is not released, and its open
items are listed at the end.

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
     - ``make ci`` took 48 minutes on 8 cores that were shared with other
       jobs, of which the random schedules (23 minutes), the top-level cases
       (17 minutes) and the mutants are the largest part. On 2 cores it would
       take about three times as long.

Beacon receiver
---------------

The receiver is built unit by unit and end to end, runs in ``make ci`` with
its unit benches, its top-level testbench and the system test, and meets
399.36 MHz after synthesis. It is not released yet, and these items are
open.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - AWGN and two-path targets missed
     - At reduced counts ``test-rx-link`` lost 9 of 10 beacons at Eb/N0 8 dB
       in the 512-chip, 124.8 MHz mode, all of them TIMEOUT with no lock
       within 90 symbols, against at most 1% frame errors. The other three
       rate and burst modes received 30 of 30. Two of 20 two-path beacons at
       10 dB were lost, both in the same mode. Ten of 10 noise-only windows
       ended TIMEOUT. The full counts (about 320 million cycles) have not
       been run.
   * - Timestamp in a two-path channel
     - The case two_path_clean of the receiver's top-level bench fails: in a
       clean channel with a second path inside the rake window, the
       timestamp is 154 units from the true arrival, against one ADC sample
       (32 units). It runs as ``test-rx-top-known``, which
       ``dv/known_failures.txt`` names, and ``test-rx-top`` runs every other
       case.
   * - Peak field of the record
     - The specification gives the first path's peak magnitude, and the
       design records the strongest CIR magnitude. They differ in
       multipath. The top-level tests check only that the field is nonzero.
   * - Open points of the receiver's specification
     - It gives no latency from ``IRQ_STATUS`` to ``o_irq`` (2 cycles after
       the window's end were measured), no PSDU length for a PHR_ERROR
       record whose PHR decodes but announces a mode the receiver does not
       take, and no latency of the PHR decision after the PHR's last chip.
       The top-level bench accepts either reading where the text is open.
   * - Coverage, proofs and layout of the receiver
     - Not run: line and branch coverage of the receiver's RTL, the buffer
       ownership and record-order proofs, and layout with equivalence.
   * - Timing margin of the receiver
     - ``make synth-rx`` meets the clock with +93.5 ps, but synthesis's own
       layout estimate leaves 14 ps. Two register copies in the
       demodulator's multiplier and the SFD rake keep their fan-out low only
       while synthesis does not merge them.
   * - Memories built from flops
     - The search and acquisition units keep about 41,000 bits in flop banks
       below the RAM wrapper's macro threshold, about half of the receiver's
       area.
   * - Receiver benches written with their RTL
     - ``test-rx-host``, ``test-rx-search`` and ``test-rx-bank`` were written
       by the designers of the units they check. The top-level cases were
       written from the specification alone.
   * - Timing tracking before the rake
     - Tracking of the path starts at the first rake symbol rather than at
       lock. The drift before it, at most about 1.1 samples, is absorbed by
       the channel estimate.
   * - First-path search
     - The first path is searched only within 24 taps before the strongest
       tap, so a first path further ahead of a stronger later path is
       missed.
