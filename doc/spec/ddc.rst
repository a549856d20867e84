Back end
========

``lbf_ddc`` takes the four compressed RF beams of each line one sample per period, applies
the depth gain of the line's bank, mixes every beam to complex baseband with a quadrature
NCO and decimates by 2, 4 or 8 through a chain of three halfband stages. The result is
rounded and saturated to 16-bit I and Q per beam.

Every line is processed as if it were zero-padded at both ends. Lines can follow each
other with no idle period between them, so the halfband stages never flush. A tap that
would reach into the neighbouring line is masked to zero instead, and the latency is the
same for every decimation.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``tick_next_i``
     - in
     - the value of ``tb_i.tick`` in the next cycle
   * - ``desc_i[NUM_SLOTS]``
     - in
     - descriptors, read by the slot of the sample
   * - ``bank_regs_i[NUM_BANKS]``, ``gain_i[NUM_BANKS]``
     - in
     - ``NCO_STEP``, ``OUTPUT_SHIFT`` and the 64-entry gain table of each bank
   * - ``rf_valid_i``, ``rf_tag_i``, ``rf_beam_i``
     - in
     - RF sample n (``rf_tag_i.index``) of a line, four signed 24-bit beams
   * - ``iq_valid_o``, ``iq_tag_o``, ``iq_o``
     - out
     - output sample m of a line, I and Q of four beams
   * - ``iq_sat_o``
     - out
     - valid with ``iq_valid_o``, high when any of the eight outputs saturated

Bank values
-----------

The line's ``bank`` field selects ``gain_i`` and ``bank_regs_i``. A line of the self-test
bank (``BANK_SELFTEST``) uses fixed values instead: every gain entry 0x1000 (1.0),
``NCO_STEP`` 0 and ``OUTPUT_SHIFT`` 8. The values are read while the line passes, which is
safe because a bank is never written while a line that uses it is in flight.

Arithmetic
----------

All arithmetic is two's complement. ``>>`` is an arithmetic right shift, which rounds
towards minus infinity. The same steps apply to each beam b of RF sample n, x = beam b.

Depth gain
~~~~~~~~~~

The 64 gain entries G[0] to G[63] (u4.12) are spread over the line in segments of 128
samples. With k = n >> 7 and f = n mod 128,

* g(n) = G[k] + ((((G[k+1] - G[k]) * f) + 64) >> 7) for k < 63,
* g(n) = G[63] for k = 63.

g(n) always lies between G[k] and G[k+1], so it stays a 16-bit unsigned value. It is the
straight line through the entries, rounded to the nearest code.
The gained sample is a = (x * g(n) + 2^11) >> 12. It fits 28 bits without saturation.

NCO
~~~

The phase of sample n is p(n) = (n * ``NCO_STEP``) mod 2^16, so it restarts at every line.
It is split into a 12-bit table phase u and a signed residue d:

* u = ((p(n) + 8) >> 4) mod 4,096,
* d = ((p(n) + 8) mod 16) - 8, in [-8, 7].

The table holds the quarter wave Q[i] = round(32,767 sin(2 pi i / 4,096)) for i = 0 to
1,024 (round half away from zero). With quadrant q = u >> 10 and r = u mod 1,024:

.. list-table::
   :header-rows: 1

   * - q
     - S(u)
   * - 0
     - Q[r]
   * - 1
     - Q[1,024 - r]
   * - 2
     - -Q[r]
   * - 3
     - -Q[1,024 - r]

and C(u) = S((u + 1,024) mod 4,096). The residue d is worth 2 pi d / 2^16 radians, and a
first-order correction brings the table values to the full 16-bit phase. With the slope
K[d] = round(512 pi d) (K[-8] = -12,868, K[-1] = -1,608, K[1] = 1,608, K[7] = 11,259):

* sin(n) = S(u) + ((C(u) * K[d] + 2^23) >> 24),
* cos(n) = C(u) - ((S(u) * K[d] + 2^23) >> 24).

Both stay within [-32,767, 32,767] for every phase. Over all 65,536 phases their error
against 32,767 sin and 32,767 cos of 2 pi p / 2^16 is at most 0.99 LSB and 0.41 LSB RMS
(95.1 dB below the amplitude), against 25.6 LSB and 10.3 LSB RMS for the table alone.
The quarter wave and K are the generated package ``lbf_ddc_table_pkg``, written by
``rtl/gen/lbf_ddc_tables.py``.

