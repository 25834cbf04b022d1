Known issues
============

This list holds every missed target, every failing or missing test and every
weakness found in this release, one line and a reason each.
``dv/known_failures.txt`` names the test targets that are expected to fail,
and is empty in this release. Every feature of the requirements is built.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Bounded late-rule proofs
     - ``formal-late-bmc`` (immediate and at-time frames) and
       ``formal-late-slot`` (slot frames, armed in one of the first two
       cycles) are bounded checks of depth 28 at reduced sizes: a fixed lead
       of 8 cycles, leads up to 31, one frame, and times within 2^27 units of
       the wrap. The full sizes are covered by simulation only.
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
       model.
   * - No unit testbench for the test modes
     - CW and PN are checked at the top level only (``test-top``: cw, pn,
       reset_modes). The unit's stop rule was swept over every leave cycle
       in a scratch harness that is not part of the repository.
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
   * - Concurrent requests at the top level
     - These rows of "Where requests meet" are checked in ``test-host`` or
       ``test-fctrl`` only, not at the top level: a push in an arm cycle on a
       full queue, a ``TIME_LOAD`` in the cycle after a push, a W1C in the
       cycle its bit is set again, and a ``REC_POP`` in the cycle a record is
       written.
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
     - ``make ci`` took about 17 minutes on 8 cores, of which the random
       schedules, the late-rule proofs and the mutants are the largest part.
       On 2 cores it would take about three times as long.
