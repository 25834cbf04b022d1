Receiver microarchitecture
==========================

The beacon receiver ``al_uwb_rx`` runs on the transmitter's clock and reset as
one clock domain. The window control opens a window and raises ``o_rx_en``,
and the front puts the ADC words taken from ``T_open`` on the window's sample
grid. Every signal-processing unit reads that one word stream. The preamble
search correlates each preamble symbol with all 508 chip hypotheses, and
acquisition integrates their energies until it locks on one. The channel
estimate then places the correlator bank's preamble engine around the locked
path, estimates the carrier offset and the channel, and loads a 32-tap rake.
The SFD unit rakes every following preamble symbol, tracks phase and timing,
finds the SFD and computes the RMARKER arrival. The demodulator has the bank
despread both candidate bursts of every data symbol and turns them into soft
pairs, and the decode path (Viterbi decoder, RS decoder and deframer) writes
the PSDU into an RX buffer. The window control turns the units' events into
the window's phase and its record.

.. code-block:: text

                          +--> al_rx_search --beats--> al_rx_acq --lock--+
                          |                                               v
   ADC --> al_rx_front ---+--> al_rx_corr_bank <--preamble engine--- al_rx_chest --estimate--> al_rx_sfd
              ^           |      ^       |                               ^                      |   |
              |           |      |       +--results--> chest, sfd, demod +-----grid steps-------+   |
              |           |      |                                                                  |
              |           |      +--burst descriptors-- al_rx_demod <------ candidates, SFD --------+
              |           |                                 |
              |           +--words--> chest, demod, ctrl    | soft pairs
              |                                             v
              | o_rx_en                               al_rx_decode --PSDU words--> RX buffers
              |
          al_rx_ctrl <-- lock, SFD, lost, air end, PHR and frame events
              ^
              | start, stop, record
              v
          al_rx_host (registers, records, RX buffers) <--> AHB-Lite

Units and modules
-----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
   * - front
     - ``al_rx_front``
   * - preamble search
     - ``al_rx_search`` over ``al_rx_search_wht`` and ``al_rx_search_stage``
   * - acquisition
     - ``al_rx_acq``
   * - correlator bank
     - ``al_rx_corr_bank`` over ``al_rx_corr_bank_samples``,
       ``al_rx_corr_bank_preamble``, ``al_rx_corr_bank_burst`` and
       ``al_rx_corr_bank_taps``; package ``al_rx_corr_bank_pkg``
   * - channel estimate
     - ``al_rx_chest`` over ``al_rx_chest_grid``, ``al_rx_chest_cfo``,
       ``al_rx_chest_store``, ``al_rx_chest_cir``, ``al_rx_chest_taps``,
       ``al_rx_chest_cordic`` and ``al_rx_chest_divider``
   * - SFD and timing
     - ``al_rx_sfd`` over ``al_rx_sfd_rake``, ``al_rx_sfd_window``
       (``al_rx_sfd_window_sum``), ``al_rx_chest_cordic`` and
       ``al_rx_chest_divider``
   * - shared
     - ``al_rx_mul_split``, the two-stage multiplier of the channel
       estimate, SFD and demodulator units
   * - demodulator
     - ``al_rx_demod`` over ``al_rx_demod_bursts``, ``al_rx_demod_rake``,
       ``al_rx_demod_post`` and ``al_rx_demod_mac``; package
       ``al_rx_demod_pkg``
   * - decode path
     - ``al_rx_decode`` over ``al_rx_viterbi`` (``al_rx_viterbi_trellis``),
       ``al_rx_rs_dec`` (``al_rx_rs_bm``, ``al_rx_rs_chien``; package
       ``al_rx_rs_pkg``) and ``al_rx_deframe``
   * - window control
     - ``al_rx_ctrl``
   * - host port
     - ``al_rx_host`` over ``al_ahb_slave``, ``al_rx_regfile`` (``al_irq_bank``),
       ``al_rx_records`` and ``al_rx_buf``; ``al_ram_sp``
   * - top
     - ``al_uwb_rx``

Shared rules
------------

Every module takes ``i_clk`` and ``i_rst_n``, and every unit takes the window
control's ``o_unit_abort`` as its ``i_abort``. The port tables below leave
these three out. ``o_unit_abort`` is a one-cycle pulse in the cycle after the
window ends. A unit drops all its work in the abort cycle and is idle from the
next, holding nothing of the window. Every unit is therefore idle from the
second cycle after the window ends, whatever ended it. A handshake, event or
buffer write in the abort cycle is void on both sides. Reset has the same
effect, and the valid and ready outputs are low in every reset cycle. Values
that a unit holds for other units (the lock and the channel estimate) keep them
until the next lock.

A valid/ready link transfers a beat in a cycle in which both are high. A valid
never falls and its payload never changes until the beat is taken, except on
``i_abort``. The window words, the search beats, the bank results and the soft
pairs have no ready, and their receivers must take a beat in every cycle in
which it is valid.

Window sample 0 is the first ADC sample at or after ``T_open``. Window sample
indices are 32 bits wide and wrap modulo 2^32, after 4.3 s of window, which no
window reaches. Window symbol ``m`` covers window samples ``1016 m`` to
``1016 m + 1015``, and the search, acquisition and the SFD limit count in
these symbols. The bank's preamble engine follows its own symbol grid, which
the channel estimate sets.

Right shifts of signed values (``>>>`` or ``>>``) are arithmetic and round
towards minus infinity unless a rounding term is shown. Angles are in turns.
Acquisition and the SFD unit use the same approximate magnitude of a complex
value ``x``,

``mag(x) = max(|Re x|, |Im x|) + floor(min(|Re x|, |Im x|) / 2)``.

The channel estimate compares taps of different phase against each other, so it
uses a closer estimate. With ``L`` and ``S`` the larger and the smaller of
``|Re x|`` and ``|Im x|``,

``cmag(x) = max(L, L - floor(L / 8) + floor(S / 2))``,

which lies within 3% of ``|x|`` at every phase.

.. list-table::
   :header-rows: 1

   * - Type
     - Package
     - Contents
   * - ``adc_word_t``
     - ``al_rx_pkg``
     - five complex 6-bit samples (``adc_sample_t``), lane 0 earliest, and
       the 32-bit window index of lane 0
   * - ``search_beat_t``
     - ``al_rx_pkg``
     - ``last``, hypothesis ``hyp`` (9 bits), ``re`` and ``im`` (14 bits)
   * - ``soft_pair_t``
     - ``al_rx_pkg``
     - ``last``, ``g1`` and ``g0``, 4 bits signed each
   * - ``rx_sym_t``
     - ``al_rx_pkg``
     - ``last`` and a 6-bit GF(64) symbol ``data``
   * - ``rs_status_t``
     - ``al_rx_pkg``
     - ``fail`` and ``corrections`` (3 bits) of one RS block
   * - ``rx_cfg_t``
     - ``al_rx_pkg``
     - the window configuration taken at a start
   * - ``bank_burst_t``, ``bank_result_t``
     - ``al_rx_corr_bank_pkg``
     - burst descriptor beat and result beat of the correlator bank
   * - ``cir_t``
     - ``al_rx_demod_pkg``
     - one channel tap, 16 bits signed per part

Configuration and record fields
-------------------------------

A taken start copies the ``W_`` registers into ``rx_cfg_t``, which every unit
reads for the whole window.

.. list-table::
   :header-rows: 1

   * - Register field
     - ``rx_cfg_t`` field
     - Unit
     - Use
   * - ``W_PHY.CODE``
     - ``code_index``
     - search, channel estimate
     - code index 0 to 17, also handed to the bank's preamble engine
   * - ``W_PHY.SFD``
     - ``sfd_pol``
     - SFD unit
     - polarity byte of the SFD rule
   * - ``W_PHY.SYMLEN``, ``W_PHY.BURST``
     - ``sym_len``, ``burst_mode``
     - demodulator, decode path
     - payload symbol length and burst mode
   * - ``W_SCRAMBLER``
     - ``scr_seed``
     - demodulator
     - scrambler seed of PHR symbol 0
   * - ``W_ANTD``
     - ``antd``
     - window control
     - subtracted from the arrival for the timestamp
   * - ``W_ACQ.THRESHOLD``
     - ``acq_threshold``
     - acquisition
     - ``T``, a multiple of the mean energy with 4 fractional bits
   * - ``W_ACQ.SYMBOLS``, ``W_ACQ.VERIFY``
     - ``acq_symbols``, ``verify_symbols``
     - acquisition
     - ``N`` and ``N_v``, 1 to 63 symbols
   * - ``W_CIR.SYMBOLS``
     - ``cir_symbols``
     - channel estimate
     - ``E``, 1 to 63 symbols
   * - ``W_CIR.FP``
     - ``fp_threshold``
     - channel estimate, SFD unit
     - first-path fraction of the strongest magnitude, 8 fractional bits.
       The window placement takes half of it.
   * - ``W_CIR.NOISE``
     - ``noise_multiple``
     - SFD unit
     - multiple of the window sum's noise floor, 4 fractional bits, for the
       first path and the weight reloads
   * - ``W_LEAD``
     - ``rx_lead``
     - window control
     - ``L``, the ``o_rx_en`` lead in cycles
   * - ``W_POLL.ENABLE``, ``W_POLL.OFFSET``, ``W_POLL_VALUE``,
       ``W_POLL_MASK``
     - ``poll_enable``, ``poll_offset``, ``poll_value``, ``poll_mask``
     - deframer
     - the poll filter

The first-path fraction must lie above the pulse's sidelobes and below the
weakest first path you want found. Pulse shape 0 as the ADC samples it has
sidelobes of up to 0.124 of its peak. Because a tap can sit half a sample from
a pulse's peak, where it keeps 0.87 of it, an ``FP`` of 0x80 (one half)
finds a first path at every arrival phase when its amplitude is at least 0.6
of the strongest path's, and only at favourable phases down to 0.5 of it.

The fraction alone cannot keep noise out. With ``E`` = 16 at Eb/N0 8 dB in
the 512-chip, 124.8 MHz mode, the largest of the 24 or so noise taps after a
path reaches 0.34 of the path's magnitude in half of the windows and 0.51 in
one of ten. The window placement on these ``E`` symbols therefore often starts
the window early, which costs only taps after the strongest path. The first
path itself is decided after the SFD on the window sum, where it must also
reach ``NOISE`` times the sum's noise floor (section Window sum and weights).

.. list-table::
   :header-rows: 1

   * - Record field
     - Source
     - Scale
   * - first-path index
     - ``o_sfd_fp_index`` of the SFD unit
     - ``w + f_r``, the final first path's rake tap ``f_r`` on the 128-tap
       CIR, one ADC sample a tap, where tap 32 holds the chip that acquisition
       locked on and ``w`` is the window start
   * - peak magnitude
     - ``o_sfd_peak`` of the SFD unit
     - ``floor(cmag(S[f_r]) / n)``, the window sum's magnitude at the first
       path over the ``n`` summed symbols, in bank-result units (section
       Window sum and weights)
   * - carrier-offset estimate
     - ``o_sfd_cfo`` of the SFD unit
     - the phase loop's step rounded half up to turns x 2^-12 per preamble
       symbol of 1,016 samples
   * - timestamp
     - ``o_sfd_arrival`` of the SFD unit
     - less ``W_ANTD``, modulo 2^40
   * - RS corrections
     - ``o_done_corrections`` of the decode path
     - zero-extended from 7 bits
   * - ``POLL``
     - ``o_done_poll`` of the decode path
     - set by the window control only when the decoders' end gives an OK
       record

Front (``al_rx_front``)
-----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_arm``
     - take words presented in this cycle (``o_rx_en``)
   * - ``i_open_time[39:0]``, ``i_time[39:0]``
     - ``T_open`` and the system time as the transmitter's ``o_time``
   * - ``i_adc_valid``, ``i_adc_i``, ``i_adc_q``
     - the ADC bus
   * - ``o_word_valid``, ``o_word`` (``adc_word_t``)
     - window words: samples ``5 j`` to ``5 j + 4`` in lanes 0 to 4 and
       ``index = 5 j``
   * - ``o_origin_valid``, ``o_origin_time[39:0]``
     - the system time of window sample 0, valid from the first word on

The front takes a word in a cycle with ``i_adc_valid`` and ``i_arm`` high.
Stage 1 registers the word, ``i_time`` and the five lane reference times
``T_open - 80 - 32 l``. Stage 2 flags the lanes whose sample time
``i_time + 80 + 32 l`` is at or after ``T_open``. In stage 3 the first word
with a flagged lane starts the window. Its lowest flagged lane ``s`` holds
window sample 0, and the origin time is ``i_time + 80 + 32 s``. Every later
taken word belongs to the window.

A window word is made of lanes ``s`` to 4 of one ADC word and lanes 0 to
``s - 1`` of the next, and it leaves when that next word arrives. When ``s`` is
0 the ADC word is the window word and leaves at once. Window word ``j`` leaves
three cycles after the ADC word that holds window sample ``5 j + 4`` was
presented, at most one word every second cycle, and no word carries a sample
from before ``T_open``. Words already taken still leave after ``i_arm`` falls.
``i_abort`` clears the pipeline, the start and the index. The front keeps up
with the full ADC rate of one word every second cycle.

Preamble search (``al_rx_search``)
----------------------------------

The search correlates every symbol of the window's symbol grid with all 508
hypotheses (4 chip offsets times 127 code shifts) and hands the results to
acquisition in code-shift order. It adds the two ADC samples of each chip,
gathers the four chip sums of a chip group into one row and writes the row
into one half of a double buffer, scattered by the code's LFSR state. While the next symbol fills the other half, two
streaming 128-point Walsh-Hadamard transforms (``al_rx_search_wht``) read the
stored symbol, two chip offsets at a time. Each transform is a radix-2
pipeline of seven butterfly stages with delay commutators
(``al_rx_search_stage``) and takes two points a cycle. The results go into a
result memory, which is read out in code-shift order by running the dual LFSR
backwards. Both permutations come from the code polynomial, so the 18 codes
need no tables.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_restart``
     - start a window: the grid, symbol count and code state are cleared
   * - ``i_code_index[4:0]``
     - code index 0 to 17, read in the cycle of ``i_restart``
   * - ``i_word_valid``, ``i_word`` (``adc_word_t``)
     - window words
   * - ``o_valid``, ``o_beats[3:0]`` (``search_beat_t``), ``o_symbol[22:0]``
     - one code shift a beat with its four chip offsets in lanes 0 to 3, and
       the window symbol of the results

After ``i_restart`` the unit takes the window's words in order, from index 0
in steps of 5. It counts the samples itself and checks ``i_word.index`` only
by an assertion. A word in the cycle of ``i_restart`` or ``i_abort`` is
ignored, and no word is taken before the first restart after reset. The window
may stop at any word, and the part of a symbol received by then is dropped at
the next restart.

Results
~~~~~~~

The chip sums of symbol ``m`` are
``x[j] = s[1016 m + 2 j] + s[1016 m + 2 j + 1]`` for ``j = 0 .. 507``, taken on
the real and imaginary parts alike and exact in 7 bits (-64 to +62). For every
symbol whose last sample has arrived, the unit outputs, for ``p = 0 .. 507``,

``y[p] = sum over k = 0 .. 126 of c_k x[(p + 4 k) mod 508]``,

where ``c_k`` is +1 for ``a_k = 1`` and -1 for ``a_k = 0`` in the
transmitter's preamble symbol. The values are exact. ``|y[p]|`` is at most
8128, and it leaves in ``CORR_W`` = 14 bits with no rounding. Hypothesis
``p = 4 s + o`` has code shift ``s`` and chip offset ``o``. A preamble symbol
that starts at window sample ``1016 m + d``, with ``d`` even, peaks at
``p = d / 2``.

A symbol's results leave in 127 beats on consecutive cycles. Beat ``s`` (0 to
126) carries ``hyp = 4 s + o`` and ``y[4 s + o]`` in lane ``o``, and
``o_symbol`` is ``m`` on every beat. ``last`` is set in every lane of beat 126
and nowhere else.

Transform
~~~~~~~~~

The unit computes the results by the fast m-sequence transform. For chip
offset ``o`` the 127 chip sums ``x[4 n + o]`` are placed at index ``v = S_n``
of a 128-point vector ``u``, with ``S_0 = 0x7F`` and
``S_{n+1} = {XOR(p & S_n), S_n[6:1]}``, where ``p`` is the code polynomial
without its ``x^7`` term. Index 0 holds zero. The transform gives
``U[w] = sum over v of (-1)^popcount(w & v) u[v]``, and
``y[4 s + o] = -U[h_{-s mod 127}]`` with ``h_0 = 1`` and
``h_{j+1} = (2 h_j mod 128) XOR (h_j[6] ? p : 0)``. The readout steps from
``h_{-s}`` to ``h_{-s-1}`` as ``{h[0], h[6:1] XOR (h[0] ? p[6:1] : 0)}``.
Each butterfly stage widens its values by one bit, from 7 bits at the input to
14 at the output, and nothing overflows. The negation is exact because no
result reaches -8192.

