Delay generator
===============

``lbf_delaygen`` gives every channel-beam its read position for every output sample of a
line, as a window base per channel and a tap selection per channel-beam. The delays are
exact geometric delays rounded to 1/16 sample. We get them from an integer recursion on
the squared receive distance, checked each period against a small set of candidates, so
there is no delay table, no divider and no square root per channel. A line initializer
shared by all channels computes every channel-beam's start state with four pipelined
square roots before the line starts.

For channel c, beam b and output sample n the read position relative to the fire, in
samples, is

    p = t0 + r + sqrt(S),  r = r0 + n / 2,  S = |O_b - E_c|^2 + 2 r u_b . (O_b - E_c) + r^2

with t0 the transmit offset, O_b the beam origin and u_b = (sin, cos) the beam direction
from the line's scan entry (``desc.entry``), E_c the element position from the element
table of the line's bank and r0 the bank's ``START_DEPTH``. Linear, steered, phased and
convex geometry all use this one formula with different tables.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 70

   * - Port
     - Dir
     - Description
   * - ``tb_i``
     - in
     - time base, ``tick`` in the first cycle of every period
   * - ``tick_next_i``
     - in
     - the value ``tb_i.tick`` takes in the next cycle (the input of the tick register)
   * - ``slot_valid_i``, ``desc_i``
     - in
     - descriptor slots, read by slot while a line is in the delay generator
   * - ``admit_valid_i``, ``admit_slot_i``
     - in
     - one-cycle pulse for every admitted line, in fire order
   * - ``elem_i[bank][c]``, ``bank_regs_i[bank]``
     - in
     - element table and ``START_DEPTH`` of the line's bank
   * - ``dg_fill_o``
     - out
     - window fill before sample 0 of a line
   * - ``dg_valid_o``
     - out
     - output sample valid, tick cycle only
   * - ``dg_tag_o``
     - out
     - slot, sample index n, first (n = 0) and last (n = N - 1)
   * - ``dg_base_o[c]``
     - out
     - window base of channel c, period number modulo 2^15 (``BASE_W``)
   * - ``dg_tap_o[c][b]``
     - out
     - ``{mute, offset, phase}`` of channel-beam (c, b)
   * - ``dg_trk_fault_o``
     - out
     - a channel-beam faulted at this sample

All outputs change only in the first cycle of a period and hold for both cycles.

Integer form
------------

All geometry is in sample units, one sample being the path sound travels in one sample
period. We work with the raw field codes:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Field
     - Unit
   * - T
     - ``desc.entry.t0``, signed
     - 1/16 sample
   * - Ox_b, Oz_b
     - ``desc.entry.beam[b].origin``, signed
     - 1/16 sample
   * - s_b, k_b
     - ``sin_theta``, ``cos_theta``, signed
     - 2^-30
   * - Ex_c, Ez_c
     - ``elem_i[desc.bank][c]``, signed
     - 1/16 sample
   * - R0
     - ``bank_regs_i[desc.bank].start_depth``, unsigned
     - 1/2 sample

A line of the self-test bank (``BANK_SELFTEST``) uses built-in values instead of the two
tables: Ex_c = 48 (2 (c mod 16) - 15), Ez_c = 0 and R0 = 32 (16 samples). Every group of
16 channels sits on the same 6-sample pitch centred on x = 0, so the self-test line has the
same delays in every build.

For each channel-beam the line constants are

* Dx = Ox_b - Ex_c and Dz = Oz_b - Ez_c (17 bits),
* W = s_b Dx + k_b Dz (exact, 48 bits signed),
* P = floor((W + 2^21) / 2^22), the projection rounded half up,

and for sample n, with R = R0 + n (twice the depth r),

    Z(n) = 16 (Dx^2 + Dz^2) + P R + 1024 R^2.

With the unrounded projection and a direction of unit length Z would be exactly 4096 S.

Beam directions
~~~~~~~~~~~~~~~

The codes of a beam are a unit vector only to their rounding, and the reference for the
delay is the geometry of the codes' angle, atan2(s_b, k_b). For every beam the line
initializer forms

    M_b = s_b^2 + k_b^2 - 2^60

exactly. A beam with abs(M_b) <= 2^33 is a unit direction. Codes rounded to nearest from
any angle give abs(M_b) < 2^31, so they always pass. Every channel-beam of a beam that is
not a unit direction is faulted from sample 0 and starts with Q(0) = 0, v(0) = 0 and
e(0) = 0, so its delay q(0) = T + 8 R0 is known whatever its codes. It is muted for the
whole line and counted (Faults below).

