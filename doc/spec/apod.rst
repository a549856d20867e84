Aperture and apodization
========================

``lbf_apod`` gives every channel-beam an aperture flag and an apodization weight for every
output sample of a line. The aperture opens with depth at the bank's f-number, and the
weight comes from the bank's 64-entry window table, indexed by the element's distance from
the beam axis relative to the aperture half-width. Both the edge test and the index follow
an exact integer recursion in depth, so no channel-beam divides. A small line initializer
shared by all channels computes the start state of every channel-beam before the line
starts.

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
   * - ``slot_valid_i``, ``desc_i``, ``dead_mask_i``
     - in
     - descriptor slots and the dead mask latched at admission
   * - ``admit_valid_i``, ``admit_slot_i``
     - in
     - one-cycle pulse for every admitted line, in fire order
   * - ``elem_i[bank][c]``, ``apod_i[bank][k]``, ``bank_regs_i[bank]``
     - in
     - element table, window table, ``START_DEPTH`` and ``APERTURE_SLOPE`` of the line's
       bank
   * - ``ap_valid_o``
     - out
     - output sample valid, tick cycle only
   * - ``ap_tag_o``
     - out
     - slot, sample index n, first (n = 0) and last (n = N - 1)
   * - ``ap_weight_o[c][b]``
     - out
     - weight of channel-beam (c, b), unsigned, 1.0 = 0x8000
   * - ``ap_active_o[c][b]``
     - out
     - channel-beam (c, b) is inside the aperture and its element is not dead

All outputs change only in the first cycle of a period and hold for both cycles.

Integer form
------------

We use the raw field codes of the line's descriptor and bank (the same symbols as the
delay generator section):

.. list-table::
   :header-rows: 1

   * - Symbol
     - Field
     - Unit
   * - Ox_b, Oz_b
     - ``desc.entry.beam[b].origin``, signed
     - 1/16 sample
   * - s_b, k_b
     - ``sin_theta``, ``cos_theta``, signed
     - 2^-20
   * - Ex_c, Ez_c
     - ``elem_i[desc.bank][c]``, signed
     - 1/16 sample
   * - R0
     - ``bank_regs_i[desc.bank].start_depth``, unsigned
     - 1/2 sample
   * - A
     - ``bank_regs_i[desc.bank].aperture_slope``, unsigned
     - 2^-14
   * - T[k]
     - ``apod_i[desc.bank][k]``, k = 0 to 63, unsigned
     - 2^-15

For channel c and beam b the perpendicular distance of the element from the beam axis is
formed once per line:

* Dx = Ex_c - Ox_b and Dz = Ez_c - Oz_b (17 bits),
* D = k_b Dx - s_b Dz (exact, 2^-24 sample),
* H = floor((abs(D) + 2^8) / 2^9), the distance h rounded half up to 2^-15 sample (at most
  30 bits).

