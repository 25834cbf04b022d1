# Alloa-UWB transmit baseband and beacon receiver

Release 1.4 of the transmitter and the beacon receiver (`VERSION` reads
0x00010004 in both). It mends two faults of release 1.3 and adds no feature.
The AHB-Lite port's address-phase assertions of both blocks no longer stop a
simulation when the master cancels a transfer in the second cycle of an
ERROR response, and a repeated frame's buffer is released in the cycle its
last record is written also when that record waited behind FLUSHED records.
The hold budgets of the nets between the two blocks now agree and are
checked, the late-rule proof covers response frames, and both blocks were
laid out again on this release.

Alloa-UWB is the impulse-radio UWB transmit baseband of a player-tracking tag.
It takes a frame descriptor and a payload over AHB-Lite and places the frame's
shaped pulses on a five-lane DAC bus (1996.8 MS/s, five 8-bit samples per
clock) at the scheduled time plus the antenna delay, exact to 1/16 sample
(31.3 ps). It runs on one 399.36 MHz clock and is written in SystemVerilog for
ASAP7.

```
             +-------------------------------- al_uwb_tx --------------------------------+
 AHB-Lite -->| host port: registers, 4-entry descriptor queue, 2 x 1 KiB TX buffers,    |--> o_irq
             |            completion records, slot-timer and test-mode registers        |
             |     | desc                      | TX buffer                              |
             |     v                           v                                        |
 i_poll_* -->| trigger latch (poll outcome, T_p, estimate) --> frame control, builder   |
             | frame control --arm--> scheduler (40-bit time, late rule, lane, phase)   |
             |  | (repeat context)         ^  | go                                      |
             |  |          slot timer -----+  v                                         |
             |  +--> preamble/SFD -------------+                                        |
             |  +--> builder > RS(63,55) > conv K=7 > BPM-BPSK mapper --+--> chip FIFO |
             |  +--> STS generator (AES-128-CTR) ----------------------+       |        |
             |                                  test modes (CW, PN) --> gearbox        |
             |                                   pulse shaper (2 shapes x 16 phases) <--+
             |   AFE sequencer --> o_tx_en, o_pa_en, o_lo_en      |                     |
             +----------------------------------------------------|---------------------+
                                                                  v
                                 o_dac_data[5][8], o_rmarker, o_rmarker_lane, o_time
```

## Features

- AHB-Lite slave with a 4 KiB window, zero-wait registers, a four-entry
  descriptor queue that snapshots the whole configuration at push, and two
  1 KiB TX buffers owned by the hardware while a frame uses them.
- 40-bit system time in 31.3 ps units, delayed and immediate transmit, late
  starts refused with nothing emitted, antenna delay, TX timestamp in the
  completion record.
- Per-frame modes: symbol length 512, 128 or 32 chips, 62.4 or 124.8 MHz mean
  PRF, preamble of 16 to 1,024 symbols on 18 code indices, SFD polarity, two
  pulse shapes, 6-bit gain.
- PHR and PSDU with automatic header and CRC-16 FCS, RS(63,55) over GF(64),
  K=7 rate-1/2 convolutional code, BPM-BPSK mapping with the 1+x^14+x^15
  scrambler.
- Gearbox of 5 chips per 4 cycles, fractional placement on any lane and phase,
  five-lane pulse shaper with gain, rounding and saturation.
- tx_en, pa_en and lo_en with leads and lags exact to the cycle, merged across
  back-to-back frames.
- Abort, flush, completion records in arm order, interrupt.
- STS of 1, 2 or 4 segments before the PHR or after the payload, from an
  AES-128-CTR keystream under the frame's own key and IV.
- TDMA slot timer with a signed 2^-32 frequency correction kept exactly, LFSR
  slot jitter, and slot-mode frames that take the first of the next two slots
  they can meet.
- Test modes: CW on all five lanes, a PN pulse stream through the shaper, and
  repeated frames at a fixed interval, each with its own record and timestamp.
- Poll response: a response descriptor waits for the beacon receiver's
  window outcome, and on a matching poll its RMARKER leaves the antenna exactly
  a programmed reply delay after the poll's arrival, with the poll's
  timestamp, its own and the carrier estimate written into its PSDU before
  the FCS. A poll that does not match cancels it with a NO_POLL record.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, timing and frame format: the specification |