Error budget
~~~~~~~~~~~~

The requirement allows 1/32 + 1/512 sample. Rounding q to the 1/16-sample grid takes
1/32, and the margin of 1/512 = 2^-9 sample covers two further errors. We bound both for
steering up to 45 degrees with the elements on or behind the line of the beam origins
(flat and convex arrays), where sqrt(S) >= r cos 45 degrees, at every position code and
every depth that a line can reach.

* Projection rounding. The error of P is at most R / 2 in Z, which moves sqrt(S) by at
  most (r / sqrt(S)) 2^-13 samples, below 2^-12.5 samples.
* Direction norm. A unit direction has length 1 + eps with abs(eps) <= 2^-28. The
  computed S then differs from that of the codes' angle by 2 r eps u.D, which moves
  sqrt(S) by at most r abs(eps) |D| / sqrt(S) <= sqrt(2) abs(eps) |D|. The position
  fields give |D| <= sqrt(2) 4,096 samples, so this is at most 2^-15 samples, whatever
  the depth.

Together they stay below 2^-12.2 samples, one eighth of the margin. The earlier s1.20
codes had abs(eps) up to about 2^-20.5, which reached 0.0055 sample at the largest
distances and broke the bound.

The applied delay on the 1/16-sample grid is

    q(n) = T + 8 R + Q(n),  Q(n) = floor((isqrt(Z(n)) + 2) / 4)

where isqrt is the integer square root (largest y with y^2 <= Z). Q(n) is sqrt(Z) / 4
rounded half up, and since T + 8 R is an integer, q = round(16 p) with ties rounded up
(to the later sample). Equivalently Q is the integer with

    4 (2 Q - 1)^2 <= Z(n) < 4 (2 Q + 1)^2.

A legal line keeps 4 <= sqrt(S) < 8,192 samples for every channel-beam and sample. Z(n)
differs from 4096 S by at most R / 2 <= 6,143, so Z(n) < 2^38 + 6,143 and Q(n) lies in
[61, 2^17]. Q(n) reaches 2^17 for a path in [8,191.97, 8,192).

Recursion
---------

Z is quadratic in n with a constant second difference:

    Z(n + 1) = Z(n) + P + K(n),  K(n) = 2048 R + 1024,  K(n + 1) = K(n) + 2048.

K(n) is common to every channel-beam of the line. Each channel-beam keeps

* its delay q(n), 20 bits signed, from which Q(n) = q(n) - T - 8 R is recovered with the
  common term T + 8 R,
* the last step v(n) = Q(n) - Q(n - 1), in [-8, 8],
* the residual e(n) = Z(n) - 16 Q(n)^2,
* P and a sticky fault bit.

The residual replaces Z so that the datapath is 28 bits wide instead of 38. e, P, K and
the value d below are kept as 28-bit two's complement numbers, wrapping modulo 2^28. For a
channel-beam that has not faulted the true values never reach the wrap.

The step from n to n + 1 predicts Qp = Q(n) + v(n) and forms

    d = e(n) + P + K(n) - 16 v (2 Q(n) + v)   (= Z(n + 1) - 16 Qp^2, wrapped)

The candidates are Qp + j for j = -2 to 2, limited to -8 <= v + j <= 8 (a q-step of 0 to
16). With the thresholds

    T_j = 16 Qp (2 j - 1) + 4 (2 j - 1)^2,  j = -2 to 3

candidate j is the rounded root exactly when T_j <= d < T_(j+1). The thresholds rise with
j for Qp >= 3, and the compares are exact. Let j_lo and j_hi be the lowest and highest
allowed j. The tracker takes

    j = (number of j' in -1 to 2 with d >= T_j') - 2, clamped to [j_lo, j_hi]

and records a fault when d < T_(j_lo) (the step is below the candidates) or
d >= T_(j_hi + 1) (above them). Without a fault this j is the candidate that brackets d,
and with one it is the nearest allowed candidate. The tracker also records a fault when
the new root Qp + j exceeds 2^17, that is for a path beyond the legal range (about
8,192.03 samples or more). Without a step fault, Qp + j > 2^17 holds exactly when
d >= T_J with J = 2^17 + 1 - Qp, for J from -2 to 2, always for a smaller J and never for
a larger one, so this limit takes one of the compares above.