Mixing
~~~~~~

The baseband sample is (a cos - j a sin), rounded back to 28 bits:

* i1 = (a * cos(n) + 2^14) >> 15,
* q1 = (a * (-sin(n)) + 2^14) >> 15.

Both fit 28 bits without saturation.

Halfband stages
~~~~~~~~~~~~~~~

All three stages use the same 19-tap equiripple halfband filter, with integer coefficients
over 2^16. The taps at even offsets other than 0 are zero, and the odd taps sum to 2^14,
so the DC gain is exactly 1:

.. list-table::
   :header-rows: 1

   * - Tap offset j
     - 0
     - ±1
     - ±3
     - ±5
     - ±7
     - ±9
     - ±2, ±4, ±6, ±8
   * - h[j]
     - 32,768
     - 20,169
     - -5,108
     - 1,716
     - -466
     - 73
     - 0

The taps are constants of ``lbf_ddc_table_pkg``, and its generator checks them against
the stopband and ripple of the next section.

Stage s (s = 1, 2, 3) works on the sequence v[k] of its input, which is the mixer output
for stage 1 and the output of stage s - 1 otherwise. I and Q of each beam are filtered
separately. The stage filters when the line's decimation is at least 2^s (decimation code
at least s) and passes its input through otherwise.

* Filtering: w[m] = (sum over j of h[j] v[2m - j] + 2^15) >> 16, for m = 0 to K/2 - 1,
  where K is the stage's input count and v[k] = 0 for k < 0 and k >= K.
* Passing: w[k] = v[k].

The sum of the tap magnitudes is 1.34, so the stage output grows by one bit (29, 30 and
31 bits) and nothing saturates inside the chain. Output m of the line is y[m] = w3[m], and
it belongs to RF sample dec * m: the filters are centred and the chain keeps the
even-indexed sample of every decimating stage.

Frequency response
~~~~~~~~~~~~~~~~~~

The passband is |f| <= fs_out / 4, half of the output rate fs_out = 32 MSa/s / dec. The
figures below are computed from the integer coefficients and checked by ``ddc_response``.
Alias rejection is the energy of every input band that folds onto a passband frequency,
summed over the bands, relative to the gain at that frequency, at the worst passband
frequency.

.. list-table::
   :header-rows: 1

   * - Decimation
     - Passband ripple
     - Alias rejection over the passband
     - Required
   * - 2
     - ±0.0005 dB
     - 85.4 dB
     - 75 dB
   * - 4
     - ±0.0006 dB
     - 83.7 dB
     - 75 dB
   * - 8
     - -0.0008 dB to +0.0001 dB
     - 82.5 dB
     - 75 dB

One stage alone attenuates 0.375 to 0.5 of its input rate by at least 85.4 dB. The 75 dB
requirement keeps folded energy 9 dB below the 66 dB floor of the numerical target.

Output
~~~~~~

With S = ``OUTPUT_SHIFT``, each of the eight values y becomes

* o = y for S = 0,
* o = (y + 2^(S - 1)) >> S for S = 1 to 15,

saturated to [-32,768, 32,767]. ``iq_sat_o`` is high when any of the eight values was
saturated.

Output stream
-------------

The output of a line with decimation dec and N samples has M = N / dec samples.
``iq_tag_o`` carries the slot, index m, ``first`` for m = 0 and ``last`` for m = M - 1.
Like every period-rate stream, ``iq_valid_o`` is high in the first cycle of a period and
the data holds for the period.

If RF sample 0 of the line entered in period t0, output m leaves in period
t0 + dec * m + 72. The 72 periods are the same for every decimation, so a line's output
never overtakes the previous line's. Because RF samples of a line are contiguous, the
outputs of a line are spaced exactly dec periods apart. With the framer timing of
:doc:`framer`, output m of a line fired in period F leaves in period
F + L_MAX + C + 537 + D + dec * m, with C = K + CAS_LEAD the cascade delay.

Reset
-----

Reset clears the tick copies, the valid bits of every pipeline step, centre-delay position
and tap-ring slot, the line parity and the output port. Outputs of lines in flight
that are due from the reset on are lost, outputs before it are unaffected, and a line may
send its first sample in the first cycle after the reset ends. Data registers and the
centre-delay RAMs are not reset, because no tap is used without its valid bit.