| `doc/microarchitecture.rst` | units, their interfaces and internal timing |
| `doc/pulse_shapes.rst` | the two pulses and the coefficient ROM |
| `doc/test_plan.rst` | test targets, cover points and measured targets |
| `doc/design_review.rst` | faults found in review and the tests that cover them |
| `doc/known_issues.rst` | open issues, misses and features not yet built |
| `syn/README.rst` | synthesis and layout |
| `tools/README.rst` | which tool runs each step, and their versions |
| `sw/al_uwb_tx_regs.h` | register header for software |
| `doc/rx_interface.rst` | the beacon receiver's ports, registers, windows and records |
| `doc/rx_microarchitecture.rst` | the beacon receiver's units and internal timing |
| `sw/al_uwb_rx_regs.h` | the beacon receiver's register header |

## Building and testing

The test command is

```
make ci
```

which runs `make lint` (Verilator -Wall and slang), `make budgets` (the
hold budgets of the nets between the two blocks' constraints agree),
`make elab` (design read
with no latch, loop, undriven or multiply driven net), `make test` (every unit
and top-level test), `make sqnr` (SQNR of the frame that the top-level tests
dump), `make formal` (the SymbiYosys proofs), `make coverage` (line and branch
coverage with Verilator) and `make mutants` (the planted faults of
`dv/mutants/mutants.tsv`). `make ci` runs all of these in one run of the
test runner, side by side. Every directed case, random seed, mutant, proof
task and unit test waits for one of `JOBS` shared slots (the core count unless
you set `JOBS`), and a target that holds a slot builds with one job, so the
run never asks for more cores than it has. Random seeds and the longest
directed cases (`LONG_CASES` in the Makefile) take a free slot ahead of the
others. The top-level and system benches and their coverage builds are built
on every core before the run starts. Each case keeps a wall-clock limit that
lies several times above its longest time under a full load, so that only a
hang reaches it. A case stopped by its limit fails the run, even where its
target is a known failure.

The table gives the last `.ci/run` of release 1.4, on a clean clone with an
empty HOME, on an 8-core machine (2.0 GHz) with nothing else running. A
target's time runs from its start to its end, slot waits included, so the
shorter targets show the time they waited behind the long cases.

| Step | Time |
| --- | --- |
| packages, Python environment and bench builds before the run | about 2.3 min |
| `coverage` | 10.3 min |
| `test-rx-top` (131 cases) | 10.0 min |
| `test-top` (86 cases) | 9.2 min |
| `mutants` (98 rows, and the tests they name on the unchanged design) | 8.2 min |
| longest proof task (`formal-late-cover`) | 7.5 min |
| `test-sys` (12 cases) | 7.1 min |
| `test-rx-demod-sweep` (200 frames) | 6.3 min |
| `test-top-random` (16 seeds, 2,000 schedules) | 4.8 min |
| `test-rx-top-known` (three cases, known failures) | 3.9 min |
| `test-rx-sync-edges` (a known failure) | 3.3 min |
| `lint`, `elab`, `budgets`, `sqnr` | 0.5, 7.3, 4.9 and 0.3 min |
| `make ci` in all (`.ci/run`) | 12.6 min, 88 min of processor time |

Outside CI,
`make synth` and `make synth-rx` synthesize the two blocks at the slow
corner, and `make pnr-tx` and `make pnr-rx` run synthesis, the gate-level
checks, layout and equivalence of each (`make pnr` runs both). Both blocks are
laid out whole. The receiver's link figures run
under `make test-rx-link` and `make test-rx-curves`, which take over an hour of CPU time at
their full counts. The
commands of the simulator, synthesis, the router and the equivalence checker
are in `tools/`. The Python checks need NumPy, SciPy, galois, reedsolo and
cryptography, which `.ci/run` installs in a virtual environment under
`build/venv`, after installing the system packages it needs.

## Beacon receiver

The companion downlink beacon receiver `al_uwb_rx` listens in a window that
the host opens, finds an anchor's beacon in the ADC samples (998.4 MS/s,
five complex 6-bit samples every second clock), decodes its PHR and PSDU
into one of two RX buffers, and reports the RMARKER's arrival on the
transmitter's system-time grid, which it takes from the transmitter's
`o_time`. Its event port hands each window's outcome to the transmitter for
the poll response. It meets its clean-channel, AWGN, two-path and noise-only
targets: at Eb/N0 8 dB 3 of 1,000 beacons were lost (0.3% against at most
1%), and every timestamp of the two-path set lay within two samples of the
first path. It misses the 1,024-symbol preamble target (5 of 200 lost in the
hardest mode, 2.5% against at most 1%) and the SFD rule's rates per
polarity-byte distance. Known issues lists what else is open, of which these
matter most:

- `test-rx-sync-edges` is a known failure in CI. The window sum now keeps
  the taps beyond the rake window's ends, but a path on the last tap fails
  its peak-field check in 5 of 8 draws and a path on bank tap 127 is still
  lost in 2.
- `test-rx-top-known` runs three known failures: a first path on rake tap 0
  whose peak leans outside the window, a carrier step of -0.03 turns a
  symbol after the estimate, and a first-path case written for the old
  reset fraction.
- The phase loop opens on one rake symbol, not the plan's two to four.

```
              +------------------------------- al_uwb_rx ---------------------------------+
 AHB-Lite --->| host port: registers, window configuration, 4-record FIFO, 2 x 1 KiB RX   |--> o_irq
              |            buffers held for the host until the record is popped           |
 i_time ----->| window control (T_open, o_rx_en lead, timeout, TX priority) ------------->|--> o_rx_en
 i_tx_en ---->|                                                                            |
 ADC words -->| front --> search (fast m-sequence transform) --> acquisition (energy, verify)|
              |       \-> correlator bank (128 taps) --> channel estimate (CFO, CIR, first  |
              |            path) --> SFD (rake, phase loop, RMARKER time)                   |
              |                  \--> demodulator (bursts, rake, soft bits, tracking)       |
              |                         --> Viterbi --> RS decoder --> deframer --> buffer |--> o_poll_*
              +----------------------------------------------------------------------------+
```

- Acquisition over all 508 chip-rate hypotheses of every preamble symbol,
  for all 18 codes, with energy integration and verification.
- Carrier-offset estimate over 24 symbol pairs on the taps that carry the
  path, a first CIR read back from the same symbols kept in RAM macros, which
  places a 32-tap rake window, a second-order phase loop started from the
  estimate, a window sum kept over every preamble symbol until the SFD with
  rake weights reloaded from it and one tap beyond each end, an SFD rule
  judged on soft values, a lost-preamble check against the response predicted
  at each reload, and a first path decided on the whole sum by a fraction of
  the strongest path and a multiple of the noise floor.
- A timestamp that subtracts the specified pulse delay and the RX antenna
  delay, corrected by the timing loop's mean offset over the sum.
- Search chip and result memories and the acquisition energy memory in RAM
  macros, all 508 hypotheses of every symbol kept.
- Both payload rates (512 and 128 chips) and burst modes, phase and timing
  tracking, soft-decision Viterbi and bounded-distance RS decoding,
  CRC-16/KERMIT.
- Every status of the specification: OK, TIMEOUT, SFD_TIMEOUT, PHR_ERROR,
  CRC_ERROR, BLOCKED, ABORTED, and record overflow.