Then Q(n + 1) = Qp + j, v(n + 1) = v + j and
e(n + 1) = d - 32 j Qp - 16 j^2. In terms of q, the candidates are q + v' - 2 to
q + v' + 2 with v' = v + 8 the last q-step.

Faults
~~~~~~

A fault is sticky. From the sample at which a channel-beam faults to the end of the line
it is muted, its state holds (the step that finds the fault writes only the fault bit,
so q, v, e and P keep the values of the last good sample), and it takes no part in the
window base of its channel. No root, position or base of a faulted channel-beam can wrap,
whatever the codes of the line, and the other beams of the channel keep their exact
delays. A held position advances by 0 samples, which the invariant allows.

Word widths
~~~~~~~~~~~

The state of a channel-beam is 82 bits (q 20, v 5, e 28, P 28 and the fault bit), and
every field is as narrow as its range allows.

* Before its first fault a channel-beam has Q <= 2^17 and Qp = Q + v <= 2^17 + 8. The
  tracker forms Q and Qp as 19 bits signed and the span 2 Q + v <= 2^18 + 8 as 20 bits
  signed.
* Then 4 (2 Q - 1)^2 <= Z < 4 (2 Q + 1)^2, so |e| < 16 Q + 4 <= 2^21 + 4.
* If the rounded root moves by j from the prediction, d = e(n + 1) + 32 j Qp + 16 j^2.
  The true step and the predicted step both lie in [-8, 8], so |j| <= 16 and
  |d| < 2^21 + 4 + 2^26 + 2^12 + 2^12 < 2^27. The 28-bit d therefore never wraps before
  the first fault, and a step outside the candidates is always detected. 25 bits would
  hold the candidates themselves but would let a jump of 4 or more alias into them.
* The compares add at most 80 Qp <= 80 (2^17 + 8) < 2^24 to d, so they are 29 bits wide.
* P and K are needed only modulo 2^28, because they enter d by addition alone. P itself
  stays below 2^25 in magnitude, so the initializer's 28-bit P is also exact for Z(0).
* q = T + 8 R + Q with -2^15 <= T < 2^15, 8 R < 2^17 and Q <= 2^17 lies in
  [-2^15, 2^18 + 2^15), and v in [-8, 8] needs 5 bits.
* After a fault the state holds, so q stays at its last good value in
  [-2^15, 2^18 + 2^15), and the prediction Q = q - T - 8 R formed from it falls by 8 per
  sample from at most 2^17 + 8 and is read only under the fault bit. With unit beam
  directions the start path is below 7,841 samples, so Q(0) < 2^17. A channel-beam of a
  beam that is not a unit direction starts at Q(0) = 0.
* The check of the beam directions takes s_b^2 + k_b^2 as 64 bits unsigned (each square
  is at most 2^62) and M_b as 65 bits signed. The initializer compares the sum with
  2^60 - 2^33 and 2^60 + 2^33 instead of forming M_b.
* The initializer forms s_b Dx and k_b Dz as 49 bits and W as 50 bits signed, exact for
  any codes. For a unit direction abs(W) < 2^47, so W fits the 48 bits above and P the
  28-bit field. The P of a beam that is not a unit direction is never used.
* Every channel keeps m (Window base and taps) as 16 bits signed. m(0) lies between the
  smallest and largest first-tap position of the channel, in [-2^11, 2^14 + 2^12) even
  for start states faulted above 2^17, and m then grows by at most N - 1 < 2^13.

Minimum start depth
~~~~~~~~~~~~~~~~~~~

The tracker is exact while the rounded delay's second difference stays within +-2. With
f(n) = 16 p(n), the rounding errors of three neighbouring samples lie in (-1/2, 1/2], so
the second difference of q differs from that of f by less than 2. It is therefore within
+-2 whenever |f''| <= 1. With h the distance of the element from the beam axis,

    f''(n) = 4 h^2 / S^(3/2) <= 4 / sqrt(S)

so sqrt(S) >= 4 samples is enough. For elements on the line of the origins (linear and
phased arrays) or behind it (convex arrays) and steering up to 45 degrees,
sqrt(S) >= r cos 45 degrees, so we need r0 >= 4 sqrt(2) = 5.66 samples.
The tracker alone therefore needs ``START_DEPTH`` of at least 6 samples (code 12). The
aperture unit needs 16 samples (code 32), so that is the product minimum.

