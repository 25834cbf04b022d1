Pulse shapes
============

The shaper holds two pulse shapes, selected per frame by ``D_SHAPE.SHAPE``.
Shape 0 is a root-raised-cosine pulse with a roll-off of 0.5 at the chip
period of 2.003 ns (4 samples), the usual pulse for a 499.2 MHz UWB channel.
Shape 1 is a Gaussian pulse with a standard deviation of 1.8 samples
(0.90 ns). It is smoother and narrower in frequency, has no time sidelobes,
and has a lower out-of-band level.

Both pulses are centred on sample 15 of the 32-tap window and are cut to
plus or minus 12 samples (3 chips) around that centre, so every phase holds
the whole pulse. The root-raised-cosine is tapered by a Kaiser window with
beta 2 over that span. The Gaussian needs no taper because it has fallen
below 1e-9 at the edges.

Coefficients
------------

With ``h`` the pulse of a shape, scaled to a peak of 1, the ROM holds

``C[shape][p][j] = round(SCALE[shape] * h(j - p/16))``

where ``t`` in ``h(t)`` counts samples from tap 0 of a chip at phase 0. A chip
at phase ``p`` therefore lies ``p/16`` sample after its tap-0 sample.

.. list-table::
   :header-rows: 1

   * - Shape
     - Pulse
     - ``SCALE``
     - Largest ``|A|``
     - Largest sample at gain 63
   * - 0
     - root-raised-cosine, roll-off 0.5, Kaiser beta 2
     - 417
     - 511
     - 126
   * - 1
     - Gaussian, sigma 1.8 samples
     - 436
     - 510
     - 126

The largest ``|A|`` is the largest sum of ``|C|`` over one polyphase set
(taps ``r``, ``r+4``, ..., ``r+28`` of one phase), which is the largest
accumulator that any chip pattern can produce. Gain 63 takes an accumulator
of up to 518 to a sample no larger than 127, so no chip pattern saturates at
any gain. The output clamp is kept because the interface specification
defines it, but the table never reaches it.

Each ``SCALE`` lies a little below its clipping limit (422 and 442). In
sparse sections every pulse repeats the same rounding errors, so their SQNR
moves by about 1 dB between neighbouring scales. The two values were picked
in that range by measuring the worst section.

Generated files
---------------

``rtl/gen/gen_coef_rom.py`` writes the ROM module ``rtl/al_coef_rom.sv`` and
the table ``dv/tests/cases/coef_rom.txt`` that the reference model and the
testbenches read. The generator needs only NumPy. You can regenerate both
files with ``make coef-rom``. Never edit either file by hand.

The table file has a comment header (lines starting with ``#``) and then one
coefficient per line as ``shape phase tap value``, with the value a signed
decimal.

The module ``gen_coef_rom`` can be imported from Python. ``pulse(shape, t)``
returns the double-precision pulse of unit peak, ``SCALE`` the two scales, and
``ideal_table()`` the unrounded coefficients. The SQNR measurements build
their double-precision model from these.

Measured figures
----------------

``make test-pulses`` measures the table at gain 63 against a double-precision
model of the same pulses (unrounded coefficients and no output rounding). It
runs each section type over 1,000 symbols at every one of the 16 phases and
reports the worst and best phase. The preamble is one pulse every 16 samples
with m-sequence polarity. The STS has one pulse of random polarity every 32
samples. The 62.4 MHz data mode has bursts of 16 chips in 128-chip symbols,
and the 124.8 MHz mode bursts of 8 chips in 32-chip symbols. The frame is a
64-symbol preamble, the SFD and 1,000 data symbols of the 62.4 MHz mode. The
target is at least 40 dB in every case.

.. list-table:: SQNR at gain 63, worst to best phase (dB)
   :header-rows: 1

   * - Section
     - Shape 0
     - Shape 1
   * - preamble
     - 41.82 to 44.58
     - 44.29 to 48.73
   * - STS
     - 41.51 to 42.52
     - 44.29 to 48.73
   * - data, 62.4 MHz
     - 46.99 to 48.26
     - 47.49 to 50.16
   * - data, 124.8 MHz
     - 46.40 to 47.50
     - 47.47 to 50.01
   * - frame
     - 44.41 to 46.20
     - 46.36 to 49.58

The sparse sections measure lowest because the output rounding adds about the
same noise to every sample near a pulse, while the signal power falls with the
pulse rate.

The same target computes the spectrum of every phase's taps with SciPy and
compares it with the spectrum of the continuous pulse. The design value of
the -10 dB bandwidth is that of the pulse without its window. Every phase
must come within 3% of it, and the table's response must stay within 0.2 dB
of the continuous pulse wherever that is above -20 dB.

.. list-table:: -10 dB bandwidth (MHz)
   :header-rows: 1

   * - Shape
     - Design
     - Continuous pulse
     - Table, 16 phases
     - Largest in-band deviation
   * - 0
     - 646.5
     - 643.0
     - 642.4 to 643.8
     - 0.16 dB
   * - 1
     - 535.8
     - 535.8
     - 535.2 to 535.9
     - 0.06 dB

The bandwidths are two-sided, as seen after up-conversion. Both pulses have
more than the 500 MHz that makes a signal ultra-wideband, and shape 0 stays
inside the 650 MHz at which the usual transmit mask of a 499.2 MHz channel
falls to -10 dB.