Latency and memories
~~~~~~~~~~~~~~~~~~~~

The transform of a symbol starts two cycles after the word that holds the
symbol's last sample. Each cycle it reads one pair of vector entries (indices
``v`` and ``v + 64``) for each of two offsets, offsets 0 and 1 for 64 cycles
and then 2 and 3. Stage ``k`` of a pipeline (0 to 6) holds pair
``t - 2 - k - 64 + (64 >> k)`` of the stream in transform cycle ``t``, and its
commutator swaps on bit ``5 - k`` of that pair number. The last result is
stored in transform cycle 198 and the readout starts in the next cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - symbol period at the fastest word rate
     - 406.4 cycles
   * - chip reads per symbol
     - 128 cycles (512 points at 4 a cycle)
   * - transform pipelines busy per symbol
     - 199 cycles
   * - word with the symbol's last sample in cycle ``c`` to the first beat
     - cycle ``c + 203``
   * - the same to the last beat
     - cycle ``c + 329``
   * - butterflies
     - 2 pipelines of 7, 28 complex adders

All results of a symbol leave before the next symbol is complete. The result
memory is written in transform cycles 71 to 198 and read in 199 to 325, and
the next symbol writes it from cycle 477 at the earliest. The chip and result
memories are ``fakeram7_64x28`` macros, arranged as described under Memories
below.

A chip group's row is written in the cycle after the word that brings the
group's chip at offset 3, with the chips of earlier words taken from a row
register. That chip always belongs to the word's first group and never lies
past the symbol's end, so the row takes the group's code state as its address
and the symbol's parity as its buffer. Chips of the word that start the next
group wait in the row register.

``i_abort`` and ``i_restart`` act in the next cycle. No beat is output from
then on, the transform and the readout stop, and chip writes in flight are
void. After ``i_abort`` the unit takes no word until the next restart.
Assertions check that words come at most every second cycle with consecutive
indices, that the code index is in range, that a transform and a readout end
before the next symbol needs their resources, that no bank is read and written
in one cycle, that a row is written only with all four chips of its group,
that no transform output reaches -8192, that the beats of a
symbol are consecutive with ascending hypotheses and one shift per beat, and
that nothing is output after reset, abort or restart.

Acquisition (``al_rx_acq``)
---------------------------

Acquisition sums the magnitude of every search result non-coherently over
``N`` symbols in an energy memory of 508 entries, one per hypothesis. While
the last symbol of the integration is added, it keeps the largest energy and
the total of all entries, so no pass over the memory is needed. A short
sequence after the last beat tests the peak against the programmed multiple
of the mean. A pass starts a verify integration of ``N_v`` symbols, in which
only the detected hypothesis and its neighbours compete, and which must pass
the same test. Lock is then reported with the verified hypothesis and the
symbol indices that the channel estimate and the SFD limit need.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_restart``
     - start acquiring from the next symbol, taking the three settings below
   * - ``i_acq_symbols[5:0]``, ``i_verify_symbols[5:0]``
     - ``N`` and ``N_v``, 1 to 63, read in the cycle of ``i_restart``
   * - ``i_threshold[7:0]``
     - ``T``, read in the cycle of ``i_restart``
   * - ``i_valid``, ``i_beats[3:0]`` (``search_beat_t``), ``i_symbol[22:0]``
     - the search's output stream
   * - ``o_test_valid``, ``o_test_verify``, ``o_test_pass``
     - pulse at the end of every integration, whether it was a verify, and
       its outcome
   * - ``o_test_hyp[8:0]``, ``o_test_peak[25:0]``, ``o_test_sum[32:0]``
     - the integration's ``p*``, ``P(p*)`` and ``S``, valid with
       ``o_test_valid`` and held until the next integration ends
   * - ``o_lock``
     - pulse when a verify passes
   * - ``o_lock_hyp[8:0]``, ``o_lock_peak[25:0]``
     - the verified peak ``p_v`` and ``P(p_v)``
   * - ``o_lock_symbol[22:0]``
     - window symbol of the first symbol after the verify integration
   * - ``o_detect_symbol[22:0]``
     - ``d``, the first symbol of the acquisition integration that passed

Integration
~~~~~~~~~~~

After ``i_restart`` the unit integrates whole symbols of the search stream,
starting with the first beat of hypothesis 0. For every hypothesis the
magnitude of a result is ``m = mag(y)`` with ``|-8192| = 8192``, which lies
in 0 to 12,288. On the first symbol of an integration the energy is
``e[p] = m``, and on every later symbol ``e[p] = min(e[p] + m, 2^24 - 1)``.
With ``N`` at most 63 an energy stays below 2^20, and the saturation is not
reached. At the end of the integration the peak metric is the energy itself,
``P(p) = e[p]``, and ``S = sum over p of e[p]``.

``p*`` is the hypothesis with the largest ``P``, the lowest one on equal
metrics. The integration passes if

``16 * 508 * P(p*) > T * S``,

that is, if the energy at the peak exceeds ``T / 16`` times the mean of all
508. Because the comparison is strict, an input of zeros does not pass. Every
quantity is exact and no division is needed.

The chip sums are taken at chip rate, and the pulse is close to a Nyquist
pulse at that rate, so a path puts nearly all of its energy on one hypothesis,
and on two only when it falls between chips. Adding the two neighbours of the
peak therefore adds the noise of two hypotheses for little signal. In the
float model of acquisition on the channel's samples (512 chips, 124.8 MHz,
Eb/N0 8 dB, 40 ppm, 24 symbols, 300 beacons, run by ``make rx-acq-figures
ACQ_MODEL_ARGS="mode=1 ppm=40 beacons=300 noise=0 combine=1"`` and again with
``combine=3``), the neighbour sum lowered the median peak-to-mean ratio of the
true hypothesis from 1.90 to 1.37 and the median of the largest noise ratio
from 1.34 to 1.19. Measured in steps of the noise ratio's spread (its 90%
point less its median), the true peak stood 7.7 steps above the noise with one
hypothesis and 5.3 with three.

Verify and lock
~~~~~~~~~~~~~~~

An acquisition integration that fails is followed at once by a new one from
the next symbol. One that passes keeps ``p*`` and is followed by a verify
integration of ``N_v`` symbols from the next symbol, with its energies started
afresh. In the verify only the five hypotheses ``p`` with ``(p - p*) mod 508``
equal to 0, 1, 2, 506 or 507 are ranked, and ``p_v`` is the one of them with
the largest energy, the lowest on equal energies. ``S`` still sums all 508
entries. The verify passes if ``p_v`` passes the same test. On a pass
``o_lock`` rises and the unit stays idle until the next restart. On a failure
a new acquisition integration starts from the next symbol.

The verify asks only whether the detected path is still there. It does not
ask whether that path is also the largest of all 508 hypotheses over
``N_v`` symbols, which at the operating point above failed 78 of 373
verifies in the model (the same command with ``local=0``), against 42 of 341
with the local rule. A false
detection in noise must pass the test again on one of five hypotheses, which
bounds its chance of a false lock. The distance of 2 covers the clock offset. At 40 ppm the path
moves by 0.02 chips a symbol, 0.33 chips between the centres of integrations
of 24 and 8 symbols and 1.3 chips at 63 and 63.

Timing
~~~~~~

The unit takes one beat a cycle. A beat of the search in cycle ``c`` updates
the energies in cycle ``c + 2``. The energy memory keeps a row of the four
offsets' energies per code shift, in two banks by code-shift parity (see
Memories below). The row of one beat is read while the row of the previous
beat is written, and the two fall in different banks. The beats of a symbol must therefore come on
consecutive cycles, which the search guarantees. The threshold product is
formed by shift and add over 16 cycles, and the peak and the product are
compared in two halves, which keeps every carry chain within 22 bits.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - last beat of an integration in cycle ``c`` to ``o_test_valid`` and
       ``o_lock``
     - cycle ``c + 26``
   * - decision to the first beat of the next symbol
     - at least 253 cycles
   * - word that completes the verify integration's last symbol to ``o_lock``
     - 355 cycles

``i_abort`` clears every pipeline stage and the decision sequence, and no test
or lock is reported after it. ``i_restart`` clears the same state and starts
a new acquisition integration. A beat in the cycle of either is not taken.
Assertions check that the lanes of a beat hold one code shift, that the beats
of a symbol are consecutive and ascending, that no energy bank is read and
written in one cycle, that no beat arrives while a decision is pending, that
the symbols of an integration are consecutive, that the settings are not
zero, that a verify's peak lies within the verify distance, that every
decision has a peak, and that a lock is a single pulse after a passing
verify.

Correlator bank (``al_rx_corr_bank``)
-------------------------------------

The correlator bank holds 128 complex accumulators, each with its own adder,
and serves every phase of the window after acquisition. The preamble engine
correlates each preamble symbol with the frame's m-sequence at 128
consecutive sample offsets (wide) or at the 32 offsets of the rake window
(rake). Two burst engines despread the candidate bursts of a data symbol, one
for each half of the symbol, on 32 rake taps each. Every engine reads its own
stream of 4-sample beats from a window that holds the last 16 ADC samples, so
each can start at any sample index. A finished symbol or burst is copied into
holding registers in one cycle and leaves through the result stream while the
accumulators take the next one.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_word_valid``, ``i_word`` (``adc_word_t``)
     - window words
   * - ``i_pre_start``
     - start the preamble engine with the three fields below
   * - ``i_pre_base[31:0]``
     - window index of the first sample of the first symbol
   * - ``i_pre_wide``
     - 1 for taps 0 to 127, 0 for taps 0 to 31
   * - ``i_pre_code[4:0]``
     - code index, where 18 and above select code 0, as in the transmitter
   * - ``i_pre_stop``
     - stop the preamble engine
   * - ``i_burst_valid``, ``o_burst_ready``, ``i_burst`` (``bank_burst_t``)
     - burst descriptors, one per data symbol, in beats of 8 chips
   * - ``o_valid``, ``o_result`` (``bank_result_t``)
     - result stream, one tap a beat
   * - ``o_error``
     - sticky flag of a broken rule, cleared by ``i_abort`` and reset

Each word's index must be the previous word's plus 5 until the next abort or
reset. After an abort the next word starts the sample window again at any
index.

The parameter ``EDGE_TAPS`` (0 by default, 1 in the receiver) adds the offset
before and the offset after the rake window to every rake symbol. The engine
then runs a rake symbol one sample early, from ``B_m - 1``, on accumulators 0
to 33, so result tap ``t`` holds ``r_m[t - 1]`` relative to the base you
gave, and the group still reports that base. Wide symbols and bursts are
unchanged.

Preamble correlation
~~~~~~~~~~~~~~~~~~~~

Let ``a_0 .. a_126`` be the m-sequence of the code index and ``c_k = +1``
where ``a_k = 1`` and -1 where ``a_k = 0``. Symbol ``m`` of the engine starts
at sample ``B_m`` and covers samples ``B_m`` to ``B_m + 1015``. For every tap
``t`` in use, the result is the circular correlation over that symbol

``r_m[t] = sum over k = 0..126 of c_k * s[B_m + ((8 k + t) mod 1016)]``

on the real and imaginary parts alike. Because the sum does not reach past
``B_m + 1015``, all taps of a symbol are complete with its last sample. On
a periodic preamble this equals the correlation of 127 pulses starting at
``B_m + t``.

A start from idle begins symbol 0 at ``B_0 = i_pre_base``, which must not be
earlier than the index of the newest word received. The engine is idle after
reset, ``i_abort`` and ``i_pre_stop``, and a start given together with
``i_pre_stop`` is also a start from idle. Symbols then follow back to back,
``B_{m+1} = B_m + 1016``, and the symbol number continues across applied
starts.

A start while the engine runs is held and applied at the end
``E = B_m + 1016`` of the symbol in flight. That symbol completes and is
output, and the next symbol begins at the new base with the new width and
code. Give the start at least 8 samples before ``E``, with a base of at least
``E - 4``. A base of ``E - 1`` or ``E + 1`` moves the symbol grid by one
sample for timing tracking without losing a symbol, and samples between ``E``
and a later base are skipped. A second start before the first is applied
replaces it. ``i_pre_stop`` drops the symbol in flight and a held start. The
commands are registered and act one cycle after you give them.

Burst despreading
~~~~~~~~~~~~~~~~~

A descriptor gives one data symbol: the window index ``S`` of the symbol's
first chip at tap 0, its length ``Ls`` (512 or 128 chips), the burst mode, the
hop slot ``h`` and the burst's ``Nb`` scrambler outputs in order. The burst of
half ``b`` (0 or 1) starts at

* ``S_b = S + 2 h Nb + b Ls`` with ``Nb = Ls / 8`` in 62.4 MHz mode,
* ``S_b = S + b Ls`` with ``Nb = Ls / 4`` in 124.8 MHz mode, where ``h`` must
  be 0,

and for taps ``t = 0..31`` the result is

``d_b[t] = sum over n = 0..Nb-1 of w_n * s[S_b + 2 n + t]``

with ``w_n = +1`` where scrambler output ``n`` of the burst is 0 and -1 where
it is 1. A burst whose data bit ``g1`` is 0 therefore correlates positively.
The last sample that half ``b`` needs is ``S_b + 2 Nb + 31``.

.. list-table::
   :header-rows: 1

   * - ``bank_burst_t`` field
     - Width
     - Meaning
   * - ``start``
     - 32
     - ``S``, read on the first beat of a descriptor
   * - ``len``
     - ``sym_len_e``
     - ``SYM_512`` or ``SYM_128``, read on the first beat
   * - ``mode``
     - ``burst_mode_e``
     - burst mode, read on the first beat
   * - ``slot``
     - 2
     - ``h``, read on the first beat
   * - ``chips``
     - 8
     - scrambler outputs ``8 j`` to ``8 j + 7`` in bits 0 to 7 on beat ``j``
   * - ``last``
     - 1
     - set on beat ``Nb / 8 - 1`` and nowhere else

A descriptor is ``Nb / 8`` beats (2 to 16). The bank holds up to two
descriptors, each from its first beat until its second half's burst is
complete, and ``o_burst_ready`` is low while it holds two. It is also low in
reset and in the first cycle after it. Descriptors must come in the order of
their symbols, and the last beat of a descriptor must be taken before the word
that carries ``S_0``. Each half's burst must start after the same half of the
previous descriptor has ended, which consecutive symbols meet because ``S``
advances by ``2 Ls``, give or take one sample of timing tracking. A burst must
also start after the end of the last wide preamble symbol, because taps 64 to
127 are shared.

Uses
~~~~

The engines are independent, and the receiver's three uses of the bank
combine them. Preamble taps use accumulators 0 to 127 (wide) or 0 to 31
(rake), 0 to 33 with the edge taps. The first half's burst uses accumulators
64 to 95 and the second
half's 96 to 127.

.. list-table::
   :header-rows: 1

   * - Use
     - Preamble engine
     - Burst descriptors
     - Taps per sample
   * - channel estimate
     - wide, taps 0 to 127
     - none
     - 16
   * - SFD search
     - rake, taps 0 to 31 and one on either side
     - a possible PHR symbol 0 for every symbol
     - 20, at most 21 where two bursts meet
   * - data
     - stopped
     - every data symbol
     - 16, at most 17 where two bursts meet

The SFD cannot end before eight rake symbols have been seen, so the first
rake symbol needs no PHR hypothesis, which keeps the holding-register rule
below.

Result stream
~~~~~~~~~~~~~

Results leave in groups, a preamble symbol (128, 32 or, with the edge taps,
34 taps) or one half's burst (32 taps). A group's beats come in consecutive
cycles in tap order, and
groups never interleave.

.. list-table::
   :header-rows: 1

   * - ``bank_result_t`` field
     - Width
     - Meaning
   * - ``kind``
     - 2
     - ``BANK_PREAMBLE`` (0), ``BANK_HALF0`` (1) or ``BANK_HALF1`` (2)
   * - ``last``
     - 1
     - last tap of the group
   * - ``tap``
     - 7
     - ``t``, from 0
   * - ``symbol``
     - 16
     - preamble: symbol number ``m`` since the start from idle. Burst: number
       of the descriptor since reset or abort, from 0, the same for both
       halves.
   * - ``start``
     - 32
     - ``B_m`` or ``S_b``, the sample index of tap 0's first term (tap 1's in
       a rake group with the edge taps)
   * - ``re``, ``im``
     - 14 each
     - ``r_m[t]`` or ``d_b[t]``, two's complement

Results are exact. Each sum has at most 128 terms, each from -32 to 32 with its
sign applied. A sum therefore lies within -4096 to 4096 and fits ``BANK_ACC_W``
with no rounding or saturation.