Below that depth a channel-beam whose delay bends too fast near the surface can step
outside the candidates. It is then faulted and muted for the rest of the line. It is never
read at a wrong delay, because a step outside the candidates always shows as d outside
[T_(j_lo), T_(j_hi + 1)).

Window base and taps
--------------------

From q the tap convention is i = q >> 4 (floor) and phase = q & 15. The four taps of the
channel-beam are the absolute period positions F + i - 1 to F + i + 2, so the first tap is
F + i - 1 (F = ``desc.fire_period``). With i_min and i_max the smallest and largest i of
the four beams of channel c, and m = floor((i_min + i_max) / 2),

* ``dg_base_o[c]`` = F - 3 + m, modulo 2^15, which is floor((min + max) / 2) - 2 over
  the four first-tap positions,
* offset_b = i_b + 2 - m, the first tap relative to the base.

A channel-beam is muted for a sample when its offset lies outside 0 to 4 (some tap
outside [base, base + 7]) or it has faulted. A muted channel-beam has
``dg_tap_o[c][b]`` = {1, 0, 0}. Otherwise it is {0, offset_b, phase_b}, and the applied
delay can be read back as q = 16 (base + offset + 1 - F) + phase.

Only live beams, those that have not faulted by sample n, take part in the base. With
m*(n) = floor((i_min + i_max) / 2) over the live beams of channel c at sample n,

* m(0) = m*(0), or over all four beams when none is live at sample 0,
* m(n) = m(n - 1) + 1 when no beam is live at sample n or m*(n) > m(n - 1), and
  m(n) = m(n - 1) otherwise, for n >= 1.

Without a fault every live position advances by 0 to 1 sample per output sample, so
m*(n) is m(n - 1) or m(n - 1) + 1 and m(n) = m*(n). When a beam faults, m* can jump, and
m follows it by at most one sample per output sample and never goes back. If the beams
fit within 4 samples before the fault and the live ones stay within 4 samples after it,
m stays between i_max - 2 and i_min + 2 of the live beams, so none of them is muted by
the fault. A channel whose beams have all faulted keeps its base moving with the period,
so its window stays in the readable range of the channel buffer.

The base serves every set of live beams whose first taps lie within 4 samples of each
other. Beyond that spread the outer beams are muted, which happens on wide apertures with
closely spaced beams well before maximum steering. Muting is counted downstream for
active channel-beams only.

Every base advances by 0 or 1 per sample by construction.

In the RTL every channel keeps m in a register. The bases take m(0) from the start states
in the second cycle of period P0 - 34, after the initializer has finished. The fill and
sample 0 then load F - 3 + m, and from sample 1 on the base and m move on together by 0
or 1. The step rule compares i_min + i_max of the live beams with 2 m + 2, which is
m* > m. Both sets of offsets, for m and for m + 1, are formed from the register, so the
compare only selects between them.

The channel buffer needs the base only relative to the current period T, and 15 bits
carry that difference exactly. During sample n, T - b = L - 5 + n - m, and during the
fill T - b = L - 5 - k - m(0) for k = 1 to 32. Since m advances by 0 or 1 per sample,
n - m never decreases, so T - b lies between L - 37 - m(0) and L + N - 6 - m(0). Every
channel-beam starts with 0 <= Q(0) < 2^17, so q(0) = T + 8 R0 + Q(0) lies in
[-2^15 + 8 R0, 2^15 + 8 R0 + 2^17) and m(0) in [-2,032, 12,287]. With L in
[L_MIN, L_MAX] = [464, 719], N <= 8,192 and R0 >= 32, T - b therefore lies in
[-11,860, 10,937] for every line that admission accepts. That is inside [-2^14, 2^14), so
(T - b) mod 2^15 read as a signed number is exact. A 12-bit base would not be, because a
channel 4,096 periods from the buffer would then alias into its readable range.

Line timing
-----------

Let P0 = F + L - FE_LEAD be the period of sample 0, with L = ``desc.entry.latency`` and
FE_LEAD = 8.

