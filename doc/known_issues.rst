Known issues
============

This list holds every feature not yet built, every missed target, every
failing or missing test and every weakness found in this release, one line
and a reason each. ``dv/known_failures.txt`` names the test targets that are
expected to fail, and is empty in this release.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - STS generator (AES-128-CTR keystream, segments and gaps)
     - Not built. A push with ``D_STS.MODE`` other than 0 is refused with
       ``PUSH_INVALID``. The STS cover point (an abort during the STS), the key
       change of the back-to-back target and the STS variant of design-review
       row 3 are not tested, and the AES keystream is not cross-checked.
   * - TDMA slot timer
     - Not built. A push in slot mode is refused and the slot registers are
       unmapped. The target of 10^6 slot starts at +/-200 ppm is not measured.
   * - Test modes (CW, PN, repeated frame)
     - Not built, and their registers are unmapped. The rules for them,
       including leaving repeated-frame mode with a repeat armed, stand in the
       interface specification and the test plan.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Underrun with an empty chip FIFO at the start cycle
     - The gearbox takes the frame parity from the FIFO head, so a frame
       whose FIFO is empty at its start reports an underrun with the wrong
       parity, and frame control can leave its tag waiting. Normal frames
       always start with a full FIFO, so this affects only the error path
       that is never expected.
   * - Bounded late-rule proof
     - ``formal-late`` is a bounded check of depth 28 with a fixed lead of 8
       cycles, leads up to 31 and times within 2^27 units of the wrap. The
       full sizes are covered by simulation only.
   * - Gearbox proof
     - ``formal-gearbox`` leaves out the underrun path, and its 5-in-4 count
       assumes nonzero chips.
   * - Host-port testbench
     - ``test-host`` was written with the RTL, so its register model is not
       independent of the design. The top-level tests check the host port
       against the reference model.
   * - Concurrent requests at the top level
     - These rows of "Where requests meet" are checked in ``test-host`` only,
       not at the top level: a push in an arm cycle on a full queue, a
       ``TIME_LOAD`` in the cycle after a push, a W1C in the cycle its bit is
       set again, and a ``REC_POP`` in the cycle a record is written.
   * - Decision cycle of a queued frame
     - The decision cycle of a frame armed behind another is not visible at
       the ports, so the top-level tests check late verdicts of such frames
       exactly only outside a window of a few tens of cycles around the
       threshold. The exact boundary is checked for an idle transmitter and
       in ``test-sched``.
   * - Hold margin at the fast corner
     - The worst hold slack after layout at BC is +1.1 ps, because the flow
       repairs hold only up to zero slack.
   * - SQNR margin of shape 0 on sparse pulses
     - Shape 0 reaches 41.5 dB on STS-like sparse pulses, 1.5 dB above the
       target. This matters once the STS is built.
   * - Run time of the random schedules
     - ``test-top-random`` takes about 2,900 CPU seconds, about 6.5 minutes on
       8 cores and about 25 minutes on 2.