When the stream is free, a group's first beat leaves 5 or 6 cycles after the
cycle of the word that carries the group's last sample. A group that
completes while another is leaving follows it, and groups that wait together
leave in the order preamble, first half, second half. A group must have left
the holding registers before another group needs them: the next preamble
symbol, the same half's next burst, and for a wide symbol any burst. The SFD
search and data uses meet this with a wide margin. After a wide symbol, the
word carrying the last sample of the first burst must come at least 140
cycles after the word carrying the wide symbol's last sample.

Datapath
~~~~~~~~

Words are registered and written into the 16-sample window. Each engine keeps
a read position and a registered distance to the newest sample, and issues a
beat of 4 samples whenever all four are held. At most one beat per engine and
cycle gives 4 samples a cycle against the 2.5 of the ADC, and an engine catches
up after a timing step. The beat register also carries the weights of that
beat.

* Preamble beats follow the symbol's grid. Sample ``p`` of the symbol meets
  the 16 taps ``t`` with ``t mod 8 = p mod 8``, tap ``t`` with code element
  ``c_k``, ``k = (p div 8 - t div 8) mod 127``. A window of the 16 elements
  ``c_{q - j}``, ``q = p div 8``, therefore moves by one element every second
  beat. Its starting contents, ``c_0`` and ``c_{-1} .. c_{-15}``, come from a
  table built at elaboration, and a start needs no preparation.
* Burst beats follow the burst's own grid from ``S_b``. Taps ``2 i`` and
  ``2 i + 1`` take the beat's samples two apart with chips ``2 k - i`` and
  ``2 k - i + 1`` of beat ``k``, so a window of 17 chips moves by two chips a
  beat and each tap adds one of ``s``, ``s'``, ``s + s'`` or ``s - s'``, its
  negation, or nothing. The engine pre-adds the pairs once for all its taps.

Every accumulator adds at most one term a cycle, with the sign folded into the
adder's carry, and restarts on the first beat of its group. The last beat
writes the final sums into the holding registers in the same cycle, and the
stream reads one holding register a cycle into its output register.

``i_abort`` stops every engine and drops held starts, descriptors and groups
waiting to leave, empties the sample window and clears ``o_error``. From the
next cycle ``o_valid`` is low and ``o_burst_ready`` is high. ``o_error`` is
set when a group completes into holding registers that have not been read
out, or when an engine reads a sample that has already left the window or
never arrived. Results after that are undefined until ``i_abort``. Assertions
flag the same events and the other rules of this section.

Channel estimate (``al_rx_chest``)
----------------------------------

The channel estimate turns acquisition's lock into what the SFD unit and the
demodulator need: a symbol grid for the bank, the carrier offset, the channel
impulse response (CIR) and the placement of the rake window. It starts the
bank's preamble engine so that the acquired chip lies at tap 32 of a 128-tap
window and takes the next 25 symbols as estimate symbols. While they arrive,
it forms the products of successive symbols and the non-coherent energy on
every tap of a span around the acquired chip, and it keeps all 128
correlations of every symbol in a RAM macro. After the last one it chooses
the taps that carry the path by their energy, takes the angle of their
products as the carrier offset, and then reads the stored symbols back,
derotated, into the CIR. The offset is refined from the first half of those
symbols. The CIR is read out once to place the window and load the 32 rake
taps. The unit then moves the engine to the rake window and keeps the grid,
taking the SFD unit's one-sample steps, until the SFD unit stops it.
``al_rx_chest_grid`` keeps the engine's grid, ``al_rx_chest_cfo`` forms the
products and energies and chooses the taps, ``al_rx_chest_store`` keeps the
correlations, four ``al_rx_chest_cir`` units (one for each tap modulo 4) hold
and accumulate the CIR, and ``al_rx_chest_taps`` places the window and forms the
rake taps and the timing gain. The first path that the record and the
timestamp use is decided later by the SFD unit. ``al_rx_chest_divider`` is a
serial restoring divider that takes two cycles a quotient bit (a subtraction,
then the choice of the new remainder), and ``al_rx_chest_cordic`` a serial
CORDIC of 16 iterations. The CORDIC registers its start and takes two cycles
to move the vector into the right half plane (the flip is judged and both
negations are formed, then the vector is moved) and two cycles an iteration
(a shift, then the additions), so its ``o_done`` comes 35 cycles after
``i_start``.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_code_index[4:0]``, ``i_cir_symbols[5:0]``, ``i_fp_threshold[7:0]``
     - code index, ``E`` (1 to 63, of which at most 16 are used) and the
       first-path fraction, taken at lock
   * - ``i_word_valid``, ``i_word_index[31:0]``
     - window words, for the newest sample index
   * - ``i_lock``, ``i_lock_hyp[8:0]``, ``i_lock_symbol[22:0]``
     - acquisition's lock
   * - ``o_pre_start``, ``o_pre_base[31:0]``, ``o_pre_wide``,
       ``o_pre_code[4:0]``, ``o_pre_stop``
     - the bank's preamble engine
   * - ``i_bank_valid``, ``i_bank_result``
     - the bank's result stream, of which the preamble groups are used
   * - ``i_step_valid``, ``i_step_late``, ``i_grid_stop``
     - grid step of one sample (late is +1) and stop, from the SFD unit
   * - ``o_est_valid``, ``o_est_done``
     - estimate held (level) and its first cycle (pulse)
   * - ``o_cfo[15:0]``
     - carrier offset per preamble symbol, signed, turns x 2^-16
   * - ``o_phase_symbol[15:0]``
     - bank symbol number at which the phase reference is 0
   * - ``o_rake_symbol[15:0]``, ``o_rake_base[31:0]``, ``o_rake_phase[15:0]``
     - first rake symbol, the window index of its rake tap 0, and its phase
   * - ``o_fp_tap[6:0]``, ``o_fp_rake[4:0]``, ``o_fp_frac[5:0]``
     - placement path in the 128-tap CIR and in the rake window, and its
       fraction (signed, 1/32 sample, later positive)
   * - ``o_window[6:0]``, ``o_peak[15:0]``, ``o_peak_tap[6:0]``
     - rake window start in the CIR, ``M`` and its tap
   * - ``o_fp_peak[15:0]``
     - ``cmag`` of the placement path's tap
   * - ``o_rake_h_re``, ``o_rake_h_im`` (32 x 12 bits)
     - rake taps ``h[0..31]``
   * - ``o_rake_d_re``, ``o_rake_d_im`` (32 x 13 bits)
     - central differences ``d[j] = h[j+1] - h[j-1]``
   * - ``o_gain[15:0]``
     - gain of the SFD unit's timing detector, 12 fractional bits
   * - ``o_cir_valid``, ``o_cir_tap[4:0]``, ``o_cir_re[15:0]``,
       ``o_cir_im[15:0]``
     - the rake taps once more as a stream, for the unit benches

Grid
~~~~

At lock, with ``L`` the lock symbol and ``p`` the lock hypothesis, the first
base is ``B = 1016 L + 2 p - 32``, raised by 1016 until it lies at least 20
samples past the newest sample received. The engine starts from idle there
with 128 taps. The unit follows the symbol in flight from the bank's groups.
The first beat of symbol ``m``'s group makes ``m + 1`` the symbol in flight,
with the base that was last handed on. Every later start is a held start for
the end ``E`` of the symbol in flight and is given only while ``E`` lies at
least 24 samples past the newest sample. These are the rake window, with base
``E + w`` and 32 taps, and each grid step, with base ``E + 1`` or ``E - 1``.
``o_pre_stop`` follows ``i_grid_stop`` by one cycle.

Carrier offset
~~~~~~~~~~~~~~

The engine's first 25 symbols from ``B`` are the estimate symbols 0 to 24.
Each tap ``t`` of the span 16 to 47 around the acquired chip keeps its
products and its energy,

``Z_t = sum over m = 1..24 of r_m[t] conj(r_{m-1}[t])`` (exact in 35 bits),

``P_t = sum over m = 0..24 of cmag(r_m[t])`` (19 bits),

where ``cmag`` is the channel estimate's magnitude. The energy is
non-coherent, so the carrier offset does not spoil it. After symbol 24 the
unit reads the 32 energies once for their largest ``P_max`` and smallest
``P_min`` and sets the level

``P_L = P_min + floor(s / 2) + floor(s / 8)``, with ``s = P_max - P_min``,

5/8 of the way from the floor to the peak. The floor is well above zero
because a noise tap's magnitude is biased, so a fraction of the peak alone
would take in noise taps at low SNR. The taps with ``P_t >= P_L`` are the
chosen taps (at least the strongest), and a second read sums their products:

``Z = sum over the chosen taps of Z_t`` (exact in 40 bits).

``Z`` is halved (arithmetic shift of both parts) until both parts lie in
``[-2^18, 2^18)``, and its angle, in turns x 2^-16 rounded half up, is the
first estimate ``D``. A zero ``Z`` gives ``D = 0``. At 40 ppm the phase
advances by 0.325 turns a symbol, inside the half turn that the angle
resolves. The receiver's interface specification gives the measured error of
``D`` and of the refined offset (section Signal processing).

CIR accumulation
~~~~~~~~~~~~~~~~