.. list-table::
   :header-rows: 1

   * - Periods
     - Activity
   * - P0 - 256 (G before P0)
     - the line initializer starts in the tick cycle
   * - P0 - 256 to P0 - 120
     - the initializer runs, and the last start state is written in period P0 - 120
       (at 128 channels)
   * - P0 - 34
     - the window bases take m(0) from the start states
   * - P0 - 32 to P0 - 1
     - ``dg_fill_o`` high, ``dg_base_o`` carries the bases of sample 0, ``dg_valid_o`` low
   * - P0 + n, n = 0 to N - 1
     - sample n: ``dg_valid_o`` high in the tick cycle, ``dg_base_o`` and ``dg_tap_o`` of
       sample n, ``dg_tag_o`` = {slot, n, n = 0, n = N - 1}

During the fill, ``dg_tag_o`` and ``dg_tap_o`` already carry sample 0's values. Outside a
line's fill and samples ``dg_fill_o`` and ``dg_valid_o`` are low and the other outputs
hold. ``dg_trk_fault_o`` is high in the period of every sample at which at least one
channel-beam faults for the first time, and low otherwise.

The admission rule F + L >= F_prev + L_prev + N_prev + G with G = 256 puts P0 - 256 at
least one period after the previous line's last sample, so the initializer never
overwrites state that the previous line still uses. The admit pulse comes a few cycles
after the fire and L >= L_MIN, so it is always at least 200 periods ahead of the
initializer start. Lines are started in admission order, and at most one admitted line
waits while another runs.

Line initializer
----------------

The initializer is the only place with square roots. The tracker needs the start value
Q(0) and the start step, so each channel-beam takes two roots, of Z(0) and Z(1). Four
pipelined integer square roots handle two channel-beams per cycle. Cycle k of the
initializer (k = 0 to 2 ``NUM_CHANNELS`` - 1) takes channel k >> 1 and the beams
2 (k & 1) and 2 (k & 1) + 1, so 512 channel-beams take 256 cycles at 128 channels.

Per channel-beam the pipeline computes Dx, Dz, the two squares and W, then P, Z(0) and
Z(1) = Z(0) + P + 1024 (2 R0 + 1). Each root is a restoring digit recurrence over a
40-bit radicand, two result bits per stage. From y = isqrt(Z(0)) and the remainder
Z(0) - y^2 it forms

* Q(0) = floor((y + 2) / 4),
* e(0) = Z(0) - 16 Q(0)^2, from the remainder without a multiplier,
* v(0) = Q(1) - Q(0).

It also forms M_b for the four beams of the line and marks the beams that are not unit
directions. The start states of their channel-beams are written with Q(0) = 0,
v(0) = 0, e(0) = 0, P = 0 and the fault bit set.

One squarer serves the eight codes of the line. It takes one code per cycle from the
initializer start, sin and cos of beams 0 to 3, as three 16 x 16 products (s = 2^16 h + l
gives s^2 = 2^32 h^2 + 2^17 h l + l^2), and adds the two squares of a beam in two halves
over two cycles. The verdict of beam 3 is ready 14 cycles after the start, three cycles
before the first start state is formed, so the check adds no time to the initializer.

If v(0) lies outside [-8, 8] it is clamped to that range and the channel-beam is faulted
from sample 0 on, and its state holds from there. A
channel-beam whose Q(0) exceeds 2^17 is also faulted from sample 0 on, and one whose
Q(1) exceeds it faults in the first tracker step.

The initializer takes its first channel-beams in the second cycle of period P0 - 256,
and the pipeline writes a start state 17 cycles after it takes the channel-beams. It is
busy for 2 ``NUM_CHANNELS`` + 18 cycles, 137 periods at 128 channels. The first fill base
is formed in period P0 - 33, one period after the window bases take m(0), so 85
periods of the gap G are left over.

Tracker datapaths
-----------------

There are 2 ``NUM_CHANNELS`` tracker datapaths. Datapath 2 c + h serves channel c and the
beams 2 h and 2 h + 1, one in each cycle of a period, in a two-stage pipeline:

#. d and Qp of the first beam (tick cycle).
#. compare, select and update of the first beam, d and Qp of the second beam (second
   cycle).
#. compare, select and update of the second beam (next tick cycle).

The step to sample n runs in period P0 + n - 2, for n = 1 to N - 1. A step that finds a
fault writes only the fault bit, and a faulted channel-beam's state is not written again
until the next start state. All four beams of a channel hold sample n during the second
cycle of period P0 + n - 1, when the window base and taps are formed and registered for
period P0 + n. Because the state holds q rather than Q, that last cycle needs no adder
before the spread of the four beams, and no adder follows the compare with m.