Implementation
--------------

Stage s splits its input by role. A filtered output at an even centre c reads the centre
and the odd-index samples c - 9 to c + 9 of its line, and no even-index sample other than
the centre. We therefore keep two stores per stage.

* The centre delay holds every input sample for 9 x 2^(s-1) periods, the time from its
  arrival to its turn as the centre, so a sample reaches the centre a fixed time after it
  enters and the filter output needs no flush. It is a two-port RAM behind
  ``lbf_sram_2p``, one row per period and channel half. A period writes channels 0 to 3
  with the tag in its tick cycle and channels 4 to 7 with the tag in the next cycle. The
  two halves of the sample due at the centre are read one cycle ahead of their use and
  registered, because the macro output arrives about 5.3 ns into the cycle at the slow
  corner. The valid and line parity bits of the positions up to the centre stay in flops,
  since reset clears them.
* The tap ring holds the odd-index samples of the lines that the stage filters, 16 slots
  of flops addressed by index bits 4 to 1. A slot also keeps index bit 5, the line parity
  and the ``last`` flag. The tap c + o (o odd, |o| <= 9) is used when its slot has been
  written, its parity is the centre's, its bit 5 is that of c + o, and c + o >= 0. A tap
  past the line end finds the sample 32 indices back in its slot and is rejected by bit 5.
  The ``last`` flag of tap c + 1 gives the ``last`` flag of the decimated output.

Within a line, a slot is rewritten 32 S periods after it was written (S = 2^(s-1)), and
its last use is 18 S periods after. Across a line boundary, the last output of a line of
K stage inputs reads the slots of indices K - 11 to K - 1, while the next line has written
at most indices 1 to 7 by then. Lines are a multiple of 128 samples, so K is a multiple of
32 at every stage and the two sets of slots (10 to 15 and 0 to 3) never meet. An assertion
checks the line length of every filtered line at the stage input.

.. list-table:: Storage per stage
   :header-rows: 1

   * - Stage
     - Centre delay (rows x bits)
     - Macros
     - Tap ring (flops)
   * - 1
     - 32 x 129
     - four 256x32 and one 256x8 two-port
     - 16 x 8 x 28 data, 64 control
   * - 2
     - 64 x 133
     - four 256x32 and one 256x8 two-port
     - 16 x 8 x 29 data, 64 control
   * - 3
     - 128 x 137
     - four 256x32 and one 256x16 two-port
     - 16 x 8 x 30 data, 64 control

The smallest shape of the RAM wrappers has 256 rows, so the centre delays fill an eighth
to a half of their macros.

The gain and mixing unit, each halfband stage and the output rounding run on their own
registered copy of the tick, loaded from ``tick_next_i``. The tick of a stage selects the
channel half of every tap and enables most of its registers, so a copy per unit keeps the
block's tick net to a few flops and starts each of these trees at a clock edge. Each copy
is in its own module, so the synthesis flow, which keeps the hierarchy, does not merge
them.

The gain and mixer multipliers are shared between beams 0 and 1 in one cycle and beams 2
and 3 in the next. Each halfband stage has constant multipliers for four of its eight
I/Q channels and serves beams 0 and 1 in the second cycle of a period and beams 2 and 3
in the next first cycle. The NCO computes its correction in the first cycle of the period
after the table read.

.. list-table:: Latency, in periods after the RF sample arrives
   :header-rows: 1

   * - Step
     - Enters at
   * - stage 1 centre delay and tap ring
     - 2
   * - stage 2 centre delay and tap ring
     - 13 (centre of stage 1 at 11)
   * - stage 3 centre delay and tap ring
     - 33 (centre of stage 2 at 31)
   * - output register
     - 72 (centre of stage 3 at 69, rounding at 71)

Error budget
------------

We measure the error of each stage alone at the measurement point of
:doc:`../specification` (full-scale echo of 2^23 - 1 at the beam sums). The stage runs in
fixed point and in double precision on the same input, rounded to integers, and every
other stage is exact. The error power is referred to the 16-bit output and given below the
peak power of the compressed echo, for the worst beam. The stage models are the bit-exact
models that ``fft_unit``, ``specfilt_unit``, ``pulse_chain`` and the ``ddc_*`` tests check
against the RTL. The whole figure is measured on the RTL output: the compressed RF of the
bit-exact models goes through ``lbf_ddc`` and is compared with the double-precision chain.