For output sample n the depth is r = R / 2 samples with R = R0 + n, and the aperture
half-width r / (2 F#) is, in units of 2^-15 sample,

    W(n) = R A,   W(n + 1) = W(n) + A.

Then, for every sample n of the line:

* the channel-beam is inside when H <= W(n),
* it is active when it is inside and ``dead_mask_i[slot][c]`` is 0,
* its index is the largest k in 0 to 63 with k W(n) <= 64 H, which is
  min(63, floor(64 H / W(n))) for W(n) > 0 and 63 for W(n) = 0,
* its weight is T[index] when active and 0 otherwise.

The index runs from 0 on the beam axis to 63 at the aperture edge, so the table holds the
half window from centre to edge. A channel-beam that enters the aperture stays inside for
the rest of the line, and its index never increases.

A line of the self-test bank (``BANK_SELFTEST``) has uniform weights: every channel-beam
whose element is not dead is active with weight 0x8000.

Recursion
---------

Each channel-beam keeps three values:

* the index state k in 0 to 64 (7 bits),
* kA = k A (22 bits),
* the residual e (30 bits, unsigned).

While k = 64, e = H - W(n) and the channel-beam is inside exactly when e = 0. While
k < 64, e = 64 H - k W(n) and 0 <= e < W(n). Outside the aperture k is 64 and e > 0, and
at the edge k = 64 and e = 0. The output index is min(k, 63).

The step from n to n + 1 forms

* c0 = 64 (e - A) when k = 64, and c0 = e - kA otherwise,
* c1 = c0 + W(n + 1) and c2 = c0 + 2 W(n + 1).

The first of these rules that applies gives the new state:

#. k = 64 and e - A > 0: the channel-beam stays outside with e = e - A.
#. c0 >= 0: k is kept and e = c0.
#. c1 >= 0: k = k - 1, kA = kA - A and e = c1.
#. otherwise k = k - 2, kA = kA - 2 A and e = c2.

The index drops by at most two per sample when 64 / R(n + 1) < 2, that is for R0 >= 32,
and that includes the sample at which a channel-beam enters (its index is then 62 to 64).
``START_DEPTH`` must therefore be at least 16 samples (code 32), and an assertion checks
that c2 is never negative. The delay generator needs less.

Line initializer
----------------

The initializer runs on the delay generator's schedule. It starts in the tick cycle of
period P0 - 256, where P0 = F + L - FE_LEAD is the period of sample 0, and takes one
datapath pair per cycle (2 ``NUM_CHANNELS`` cycles, see below). The admission gap G puts
this start after the previous line's last sample, so it never overwrites state in use.
Per channel-beam the pipeline forms Dx, Dz, the two products, D and H, and the start
state at W(0) = R0 A:

* H >= W(0): k = 64 and e = H - W(0),
* H < W(0): k = floor(64 H / W(0)) and e = 64 H - k W(0), found by six compare-and-subtract
  stages (bits 5 to 0 of k), which also build kA from A shifted by the bit position.

This short restoring quotient is the only division in the unit, and it runs once per
channel-beam per line. The pipeline is 11 cycles deep, so the initializer is done within
2 ``NUM_CHANNELS`` + 11 cycles, under 134 periods at 128 channels.

Datapaths and lookup
--------------------

There are 2 ``NUM_CHANNELS`` recursion datapaths. Datapath 2 c + h serves channel c with
beam 2 h in the tick cycle and beam 2 h + 1 in the second cycle. The step to sample n
runs for the first beam in the tick cycle of period P0 + n - 1 and for the second beam in
the second cycle of period P0 + n - 2, so both hold sample n's state in the second cycle
of period P0 + n - 1.

The weight lookup has one 64-to-1 multiplexer of 16 bits per datapath, used twice per
period. It reads the second beam's index in the tick cycle into a holding register and the
first beam's index in the second cycle, and both weights enter the output registers at the
start of period P0 + n. The table of the line's bank is selected once for all datapaths.

We looked for a cheaper exact structure and found none that holds for every table and
geometry. The indices of the four beams of a channel are independent, so no mux level can
be shared among them without a bound on their spread. The index moves by up to two per
sample near the start depth, so a per channel-beam cache still needs one full lookup per
channel-beam and period in the worst case. The lookup is therefore built for the worst
case, and its size is given below.

.. list-table::
   :header-rows: 1

   * - Part
     - Yosys cells (``synth -noabc``)
   * - one lookup: 64-to-1 x 16 multiplexer, holding and output registers
     - 1,177 (1,083 ``$_MUX_``, 51 flip-flops)
   * - one datapath pair with its lookup
     - 3,181 (169 flip-flops)
   * - 256 lookups (128 channels)
     - about 301,000

Line timing
-----------

.. list-table::
   :header-rows: 1

   * - Periods
     - Activity
   * - P0 - 256
     - the initializer starts in the tick cycle
   * - P0 - 256 to P0 - 122
     - initializer runs
   * - P0 + n, n = 0 to N - 1
     - sample n: ``ap_valid_o`` high in the tick cycle, ``ap_tag_o`` = {slot, n, n = 0,
       n = N - 1}, ``ap_weight_o`` and ``ap_active_o`` of sample n

Outside a line's samples ``ap_valid_o`` is low and the other outputs hold. The unit works
on lines in admission order, and at most one admitted line waits while another runs.

Reset
-----

Reset empties the line queue and clears ``ap_valid_o`` and ``ap_tag_o``. A line in
progress or waiting is forgotten, and the unit stays idle until the next admit. The
recursion state and the weight registers are not reset, because the initializer writes
every state before a line uses it.

Assertions
----------

* c2 is never negative, and the residual stays below W(n + 1) for k < 64.
* The initializer has finished before P0 - 1, and no admit arrives while another admitted
  line still waits.
* ``ap_valid_o`` is high only in tick cycles, and the line's slot is valid while the unit
  works on it.

Verification
------------

The unit testbench ``dv/unit/bfsum/tb_apod.sv`` runs ten lines at 16 or 128 channels
with random beam origins and angles up to 45 degrees, f-numbers from 0.125 to infinity (a
slope of 0), start depths from the minimum, random window tables and dead masks, both banks
and the self-test bank, and lines that follow each other at exactly the gap G. A NumPy
script computes every flag and weight from the integer form above and compares them and
the tags.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``apod_unit``
     - ten lines, each sample and channel-beam checked
   * - ``apod_reset``
     - the same with a reset halfway through the sixth line, later lines checked whole
   * - ``apod_unit_128``
     - ``apod_unit`` at 128 channels