We checked the stages with Yosys and OpenSTA on the SG13G2 slow corner (1.08 V, 125 C),
without wires:

.. list-table::
   :header-rows: 1

   * - Part
     - Longest path
     - Area
   * - tracker datapath (one of 2 ``NUM_CHANNELS``)
     - 10.8 ns
     - 41,900 um^2
   * - base and taps of one channel
     - 11.4 ns
     - 11,500 um^2
   * - line initializer (16 channels)
     - 12.2 ns
     - 514,000 um^2

The 256 tracker datapaths of the 128-channel build are therefore about 10.7 mm^2, the
largest part of the delay generator.

The s1.30 codes, the direction check and the window base register were timed as a whole
unit with ``syn/run.sh delaygen16 lbf_delaygen 16`` (the script of ``make synth``, with
the fanout repair) on revision ``1e5faec``, against the same run on ``421eb74`` before
them. The per-part paths are OpenSTA's worst path to the flops of each part, read from
the synthesized netlist before the repair.

.. list-table::
   :header-rows: 1

   * - ``delaygen16``
     - ``421eb74``
     - ``1e5faec``
   * - worst setup slack (between flops)
     - +4.32 ns (+4.94 ns)
     - +4.34 ns (+4.42 ns)
   * - longest path into the initializer
     - 9.6 ns (a root stage)
     - 11.2 ns (the 32 x 17 product k_b Dz)
   * - longest path into a tracker
     - 9.8 ns
     - 9.6 ns
   * - longest path into a base or tap register
     - 10.6 ns
     - 9.8 ns
   * - cells, flops
     - 175,922, 12,268
     - 188,405, 12,995
   * - area of the initializer, of one channel's base and taps
     - 0.539 mm^2, 0.011 mm^2 (without its output registers)
     - 0.656 mm^2, 0.017 mm^2 (with them)

Latency of a steered frame
--------------------------

The channel buffer reads a window with base b, presented in period T, only when
16 <= T - b <= 1,024. Here T = F + L - 8 + n and b = F - 3 + m, and for a single beam
direction m = i, so the line's reads fit when

    21 + max (i - n) <= L <= 1,029 + min (i - n)

over the active channel-beams. We take a 45-degree steered linear frame across a 38 mm,
128-element aperture at 1,540 m/s and 32 MSa/s (pitch 6.17 samples, aperture 790 samples),
t0 = 0, r0 = 8 samples (below the product minimum of 16 samples, and the table has not been
redone at 16), N = 8,192 and an aperture of f-number 1. The frame steers towards
the far end of the array, so the first line (origin at the near end) looks across the
array and the last line (origin at the far end) looks away from it.

.. list-table::
   :header-rows: 1

   * - Line
     - max (i - n)
     - min (i - n)
     - Allowed L
   * - first, across the array
     - 16
     - -495
     - 37 to 534
   * - last, away from the array
     - 659
     - 16
     - 680 to 1,045

The across line is bound above by its far elements deep in the line, the away line below
by its far elements at the start. No single L serves both lines, but [L_MIN, L_MAX] =
[464, 719] contains a value for each (for example 488 and 700). Inactive channel-beams
outside the f-number aperture can still fall outside the buffer near the start of the
line. They miss in the channel buffer and carry zero weight.

Tick copies
-----------

The tick selects the beam in every tracker and enables the output registers, so at 128
channels it would reach several thousand loads. No single flop or port drives them.
Every tracker datapath takes its own copy of the tick, and the line control has one
more. Each copy is an ``lbf_tick_copy``, a flop reset to 0 that toggles when
``tick_next_i`` differs from ``tb_i.tick``, that is, whenever the tick changes. A copy
that loaded ``tick_next_i`` directly would equal every other copy, and Yosys
``opt_merge`` merges equal flops, in a flattened netlist across the trackers. The toggling
copies each depend on their own output, so they stay apart in every flow. Each copy drives
about 90 select inputs of its own tracker. In a tracker the copy also names the beam in
stage 2, which takes its step, fault bit and P from its state rather than from stage
registers.

The trackers' copies come from one ``lbf_tick_fanout`` per group of eight channels, which
forms the change (``tick_next_i`` XOR ``tb_i.tick``) for its own 16 copies. The two tick
ports thus drive one gate per group and one for the line control, 17 at 128 channels,
where a single change gate would drive all 257 copies. The change is not registered on its
way to the copies. A registered change reaches a copy one cycle late, and the cycle in
which the ingest locks to the strobe is not known a cycle ahead, so such a copy would
differ from the tick right after lock.