.. list-table:: Error power below the compressed peak, dB (``ddc_accuracy``)
   :header-rows: 1

   * - Stage
     - Decimation 2
     - Decimation 4
     - Decimation 8
   * - forward FFT
     - 120.2
     - 119.4
     - 119.3
   * - spectral filter (16-bit coefficients, output rounding)
     - 95.9
     - 95.2
     - 95.2
   * - inverse FFT
     - 113.0
     - 113.6
     - 114.7
   * - depth gain
     - 108.2
     - 107.8
     - 107.9
   * - NCO and mixing
     - 113.5
     - 113.2
     - 113.3
   * - halfband stage 1
     - 142.1
     - 144.5
     - 147.3
   * - halfband stage 2
     -
     - 141.2
     - 144.5
   * - halfband stage 3
     -
     -
     - 142.7
   * - output rounding
     - 104.8
     - 103.4
     - 105.3
   * - sum of the stages
     - 95.0
     - 94.2
     - 94.4
   * - whole chain on the RTL I/Q
     - 94.6
     - 93.3
     - 94.0

The target is at least 66 dB. The spectral filter sets the floor, through the 16-bit
rounding of the coefficients. The stage errors add as powers within 0.4 dB of the measured
whole.

The figure depends on the echo level. Errors of the FFTs and of the output rounding have a
fixed size, so they grow relative to the peak as the echo falls, while those of the
coefficients, the gain and the NCO scale with the signal. Through the front end a full-scale
echo reaches beam sums of at most 655,350 at 16 channels and 5,242,800 at 128 channels.
``ddc_accuracy`` also runs the echo at 655,350 with ``OUTPUT_SHIFT`` 3 and measures 93.7,
93.6 and 93.4 dB at decimation 2, 4 and 8 on the RTL I/Q. The top-level tests measure the
echo through the front end.

The NCO output amplitude is 32,767 / 32,768 of the ideal mix, a gain error 90.3 dB below
the signal that ``ddc_nco`` sees together with the phase error and the output rounding.

Verification
------------

The unit testbench ``dv/unit/ddc/tb_ddc.sv`` drives lines of four beams, from its own
sequence or from a stimulus file, and logs every output with its period.
``dv/unit/ddc/check_ddc.py`` holds the NumPy model of this section and checks every output
bit for bit, with its timing, tags and saturation flag.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``ddc_lines``, ``ddc_lines_reseed``
     - lines back to back and with one-sample gaps, decimation 8 then 2 with no gap, both
       banks and the self-test bank, random gain tables, NCO steps and shifts, saturating
       noise, and a reset in mid-line with two lines in flight followed by a line in the
       first cycle after it
   * - ``ddc_response``
     - tones at 0.031, 0.125 and 0.234 of the output rate in the passband, and tones in
       every alias band that fold onto the same frequencies, at decimation 2, 4 and 8.
       The passband gain must lie within ±0.001 dB and every alias be at least 75 dB down.
   * - ``ddc_nco``
     - DC on the four beams at decimation 2 and six NCO steps (positive and negative
       frequencies, odd residues), against the ideal mix through the exact halfband over
       the middle 256 outputs. The error power must be at least 85 dB below the tone.
       Measured 88.1 to 88.6 dB. The model with the table alone (no correction) gives
       68.2 to 75.0 dB on the same lines.
   * - ``ddc_accuracy``
     - the measurement of :doc:`../specification` at decimation 2, 4 and 8 on the RTL,
       at least 66 dB, at the back-end full scale with the error budget above, and at the
       16-channel front-end full scale
   * - ``ddc_accuracy_macros``
     - ``ddc_accuracy`` with the centre delays on the SG13G2 two-port SRAM models
   * - ``backend_chain``, ``backend_order``
     - the back end behind the framer and the FFTs, line order and output timing, and a
       self-test line between bus lines, checked on the packer's signature port

Results of ``ddc_response``:

.. list-table::
   :header-rows: 1

   * - Decimation
     - Passband gain at the test tones
     - Worst alias rejection at the test tones
   * - 2
     - -0.00048 to +0.00003 dB
     - 87.5 dB
   * - 4
     - -0.00051 to +0.00015 dB
     - 86.9 dB
   * - 8
     - -0.00054 to -0.00023 dB
     - 87.0 dB
