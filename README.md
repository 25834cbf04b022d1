# Alloa-UWB transmit baseband and beacon receiver

Release 1.2 of the transmitter and the beacon receiver (`VERSION` reads
0x00010002 in both). It brings the receiver's reworked synchronisation path
and its search and acquisition memories in RAM macros, and the host blocks
that both share.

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

which runs `make lint` (Verilator -Wall and slang), `make elab` (design read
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

The table gives the last `.ci/run` of release 1.2, on a clean clone with an
empty HOME, on an otherwise idle 8-core machine. A target's time runs from its
start to its end, slot waits included, so the shorter targets show the time
they waited behind the long cases.

| Step | Time |
| --- | --- |
| packages, Python environment and bench builds before the run | about 4.5 min |
| `coverage` | 17.7 min |
| `test-rx-top` (109 cases) | 16.6 min |
| `mutants` (85 rows, and the 19 tests they name on the unchanged design) | 16.1 min |
| `test-top` (69 cases) | 14.9 min |
| `test-rx-demod-sweep` (200 frames) | 12.8 min |
| `test-sys` (3 cases) | 8.4 min |
| `test-rx-sync-edges` (a known failure) | 8.3 min |
| `test-top-random` (16 seeds, 2,000 schedules) | 7.7 min |
| longest proof task (`formal-gearbox-cover`) | 7.3 min |
| `test-rx-top-known` (one case, a known failure) | 2.6 min |
| `lint`, `elab`, `sqnr` | 4.3, 9.4 and 0.4 min |
| `make ci` in all (`.ci/run`) | 22.2 min |

The run took 54.2 minutes before six assertions were rewritten, five in the
RTL and one in the system bench. Their forms had made the simulator run
every bench that held them, the top-level and system benches among them, in
a general engine 10 to 15 times slower than its usual one (Microarchitecture,
Assertions). Every case, seed and count is the same as in that run.

Outside CI,
`make synth` and `make synth-rx` synthesize the two blocks at the slow
corner, and `make pnr-tx` and `make pnr-rx` run synthesis, the gate-level
checks, layout and equivalence of each (`make pnr` runs both). Both blocks are
laid out whole. The receiver's link figures run
under `make test-rx-link` and `make test-rx-curves`, which take hours at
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
`o_time`. It meets its clean-channel, two-path and noise-only targets, but
it misses the AWGN target: at Eb/N0 8 dB 30 of 1,000 beacons were lost
(3.0% against at most 1%), all in the 512-chip, 124.8 MHz mode, and 5 of 40
beacons with 1,024-symbol preambles were lost in the same mode. Known
issues lists what else is open, of which these matter most:

- The lost-preamble check misses a fade after the weight reloads unless the
  beacon is strong (`edge_lost_after_reloads_12db`, run by
  `test-rx-top-known`, is a known failure in CI).
- `test-rx-sync-edges` is a known failure in CI. With the first path on the
  rake window's edge taps (0 or 31), the PHR starts up to 0.86 sample off,
  against the bench's limit of a quarter sample.
- In the two-path channel only 498 of 998 timestamps were within two samples
  of the first path. The others were taken on the later path.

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
              |                         --> Viterbi --> RS decoder --> deframer --> buffer |
              +----------------------------------------------------------------------------+
```

- Acquisition over all 508 chip-rate hypotheses of every preamble symbol,
  for all 18 codes, with energy integration and verification.
- Carrier-offset estimate, coherent CIR that places a 32-tap rake window,
  a window sum kept over every preamble symbol until the SFD with rake
  weights reloaded from it, SFD search, and a first path decided on the whole
  sum by a fraction of the strongest path and a multiple of the noise floor.
- A timestamp that subtracts the specified pulse delay and the RX antenna
  delay, corrected by the timing loop's mean offset over the sum.
- Search chip and result memories and the acquisition energy memory in RAM
  macros, all 508 hypotheses of every symbol kept.
- Both payload rates (512 and 128 chips) and burst modes, phase and timing
  tracking, soft-decision Viterbi and bounded-distance RS decoding,
  CRC-16/KERMIT.
- Every status of the specification: OK, TIMEOUT, SFD_TIMEOUT, PHR_ERROR,
  CRC_ERROR, BLOCKED, ABORTED, and record overflow.

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| Top-level cases: rates, burst modes, codes, SFD patterns, arrival phases, carrier and clock offsets at 0 and +/-40 ppm, timing steps, preambles of 128 and 1,024 symbols, PSDU lengths, RS corrections, every status, meeting requests, resets in every phase, the synchronisation rules at their limits | 109 of 109 pass, and `edge_lost_after_reloads_12db` fails as a known failure (`test-rx-top-known`); each clean-channel timestamp checked within 32 units, 1,024-symbol preambles at +/-40 ppm, SFD limits, reloads in the SFD | within 32 units | `test-rx-top` |
| Record after the ADC word of the frame's last chip | checked on every window that runs to the decoders | 2,000 cycles | `test-rx-top` |
| Beacon's slot assignment programs the slot timer, tag's slot frame at the lane bus | every sample exact, 3 of 3 cases (one with both blocks reset in the slot frame) | exact | `test-sys` |
| AWGN at Eb/N0 8 dB, offsets across +/-40 ppm, 20-byte PSDU | 1,000 beacons: 30 frame errors (3.0%, missed), all in the 512-chip, 124.8 MHz mode (30 of 250); 970 of 970 received timestamps within two samples | at most 1% frame errors, 99% of timestamps within two samples | `test-rx-link` (outside CI) |
| 512-chip, 124.8 MHz mode at Eb/N0 8 dB at +40 and -40 ppm | 100 beacons at each limit, 100 and 98 locked (34.9 and 36.1 symbols mean, 62.4 and 86.9 at most); 22 and 27 lost, 6 and 5 of them before the SFD | | `test-rx-link` (outside CI) |
| 1,024-symbol preambles at Eb/N0 8 dB at exactly +40 and -40 ppm, every rate and burst mode | 40 beacons, 5 per mode and limit: 5 frame errors (12.5%, missed), all in the 512-chip, 124.8 MHz mode (2 of 5 at +40 and 3 of 5 at -40 ppm), 4 of them PHR_ERROR from a false SFD in the preamble and 1 SFD_TIMEOUT; 35 of 35 received timestamps within two samples; 51 min on four processes, 11,894 s of shard time. PHR symbol errors cannot be told apart from payload corrections at the ports, so PHR_ERROR records are counted instead | at most 1% frame errors, 99% of timestamps within two samples | `test-rx-link LINK_BEACONS=0 LINK_EDGE=0 LINK_TWO_PATH=0 LINK_NOISE=0 LINK_LONG=40` (outside CI) |
| Two-path channel at Eb/N0 10 dB, first path at half the later one | 1,000 beacons: 2 frame errors (0.2%), 498 of 998 timestamps within two samples of the first path | at most 1% frame errors | `test-rx-link` (outside CI) |
| Noise only, windows of 100 us at the 8 dB noise level | 1,000 windows, 1,000 TIMEOUT, no other record | no record but TIMEOUT | `test-rx-link` (outside CI) |
| Record after the ADC word of the frame's last chip, link run | 2,119 windows to the decoders, 204 cycles at most | 2,000 cycles | `test-rx-link` (outside CI) |
| Run time of the link figures at the plan's full counts | 369 million cycles, 58,938 s of shard time, 2 h 14 min on 7 to 12 processes of a shared 8-core machine | | `test-rx-link` (outside CI) |
| Frame errors and timestamps over Eb/N0 4 to 12 dB, 20 beacons a point | 55%, 20%, 0, 0 and 0 frame errors at 4, 6, 8, 10 and 12 dB; every received timestamp within one sample; 1,085 s on four processes (Test plan, Measured figures of the receiver benches) | | `test-rx-curves CURVE_BEACONS=20` (outside CI) |
| Line and branch coverage of the receiver's RTL (Verilator, 78 points excluded with reasons) | 99.8% lines (4,315 of 4,322), 99.4% branches (1,568 of 1,578) | 90% each | `coverage` |
| Proofs | buffer ownership, at most one record per window, record order, unbounded (abc pdr) at the shipped sizes | | `formal` |
| Cells, area (slow corner) | 219,473 cells, 35,075 um^2 (328,011 cells and 49,070 um^2 with the search and acquisition memories in flops at release 1.1) | | `synth-rx` |
| Setup slack at 399.36 MHz, slow corner, after synthesis | +93.1 ps | >= 0 | `synth-rx` |
| Routed nets, router DRC, block laid out whole | 255,151 of 255,151, 0 | all, 0 | `pnr-rx` |
| Setup and hold slack after layout, WC and BC | +229.0 / +598.1 ps setup, +43.5 / +11.1 ps hold | >= 0 | `pnr-rx` |
| Routed netlist equal to RTL | equivalent | equivalent | `pnr-rx` |
| Gate-level reset from unknown state, and the top-level case `psdu_shortest` on the synthesized netlist | every output known, pass | pass | `pnr-rx` |

## Measured results of the transmitter

| Figure | Result | Target | Make target |
| --- | --- | --- | --- |
| RMARKER and timestamp exact over random schedules, every mode, STS and slot frames included | 2,000 of 2,000 exact | 2,000 schedules, every one exact | `test-top-random` |
| Slot starts over 10^6 slots of 100 us at +200, -200 and 0 ppm, jitter at full width, across 40-bit wraps | bit exact, about 0.5 s each | bit exact at +/-200 ppm | `test-slot` |
| Frame 2 us after the previous frame's last pulse (an STS after its payload), mode, shape, gain and key change queued, 5 us lo_en lead | on time, every sample exact | on time | `test-top` (sts_back_to_back) |
| SQNR at full gain, frame of 64 preamble, 8 SFD and 996 data symbols with a one-segment STS (shape 0) | 44.9 dB (preamble 43.2, SFD 43.2, STS 41.5, PHR 48.1, payload 47.3) | 40 dB | `sqnr` |
| Line and branch coverage of the transmitter's RTL (Verilator, 146 points excluded with reasons) | 100% lines (2,290), 100% branches (939) | 90% each | `coverage` |
| Planted faults (86 deliberate test bugs, 50 in the transmitter and 36 in the receiver's units and the RAM wrapper) | 85 in CI: 76 killed, 7 proved equivalent (eqy, and M83 by a property proof), 2 waived as equivalent; M84 outside CI: proved equivalent by eqy on release 1.2 in 27 minutes | every one killed or proved, at most 2 waived | `mutants`, `equiv-M84` |
| Proofs | gearbox unbounded by chip position with the underrun path (abc pdr); late rule unbounded by k-induction on a 16-bit and an 18-bit time, every timing mode, back-to-back arms and aborts | | `formal` |
| Cells, area (slow corner) | 41,686 cells, 6,514 um^2 | | `synth` |
| Setup slack at 399.36 MHz, slow corner, after synthesis | +120.0 ps | >= 0 | `synth` |
| Routed nets, router DRC, block laid out whole | 61,691 of 61,691, 0 | all, 0 | `pnr-tx` |
| Setup and hold slack after layout, WC and BC | +74.1 / +546.1 ps setup, +31.9 / +15.5 ps hold | >= 0 | `pnr-tx` |
| Routed netlist equal to RTL | equivalent | equivalent | `pnr-tx` |
| Gate-level reset from unknown state, and the top-level case `immediate` on the synthesized netlist | every output known, pass | pass | `pnr-tx` |