The enable of the output registers (6,016 flops at 128 channels) is registered in the
tick cycle, because the line state that decides it does not change between the tick
cycle and the second cycle of a period. The step flag of every tracker is registered a
cycle ahead from the next line state, and the common terms of the step are registers.
The line's bank, which selects the whole element table in the initializer, is registered
at the line start. Every net that reaches all trackers, all window bases, all output
registers or the element table is thus driven by a flop.

A copy equals ``tb_i.tick`` only if the tick register leaves reset low together with the
unit, as the ingest's does. An assertion checks this in every cycle.

Group copies
------------

A single register for the step flag and the common terms would drive every tracker, 513
loads per bit at 128 channels, and a single output enable would drive 6,016 flops. The
base terms would reach all 128 window bases, and the initializer's write all 256 tracker
datapaths. Without the fanout repair such a term flop takes 10.7 ns on its output and the
tracker's step after it fails setup by 6.7 ns (the ``delaygen128`` timing of ``make
synth`` on an earlier revision without the copies, with OpenSTA run on the synthesized
netlist because the repair step did not finish in time). We therefore keep one copy of these registers per group of eight
channels, in an ``lbf_dg_copy``:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Read by
   * - ``step_q``
     - 1
     - the group's 16 trackers
   * - ``depth_term_q``
     - 28
     - the group's 16 trackers
   * - ``delay_term_q``
     - 20
     - the group's 16 trackers
   * - ``next_delay_term_q``
     - 20
     - the group's 16 trackers
   * - ``load_q``
     - 1
     - the group's output registers (376 flops)
   * - ``seed_q``, ``advance_q``
     - 2
     - the group's eight window bases
   * - ``base_term_q``
     - 15
     - the group's eight window bases
   * - write enables
     - 16
     - one tracker of the group each
   * - start state (``write_state_q`` of the initializer)
     - 164
     - the group's 16 trackers

The next values, hold included, are formed once in ``lbf_delaygen``, and those of the
start-state write in the initializer. The unit's own registers, the initializer's write
registers and every copy load them in every cycle and reset to zero, so each copy equals
its source in every cycle. The write enables are decoded from the next write index, one
flop per tracker, and equal the decoded write of the initializer. Assertions per group
check all of this. The sources feed only the hold path, the fault flag of the
initializer and the assertions, and each copy is a module instance of its own so that
synthesis keeps the copies apart. The copies do not change the cycle of any step, write
or output.

The copies add 267 flops per group, 4,272 at 128 channels. With all eight, ``delaygen128``
on revision ``7d3d931`` meets 64 MHz with +3.71 ns of setup slack (+4.61 ns between
flops), again timed without the fanout repair, and counts 72,305 flops. That revision
carried the base as 32 bits and kept 346 flops per group copy.

Flops
-----

The table counts the flops of the RTL per channel-beam and at 128 channels (512
channel-beams). A tracker datapath holds two channel-beams.

.. list-table::
   :header-rows: 1

   * - Part
     - Per channel-beam
     - 128 channels
   * - tracker state (q, v, e, P, fault)
     - 82
     - 41,984
   * - tracker stage register (d 28, Qp 19, valid) and tick copy, per datapath 49
     - 24.5
     - 12,544
   * - output registers (base 15 per channel, taps 8)
     - 11.75
     - 6,016
   * - window base state m (16 per channel)
     - 4
     - 2,048
   * - line control and enable
     - 
     - 134
   * - group copies (267 per group of eight channels)
     - 8.3
     - 4,272
   * - line initializer with four roots and the direction check
     - 
     - 4,517
   * - delay generator
     - 130.6
     - 71,515
   * - aperture unit (aperture section)
     - 77
     - 40,807
   * - both units
     - 207.6
     - 112,322

The architecture plans about 100 state bits per channel-beam and about 70k flops for the
trackers and the aperture state together. The tracker state alone fits, at 82 bits. We
need more in total for three reasons.

* The tracker step takes two cycles at 64 MHz, so each datapath keeps the distance d and
  the prediction Qp between its stages. The stage register carries no field that the
  state already holds (step, fault bit and P are read back from the state).