The CIR is formed from the last ``E' = min(E, 16)`` estimate symbols, which
the store still holds, so a value of ``E`` above 16 acts as 16. They are read
back oldest first, a row of four taps (``4 k`` to ``4 k + 3``) a cycle, into
the four accumulation units, with 6 idle cycles after each symbol so that
the next symbol's phasor, which the CORDIC starts at the symbol's first row,
is ready in time. Stored symbol ``j`` (0 to ``E' - 1``, estimate symbol
``25 - E' + j``) is derotated by the phase ``f_j``, with ``f_0 = 0`` at
``o_phase_symbol``. Its
phasor ``(c, s)`` has 10 fractional bits and is the CORDIC rotation of
``(159188, 0)`` by ``f_j``, rounded half up from 18 fractional bits. Every tap
``k`` gives the term

``u_j[k] = ((Re r c + Im r s) + 2^13) >>> 14 + j ((Im r c - Re r s) + 2^13) >>> 14``,

which is ``r_j[k] e^(-j f_j) / 16`` rounded half up, and the accumulator is
``a_j[k] = a_{j-1}[k] + u_j[k]`` with ``a_{-1} = 0``, in 16-bit two's
complement. ``|u|`` is at most 363, and nothing wraps.

With ``E1 = floor(E' / 2)`` of at least 2, the first half also gives

``W = sum over j = 1..E1-1 and the chosen taps k of conj(a_{j-1}[k]) u_j[k]``

in 36 bits (each unit sums its own taps, and the four sums are added in two
registered rounds), whose angle is the residual step times the mean lag
``(E1 + 1) / 3``. After stored symbol ``E1 - 1`` the read-back pauses, ``W``
is normalised as ``Z`` was, its angle ``A`` is taken, and

``D' = D + sign(A) floor((6 |A| + E1 + 1) / (2 (E1 + 1)))`` (modulo 2^16),

``f_E1 = floor(((E1 - 1) D + (E1 + 1) D') / 2)`` (modulo 2^16),

so the second half is derotated from the centre of the first. Before ``E1``,
``f_{j+1} = f_j + D``, and after it ``f_{j+1} = f_j + D'``. When ``E1`` is
below 2, ``f_{j+1} = f_j + D`` throughout and ``D' = D``. ``o_cfo`` is
``D'``. After the CIR the phase steps on by ``D'`` for every symbol up to the
first rake symbol, whose phase is ``o_rake_phase``.

Placement
~~~~~~~~~

While the last symbol is added, each unit keeps the largest ``cmag`` of its
taps, and ``M`` is the largest of the four, found in two registered rounds,
with ``p_max`` the earliest tap that has it. The placement threshold is ``floor(M fp_threshold / 512)``, half the
first-path fraction, with no noise term. The CIR is then read once in tap
order from ``max(0, p_max - 27) - 1`` to ``p_max + 1``, with taps outside 0 to
127 reading as zero. The placement path ``f`` is the first tap ``t`` of that
span with ``m[t] > m[t-1]``, ``m[t] >= m[t+1]`` and ``m[t]`` at or above the
threshold, where ``m`` is ``cmag``, and ``p_max`` when no tap qualifies.
``o_fp_peak`` is ``m[f]``.

The rule is looser than the final first-path rule because the final decision
sees only the window. A window placed early loses taps after the strongest
path, but one placed late would lose the first path for good. A first path
can lie up to 27 taps (27 ADC samples, 864 units) before the strongest path.
The rake window starts 4 taps before the placement path and is 32 taps long,
so the strongest path always lies in the window. The grid places the acquired
chip at tap 32. Acquisition locks on the strongest path to within a chip, and
the path drifts by at most 1.1 samples at 40 ppm between lock and the last
estimate symbol, so the strongest path lies at tap 28 or later and the whole
span stays inside the CIR.

With ``a``, ``b`` and ``c`` the magnitudes at ``f - 1``, ``f`` and ``f + 1``
and ``D2 = 2 b - a - c``, the fraction is

``o_fp_frac = sign(c - a) floor((32 |c - a| + D2) / (2 D2))``,

positive when ``c >= a`` and 0 when ``D2 = 0``. It is the vertex of the
parabola through the three magnitudes, rounded to a unit, at most 16.

Rake window and timing gain
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window starts 4 taps before the placement path, but no earlier than 27
taps before the strongest path, so that at least 4 taps follow it:
``w = min(max(f - 4, p_max - 27, 0), 96)``. Its taps are scaled so that the
largest part lies below 2^11. With ``s`` the position of ``M``'s top bit minus
10 when ``M >= 2^11`` and 0 otherwise,
``h[j] = sat12((a[w + j] + 2^(s-1)) >>> s)`` (no rounding term for ``s = 0``)
for ``j = -1 .. 32``, zero outside the CIR, and ``d[j] = h[j+1] - h[j-1]`` for
``j = 0..31``. With ``P_h`` and ``P_d`` the sums of ``|h[j]|^2`` and
``|d[j]|^2`` over the window,

``o_gain = min(floor(3 P_h 2^11 / P_d), 2^16 - 1)``,

which is 0.75 times ``2 P_h / P_d`` with 12 fractional bits. The factor 0.75
corrects the slope of the central difference on the two pulse shapes, whose
detector otherwise reads 1.28 to 1.35 times the true offset.

In the 32 cycles after ``o_est_done``, ``o_cir_valid`` carries ``h[0]`` to
``h[31]`` in order, sign-extended to 16 bits. The largest part lies in 1024 to
2047 unless the CIR is weak, when it is unscaled. Tap ``j`` is the channel at
window sample ``S + j`` of a chip whose grid sample is ``S``, the rake base.

Timing and resources
~~~~~~~~~~~~~~~~~~~~

The unit takes one bank beat a cycle and registers it on entry. From lock,
the first symbol starts within one symbol and 20 samples and the estimate
symbols take 25 symbols. After the last of them the choice of taps takes
about 75 cycles, the angle about 40, the read-back of 16 symbols 608, the
refinement about 120, and the read-out about 200, so the estimate is ready
about three symbols after its last symbol, and the switch to the rake window
follows at the next symbol in flight. The interface specification gives the
measured time from lock to the first rake symbol. Bank groups that arrive
after the estimate symbols only move the grid.

The store is eight ``al_ram_sp`` banks of 256 words of 32 bits (section
Memories). Each accumulation unit keeps its 32 taps in four ``al_ram_sp``
banks of 8 words of 32 bits, by its own tap index modulo 4, read in one stage
and written three cycles later. No bank is read and written in one cycle, and an
assertion checks that no access comes between a read and its write. The
per-tap state of the offset (the previous symbol, ``Z_t`` and ``P_t``) is
kept in registers, because every tap is read and written once a symbol in a
pipeline of seven stages.

Every product is formed in two cycles, from the operands' parts and then
their sum. The offset's products split both operands into halves and are
registered whole before the term is added, so they end on a register with a
wide margin. There are 16 multipliers of 12 x 14 bits for the derotation, 4
of 14 x 14 for the offset, 16 of 16 x 13 for ``W`` and 2 of 16 x 7 for the
centre phase. The tap sums ``Z_t``, the sum over the chosen taps and the sums
of the powers ``P_h`` and ``P_d`` are added in two halves, the high half a
cycle after the low half with its carry. The threshold's product
``M fp_threshold`` is formed in two cycles from the fraction's two 4-bit
halves before the first compare. The grid adds the low 12 bits of each move
of the engine's base and takes the high bits kept, incremented or
decremented, and the tests of a halved sum against the CORDIC's range and of
the count for the next phasor are registered ahead of their use. These steps
keep every carry chain within the 2.5 ns clock at the slow corner, and
because the sums are exact the figures above are unchanged.

Each ``cmag`` takes two stages. The first orders the parts' sizes into ``L``
and ``S``, and the second forms the blend. The blend exceeds ``L`` exactly when
``floor(S / 2) > floor(L / 8)``, so that test runs beside the sum. In the
accumulation the two stages follow the sum, so ``M`` and ``p_max`` are
complete four cycles after the last tap's sum is written, and the two rounds
over the four units' maxima end before the read-out starts. In
the read-out a tap's magnitude enters the scan four cycles after its read is
issued. The bank that holds a tap's stored value is picked by a one-hot copy
of the tap number, registered beside it, because the products of ``W`` follow
the pick in the same stage.

Assertions check that lock comes to an idle unit with ``E`` above 0, that the
estimate symbols follow one another and the last stored symbol read back is
estimate symbol 24, that read-back beats come only while the CIR is formed,
that every group starts where the grid says, that the store is never read and
written at once, that a tap's sums are never read while their update is in
flight, that at least one tap is chosen, that the centre phase is the whole
sum of its products, that held starts leave their room, that the CIR never
wraps and its banks never collide, that the one-hot bank pick follows the
tap, that the fraction stays within half a sample and the first path in the
window, and that the divider and the CORDIC are free when started.

SFD and timing (``al_rx_sfd``)
------------------------------

From the first rake symbol on, the SFD unit combines every preamble symbol's
32 rake taps into one rake output, tracks the carrier phase and the path's
timing from it, and looks for the SFD's polarity pattern in the symbols'
soft values. Every symbol's taps also add into a running sum of the window,
from which the rake weights are reloaded as the sum grows. When the unit finds
the pattern it decides the first path on the whole sum, computes the RMARKER
arrival and hands the window control its event and the demodulator the
tracking state. It steers the bank's grid by one sample whenever the path has
moved, so a preamble of 1,024 symbols at 40 ppm keeps the path in the window,
and it reports a lost preamble when the rake output fades. ``al_rx_sfd``
runs the symbol sequence and the rake output's detectors, and
``al_rx_sfd_time`` the RMARKER arithmetic. ``al_rx_sfd_rake`` forms the rake
sums, ``al_rx_sfd_loops`` keeps
the phase and timing loops and the grid, ``al_rx_sfd_rule`` searches the
polarity pattern, ``al_rx_sfd_lost`` judges a lost preamble,
``al_rx_sfd_window_sum`` keeps the window sum and forms its magnitudes, and
``al_rx_sfd_window`` holds the weights in use and decides the final first
path.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_sfd_pol[7:0]``, ``i_fp_threshold[7:0]``, ``i_noise_multiple[7:0]``,
       ``i_origin_time[39:0]``
     - SFD polarity byte, first-path fraction, noise multiple, and the
       front's time of window sample 0
   * - ``i_est_done`` and the estimate fields, ``i_window[6:0]``
     - the channel estimate's outputs of the same names (``o_window`` for
       ``i_window``), taken at ``i_est_done``
   * - ``i_bank_valid``, ``i_bank_result``
     - the bank's result stream, of which the preamble groups from the first
       rake symbol on are used
   * - ``o_step_valid``, ``o_step_late``, ``o_grid_stop``
     - grid step of one sample (late is +1) and stop, to the channel estimate
   * - ``o_sfd``, ``o_sfd_arrival[39:0]``, ``o_sfd_fp_index[6:0]``,
       ``o_sfd_peak[15:0]``, ``o_sfd_cfo[11:0]``
     - SFD found, with the RMARKER arrival before the antenna delay, the
       final first path's CIR tap and peak (section Configuration and record
       fields), and the carrier offset per preamble symbol (signed, turns x
       2^-12)
   * - ``o_lost``
     - the preamble faded before the SFD
   * - ``o_cand_valid``, ``o_cand_start[31:0]``
     - where PHR symbol 0 starts at rake tap 0 if the symbol in flight is the
       SFD's last
   * - ``o_sfd_start[31:0]``, ``o_sfd_fp_rake[4:0]``, ``o_sfd_phase[15:0]``,
       ``o_sfd_timing[15:0]``, ``o_sfd_drift[23:0]``
     - tracking state at the SFD for the demodulator, valid with ``o_sfd``
       and held
   * - ``o_cir_valid``, ``o_cir_final``, ``o_cir_tap[4:0]``,
       ``o_cir_re[15:0]``, ``o_cir_im[15:0]``
     - the weights in use, ``h[0]`` to ``h[31]`` on 32 consecutive cycles
       after every load, sign-extended, with ``o_cir_final`` set on the load
       after the SFD

Rake output and detectors
~~~~~~~~~~~~~~~~~~~~~~~~~

For rake symbol ``m`` with bank results ``r[j]`` on the 32 rake taps and the
weights ``h`` and ``d`` in use at its first beat, the unit forms, exact in 34
bits,

``y = sum over j of conj(h[j]) r[j]`` and ``y_d = sum over j of conj(d[j]) r[j]``.

Both are halved together (arithmetic shift) until both parts of ``y`` lie in
``[-2^17, 2^17)``, and ``y_d`` is clamped to ``+-(2^19 - 1)``. The CORDIC gives
the angle ``q`` of ``y`` (turns x 2^-16) and ``g``, its magnitude times the
CORDIC gain, and then turns ``y_d`` by ``-q``. The real part ``p`` of the
result is the part of ``y_d`` along ``y``, and the divider forms
``rho = min(floor(|p| 2^12 / g), 2^14 - 1)``.

The timing detector, in samples x 2^-12 with a later path positive, is

``e_t = -sign(p) min(floor(rho G / 2^12), 2^13)``

with ``G`` the gain of the weights in use. It is ``+-2^13`` when ``rho`` saturates and 0
when ``g`` is 0. A path ``x`` samples later than at the estimate reads about
``x`` in a clean channel, for ``|x|`` up to one sample.

The phase error ``e_p = q - phi`` (modulo 2^16, signed) compares the symbol's
angle with the phase predicted for it. The symbol is decided +1 when
``-2^14 <= e_p < 2^14`` and -1 otherwise, so a preamble symbol is +1 while the
loop holds the phase within a quarter turn.

Loops and grid steps
~~~~~~~~~~~~~~~~~~~~

The phase ``phi`` and the step ``D`` are kept in turns x 2^-24. ``D`` starts
from the estimate's offset ``o_cfo`` and ``phi`` from the estimate's phase of
the first rake symbol. A phase carried over from the estimate's symbols is off
by the estimate's error times the symbols between them, up to about 0.3 turns
in the hardest mode, so the first rake symbol (the opening) sets the phase
instead. It is a preamble symbol whenever the SFD can still be found, because
the rule needs the preamble symbol before the SFD. The opening symbol is taken
as +1 whatever its angle, and ``phi <- phi + D + e_p 2^8``, so its own angle
replaces the start phase, while ``D`` is left alone. The next symbols average
into the phase through the wide proportional gain below, each on its own
decision, so an SFD symbol among them is never taken as a preamble symbol.

After the opening, a symbol decided +1 updates the loop as

``phi <- phi + D + (e_p 2^8) >>> a`` and ``D <- D + (e_p 2^8) >>> b``,

and a symbol decided -1 gives ``phi <- phi + D``, so the loop coasts over the
SFD's -1 symbols. With ``i`` the symbols decided since the opening, ``a`` is
1 while ``i < 32`` and 2 from then on, and ``b`` is 3 while ``i < 8``, 4
while ``i < 32`` and 6 from then on. The wide gains pull in a residual
offset of 0.06 turns a symbol, twice the estimate's bound, while the window
sum is still short. The narrow gains that follow, once the window sum holds
the opening and 32 symbols, give a critically damped loop with a natural
frequency of 1/8 rad a symbol.

The phase that each symbol adds into the window sum with, and on which its
soft value is projected, is the prediction ``phi``, except for the opening
symbol, which takes its own angle. The window sum, the soft values and the
demodulator's hand-over all use the loop's ``phi`` and ``D``, never the
estimate's offset after the start.

Symbol ``m``'s grid offset is ``o = B_m - (B_r + 1016 (m - m_r))``, from the
base ``B_m`` of its group, the rake base ``B_r`` and the first rake symbol
``m_r``. The path's drift since the estimate is tracked as ``tau`` with a
drift rate ``nu``, both in samples x 2^-20. ``tau`` starts at 0 and ``nu`` at
``-2 D_e``, with ``D_e`` the estimate's ``o_cfo``, because the anchor's
carrier and sample clock come from one crystal and a carrier cycle is 4 time
units. A path drifts by -4 units a symbol for each turn a symbol of carrier
offset. When the clock offset differs from the carrier offset, ``nu``
converges to the true drift through the loop:

``err = o 2^12 + e_t - floor(tau / 2^8)``,

``tau <- tau + (err 2^8) >>> 2 + nu`` and ``nu <- nu + (err 2^8) >>> 6``.

After each symbol, ``tau`` is the prediction for the symbol in flight. The
target offset two symbols on is ``T = floor((tau + nu + 2^19) / 2^20)``. The
unit keeps the planned offset ``P`` of the symbol after the one in flight (0
at the start) and moves it by one towards ``T`` when they differ, with
``o_step_valid`` (and ``o_step_late`` for +1). The channel estimate then hands
the bank a held start at ``E + 1`` or ``E - 1``. At most one step is made a
symbol, and none on the symbol that finds the SFD or loses the preamble.

Window sum and weights
~~~~~~~~~~~~~~~~~~~~~~

Every rake symbol that the sequence decides adds its 34 bank results, the
window's 32 taps and the edge taps ``j = -1`` and ``j = 32`` beside them, into
a window sum ``S`` and an alternating sum ``Q``, both zero at the estimate. With
``phi_m`` the phase predicted for symbol ``m`` (the one its soft value uses),
``s_m`` = +1 for a symbol decided +1 and -1 otherwise, and ``n`` the number of
symbols added before it,

``u[j] = r[j] (c + j s)``, rounded half up to the bank's scale,

``S[j] <- S[j] + s_m u[j]`` and ``Q[j] <- Q[j] + (-1)^n s_m u[j]``,

where ``(c, s)`` is the CORDIC rotation of ``(159188, 0)`` by ``-phi_m``, rounded
half up to 10 fractional bits. Both sums are 25-bit two's complement per part, which holds
2,896 symbols. The SFD's negated symbols add with their own sign, so they
strengthen the sum. The sum is never shifted at a grid step. A step keeps the
path on the same rake tap, so each symbol lands within half a sample of the
earlier ones. The paths cancel in ``Q``, which holds the same noise as ``S``,
so the noise floor is

``F = floor(sum over j = 0..31 of cmag(Q[j]) / 32)``,

the mean noise magnitude of a tap of ``S``. The count ``n``, the offset sum
``O = sum over m of (floor(tau_m / 2^8) - o_m 2^12)`` (each term saturated to
18 bits, ``tau_m`` the prediction for symbol ``m``) and ``M_S``, the largest
``cmag(S[j])`` of taps 0 to 31, are kept beside the sums. The edge taps take
no part in the rake, the weights, ``F`` or ``M_S``.

After the add that makes ``n`` equal to 32, 64 or a multiple of 64 from 128 on,
the weights are reloaded from ``S``. With ``s`` the position of the largest
part's top bit minus 10 when that part is at least 2^11 and 0 otherwise,

``h[j] = sat12((S[j] + 2^(s-1)) >>> s)`` when ``cmag(S[j]) >= floor(F NOISE / 16)`` or ``j`` is the
tap of ``M_S``, else 0,

and ``d[j] = h[j+1] - h[j-1]`` with ``h[-1] = h[32] = 0``. The gain follows from
``h`` and ``d`` as in section Rake window and timing gain. The reload ends
about 130 cycles after the symbol's decision, well before the next group, so
every group is raked with one set of weights, and its gain goes with it. The
first rake symbols use the estimate's weights. A 128-symbol beacon locked at
symbol 60 reaches the SFD with about 50 symbols in the sum instead of ``E``.

SFD rule and candidates
~~~~~~~~~~~~~~~~~~~~~~~

Each rake symbol also gives a soft value, the part of ``y`` along the phase
predicted for it. The CORDIC turns the halved ``y`` by ``-phi / 2^8``, and
``x`` is the real part of the result, which carries the CORDIC gain ``K``
(1.647). With ``n`` the number of halvings of this symbol and ``n_0`` that of
the first rake symbol, the soft value is ``v = sat24(x 2^(n - n_0))``, an
arithmetic shift right when ``n < n_0``, saturating to ``+-(2^23 - 1)``. Every
symbol of a window thus has the same scale, and a preamble symbol of amplitude
``A`` gives ``v`` near ``K A`` and a negated one near ``-K A``. The opening
symbol is projected on its own angle, so its soft value is near ``+K A``. The mean ``V`` of ``|v|`` follows ``V <- V + ((|v| - V) >>> 4)``
from ``V = |v|`` at the first rake symbol, each symbol's own value included.

The pattern of the last nine symbols is the template ``t[j]`` for ``j = 0..8``,
where ``j`` counts back from the newest symbol. For ``j <= 7``, ``t[j]`` is -1
where bit ``7 - j`` of the polarity byte is 1 and +1 otherwise, and
``t[8] = +1`` is the preamble symbol before the SFD. The alternatives ``u_a``
(``a = 0..9``) are what the same nine symbols hold if the SFD does not end
here:

* ``u_0[j] = +1``, the preamble;
* for ``a = 1..8``, ``u_a[j] = t[j + a]`` where ``j + a <= 8`` and +1
  elsewhere, the SFD ending ``a`` symbols later;
* ``u_9[j] = -1``, the preamble seen through a loop that slipped by half a
  turn.

For each alternative, with ``v[j]`` of symbol ``m - j``,

``S_a = sum over j with t[j] != u_a[j] of (t[j] v[j] - floor(V / 4))``,

and over the whole template ``C = sum over j of t[j] v[j]``, all exact in 29
bits. The SFD is found at symbol ``m`` when at least nine symbols have been
decided, ``S_a > 0`` for every ``a``, ``C >= 0`` and the response test below
holds. Symbol ``m`` is then the SFD's last. The rule is thus off for the opening symbol, which can only
be the preamble symbol before the SFD or an earlier one.

Each ``S_a`` compares the template with one alternative on the symbols where
the two differ, with a margin of a quarter of the mean soft value a symbol,
so no alignment that could explain the same nine symbols is nearer. No share
of the symbols' magnitude is asked of the template, because at the hardest
mode's operating point any such limit rejects the true SFD in a few percent
of windows.

The response test compares the nine symbols with the response predicted for
the weights that raked them (section Lost preamble), which noise after a cut
of the air seldom reaches. For each symbol the lost check divides
``|x| 2^n``, the projection undone of its halvings, by that symbol's
reference ``R`` (section Lost preamble) and keeps
``r = sign(x) min(floor(|x| 2^(n+4) / R), 255)``.
Once the last nine symbols all had a reference, the test asks

``sum over j of t[j] r[j] >= 118``,

half of the nine symbols' predicted ``16 K`` each. It holds from the 13th
rake symbol on and is formed and registered two cycles after the last
symbol's ratio.

In a clean channel the SFD's last symbol gives
``S_a = 3/4 d_a K A > 0`` for the ``d_a`` symbols where ``u_a`` differs and
``C`` near ``9 K A``, and every earlier symbol leaves one ``S_a`` below 0, so
the position is exact, a single negated symbol is found and the preamble
never matches. A polarity byte of 0 cannot be told from the preamble and is
refused at the start.

How often the rule misses the SFD, finds it early or late, at the hardest
mode's operating point and for each polarity-byte distance, is given in the
specification (Signal processing, SFD rule).

After a decision that does not end the search, the unit gives a candidate,
``o_cand_start = B_r + 1016 (m + 2 - m_r) + P``, the base of the symbol after
the one in flight with the planned step. It comes about 120 cycles after symbol
``m``'s group and at least 245 cycles before the word that carries it. The last
candidate is the start of PHR symbol 0 when the SFD is found.

First path and RMARKER
~~~~~~~~~~~~~~~~~~~~~~

Once the SFD is found, its last symbol is added and the first path is decided
on the whole sum, with ``m[j] = cmag(S[j])`` for ``j = -1..32``. The first
path ``f_r`` is the earliest of taps 0 to 31 with ``m[j] > m[j-1]``,
``m[j] >= m[j+1]``, ``m[j] >= floor(M_S fp_threshold / 256)`` and
``m[j] >= floor(F NOISE / 16)``, where this test reads zero in place of the
edge taps, and the tap of ``M_S`` when none qualifies. A first path whose
peak has moved past tap 0 or tap 31 therefore stays on that tap and is not
lost to a later path. Its fraction ``f`` is formed from ``m[f_r - 1]``,
``m[f_r]`` and ``m[f_r + 1]``, the edge taps included, as the channel
estimate forms its fraction, but held to ``+-31``. Only an end tap can give a
fraction beyond 16 or ``D2 <= 0``, and for ``D2 <= 0`` the fraction is 31
towards the larger neighbour, or 0 when the two are equal. The final weights
are loaded from the sum as at a reload, and ``o_cir_final`` marks their stream.
The offset mean ``O_n = trunc(O / n)`` (rounded towards zero) is the path's
mean offset on its grid over the summed symbols, because the sum places the
path where it lay on average.

The window never meets the end of the bank. The CIR ends at tap 127 and the
window starts at tap 96 at most, but the rake symbols are correlated from the
rake base, so the edge tap after window tap 31 is an ordinary correlation of
the samples after it. A first path on CIR tap 127 is placed with its true
neighbour, and the first-path index stays within 0 to 127.

The RMARKER is chip 0 of the symbol after the SFD. With ``S_0`` the last
candidate and ``tau`` the timing state after the SFD's last symbol,

``res = floor(tau / 2^8) - P 2^12 - O_n``

is the path's offset from tap ``f_r`` of ``S_0`` in samples x 2^-12, and

``o_sfd_arrival = T_0 + 32 (S_0 + f_r) - 240 + f + ((res + 64) >>> 7)``

modulo 2^40, with ``T_0`` the time of window sample 0. The 40-bit sum is
formed in two halves with the carry registered between them. The window
control records this less ``W_ANTD``.

.. list-table::
   :header-rows: 1

   * - Hand-over field
     - Meaning
   * - ``o_sfd_start``
     - ``S_0``, the window index of rake tap 0 for PHR symbol 0
   * - ``o_sfd_fp_rake``
     - ``f_r``, the final first path's tap in the rake window
   * - ``o_sfd_phase``
     - ``(phi - D / 2) / 2^8`` after the SFD's last symbol, the phase that a
       preamble symbol centred at ``S_0`` would have, turns x 2^-16
   * - ``o_sfd_cfo``
     - ``D`` rounded half up to turns x 2^-12 per preamble symbol
   * - ``o_sfd_timing``
     - ``res``, samples x 2^-12
   * - ``o_sfd_drift``
     - ``nu``, samples per preamble symbol x 2^-20

The phase is relative to the CIR. The demodulator removes it together with
``conj(h)``, and their product follows the carrier.

Lost preamble
~~~~~~~~~~~~~

The lost-preamble check (``al_rx_sfd_lost``) judges every rake symbol's
output against a reference ``R`` for the weights that raked it, so that a
reload, which scales the weights, never shifts the judgement. At each reload
the window unit hands over the new weights' response power ``P_r``, their
scale ``s`` and the count ``n``. ``P_r`` is the sum of ``|h[j]|^2`` less the
part that the noise floor puts on the kept taps, ``1.27 k (16 F / 2^s)^2 /
2^8`` for ``k`` kept taps (4/pi times the floor's square, the floor in weight
units with 4 fractional bits), floored at 0. The new weights' response to the
summed path is then predicted without a further symbol as

``R = floor(P_r 2^s / n)``,

because ``h[j]`` is ``S[j] / 2^s`` on every kept tap and ``S[j] / n`` is the
mean of a symbol's correlation. For the estimate's weights, before the first
reload, ``R`` is the mean ``mag(y)`` of the first 4 rake symbols, then of the
first 8 and then of the first 16, each taken after its last symbol.

Each symbol's coherent ratio ``r`` (section SFD rule and candidates), the
projection on the loop's phase over ``R``, is formed once ``R`` exists, and
its size enters a line of the last 32. A symbol before the first ``R``
enters as 26, the ratio of a symbol at the predicted response. When the line
is full and the first reload has been predicted, a running sum below 416
(half the predicted response on average) ends the search with ``o_lost`` at
that symbol's decision, together with ``o_grid_stop``. The SFD limit itself
is counted by the window control. The projection is used rather than the
magnitude because noise alone projects to a small share of the response,
while its magnitude at Eb/N0 8 dB in the hardest mode comes close to that of
a weak rake output. A loop that has lost the phase also reads as a lost
preamble, whose soft values would have missed the SFD anyway.

After a cut the ratios fall to the share of noise alone, so a cut is judged
once enough of the line holds symbols after it. Note that a cut before the
first reload dilutes the window sum, so ``R`` predicts less than the path's
true response, and that a cut before the first rake symbol leaves ``R`` on
noise alone, so the check then waits for the SFD limit.

Symbol schedule
~~~~~~~~~~~~~~~

The rake takes one bank beat a cycle. Each of its eight products of a 13-bit
tap and a 14-bit result is formed in two stages, from the four products of the
tap's and the result's low and high halves and then their sum, and the terms
add into 34-bit sums in two halves, the high half a cycle after the low half
with its carry. The rake's copy of each result loads only with its valid, so
that synthesis does not merge it with the channel estimate's register of the
same result, which drives that unit's own products. The rest of a symbol is
serial: up to 16 normalising shifts, three CORDIC passes of 35 cycles (the
third, for the soft value, runs beside the 28-cycle division), 10 cycles of
correlation, one symbol a cycle into the sums ``S_a`` and ``C`` at
once, and 10 steps of
detectors, loops and time arithmetic. The final decision adds about 100
cycles, and ``o_sfd`` comes at most 220 cycles after the last beat of the
SFD's last symbol (``test-rx-sync``), within the 406 cycles of a symbol. The
lost check divides the projection by ``R`` on a serial divider that starts
when the projection is formed, and it predicts ``R`` on a second one that
starts at a reload's gain step and ends well before the next symbol's
projection. The window unit forms the floor's part of ``P_r`` in the steps
after the reload pass. The decision waits for the projection's ratio and two cycles
more. The first block's sum is added in two halves with the carry registered
between them. The arrival is added in two halves
with the carry registered between them. The first path's rake tap is taken
into a register of the SFD unit a cycle after the final decision, and the
position and the record's first-path index are formed from that copy, so the
window unit's priority choice of the tap never ends in the time arithmetic. The product ``rho G`` is formed from the quotient's
two halves in the cycle after the division, and the residual ``res`` every
cycle from its steady inputs. The soft value's shift is set up while the
projection is formed and applied in the scale step, so the detect step only
saturates. In the correlation each term takes its sign from the template,
loses ``floor(V / 4)`` a cycle later and adds to its sums ``S_a`` a cycle after
that. The terms start in the step before the correlation, when the history and
``V`` are final, so the correlation takes no longer. These steps keep every
carry chain within the 2.5 ns clock at the slow corner, and the arithmetic
above is unchanged.

The window sum unit (``al_rx_sfd_window_sum``) adds a symbol in one pass of
34 taps, one a cycle, after the symbol's decision. Its phasor is formed by a
CORDIC of its own while the sequence works on the symbol, and each tap's
derotation takes four ``al_rx_mul_split`` products in two stages, with both
operands split, then a rounding stage, a stage that signs the term and reads
the tap's sums, the additions into ``S`` and ``Q``, and two stages of
``cmag``. The window unit
(``al_rx_sfd_window``) keeps each tap's magnitude as the pass forms it, takes
the strongest tap and the floor's sum at the end of the pass, and reads the
sums of one tap a cycle during a reload. The thresholds
``M_S fp_threshold`` and ``F NOISE`` are formed by shifts and additions, one
bit of the setting a cycle, because their 26-bit operands leave no room for a
product in one cycle. The sums, their
magnitudes, the weights and the symbol's taps are flops, each well below 4,096
bits. The reload is a second pass of 33 steps that scales a tap, forms the
difference of its neighbours and the squares in separate stages, followed by
the gain's division. The final decision tests all 32 taps at once and takes
the earliest, then runs the fraction, ``O / n`` and the peak's division by
``n`` on three serial dividers.

Assertions check that rake sums arrive only while the unit waits and in
symbol order, that the weights change only between rake groups, that a
symbol is added after its phasor is formed and before the next group's
beats, that the window sum cannot overflow, that a rake group is taps 0 to 31
on consecutive cycles once the edge taps are set aside, that
the estimate is taken once, that steps are single pulses, that one event ends
the search, that the CORDIC and the divider are free when started, that the
soft value's CORDIC pass ends after the division, that the detect step
saturates the shift of its own projection, that every correlation takes
nine soft values, from its first cycle on, with its end held to the
decision, that the opening symbol's phase for the window sum is formed
before the loop moves on, that a coherent ratio comes before its decision,
that the lost check's dividers are free when started and never wait on a
prediction, that the halvings and a reload's scale fit their numerators, and
that the RMARKER steps come in order.

Demodulator (``al_rx_demod``)
-----------------------------

The demodulator turns the bank's despread bursts into the soft pairs of the
decode path. For every data symbol it draws the hop bit and the burst's chip
polarities from the scrambler, in the transmitter's order, and gives the bank
one burst descriptor with both candidate halves. The bank's 32 taps of each
half pass through a rake with three templates, the channel estimate on time,
one sample early and one sample late. A per-symbol stage then interpolates
the rake outputs to the tracked timing offset, removes the carrier phase,
decides which half holds the burst and with which polarity, and forms the soft
values. The same stage runs a decision-directed carrier loop and a
second-order timing loop, which moves the symbol grid by one sample whenever
its offset passes half a sample, so the rake window follows the path through
any frame length.

The demodulator starts during the SFD search. Because the SFD is known only
during PHR symbol 0, the SFD unit gives a candidate PHR symbol 0 at every
preamble symbol, and the demodulator despreads each candidate. The SFD event
then claims the last candidate, and the data symbols follow it on the grid.
The PHR runs at 512 chips and the payload at the configured length. The
demodulator runs on into the payload without waiting for the PHR and stops
when the decode path reports the frame length, a PHR-only frame or a refused
PHR. ``al_rx_demod_bursts`` holds the scrambler and issues the descriptors,
``al_rx_demod_rake`` holds two sets of rake weights and the rake, and
``al_rx_demod_post`` forms the per-symbol decisions and loops on the shared
multiplier ``al_rx_demod_mac``.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_scr_seed[14:0]``, ``i_sym_len``, ``i_burst_mode``
     - scrambler seed, payload symbol length and burst mode, stable while the
       window is open
   * - ``i_word_valid``, ``i_word_index[31:0]``
     - window words, for the frame-end event
   * - ``i_cir_valid``, ``i_cir_tap[4:0]``, ``i_cir`` (``cir_t``)
     - rake weights, one tap a beat, each of the 32 taps once per set
   * - ``i_cand_valid``, ``i_cand_start[31:0]``
     - candidate PHR symbol 0 at window sample ``i_cand_start``
   * - ``i_sfd_valid``, ``i_sfd_start[31:0]``, ``i_sfd_phase[15:0]``,
       ``i_sfd_cfo[11:0]``, ``i_sfd_fp_tap[4:0]``, ``i_sfd_drift[23:0]``,
       ``i_sfd_timing[15:0]``
     - SFD found, with the fields below
   * - ``o_burst_valid``, ``i_burst_ready``, ``o_burst`` (``bank_burst_t``)
     - burst descriptors to the bank
   * - ``i_bank_valid``, ``i_bank`` (``bank_result_t``)
     - the bank's result stream, of which the preamble groups are ignored
   * - ``o_pair_valid``, ``o_pair`` (``soft_pair_t``)
     - one soft pair per symbol
   * - ``i_phr_valid``, ``i_phr_ok``, ``i_phr_payload_bits[13:0]``
     - the decode path's PHR event
   * - ``o_phr_end``
     - one cycle, the grid has passed eight chips before the end of the PHR's
       last symbol
   * - ``o_air_end``
     - one cycle, the grid has passed the end of the frame's last symbol
   * - ``o_busy``
     - a frame is held, from the first candidate to the abort
   * - ``o_error``
     - sticky protocol fault, cleared by ``i_abort`` and reset

Inputs
~~~~~~

The first set of rake weights must be loaded before the first candidate. Tap
``t`` is the channel at window sample ``S + t`` for a chip whose grid sample
is ``S``. The parts are signed 16 bits in any common scale. Because the
demodulator keeps the top 8 bits, the largest part should be at least 128.

A new set can be loaded at any time until the abort that ends the window. It
goes into a second bank while the rake goes on with the set in use, and it is
put in use between two symbols, so the first symbol whose first bank result
comes after the set's last beat is raked with it, and both halves of a symbol
always see one set. The SFD unit loads its running weights this way during
the search and its final weights after the first-path decision, so PHR symbol
0 is raked with the weights in use at its time. A load that starts on a
complete set that is not yet in use replaces that set. The scale of a new set
differs from the old one, so the amplitude reference is taken again on the
first symbol raked with it (Tracking loops).

A candidate is given once per preamble symbol of the SFD search, after the SFD
unit has decided that the previous symbol did not end the SFD, and at least 64
cycles before the word that carries ``i_cand_start``. No candidate may follow
the one that the SFD claims.

.. list-table::
   :header-rows: 1

   * - SFD field
     - Format
     - Meaning
   * - ``i_sfd_start``
     - window sample
     - ``S_0``, equal to the last candidate's start
   * - ``i_sfd_phase``
     - turns x 2^-16
     - carrier phase to remove from a burst centred at ``S_0``
   * - ``i_sfd_cfo``
     - signed, turns x 2^-12 per preamble symbol
     - carrier-offset step over 1,016 samples, the SFD unit's loop frequency
       at the SFD (not the channel estimate's first offset)
   * - ``i_sfd_fp_tap``
     - rake tap
     - tap ``p`` of the first path's peak
   * - ``i_sfd_drift``
     - signed, samples x 2^-20 per preamble symbol
     - path drift on the sample grid, positive when the path moves later
   * - ``i_sfd_timing``
     - signed, samples x 2^-12
     - the path's offset from tap ``p`` of ``S_0``, positive when the path
       is later

The SFD event may come before or after the claimed candidate's results. The
decode path must be started no later than the SFD event, because pair 0 can
follow it within 65 cycles. A drift of 0 also works, with a larger timing
error in about the first 30 PHR symbols, and so does a timing offset of 0,
which the loop then pulls in over the first PHR symbols.

Symbol grid and descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Symbol ``j`` of the frame starts at window sample ``S_j`` at rake tap 0, with
``S_0`` from the SFD event and

``S_{j+1} = S_j + 2 Ls_j + s_{j+1}``,

where ``Ls_j`` is 512 for the 78 PHR symbols and the configured length after
them, and ``s_{j+1}`` is the timing loop's slip (-1, 0 or +1). Each symbol is
one descriptor (``start`` ``S_j``, ``len``, ``mode``, ``slot`` ``h``, and
``Nb / 8`` beats of chip polarities). The scrambler is seeded with
``i_scr_seed`` for every candidate, which is PHR symbol 0, and runs on from the
claimed candidate. In 62.4 MHz mode each symbol draws ``h`` first and then
``Nb = Ls / 8`` chips. In 124.8 MHz mode it draws ``Nb = Ls / 4`` chips and
``h`` is 0. Descriptors are issued as soon as the bank takes them and run up to
two symbols ahead of the samples, and a slip is carried by the next
descriptor issued.

Rake
~~~~

Each set of weights is normalised on its own. With ``L`` the position of the
leading one of the OR of every part's magnitude in the set, each part is
shifted right by ``max(0, L - 6)``, rounded half up and saturated to
-127..127. For half ``b`` of a symbol and the bank's taps ``d_b[t]``,
``t = 0..31``, the rake forms

``y_{b,k} = sum over t of conj(h[t - k]) d_b[t]`` for ``k = -1, 0, +1``,

with ``h`` zero outside taps 0 to 31. The sums are exact in 28 bits and leave 5
cycles after the half's last tap.

Symbol decisions
~~~~~~~~~~~~~~~~

The per-symbol stage takes both halves' sums and runs a fixed schedule of 64
cycles on one 32 x 13 bit multiplier.

#. Interpolation to the timing offset ``tau`` (samples). With
   ``x = clamp(tau x 2^10, -1024, 1024)`` and ``x2 = (x x) >> 10``, the
   weights are ``w_- = (x2 - x) >> 1``, ``w_0 = 1024 - x2`` and
   ``w_+ = (x2 + x) >> 1``, and
   ``Y_b = (w_- y_{b,-1} + w_0 y_{b,0} + w_+ y_{b,+1}) >> 10`` per part.
#. Derotation. Half ``b``'s burst is centred ``c_b = 2 h Nb + b Ls + Nb``
   samples after ``S_j``, so its phase is ``theta_b = theta_j + f c_b``
   (turns). With ``n = round(256 theta_b) mod 256``, ``C = sin256(n + 64)``
   and ``S = sin256(n)`` from the 10-bit table
   ``sin256(n) = round(511 sin(2 pi n / 256))``,
   ``a_b = (Re Y_b C + Im Y_b S) >> 9`` and
   ``q_b = (Im Y_b C - Re Y_b S) >> 9``.
#. Decision. The burst is in half ``c = 1`` when ``|a_1| > |a_0|``, and a tie
   chooses half 0. Its polarity is negative when ``a_c < 0``.
#. Normalisation by the amplitude ``A``. With ``e`` the position of the
   leading one of ``A`` and ``m`` the 5 bits below it,
   ``R = round(256 / (1 + (m + 0.5) / 32))`` (252 to 129), and a value ``x``
   is normalised to ``N(x) = (x R) >> e``, which is ``256 x / A`` within
   1.6%.
#. Soft values. ``g0 = sat((N(|a_1| - |a_0|) + 32) >> 6)`` and
   ``g1 = sat((N(-a_0 - a_1) + 32) >> 6)``, where ``sat`` limits to -7..7.
   A symbol at amplitude ``A`` gives 4, positive for a 1. Both are the
   max-log likelihood ratios of coherent detection, so ``g1`` sums both
   halves.
#. Loop errors. The phase error ``E_phi = N(+-q_c)`` and the timing error
   ``E_tau = N(+-(Re G C_c + Im G S_c) >> 9)`` take the sign of the decided
   polarity and are limited to -256..256 (one radian and one amplitude).
   ``G = (g_- y_{c,-1} + g_0 y_{c,0} + g_+ y_{c,+1}) >> 10`` is the slope of
   the interpolated output, with ``g_- = x - 512``, ``g_0 = -2 x`` and
   ``g_+ = x + 512``.

Tracking loops
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Start (PHR symbol 0)
     - Update after symbol ``j``
   * - phase ``theta``
     - turns x 2^-32
     - ``i_sfd_phase x 2^16``
     - ``theta_{j+1} = theta_j + f (2 Ls_j + s_{j+1}) + E_phi x 2^19``
   * - frequency ``f``
     - signed, turns x 2^-32 per sample
     - ``(cfo << 10) + (cfo << 3) + (cfo >> 4)``, which is
       ``cfo x 2^20 / 1016``
     - ``f += E_phi << 5`` for 512-chip symbols, ``<< 7`` for 128-chip
       symbols
   * - timing offset ``tau``
     - signed, samples x 2^-24
     - ``i_sfd_timing << 12``, limited to -2^24..2^24
     - ``tau_{j+1} = tau_j + v (2 Ls_j / 256) + E_tau x 2^13 - s_{j+1} x 2^24``
   * - drift ``v``
     - signed, samples x 2^-24 per 256 samples
     - ``(d << 2) + (d >> 5) + (d >> 12)`` from ``d = i_sfd_drift``
     - ``v += E_tau << 5`` for 512-chip symbols, ``<< 7`` for 128-chip
       symbols, then limited to -2^18..2^18
   * - amplitude ``A``
     - 29 bits
     - ``max(|a_0|, |a_1|)`` of PHR symbol 0, and again of the first symbol
       raked with a new set of weights
     - ``A += (|a_c| - A) >> 3``, and ``A >>= 2`` before the first payload
       symbol at 128 chips, never below 1

The carrier loop gains are 2^-5 turn and 2^-9 turn per symbol per radian, and
the timing loop gains 2^-3 and 2^-9 sample per symbol per unit of
``E_tau / 256``, so both loops respond alike at both symbol lengths. When no
slip is outstanding and ``|tau|`` exceeds ``0.5 + 1/16`` sample after a
symbol, the stage asks for a slip of the sign of ``tau``. The next descriptor
carries it, and ``tau`` drops by the slip when that symbol is processed. A new
slip is asked only after the previous one has been seen.

The SFD unit's timing loop starts from the drift that the carrier estimate
gives, so the drift handed over is near the clock offset when carrier and
clock come from one crystal, and between the two offsets, both within 40 ppm,
when a channel's clock offset differs from its carrier offset. The drift is
still limited to 2^-6 sample per 256 samples (61 ppm) after every symbol, the
first included. The limit leaves 21 ppm above the largest offset for the
loop's own excursion, and it pulls in a drift from a false SFD, which can be
several times the offset, instead of letting it run ahead of the slips. With that limit and the
proportional step of at most 1/8 sample, ``tau`` moves by at most 3/16 sample
a symbol. Because at most four symbols are in flight when a slip is asked,
``|tau|`` stays below 1.4 samples, and an assertion checks that it stays
within 2.

Frame length and end
~~~~~~~~~~~~~~~~~~~~

The frame has ``N = 78 + i_phr_payload_bits`` symbols. Descriptors stop at
``N`` and pairs beyond ``N`` are dropped, and the decode path gets ``N`` pairs
when a payload follows. Pairs given before a PHR-only event are dropped by the
decode path. A refused PHR stops the descriptors and the pairs, and no end
event follows. The ``last`` field marks pair 77 and pair ``N - 1``.

The end of the frame's last symbol on the grid is the window sample

``E = S_{N-1} + 2 Ls_{N-1} + p - 8``,

one chip after the last chip's tap 0, at the first path, within the grid's
rounding. ``o_air_end`` is high in the cycle after the word whose samples
reach ``E`` (``i_word_index + 4 >= E``). For a PHR-only frame whose PHR event
comes after ``E``, it follows the event within 4 cycles.

The window control holds a transmitter request from the cycle in which the
window takes the PHR's last chip until the PHR event, so the demodulator
reports that cycle as well. The interface specification places it after the
PHR's last burst and at most 4 cycles after the ADC word that holds the PHR's
last chip. ``o_phr_end`` is high in the cycle after the word whose samples
reach ``E_p = S_77 + 1024 + p - 24`` (``i_word_index + 4 >= E_p``), eight
chips before the end of the PHR's last symbol, once a frame, from the cycle
after PHR symbol 77 is issued. A refused PHR cancels it. The lead is needed
because the front passes a sample on 3 or 5 cycles after its ADC word,
depending on the window's lane alignment, so the event must come with a word
before the one that holds the last chip. The lead also covers up to about 2
samples between the path and the first-path tap on the grid (the tap's
rounding and the timing offset). Every burst ends at least 128 chips before
the end of its symbol, so the event still follows the last burst.
``o_phr_end`` always comes before ``o_air_end``.

Latency and errors
~~~~~~~~~~~~~~~~~~

The rake takes one tap a cycle. The per-symbol stage is busy 64 cycles per
symbol, against at least 102 cycles between symbols at 128 chips, and the pair
leaves 69 cycles after the second half's last tap, within about 110 cycles of
the word that holds the second half's last sample. The rake uses three complex
multipliers (twelve 14 x 8 bit products a cycle), each in the receiver's
two-stage split multiplier ``al_rx_mul_split`` from the sample's low and high
halves. Each of the four products of a template is summed over the half on
its own, so that a sum adds one product a cycle, and the template's sums are
joined from them at the output.

The per-symbol stage's multiplier forms each product in two
``al_rx_mul_split``, one for each half of ``a``, from the products of that
half with the halves of ``b`` (16 x 7 bits and smaller). The half of ``a``
above the low one reads its own copy of ``b``, so each copy drives half the
rows. The stage adds the product to its running sum in two halves, the high
half a cycle after the low half with its carry. A product issued in step ``s`` is
readable in step ``s + 6``. The products of one sum are issued in consecutive
steps, the first loaded and the others added, and a subtracted product is
issued with its factor negated. The carrier and timing advances, the burst
centres and the loop gains are each split over two or three steps so that no
step adds more than two words. These steps keep every carry chain within the
2.5 ns clock at the slow corner, and the arithmetic above is unchanged.

``o_error`` is set when a candidate arrives while another waits to be issued,
when the SFD start differs from the claimed candidate's, when bank results
arrive without a channel estimate or without an outstanding descriptor, when a
result's descriptor number differs from the one expected, when a symbol
completes while the per-symbol stage is busy, and when the PHR announces fewer
symbols than were already issued. Assertions check each of these, the
descriptor FIFO bounds, the descriptor handshake, the order of the rake taps,
a change of weights only between symbols, one pair per symbol and soft values
within -7..7.

Decode path (``al_rx_decode``)
------------------------------

The decode path turns the demodulator's soft pairs into the PSDU in an RX
buffer. ``al_rx_decode`` holds a 32-entry soft-pair FIFO, the Viterbi decoder,
the RS decoder and the deframer. The deframer sequences a frame. It starts the
Viterbi decoder on the PHR section, gives the RS decoder its block commands,
marks the last symbol of every RS block on the way from the Viterbi decoder to
the RS decoder, checks the PHR, and then starts the payload section. It
unpacks the corrected payload symbols into bytes, writes them to the RX buffer
as 32-bit words and checks the FCS. The window control sees two events, one
when the PHR has been checked and one when the frame is complete with its
PSDU in the buffer.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_start``, ``i_sym_len``, ``i_burst_mode``, ``i_buffer``
     - start of a frame with the window's payload symbol length, burst mode
       and RX buffer, taken only while ``o_idle`` is high
   * - ``o_idle``
     - no frame is held
   * - ``i_pair_valid``, ``i_pair`` (``soft_pair_t``)
     - soft pairs from the demodulator
   * - ``o_phr_valid``
     - PHR event, one cycle
   * - ``o_phr_ok``, ``o_phr_psdu_len[9:0]``, ``o_phr_payload_bits[13:0]``,
       ``o_phr_corrections[2:0]``
     - PHR outcome, the length field as received, the payload section's
       encoder bits ``6 S + 6`` (0 when no payload follows) and the RS
       corrections of the PHR block
   * - ``o_done_valid``
     - frame event, one cycle, for every accepted PHR
   * - ``o_done_crc_ok``, ``o_done_block_fail``, ``o_done_corrections[6:0]``,
       ``o_done_bytes[9:0]``
     - FCS outcome, a failed payload block, the RS corrections of the frame
       and the number of PSDU bytes written
   * - ``o_wr_en``, ``o_wr_buffer``, ``o_wr_addr[7:0]``, ``o_wr_data[31:0]``
     - word writes to the RX buffers

``i_start`` is a one-cycle pulse that latches ``i_sym_len``, ``i_burst_mode``
and ``i_buffer``, and it is ignored while ``o_idle`` is low. A pair presented
in the cycle of an accepted start is pair 0 of the frame. A frame has
``78 + N`` pairs. Pairs 0 to 77 are the PHR section and pairs 78 to ``77 + N``
the payload section, with ``N`` the value of ``o_phr_payload_bits``. Pair
``n`` of a section carries the soft values of the coded bits of encoder input
bit ``u_n``, positive for a 1 and 0 for an erasure. The ``last`` field of
``i_pair`` is not used, because the decode path counts the pairs of each
section itself.

Pairs are dropped while no frame is open. The frame opens at the start and
closes after its last payload pair, in the cycle of a PHR event with
``o_phr_payload_bits`` equal to 0 (when the payload pairs already in the FIFO
are dropped as well), or on ``i_abort``. The demodulator can therefore run on
past the PHR at the configured symbol length and stop when it sees the PHR
event. The FIFO passes pairs to the Viterbi decoder only while a section is
running. It holds 32 pairs, the payload symbols that arrive at 128 chips in
the 3,276 cycles within which the PHR must be checked. The demodulator gives
at most one pair per 100 cycles. Faster bursts are allowed as long as no more
than 32 pairs wait, and an assertion checks that the FIFO never overflows.

Viterbi decoder (``al_rx_viterbi``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Viterbi decoder inverts the K=7 rate-1/2 code of one terminated section,
the PHR or the payload, and hands the decoded bits to the RS decoder as 6-bit
symbols. It takes one soft pair per encoder input bit. All 64 add-compare-select
units work in parallel (``al_rx_viterbi_trellis``), and a trellis step takes
one cycle. The survivor paths are kept by register exchange, 42 bits per
state, and a three-stage pipeline finds the best state of each step and reads
the oldest bit of its survivor. Decided bits are packed into symbols and leave
through a two-entry output buffer. At the end of the section the survivor of
state 0 is read out as the section's last seven symbols, or all ``S`` symbols
when ``S`` is below 7.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_start``, ``i_bits[13:0]``
     - start of a section of ``N = i_bits`` encoder input bits including the
       6 tail bits, taken only while ``o_idle`` is high
   * - ``o_idle``
     - no section is held
   * - ``i_pair_valid``, ``o_pair_ready``, ``i_pair`` (``soft_pair_t``)
     - soft pairs, one per encoder input bit, ``last`` on pair ``N - 1``
   * - ``o_sym_valid``, ``i_sym_ready``, ``o_sym`` (``rx_sym_t``)
     - decoded symbols, ``(N - 6) / 6`` per section, ``last`` on the final one

A section is ``N = 6 S + 6`` bits long, 78 for the PHR and up to 9,390 for the
payload, with ``S`` from 1 to 1,564. ``i_start`` is a one-cycle pulse, ignored
while ``o_idle`` is low. ``o_idle`` falls in the cycle after the start, and
``o_pair_ready`` can rise in that cycle. The section then takes ``N`` pairs,
numbered ``n = 0 .. N-1``. ``last`` must be set on pair ``N - 1`` and nowhere
else, and ``i_bits`` must be of the form ``6 S + 6``, which assertions check.
The decoder counts the pairs itself, and the section length is set by
``i_bits`` alone. It outputs ``u_0 .. u_{N-7}`` (the tail bits are dropped) as
``S`` symbols. Symbol ``j`` holds ``u_{6j} .. u_{6j+5}`` with ``u_{6j}`` in
``data[0]``, and ``last`` is set on symbol ``S - 1``. ``o_idle`` rises in the
cycle after that symbol is taken. ``o_pair_ready`` stays low after reset until
a start.

These rules fix every decoded bit, and a reference decoder that follows them
with unbounded integers gives the same output. Soft values are signed, positive
when the coded bit is more likely 1, and 0 is an erasure. A value of -8 is read
as -7. The state before input ``u_n`` is ``s = {u_{n-1}, .., u_{n-6}}`` with
``u_{n-1}`` in bit 5, so the state after it is ``s' = {u_n, .., u_{n-5}}``.
The transition from ``s`` to ``s'`` has the 7-bit register ``v = {s', s[0]}``
(``u_n`` in bit 6), and its coded bits are ``c0 = XOR(v & 0o133)`` and
``c1 = XOR(v & 0o171)``. Its branch metric for pair ``n`` is

``b = (c0 ? g0 : -g0) + (c1 ? g1 : -g1)``,

which lies in -14 to +14. State ``s'`` has the two predecessors
``p0 = 2 (s' mod 32)`` and ``p1 = p0 + 1``, which differ in ``u_{n-6}``.

Path metrics are maximised. Before pair 0, state 0 has metric 0 and every other
state is unreachable. Step ``n`` gives every state ``s'`` the metric
``M_n(s') = max(M_{n-1}(p0) + b(p0, s'), M_{n-1}(p1) + b(p1, s'))``, where an
unreachable predecessor never wins and ``p0`` wins on equal metrics. The
winner's survivor path, extended by ``u_n = s'[5]``, is the survivor of
``s'``. A state with no reachable predecessor stays unreachable, so after step
5 every state is reachable. Bits are decided in two ways, with the decision
depth ``D = 47``:

* After step ``t``, for every ``t`` from 47 to ``N - 2``, bit ``u_{t-47}`` is
  taken from the survivor path of the best state after step ``t``, the one
  with the largest ``M_t`` and the lowest index on equal metrics.
* After step ``N - 1``, the bits ``u_j`` for ``j`` from ``max(0, N - 48)`` to
  ``N - 7`` are those of the survivor path of state 0.

For the PHR the first rule gives ``u_0 .. u_29`` and the second
``u_30 .. u_71``. Sections with ``S`` up to 7 are decoded by the second rule
alone.

The branch metrics are 5 bits signed. The path metrics are 10-bit two's
complement values that wrap, and metric ``b`` beats ``a`` when the 10-bit
difference ``b - a`` is positive, not zero. At the start of a section state 0
gets 0 and every other state -256. This is exact, because within a section the
true difference of any two metrics never exceeds 396 in magnitude (at most 168
once every state is reachable, since any state reaches any other in six steps),
and a path from an unreachable state stays at least 88 below every reachable
path until step 5. No normalisation is needed, and the trellis asserts after
every step that each metric lies within 396 of state 0's.

A pair taken in cycle ``c`` is applied to the trellis in cycle ``c + 1``. The
best-state search has three stages (four states per stage, two compare levels
each), and the bit that step decides reaches the symbol packer in cycle
``c + 5``. At the section end the survivor of state 0 is read out, one symbol
per cycle, once the last step has left the search pipeline. A pair that
completes a symbol is taken only while a place in the output buffer is free,
so ``o_pair_ready`` falls while the RS decoder stalls and no decided bit is
lost. ``o_pair_ready`` depends on registers and ``i_rst_n`` only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - input rate
     - one pair per cycle while the output is not stalled
   * - ``i_start`` to ``o_pair_ready`` high
     - 1 cycle
   * - last pair taken in cycle ``c`` to the last symbol valid, ``i_sym_ready``
       high
     - cycle ``c + 13``
   * - last symbol taken to ``o_idle`` high
     - 1 cycle

RS decoder (``al_rx_rs_dec``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RS decoder corrects each shortened RS(63,55) codeword that the Viterbi
decoder delivers, up to 4 symbol errors per codeword, and passes on the data
symbols with the outcome of the block. Three stages overlap on consecutive
blocks. The input stage writes the block into one of two 64-symbol buffers and
computes the 8 syndromes as the symbols arrive. The solver (``al_rx_rs_bm``,
``al_rx_rs_chien``) finds the error locator by inversionless
Berlekamp-Massey, tests every position of the block for a root and computes
the error values by Forney's formula. The output stage reads the data symbols
back from their buffer and adds the error values on the fly.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_cmd_valid``, ``o_cmd_ready``, ``i_cmd_k[5:0]``
     - command of the next block, ``k`` data symbols (1 to 55)
   * - ``i_sym_valid``, ``o_sym_ready``, ``i_sym`` (``rx_sym_t``)
     - received symbols, ``k + 8`` per block, ``last`` on the final parity
       symbol
   * - ``o_sym_valid``, ``i_sym_ready``, ``o_sym`` (``rx_sym_t``)
     - the ``k`` data symbols after correction, ``last`` on the ``k``-th
   * - ``o_status`` (``rs_status_t``)
     - outcome of the block, read with the beat whose ``last`` is set

A block is sent as ``m_0 .. m_{k-1}`` then ``r_7 .. r_0``, so with
``n = k + 8`` the ``i``-th symbol received is the coefficient of
``x^(n-1-i)`` and has position ``p = n - 1 - i``. Symbols and error values use
the transmitter's symbol format, bit ``j`` the coefficient of alpha^j in GF(64)
with x^6+x+1.

Every block takes exactly one command. The decoder takes a command while it
holds none, and a symbol only while it holds the command of the symbol's block
or takes that command in the same cycle. The command may therefore come before
or together with the first symbol of its block, and the next block's command
is taken as soon as the final symbol of the current one is in. ``last`` must be
set on the ``k + 8``-th symbol and nowhere else, and a command with ``k``
outside 1 to 55 is a protocol error. Assertions check both. The output
carries ``m_0 .. m_{k-1}`` in order with ``last`` on ``m_{k-1}``, and parity
symbols are never output. ``o_cmd_ready`` and ``o_sym_ready`` stay low in the
first cycle after reset, and ``o_cmd_ready`` rises in the second.
``o_sym_ready`` can rise with ``i_cmd_valid`` when the command is taken
together with the first symbol. The next block after an abort starts with a
new command.

The outcome of a block is a function of the ``n`` received symbols alone.

.. list-table::
   :header-rows: 1

   * - Received word
     - Output data
     - ``fail``
     - ``corrections``
   * - a codeword of the shortened code
     - as received
     - 0
     - 0
   * - within distance ``d`` (1 to 4) of a codeword of the shortened code
     - the data symbols of that codeword
     - 0
     - ``d``
   * - farther than 4 from every codeword
     - as received
     - 1
     - 0

Because the code has distance 9, the codeword within distance 4 is unique when
it exists. Distance counts symbols over all ``n`` positions, and ``d`` includes
corrected parity symbols. A block with 5 or more errors falls in the second row
when the received word lies within distance 4 of another codeword, and it is
then decoded to that codeword.

In the algorithm, the solver runs 8 iterations of inversionless
Berlekamp-Massey on ``S_j = R(alpha^j)``, ``j = 1..8``, giving the locator
``Lambda(x)`` and its register length ``L``. The block fails when ``L`` is
above 4, when the degree of ``Lambda`` is not ``L``, or when the number of
positions ``p`` in ``0 .. n-1`` with ``Lambda(alpha^-p) = 0`` is not ``L``, so
a root outside the shortened block fails the block. Otherwise every root
position ``p`` gets the error value ``Omega(alpha^-p) / Lambda'(alpha^-p)``
with ``Omega(x) = Lambda(x) S(x) mod x^8`` and
``S(x) = S_1 + S_2 x + ... + S_8 x^7``, and ``corrections`` is ``L``. The
solver keeps ``Lambda`` to degree 4 and its correction polynomial to degree 3,
which is exact for every block with ``L`` at most 4. Coefficients dropped for
a larger ``L`` cannot change the outcome, because such a block fails on ``L``
alone.

Two buffers let a block be received while the one before it is solved or
output, and the solver of one block overlaps the output of the block before.
The solver and the output stage each work on one block at a time, and a buffer
is free again once its last data symbol has been read. The first symbol of a
block waits while its buffer is still held and while the block before it waits
for the solver.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - input rate within a block
     - one symbol per cycle
   * - solver time of a block of ``n`` symbols
     - ``n + 21`` cycles
   * - output rate
     - one data symbol per cycle while ``i_sym_ready`` is high
   * - last symbol taken in cycle ``c`` to the ``last`` output beat, idle
       decoder, ``i_sym_ready`` high
     - cycle ``c + n + k + 24``, at most ``c + 142`` (``k = 55``)
   * - the same behind earlier blocks, ``i_sym_ready`` high
     - at most ``c + 200`` for any sequence of blocks and input gaps

Behind earlier blocks, the longest wait comes when a block of ``k = 55``
follows another at full rate and waits for the solver, which gives the last
beat in cycle ``c + 163``.

Deframer (``al_rx_deframe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PHR is the single RS block of the PHR section, with ``k = 4``. Its four
data symbols give the PHR word, symbol ``i`` in bits ``6i+5`` to ``6i``. The
PHR is accepted (``o_phr_ok`` high) when every condition below holds.

.. list-table::
   :header-rows: 1

   * - Field
     - Condition
   * - RS block
     - not failed
   * - rate, bits 11:10
     - equal to the configured symbol length, 512 (0) or 128 (1), so a PHR
       that announces 32 chips is refused
   * - burst mode, bit 12
     - equal to the configured burst mode
   * - STS mode, bits 14:13
     - 0 (STS off)
   * - bits 23:17
     - all zero

The PSDU length (bits 9:0) takes every value from 0 to 1023 and is not checked.
The STS segment code (bits 16:15) is not checked either, because a frame
without STS can carry any segment code. ``o_phr_psdu_len`` is the length field
as received, also when the PHR is refused.

For an accepted PHR with a PSDU length ``P`` above 0, the payload has
``D = ceil(8P / 6)`` data symbols in ``B = ceil(D / 55)`` RS blocks, each of
55 data symbols but the last, which holds the remaining 1 to 55. The section
has ``S = D + 8B`` coded symbols and ``N = 6S + 6`` encoder bits, from 66 for
``P = 1`` to 9,390 for ``P = 1023``. The deframer sizes the payload in four
register stages after the last PHR symbol. The two divisions are reciprocal
multiplications by constants, ``floor((4P + 2) * 43691 / 2^17)`` for ``D``
and ``floor((D + 54) * 1192 / 2^16)`` for ``B``, which are exact for every
length from 0 to 1023.

An accepted PHR with ``P = 0`` has no payload section. Its frame event follows
in the cycle after the PHR event, with ``o_done_crc_ok`` high, no failed block,
the PHR's corrections and 0 bytes. Every accepted PHR thus gives one frame
event.
A refused PHR ends the frame with the PHR event alone.

The corrected data symbols are unpacked LSB first, the first bit of the first
symbol being bit 0 of PSDU byte 0. The ``6D - 8P`` padding bits of the last
symbol (0 to 5) are dropped, and ``P`` bytes are written. Each buffer write is a
one-cycle ``o_wr_en`` with the word on ``o_wr_data`` and its index on
``o_wr_addr``, in the buffer latched at the start. PSDU byte ``k`` is lane
``k mod 4`` of word ``k / 4``. Words are written once each, in increasing order
from word 0, and the last word of a PSDU whose length is not a multiple of 4
has zero upper bytes. Nothing is written for a PHR-only frame or a refused PHR.

``o_done_crc_ok`` is high when every condition below holds:

* ``P`` is at least 2, so a one-byte PSDU always gives a CRC error,
* no RS block of the payload failed,
* the last two PSDU bytes, low byte first, equal the CRC-16/KERMIT of the
  first ``P - 2`` bytes.

The deframer checks the third condition by running the CRC over all ``P``
bytes and testing for a zero remainder, which is equivalent.
``o_done_block_fail`` is high when any payload block failed. The bytes are
written in every case, as the RS decoder delivered them.
``o_done_corrections`` is the sum of the corrections of every RS block of the
frame, the PHR block included, at most 104 (4 for the PHR and 4 for each of 25
blocks), and it does not saturate. A failed block adds 0.

Poll filter
~~~~~~~~~~~

The deframer evaluates the window's poll filter on the bytes as they pass to
the buffer, so the filter needs no buffer read. Byte ``k`` is taken into lane
``(k - OFFSET) mod 1024`` of a 32-bit register when that distance is 0 to 3,
which puts byte ``OFFSET`` in bits 7:0 as the specification orders them. The
rest is registered in steps that are computed every cycle from inputs held
for the frame:

#. ``OFFSET + 6``, the bytes and the FCS,
#. that sum at most ``P`` (the four bytes fit before the FCS), and
   ``((B XOR VALUE) AND MASK) = 0`` on the captured lanes,
#. ``o_done_poll``, the enable and both results.

A fitting filter's last byte is at most byte ``P - 3``. The two FCS bytes
follow it in later cycles, and the frame event comes two cycles after the
last byte, so ``o_done_poll`` has settled at least one cycle before
``o_done_valid``. ``o_done_poll`` reflects the decoded bytes whatever the FCS
says, and the window control adds the OK condition. An ``OFFSET`` of 1021 to
1023 wraps the distance and can capture a byte from the start of the PSDU,
but such an offset never fits. The filter inputs are the taken
configuration, which does not change before the window's record, so the
deframer does not copy them at the start.

Assertions check that a match is reported only with all four lanes taken in
the current frame and the fit true, and that no lane is taken in the three
cycles before the frame event of a fitting filter.

Events and latency
~~~~~~~~~~~~~~~~~~

``o_phr_valid`` comes once per frame, also for a refused PHR. After an accepted
PHR, ``o_done_valid`` comes once, with ``o_done_poll``, in the cycle after the last buffer write when
a payload follows and in the cycle after the PHR event when ``P = 0``. The
event fields are valid in the cycle of their event. ``o_idle`` rises in the
cycle after the frame's last event, and a start in the cycle of an event is
ignored. While ``i_rst_n`` is low no event and no write is shown, and a start
and pair 0 can come in the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - last PHR pair to the PHR event
     - at most 59 cycles (``test-rx-decode``), against 3,276 cycles (32 payload symbols
       at 128 chips)
   * - last payload pair to the frame event
     - at most 157 cycles (``test-rx-decode``), and at most 251 from the units' bounds
       (FIFO read 1, 31 queued pairs, Viterbi decoder 16, RS decoder 200
       behind earlier blocks, deframer 3)
   * - PHR event to the payload section's start
     - 0 cycles (the same cycle)
   * - deframer input
     - one data symbol per cycle, never stalled
   * - buffer writes
     - at most one word every 4 cycles

A frame event 251 cycles after the last pair leaves most of the
``RX_RECORD_LATENCY_MAX`` budget to the demodulator's last symbol and the
record.

Window control (``al_rx_ctrl``)
-------------------------------

The window control runs the window: the start pipeline, ``o_rx_en``, the
timeout, the transmitter's priority, the SFD limit and the record. It is one
state register with the phases of ``STATUS.PHASE``.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_time``, ``i_tx_en``
     - the transmitter's ``o_time`` and ``o_tx_en``
   * - ``i_start``, ``i_start_at``, ``i_start_time``, ``i_timeout``,
       ``i_lead``, ``i_antd``, ``i_buffer``
     - start pulse from the register file, with the values taken at the
       start, held until the next start
   * - ``i_stop``
     - stop pulse, one cycle after the ``CTRL`` write's data phase
   * - ``o_busy``, ``o_phase[2:0]``, ``o_rx_en``
     - window open or pending, phase, receive enable
   * - ``o_open_time[39:0]``
     - ``T_open`` of the window, valid from the second cycle after
       ``i_start``
   * - ``o_unit_abort``
     - one cycle, in the cycle after the window ends
   * - ``i_word_valid``, ``i_word_index``
     - the front's window words, watched for the SFD limit
   * - ``i_lock``, ``i_lock_detect_symbol[22:0]``
     - acquisition locked, with ``d``
   * - ``i_acq_symbols[5:0]``
     - the window's acquisition integration ``N``, held while the window is open
   * - ``i_lost``
     - the preamble was lost before the SFD
   * - ``i_sfd``, ``i_sfd_arrival[39:0]``, ``i_sfd_fp_index[6:0]``,
       ``i_sfd_peak[15:0]``, ``i_sfd_cfo[11:0]``
     - SFD found, with the SFD unit's fields
   * - ``i_phr``, ``i_phr_ok``, ``i_phr_psdu_len[9:0]``
     - PHR decided, accepted or not, and its length
   * - ``i_phr_end``
     - the PHR's last chip has been taken
   * - ``i_air_end``
     - the frame's last chip has been taken, ``o_rx_en`` may fall
   * - ``i_done``, ``i_done_crc_ok``, ``i_done_corrections[7:0]``,
       ``i_done_poll``
     - the decoders and the deframer have finished, with every RS block
       decoded and the FCS right, the count of corrected symbols and the
       poll filter's result
   * - ``o_rec_write`` and the record fields
     - the record, one cycle, in the cycle after the window ends
   * - ``o_poll`` (``poll_event_t``)
     - the event port, valid in the cycle of the record write

Every event is a one-cycle pulse with its fields valid in that cycle. An event
counts only in its phase: ``i_lock`` in ``SEARCH``, ``i_sfd`` and ``i_lost`` in
``SFD``, ``i_phr``, ``i_phr_end`` and ``i_air_end`` in ``DATA``, and ``i_done``
in ``DATA`` or ``DECODE``. Assertions check that no event arrives outside its
phase, with two exceptions. In the cycle of ``o_unit_abort`` a unit may still
report what it found in the ending cycle, and ``i_air_end`` may come in
``DECODE`` after a PHR without payload, where it is ignored. ``i_done`` in
``DATA`` ends the window as well, so a frame with no payload may report its
last chip and its end in one cycle.

In each cycle the control takes the window's own outcome first (timeout, SFD
limit or ``i_lost``, PHR error, ``i_done``), then ``i_stop``, then
``i_tx_en``, then the progress events (``i_lock``, ``i_sfd``, ``i_air_end``,
the passing of ``T_open``). ``i_air_end`` is taken before ``i_tx_en``, and
``i_stop`` before ``i_air_end``. The outcome is registered, and the record,
``o_unit_abort`` and the fall of ``o_rx_en`` come in the next cycle. The values
that the record carries are captured in the cycle of their event, also when
that cycle ends the window.

A good PHR without payload (``i_phr_psdu_len`` of 0) counts as the frame's
last chip and moves the window to ``DECODE`` in its own cycle. From
``i_phr_end`` until the PHR is decided, ``i_tx_en`` sets a held flag instead of
ending the window. A PHR without payload clears the flag, and the window goes
on to ``DECODE``. A PHR with a payload ends the window BLOCKED when the flag is
set or ``i_tx_en`` is high in its cycle. A PHR error, ``i_done`` and ``i_stop``
come first, as in every cycle. An assertion checks that the flag is set only in
that gap, with ``o_rx_en`` high.

Timing arithmetic
~~~~~~~~~~~~~~~~~

All times are 40-bit and compared modulo 2^40 as the receiver's interface
specification defines. No compare sits on the bus response path, and every
compare reads ``i_time`` registered once more, ``t(c) = i_time(c - 1) =
S(c) - 160``. After ``i_start`` the setup cycles register ``now = i_time + 400``
and ``80 L``, then ``T_open`` (the written one, or ``now + 80 L``) and, from
the same values, the rise and open references ``T_open - 80 L - 320`` and
``T_open - 320``, then the two halves of the timeout reference
``T_open + W - 240``. The rise and open compares are registered, so in cycle
``c`` they give ``t(c - 1)`` at or past their reference, while the timeout
compare gives ``t(c)`` at or past its own. Each therefore decides about the
next cycle. ``o_rx_en`` rises, ``SEARCH`` starts and the timeout cuts
``o_rx_en`` in the cycles that the specification names, from the third cycle
after ``i_start`` (``c_d + 4``) on. The rise is decided in ``c_r - 1``, which
is where ``i_tx_en`` blocks a pending window. The timestamp
``i_sfd_arrival - W_ANTD`` is registered in the cycle of ``i_sfd``.

Poll outcome and event port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record's ``POLL`` bit is captured with ``i_done`` as ``i_done_poll`` AND
an ending decision of status OK in the same cycle, so a PHR error or any
other outcome can never carry it. The event port has flops of its own
(``poll_event_t``: valid, match, 40-bit timestamp, 12-bit estimate). In the
ending cycle ``c_e`` they load the same next-state values that the record's
timestamp, estimate and ``POLL`` registers take, and in every other cycle they
clear, so ``o_poll`` shows the record's values in ``c_e + 1`` and 0 otherwise.
The event does not look at the record FIFO, which is why a dropped record
still gives one. The timestamp subtraction feeds the record register and the
event flops in parallel, and the ending decision only selects between that
value and 0, so the event adds one AND level after the decision to the
window control's paths.

Assertions check that the event is valid exactly with the record write and
carries the record's timestamp, estimate and ``POLL`` bit, that every field is
0 outside it and after reset, and that a match comes only with an OK record.

SFD limit
~~~~~~~~~

The control keeps ``N + 1040`` registered from the window's ``N``
(``i_acq_symbols``), so at lock it registers ``s = d + N + 1040`` with a
single addition and, one cycle later, ``1016 s - 4`` as
``(s << 10) - (s << 3) - 4``. From the second cycle after lock, in ``SFD``, a
window word whose index is at least that value (the word that holds window
sample ``1016 (d + N + 1040)``) ends the window with SFD_TIMEOUT
in the cycle the word leaves the front, unless ``i_sfd`` comes in the same
cycle. With the front's latency this is three cycles after the ADC word
holding that sample was presented.

Host port (``al_rx_host``)
--------------------------

``al_rx_host`` joins the AHB-Lite slave ``al_ahb_slave``, the same module as
in the transmitter's host port, with the register file ``al_rx_regfile``, the
record FIFO and buffer state ``al_rx_records`` and the two RX buffers
``al_rx_buf``. Each
buffer is an ``al_ram_sp`` of 256 x 32 bits, which maps to the
``fakeram7_256x32`` macro. The deframer writes a buffer through the host
port's write port (``i_wr_en``, ``i_wr_buffer``, ``i_wr_addr[7:0]``,
``i_wr_data[31:0]``) into the window's buffer (``o_buffer`` of the register
file) and finishes before ``i_done``. An assertion checks that it writes only
an owned buffer.

``al_rx_regfile`` decides a start in the data phase of the ``CTRL`` write from
the control's ``o_busy``, its own start pulse still on the way, the owned and
held bits and the staged configuration. A taken start copies the ``W_``
registers into ``o_cfg`` (``rx_cfg_t``) and raises ``o_take`` in the same
cycle, and the buffer is owned from the next cycle. ``al_rx_records`` keeps an
owned and a held bit per buffer. Owned is set by the take and cleared by the
window's record, stored or dropped. Held is set by a stored OK or CRC_ERROR
record and cleared when that record is popped. Assertions check that a buffer
is never owned and held at once and that the held bits equal those recounted
from the stored records. The FIFO has four entries in flops, and a pop and a
write in one cycle both take effect, as in the transmitter's record FIFO.
The interrupt and error registers are the transmitter's ``al_irq_bank`` with
two interrupt bits and six error bits.

The poll filter's registers ``W_POLL``, ``W_POLL_VALUE`` and ``W_POLL_MASK``
are staged in ``rx_cfg_t`` and taken at the start with the rest of the
configuration. Each record entry stores the ``POLL`` bit (``i_rec_poll``)
beside ``HELD``, and ``REC_STATUS`` shows it in bit 6. An assertion checks
that a record written with ``POLL`` set is an OK record that holds its
buffer.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``CTRL`` data phase to ``i_start`` at the control
     - 1
   * - ``CTRL`` data phase to the first possible ``o_rx_en``
     - 5 (``RX_START_LATENCY``)
   * - ADC word to the window word that ends with its last sample
     - 3
   * - ending event to the record write, ``o_unit_abort`` and ``o_rx_en`` low
     - 1
   * - ending event to a readable record and ``o_irq``
     - 2 (``RX_END_LATENCY``)

Top (``al_uwb_rx``)
-------------------

The top joins the host port, the window control, the front and the signal
path with the ports of the receiver's interface specification, and holds no
datapath of its own. The event port ``o_poll_valid``, ``o_poll_match``,
``o_poll_time`` and ``o_poll_cfo`` is driven straight from the window
control's event flops. The file list ``rtl/al_uwb_rx.f`` gives the sources in
compile order, packages first.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
   * - ``al_rx_host``
     - ``al_rx_ctrl``
     - start pulse with the taken start time, timeout, buffer and stop,
       ``rx_lead`` and ``antd`` of the taken configuration
   * - ``al_rx_host``
     - search, acquisition, channel estimate, SFD unit, demodulator, decode
       path
     - the taken configuration (``rx_cfg_t``)
   * - ``al_rx_ctrl``
     - ``al_rx_front``
     - ``o_rx_en`` as the front's arm, and ``T_open``
   * - ``al_rx_front``
     - search, bank, channel estimate, demodulator, control
     - window words, and the origin time to the SFD unit
   * - ``al_rx_search``
     - ``al_rx_acq``
     - search beats and symbol index
   * - ``al_rx_acq``
     - ``al_rx_chest``, ``al_rx_ctrl``
     - lock, lock hypothesis and symbol, and ``d`` for the SFD limit
   * - ``al_rx_chest``
     - bank preamble engine
     - start, base, width, code and stop
   * - ``al_rx_chest``
     - ``al_rx_sfd``
     - the estimate at ``o_est_done``
   * - ``al_rx_sfd``
     - ``al_rx_chest``
     - grid steps and grid stop
   * - ``al_rx_sfd``
     - ``al_rx_demod``, ``al_rx_ctrl``
     - candidates, the SFD hand-over and the stream of every weight load,
       and the SFD and lost events
   * - ``al_rx_demod``
     - bank burst port
     - burst descriptors
   * - bank result stream
     - ``al_rx_chest``, ``al_rx_sfd``, ``al_rx_demod``
     - every group, of which each unit takes the groups it needs
   * - ``al_rx_demod``
     - ``al_rx_decode``
     - soft pairs
   * - ``al_rx_decode``
     - ``al_rx_demod``, ``al_rx_ctrl``, ``al_rx_host``
     - PHR event with the payload's encoder bits, frame event with the poll
       filter's result, and buffer writes
   * - ``al_rx_ctrl``
     - ``al_rx_host``, event port
     - the record with its ``POLL`` bit, and the event

The register file's start pulse also restarts the search and acquisition,
which take the code index, ``N``, ``N_v`` and the threshold in that cycle, and
it opens a frame in the decode path with the window's buffer, symbol length
and burst mode, so the demodulator's first pair after the SFD is pair 0 of the
frame. A start comes at least one cycle after the previous window's
``o_unit_abort``, when the decode path is already idle. The search is
stopped at lock as well, because nothing reads it after that.

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - RS corrections
     - the decode path counts them in 7 bits (at most 104), and the record
       field is 8 bits wide, so the count is zero-extended
   * - SFD phase
     - the SFD unit's signed angle is passed bit for bit as the
       demodulator's phase in turns
   * - antenna delay
     - the SFD unit reports the RMARKER arrival, and the control subtracts
       ``W_ANTD`` when it records the timestamp
   * - end of the frame on air
     - the demodulator's ``o_phr_end`` and ``o_air_end`` go to the control
       unchanged, and the control takes an accepted PHR without payload as
       the frame's end on air and ignores a later ``o_air_end``

Note that a frame without payload learns its end only from the PHR, which is
decoded some 80 cycles after its last chip. The window stays in ``DATA`` until
then, but the control holds an ``i_tx_en`` that rises after the PHR's last
chip until the PHR tells whether a payload follows, so a beacon received in
full is not ended BLOCKED.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ADC word of the frame's last chip to the end of the window, frames
       with payload
     - at most 204 over the 2,119 windows of the release 1.2
       ``test-rx-link`` run, and at most 244 in ``test-rx-top``
       (reset_held_records)
   * - the same, frames without payload
     - 81 measured (``test-rx-top``: phr_only)
   * - ADC word of the frame's last chip to the fall of ``o_rx_en``
     - 5 to 11 with payload, 81 without (phr_only), against the
       specification's ``RX_EN_FALL_MAX``

The top asserts that its outputs are low through reset, that a start meets no
open window and every record closes one, that ``o_rx_en`` is high only in an
open window, that the demodulator and the decode path are idle after the
window's abort and the decode path is idle at a start, that buffer writes go
to the window's buffer, that an SFD comes with a window origin, that a failed
RS block never gives a right FCS, and that neither the bank nor the
demodulator raises its error flag. For the event port it asserts that
``o_poll_valid`` is high exactly in the cycles of a record write, which with
the checks above gives one event per taken start, that ``o_poll_match`` comes
only with an OK record whose ``POLL`` bit is set, and that every event output
is 0 outside ``o_poll_valid``.

Memories
--------

Every memory of more than 4,096 bits, counted over all the banks of that one
memory, is built from the platform's one-port ``fakeram7`` macros behind
``al_ram_sp``. A bank passes its memory's total in ``MEMORY_BITS``, and the
wrapper builds the bank from flops only when that total is 4,096 bits or
less. Otherwise it picks the macro by depth and width (``fakeram7_64x25``,
``fakeram7_64x28`` or ``fakeram7_256x32``) and fills unused data bits with
zeros, and a user whose word is narrower than the macro's pads it itself. The macros have no write mask, so every word is written whole.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Bits
     - Arrangement
     - Macros
   * - chip memory, one per symbol buffer
     - ``al_rx_search``
     - 2 x 7,168
     - a row per chip group (four 14-bit chip sums) at the group's code
       state, in two halves by index bit 6, each row split over two macros by
       offset pair (0 and 1, 2 and 3)
     - 8 ``fakeram7_64x28``
   * - result memory
     - ``al_rx_search``
     - 14,336
     - one 28-bit result a word, a bank per chip offset and half by index
       bit 0
     - 8 ``fakeram7_64x28``
   * - energy memory
     - ``al_rx_acq``
     - 12,192
     - a row per code shift (four 24-bit energies), in two banks by
       code-shift parity, each row split over four macros by offset
     - 8 ``fakeram7_64x25``
   * - RX buffers
     - ``al_rx_buf``
     - 2 x 8,192
     - one 32-bit word a PSDU word
     - 2 ``fakeram7_256x32``
   * - correlation store
     - ``al_rx_chest``
     - 65,536 (57,344 used)
     - 16 symbol slots of 128 taps, one complex correlation (two 14-bit
       parts, padded to 32 bits) a word, a bank per tap modulo 4 and group of
       eight slots, so that a row of four taps reads four banks
     - 8 ``fakeram7_256x32``

The project's simulation models of the macros (``dv/models``) give the read
data in the cycle after the read and hold it until the next access. A write
also drives the read port, with the written word inverted, so that a user
that takes read data after a write fails. A one-port macro cannot read and
write in one cycle, and no user asks it to. The wrapper asserts that the
enable, the write enable and the address of every access are known, because
the macro corrupts its contents otherwise.

Access schedule
~~~~~~~~~~~~~~~

In the table ``c`` is the cycle of the word that holds the last sample of
window symbol ``m``, and ``b`` is the cycle of beat 0 of that symbol's
results at acquisition (``c + 203``). A symbol lasts 406.4 cycles at the
fastest word rate.

.. list-table::
   :header-rows: 1

   * - Memory
     - Writes
     - Reads
   * - chip buffer ``m mod 2``
     - symbol ``m``'s 127 rows, at most one every two cycles, the last in
       ``c + 1``
     - 128 reads in ``c + 2`` to ``c + 129``, each of one address in both
       halves of one offset pair
   * - chip buffer ``(m + 1) mod 2``
     - symbol ``m + 1``'s rows from the word after ``c``
     - none while symbol ``m + 1`` arrives
   * - result memory
     - ``c + 73`` to ``c + 200``, four banks a cycle (two offsets, both
       halves)
     - ``c + 201`` to ``c + 327``, four banks a cycle (all offsets, one half)
   * - energy memory
     - the row of beat ``s`` in ``b + s + 2``, bank ``s mod 2``
     - the row of beat ``s`` in ``b + s + 1``, bank ``s mod 2``
   * - correlation store
     - tap ``t`` of estimate symbol ``m`` (slot ``m mod 16``) in the cycle
       after its bank beat, one word a cycle
     - after the carrier angle, one row of four taps of one slot a cycle,
       the four lane banks of the slot's group

No access collides, for these reasons:

* A chip buffer is written only while its own symbol arrives and read only
  by that symbol's transform, which ends in ``c + 129``. The buffer's next
  rows come with symbol ``m + 2``, more than 400 cycles after ``c``.
* The result memory is written only in transform cycles 71 to 198 and read
  only in 199 to 325, and the next symbol's transform writes it from cycle
  477 at the earliest.
* Acquisition reads the row of a beat in the cycle in which it writes the
  row of the previous beat. Successive beats have code shifts of opposite
  parity, so the two accesses fall in different banks. The search sends the
  beats of a symbol on consecutive cycles.
* The correlation store is written only while the estimate symbols arrive
  and read only after their carrier angle is taken, so no cycle holds both.
  The last 16 of the 25 estimate symbols survive in their slots.

Every bank has an assertion that it is not read and written in one cycle, and
the search asserts that a row is written only with all four chips of its
group. Because each memory keeps today's banks and cycles, the throughput is
unchanged: all 508 hypotheses of every symbol for every code.

Memories in flops
~~~~~~~~~~~~~~~~~

Every other memory of the receiver holds 4,096 bits or less and stays in
flops. The largest are these.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Bits
   * - CIR memory, 4 units of 4 banks of 8 words of 32 bits
     - ``al_rx_chest``
     - 4,096
   * - correlation accumulators and holding registers, 128 complex taps each
     - ``al_rx_corr_bank``
     - 3,584 and 3,584
   * - Viterbi survivor memory
     - ``al_rx_viterbi``
     - 2,688
   * - commutator delay lines, two pipelines of twelve lines each, the
       longest 32 complex words of 8-bit parts
     - ``al_rx_search``
     - 2 x 2,244
   * - carrier-offset state of the 32 span taps: the previous symbol, the
       product sums and the energies, three register arrays
     - ``al_rx_chest``
     - 896, 2,240 and 608
   * - RS decoder banks
     - ``al_rx_rs_dec``
     - 768
   * - record FIFO
     - ``al_rx_records``
     - 388
   * - decode FIFO
     - ``al_rx_decode``
     - 288

The correlation accumulators and holding registers cannot move to macros
without losing throughput, even if they are counted as one memory of 7,168
bits. Up to 20 taps add a term for every sample, which is 50 complex
additions a cycle, and all 128 holding registers load in the cycle of a
symbol's last sample. A macro takes one row a cycle on each port. The
commutator delay lines are read and written once a cycle each and could be
kept in one-read, one-write register files, but no line comes near the
limit.

Size and timing
---------------

``make synth-rx`` synthesizes the whole receiver at the slow corner against
``syn/al_uwb_rx.sdc``, which holds the transmitter's clock, port delays and
load, and writes its netlist and reports to ``$(BUILD)/syn_rx``. The table
gives its figures on release 1.1, with the search's chip and result memories
and acquisition's energy memory in flops, then with those memories in macros
before the synchronisation rework, on release 1.2, which adds the window
sum, its weight reloads and the final first-path decision of the SFD unit,
and with the carrier estimate on the path's taps, its correlation store and
the SFD unit's split into loops, pattern rule and lost-preamble check with
its two-symbol opening.

.. list-table::
   :header-rows: 1

   * - Figure
     - Flop memories (release 1.1)
     - Macros
     - Macros and window sum (release 1.2)
     - Carrier estimate on the path's taps
   * - cells
     - 328,011
     - 176,969
     - 219,473
     - 251,879
   * - registers
     - 82,243
     - 40,678
     - 50,695
     - 57,635
   * - area (um2)
     - 49,070
     - 28,757, of which 2,429 are 26 macros
     - 35,075
     - 42,629, of which 5,181 are 34 macros
   * - worst setup slack (SS)
     - +93.6 ps
     - +104.1 ps
     - +93.1 ps
     - +34.3 ps

On release 1.2 the worst path was the partial product of the channel
estimate's carrier-offset multiplier. Its operands are now split in halves
and its product is registered before the term is added, and the channel
estimate's worst path ends at +92.2 ps, on the refinement's sum in one CIR
lane. The receiver's worst path ends in the SFD unit's lost-preamble check.

Synthesized alone at the slow corner at 399.36 MHz with the transmitter's
constraints (750 ps input delay), before release 1.1, the worst slacks were
127 ps for ``al_rx_front`` and 355 ps for ``al_rx_host``. No make target
synthesizes a unit alone, so these two figures are not repeated. The window control registers ``i_time`` before every compare
and keeps each 40-bit sum of its references to one addition a cycle, so none
of its paths is among the late ones in the receiver's synthesis.