- A poll filter latched with each window (a masked 32-bit compare at a PSDU
  offset, captured as the bytes are decoded), a POLL bit in the record, and
  an event port that gives the transmitter each window's outcome, timestamp
  and carrier estimate in the cycle its record is written.

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Top-level cases: rates, burst modes, codes, SFD patterns, arrival phases, carrier and clock offsets at 0 and +/-40 ppm, timing steps, preambles of 128 and 1,024 symbols, PSDU lengths, RS corrections, every status, meeting requests, resets in every phase, the synchronisation rules at their limits, lock at preamble symbol 87, cuts around a reload, the poll filter and the event port, a transfer cancelled after an ERROR response | 131 of 131 pass, and 3 known failures run by `test-rx-top-known` (first_path_tap_0, loop_step_0p03, sync_first_path_full_sum); each clean-channel timestamp checked within 32 units | within 32 units | `test-rx-top` |
| Record after the ADC word of the frame's last chip | checked on every window that runs to the decoders | 2,000 cycles | `test-rx-top` |
| `o_rx_en` low after the ADC word of the frame's last chip, every window that finds the SFD of its own code, PHR_ERROR windows left out | 233 windows, 17 cycles at most with payload and 83 without | 128 cycles | `test-rx-top` |
| Beacon's slot assignment programs the slot timer, tag's slot frame at the lane bus; poll and response | every sample exact, 12 of 12 (three slot cases, one with both blocks reset in the slot frame, and nine poll cases) cases | exact | `test-sys` |
| Carrier estimate in the hardest mode at Eb/N0 8 dB, 1,000 windows | 99% within 0.0263 turns per symbol, 0.0369 at most | 0.03 in 99% of locked windows | `test-rx-sync-estimate` (outside CI) |
| Lock to the estimate's hand-over, every payload mode | 28.0 symbols | about 30 | `test-rx-sync-budget` (outside CI) |
| AWGN at Eb/N0 8 dB, offsets across +/-40 ppm, 20-byte PSDU, random polarity bytes | 1,000 beacons: 3 frame errors (0.3%), all in the 512-chip, 124.8 MHz mode (3 of 250, before the SFD), none in the other modes; 997 of 997 timestamps within two samples | at most 1% frame errors, 99% of timestamps within two samples | `test-rx-link` (outside CI) |
| The same set per polarity-byte distance | distance 1: 0 of 144 lost; 2: 1 of 374; 3: 0 of 381; 4: 2 of 101 | each figure given with its count | `test-rx-link` (outside CI) |
| 512-chip, 124.8 MHz mode at Eb/N0 8 dB at +40 and -40 ppm | 100 beacons at each limit, 100 and 98 locked (35.5 and 36.4 symbols mean, 62.4 and 86.9 at most); 8 and 9 lost, 4 and 6 of them before the SFD | | `test-rx-link` (outside CI) |
| 1,024-symbol preambles in the 512-chip, 124.8 MHz mode at Eb/N0 8 dB, offsets across +/-40 ppm, polarity bytes of distance 3 or more | 200 beacons: 5 frame errors (2.5%, missed); SFD early 1 (0.5%), declared lost 4 (2.0%), missed or misplaced 0; 195 of 195 timestamps within two samples | at most 1% frame errors (0.3% missed or misplaced, 0.3% early, 0.2% declared lost) | `test-rx-link` (outside CI) |
| Two-path channel at Eb/N0 10 dB, first path at half the later one | 1,000 beacons: 0 frame errors, 1,000 of 1,000 timestamps within two samples of the first path | at most 1% frame errors, 99% of timestamps within two samples of the first path | `test-rx-link` (outside CI) |
| Noise only, windows of 100 us at the 8 dB noise level | 1,000 windows, 1,000 TIMEOUT, no other record | no record but TIMEOUT | `test-rx-link` (outside CI) |
| Record after the ADC word of the frame's last chip, link run | 2,375 windows to the decoders, 204 cycles at most | 2,000 cycles | `test-rx-link` (outside CI) |
| Run time of the link figures at the plan's full counts | 470 million cycles, 5,707 s of shard time, 24 min on 4 processes beside other runs | | `test-rx-link` (outside CI) |
| Frame errors and timestamps over Eb/N0 4 to 12 dB, 20 beacons a point | 70%, 10%, 0, 0 and 0 frame errors at 4, 6, 8, 10 and 12 dB; every received timestamp within one sample; 103 s of shard time, 33 s on four processes | | `test-rx-curves CURVE_BEACONS=20` (outside CI) |
| Line and branch coverage of the receiver's RTL (Verilator, 84 points excluded with reasons) | 99.8% lines (4,757 of 4,767), 99.0% branches (1,759 of 1,776) | 90% each | `coverage` |
| Proofs | buffer ownership, at most one record per window, record order, POLL only with OK and the event port, unbounded (abc pdr) at the shipped sizes | | `formal` |
| Cells, area (slow corner) | 257,327 cells, 43,367 um^2 (255,782 cells and 43,223 um^2 at release 1.3) | | `synth-rx` |
| Setup slack at 399.36 MHz, slow corner, after synthesis | +55.9 ps | >= 0 | `synth-rx` |
| Routed nets, router DRC, block laid out whole (315.7 um square die) | 301,181 of 301,181, 0 | all, 0 | `pnr-rx` |
| Setup and hold slack after layout, WC and BC, with every input held 180 ps after the edge (Receiver interface specification, Clock, reset and ports) and `o_poll_*` held 50 ps for the transmitter | +135.4 / +434.2 ps setup, +45.6 / +15.6 ps hold | >= 0 | `pnr-rx` |
| Routed netlist equal to RTL | equivalent | equivalent | `pnr-rx` |
| Gate-level reset from unknown state, and the top-level case `psdu_shortest` on the synthesized netlist | every output known, pass | pass | `pnr-rx` |