* The bases and taps are registered, because the trackers update them in the middle of
  the period in which the channel buffer and the sum unit use them.
* The aperture unit keeps an exact recursion of its own (59 bits) and a held weight
  (16 bits) per channel-beam. Its fields are as narrow as their ranges allow, and the
  held weight is the price of a lookup that serves eight channel-beams.

Reset
-----

Reset drops the waiting line and the running one. Right after reset the unit is idle.

* ``dg_fill_o``, ``dg_valid_o`` and ``dg_trk_fault_o`` are low, ``dg_tag_o`` and every
  ``dg_base_o`` are zero and every ``dg_tap_o`` is muted ({1, 0, 0}). The outputs keep
  these values until the fill of the first line admitted after reset.
* The initializer is not busy and writes no tracker state until that line starts.
* Every tracker state, the line registers, the window base registers (m, base and taps)
  and the group copies are zero, with the taps muted.

The arithmetic stage registers of the initializer, its square roots and its direction
check, and the d and Qp stage of each tracker, are not reset. They are loaded in every cycle and read only under
their valid bits, and leaving them out keeps 12,032 flops of the tracker stages alone off
the reset tree at 128 channels. An admit in the first cycle after reset is taken.

Assertions
----------

* Every channel-beam's first-tap position and every base advance by 0 or 1 from one
  sample to the next, and a faulted channel-beam's state holds (the step that finds the
  fault changes only the fault bit).
* Offsets of unmuted channel-beams are 0 to 4.
* The initializer has finished before the window bases take m(0), the direction check
  has finished before the first start state is written, and no admit arrives while
  another admitted line still waits.
* ``dg_valid_o`` and ``dg_fill_o`` are high only in tick cycles and never together.
* The line's slot is valid while the delay generator works on it.
* Every group copy equals its source in every cycle, and a group writes at most one
  tracker at a time.

Verification
------------

The unit testbench in ``dv/unit/delaygen`` drives descriptors for linear, steered (+-45
degrees), phased and convex geometry over full 8,192-sample lines, back to back at a PRI
of 8,704. A NumPy script generates the tables and checks every output:

* bit-exactly against an integer model of this section (bases, taps, mutes and faults),
* every unmuted applied delay within 1/32 + 1/512 sample of the double-precision delay of
  the geometry, computed with the angle of the codes, atan2(s_b, k_b),
* the fill and sample timing above,
* the reset values of the outputs up to the first fill after each reset,
* that the initializer is busy and writes only after a line start, for at most
  2 ``NUM_CHANNELS`` + 18 cycles, and writes every tracker datapath once and in order.

.. list-table::
   :header-rows: 1

   * - Test
     - Channels
     - Lines
   * - ``dg_unit16``
     - 16
     - linear, steered +45 and -45 degrees, phased, convex, a beam spread beyond the window,
       a start depth of 0.5 sample that faults, and a 120 mm linear aperture steered -45
       degrees from its end, whose far elements start beyond 2,048 samples (Q(1) >= 2^15),
       and beams from a virtual source 300 samples behind the array, whose middle elements
       start with a step of exactly -8 and are not faulted. One pair of lines meets the
       gap G exactly.
   * - ``dg_unit128``
     - 128
     - first and last lines of the 38 mm frame steered +45 and -45 degrees
   * - ``dg_reset16``
     - 16
     - a reset 3,000 samples into a steered line, and a convex line admitted in the first
       cycle after it
   * - ``dg_limit16``
     - 16
     - ``START_DEPTH`` 4,095 with elements, origins and t0 at the extreme codes: two
       linear and two convex lines whose longest paths end in [8,191.97, 8,192) samples
       (Q = 2^17, no fault), a line whose paths end beyond 8,192 samples, and a line with
       the largest direction codes, whose start roots pass 2^17

Results of these tests on revision ``dfc38a8``, run with ``dv/run.py``:

.. list-table::
   :header-rows: 1

   * - Test
     - Largest delay error (samples)
     - Bound
   * - ``dg_unit16``
     - 0.031410
     - 0.033203
   * - ``dg_unit128``
     - 0.031407
     - 0.033203
   * - ``dg_reset16``
     - 0.031399
     - 0.033203
   * - ``dg_limit16``
     - 0.031435
     - 0.033203
   * - ``dg_fault16``
     - 0.031376
     - 0.033203
   * - ``dg_corner16``
     - 0.031397
     - 0.033203
