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

* g(n) = G[k] + (((G[k+1] - G[k]) * f) >> 7) for k < 63,
* g(n) = G[63] for k = 63.

g(n) always lies between G[k] and G[k+1], so it stays a 16-bit unsigned value.
The gained sample is a = (x * g(n) + 2^11) >> 12. It fits 28 bits without saturation.

NCO
~~~

The phase of sample n is p(n) = (n * ``NCO_STEP``) mod 2^16, so it restarts at every line.
It is quantized to 12 bits with rounding, u = ((p(n) + 8) >> 4) mod 4,096.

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

and C(u) = S((u + 1,024) mod 4,096). The table is the generated package
``lbf_ddc_table_pkg``, written by ``rtl/gen/lbf_ddc_tables.py``.

Mixing
~~~~~~

The baseband sample is (a cos - j a sin), rounded back to 28 bits:

* i1 = (a * C(u) + 2^14) >> 15,
* q1 = (a * (-S(u)) + 2^14) >> 15.

Both fit 28 bits without saturation.

Halfband stages
~~~~~~~~~~~~~~~

All three stages use the same 11-tap maximally flat halfband filter, with integer
coefficients over 512:

.. list-table::
   :header-rows: 1

   * - Tap offset j
     - 0
     - ±1
     - ±2, ±4
     - ±3
     - ±5
   * - h[j]
     - 256
     - 150
     - 0
     - -25
     - 3

Stage s (s = 1, 2, 3) works on the sequence v[k] of its input, which is the mixer output
for stage 1 and the output of stage s - 1 otherwise. I and Q of each beam are filtered
separately. The stage filters when the line's decimation is at least 2^s (decimation code
at least s) and passes its input through otherwise.

* Filtering: w[m] = (sum over j of h[j] v[2m - j] + 256) >> 9, for m = 0 to K/2 - 1,
  where K is the stage's input count and v[k] = 0 for k < 0 and k >= K.
* Passing: w[k] = v[k].

The stage output grows by one bit (29, 30 and 31 bits), so nothing saturates inside the
chain. Output m of the line is y[m] = w3[m], and it belongs to RF sample dec * m: the
filters are centred and the chain keeps the even-indexed sample of every decimating stage.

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
t0 + dec * m + 41. The 41 periods are the same for every decimation, so a line's output
never overtakes the previous line's. Because RF samples of a line are contiguous, the
outputs of a line are spaced exactly dec periods apart. With the framer timing of
:doc:`framer`, output m of a line fired in period F leaves in period
F + L_MAX + 506 + D + dec * m.

Implementation
--------------

We keep each stage as a shift register that advances once per period, whether or not a
sample arrives. Stage s has 10 x 2^(s-1) + 1 positions and taps every 2^(s-1) positions
around its centre, so a sample reaches the centre a fixed time after it enters and the
filter output needs no flush. Every position carries a valid bit and a line parity bit
that flips at each line's first sample. A tap is used only when its position is valid and
has the centre's parity, which implements the zero padding at both line ends. A stage
that passes its input takes the centre position, which gives the same delay as filtering.

The gain and mixer multipliers are shared between beams 0 and 1 in one cycle and beams 2
and 3 in the next. The halfband coefficients are constants, so their products are
shift-and-add networks.

.. list-table:: Latency, in periods after the RF sample arrives
   :header-rows: 1

   * - Step
     - Enters at
   * - stage 1 shift register
     - 2
   * - stage 2 shift register
     - 8 (centre at 7)
   * - stage 3 shift register
     - 19 (centre of stage 2 at 18)
   * - output register
     - 41 (centre of stage 3 at 39, rounding at 40)