## Measured results of the transmitter

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| RMARKER and timestamp exact over random schedules, every mode, STS and slot frames included | 2,000 of 2,000 exact | 2,000 schedules, every one exact | `test-top-random` |
| Slot starts over 10^6 slots of 100 us at +200, -200 and 0 ppm, jitter at full width, across 40-bit wraps | bit exact, about 0.5 s each | bit exact at +/-200 ppm | `test-slot` |
| Frame 2 us after the previous frame's last pulse (an STS after its payload), mode, shape, gain and key change queued, 5 us lo_en lead | on time, every sample exact | on time | `test-top` (sts_back_to_back) |
| Response RMARKER on the lane bus at `T_p + D - T_antd`, recorded and inserted `T_r = T_p + D`, over random triggers across the 40-bit wrap, every response mode, preamble lengths, antenna delays and reply delays from the least on-time value up | 240 triggers on time, every sample exact, 15 late and 32 cancels as the model gives | at least 200 triggers, every one exact | `test-top` (response_random_1 to response_random_4) |
| Response on time with no unit to spare, LATE one unit below | pass | pass | `test-top` (response_boundary) |
| Time of flight from the inserted timestamps and estimate, clean channel across +/-40 ppm, nonzero tag path delays | within 2.66 units of the channel's delay; at Eb/N0 8 dB every received poll answered exact, within 5.3 units | within 32 units | `test-sys` |
| SQNR at full gain, frame of 64 preamble, 8 SFD and 996 data symbols with a one-segment STS (shape 0) | 44.9 dB (preamble 43.2, SFD 43.2, STS 41.5, PHR 48.1, payload 47.3) | 40 dB | `sqnr` |
| Line and branch coverage of the transmitter's RTL (Verilator, 170 points excluded with reasons) | 100% lines (2,386), 100% branches (981) | 90% each | `coverage` |
| Planted faults (105 deliberate test bugs, 58 in the transmitter and 47 in the receiver's units and the RAM wrapper) | 98 in CI: 89 killed, 7 proved equivalent (eqy, and M83 by a property proof), 2 waived as equivalent; outside CI M84 (release 1.2) and M104 proved equivalent by eqy; M91, M95, M102, M105 and M107 survive, not in CI (Known issues) | every one killed or proved, at most 2 waived | `mutants`, `equiv-M84`, `equiv-M104` |
| Proofs | gearbox unbounded by chip position with the underrun path (abc pdr); late rule unbounded by k-induction on a 16-bit and an 18-bit time, all four timing modes (responses with a free poll time, cancel and reply delay), back-to-back arms and aborts | | `formal` |
| Cells, area (slow corner) | 42,640 cells, 6,714 um^2 | | `synth` |
| Setup slack at 399.36 MHz, slow corner, after synthesis | +47.8 ps | >= 0 | `synth` |
| Routed nets, router DRC, block laid out whole (133.7 um square die) | 64,974 of 64,974, 0 | all, 0 | `pnr-tx` |
| Setup and hold slack after layout, WC and BC, with `o_time`, `o_tx_en` and `o_hreadyout` held 180 ps for the receiver | +57.0 / +522.4 ps setup, +84.3 / +13.9 ps hold | >= 0 | `pnr-tx` |
| Routed netlist equal to RTL | equivalent | equivalent | `pnr-tx` |
| Gate-level reset from unknown state, and the top-level case `immediate` on the synthesized netlist | every output known, pass | pass | `pnr-tx` |
| Hold budgets of the nets between the two blocks (`o_time`, `o_tx_en`, `o_poll_*` and the bus's `hready`), each driver's minimum output delay against its loads' minimum input delay | 8 of 8 drivers agree | every one | `budgets` |
