Aperture and apodization
========================

``lbf_apod`` gives every channel-beam an aperture flag and an apodization weight for every
output sample of a line. The aperture opens with depth at the bank's f-number, and the
weight comes from the bank's 64-entry window table, indexed by the element's distance from
the beam axis relative to the aperture half-width. Both the edge test and the index follow
an exact integer recursion in depth, so no channel-beam divides. A small line initializer
shared by all channels computes the start state of every channel-beam before the line
starts.

The aperture flag is exact in every sample. The table weight of a channel-beam is looked up
again once every four samples, staggered across channels, and held in between, so that one
table read port serves eight channel-beams.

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

``ap_valid_o`` and ``ap_tag_o`` change only in the first cycle of a period and hold for
both cycles. ``ap_weight_o`` and ``ap_active_o`` of a sample are valid in the second cycle
of the period whose first cycle carries ``ap_valid_o``, which is where the sum unit takes
them. A weight may change at the start of either cycle, and outside a line's samples both
outputs carry no meaning.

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
     - ``sin_theta`` and ``cos_theta`` shifted right by 10 bits (floor), signed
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
* its weight is 0 when it is not active, and otherwise a table entry chosen by the
  refresh rule below.

The index runs from 0 on the beam axis to 63 at the aperture edge, so the table holds the
half window from centre to edge. A channel-beam that enters the aperture stays inside for
the rest of the line, and its index never increases.

A line of the self-test bank (``BANK_SELFTEST``) follows the same rules with the built-in
element positions, ``START_DEPTH``, ``APERTURE_SLOPE`` and window table that the self-test
section lists, in place of ``elem_i``, ``bank_regs_i`` and ``apod_i``.

Weight refresh
--------------

Channel c, beam b has the refresh phase

    phi = 2 (c mod 2) + floor(b / 2),

so beams 0 and 1 of even channels have phase 0, beams 2 and 3 of even channels phase 1,
beams 0 and 1 of odd channels phase 2 and beams 2 and 3 of odd channels phase 3. Its
refresh samples are sample 0 and every sample n of the line with n mod 4 = phi, counted
from the line's first sample. In a refresh sample n the channel-beam takes T[index(n)]
if it is active in sample n and 0 if not, where index(n) is the index of that same sample.
It keeps that weight until its next refresh sample, with one exception. In the sample n_e
at which it enters the aperture (active in n_e >= 1, not active in n_e - 1), it takes
T[63], the table's edge entry, unless n_e is one of its refresh samples.

Put as a closed rule, for sample n of a line, with n_e the channel-beam's first active
sample in the line:

#. the weight is 0 when the channel-beam is not active in sample n,
#. otherwise it is T[index(m)], where m is the largest refresh sample of the channel-beam
   with n_e <= m <= n, if there is one,
#. otherwise it is T[63].

Sample 0 is a refresh sample of every channel-beam, so every weight of sample 0 is exact
and no weight carries over from an earlier line. After that the index behind a weight is at
most three samples old, except for the T[63] taken at an entry. The aperture edge is exact
in every sample. The flag is exact, a channel-beam that is not active has weight 0, and one
that has just entered has a table weight at once. A dead element is never active, so its
weights are 0. A
channel-beam muted by the delay generator is not known here and keeps its flag and weight,
and the sum unit drops its contribution.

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

There are ``NUM_CHANNELS`` / 2 lookup units. Lookup unit u serves channels 2 u and
2 u + 1, that is the four datapaths of phases 0 to 3 (datapath 2 c + h has phase
2 (c mod 2) + h), and holds the weight registers of
their eight channel-beams, which drive ``ap_weight_o`` directly. It has one 64-to-1
multiplexer of 16 bits on the line's table, read once in each cycle. For refresh sample s,
with phi = s mod 4:

* the second beam of the phase-phi datapath is read in the second cycle of period
  P0 + s - 1, and its register loads at the start of period P0 + s,
* the first beam is read in the tick cycle of period P0 + s, and its register loads at the
  start of the second cycle of that period.

Both reads use the index that the beam holds in that cycle, which is its index of sample s,
so the index and the weight belong to the same sample. Index 64 (outside, or exactly at
the edge) reads T[63]. The unit also reads for s = -3 to -1 (phases 1, 2 and 3) with the
start state, which makes those reads the refresh in sample 0 of their channel-beams. All
weight registers are cleared in the tick cycle of period P0 - 8, when the flags of sample 0
have settled, and a refresh loads only the register of a channel-beam that is active in
sample s, so an inactive channel-beam reads 0.

The entry weight T[63] loads at the other edge of the period: for the first beam at the
start of period P0 + n_e, before its refresh read of that period, and for the second beam
at the start of the second cycle of P0 + n_e, unless its register was refreshed at the
start of that period. The lookup unit drives T[63] on the register inputs of the beam that
is not being read, so the entry path needs no multiplexer per channel-beam. Every weight is
therefore settled at the start of the second cycle, and the sum unit takes it at the end
of that cycle. The aperture flags come from the recursion state. The first beam's flag
changes at the start of the period and the second beam's at the start of its second
cycle, so that the second beam's flag of the sample before is still there when its entry
is found. The line leaves
the unit's queue in the tick cycle of its last sample, after the last read, so that the
table of the line's bank stays selected for it.

We looked for a cheaper exact structure and found none. Near the start depth the index of
every channel-beam can move in every sample, the indices of different channel-beams are
independent, and a cache per channel-beam needs its next entries read as often as the
index moves. An exact lookup therefore needs 512 reads of 16 bits per period at 128
channels. At 63 two-input multiplexer cells per bit and read, with two reads per read port
and period, that is about 258,000 cells before any register. One read per channel-beam
every four samples needs a quarter of the read ports.

The sizes below are Yosys generic cells (``synth -noabc``) at 128 channels with the
hierarchy kept, from ``syn/apod_cells.ys``. The window lookup is the 64 lookup units and
the line table select, 79,952 cells in all.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flip-flops
   * - one lookup unit (read port, input selects, eight weight registers)
     - 1,233 (1,061 ``$_MUX_``)
     - 128
   * - 64 lookup units
     - 78,912
     - 8,192
   * - line table select (bank, self-test edge entry)
     - 1,040
     - 0
   * - one datapath pair (recursion state, aperture flags and tick copy)
     - 2,118
     - 122
   * - whole unit
     - 655,491
     - 40,807

The counts were taken before the tick copies and the line registers moved into the group
modules, and have not been taken again. The lookup units did not change. The line table
select was counted when the self-test bank replaced only the edge entry (0x8000). It now
selects the whole built-in window, and its count has not been taken again.

Flops
-----

The table counts the flops of the RTL per channel-beam and at 128 channels.

.. list-table::
   :header-rows: 1

   * - Part
     - Per channel-beam
     - 128 channels
   * - recursion state (e 30, kA 22, k 7)
     - 59
     - 30,208
   * - aperture flags, per datapath pair 3
     - 1.5
     - 768
   * - weight registers
     - 16
     - 8,192
   * - group copies, per group of eight channels 92 line register bits and 21 tick copies
     - 
     - 1,808
   * - line initializer
     - 
     - 1,233
   * - schedule and line queue
     - 
     - 104
   * - whole unit
     - 76.5
     - 42,313

Every field of the state is as narrow as its range allows for any legal bank. The
residual e is below W(n) inside the aperture, and W(n) = R A reaches 2^29.6 at the
largest start depth and line length with the smallest f-number, so e needs 30 bits. kA
is at most 64 A, which needs 22 bits, and k runs from 0 to 64. The delay generator section
compares the two units together with the plan's flop budget.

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
   * - P0 - 8
     - all weight registers cleared in the tick cycle
   * - P0 - 4 to P0
     - reads for refresh samples -3 to 0, so that every weight of sample 0 is in place
   * - P0 + n, n = 0 to N - 1
     - sample n: ``ap_valid_o`` high in the tick cycle, ``ap_tag_o`` = {slot, n, n = 0,
       n = N - 1}, ``ap_weight_o`` and ``ap_active_o`` of sample n

Outside a line's samples ``ap_valid_o`` is low and ``ap_tag_o`` holds. The unit works on
lines in admission order, and at most one admitted line waits while another runs.

Tick copies
-----------

Every datapath pair and every lookup unit takes its own copy of the tick, and the
schedule has one more. As in the delay generator, each copy is an ``lbf_tick_copy`` that
toggles when ``tick_next_i`` differs from ``tb_i.tick``, so that synthesis cannot merge
the copies, and the copies come from one ``lbf_tick_fanout`` per group of eight channels
(16 pairs, four lookup units and the group's register copy). The two tick ports drive one
gate per group and one for the schedule. A copy equals ``tb_i.tick`` only if the tick
register leaves reset low together with the unit, as the ingest's does, and an assertion
checks this in every cycle.

Every select that the tick makes in the datapath pairs is made with these copies. Both
widths, W(n + 1) and W(n + 2), go to every pair, which picks the one of its stepping
beam. The registers that every pair or every lookup unit reads are kept once per group of
eight channels in an ``lbf_apod_copy``: the slope, both widths, the step flag, the clear,
the read phase and the refresh flags. Each copy loads the same next value as the
schedule's own register, so it equals it in every cycle, and an assertion compares every
copy with the reference registers of the testbench build. The entry enable of the second
beam is formed in each copy from its own tick. At 128 channels a register of the slope or
the width thus drives the 16 pairs of one group (about 100 loads) instead of all 256
(about 1,550). The copies add 92 flops per group, 1,472 at 128 channels, and the lookup
units' tick copies 64 more. The line's bank is registered before it selects the window
table and the element table.

Reset
-----

Reset empties the line queue and clears ``ap_valid_o`` and ``ap_tag_o``. A line in
progress or waiting is forgotten, and the unit stays idle until the next admit. The
recursion state, the aperture flags and the weight registers are not reset. The
initializer writes every state, and the clear in period P0 - 8 and the reads in the four
periods before sample 0 set every weight register, before a line uses them.

Assertions
----------

* c2 is never negative, and the residual stays below W(n + 1) for k < 64.
* The initializer has finished before P0 - 1, and no admit arrives while another admitted
  line still waits.
* ``ap_valid_o`` is high only in tick cycles, and the line's slot is valid while the unit
  works on it.
* A channel-beam that is active in one sample of a line is active in the next, which the
  weight registers rely on, since only the clear before the line sets them to 0.
* No refresh read and no clear happens while the initializer runs, and no register loads
  in the cycle of the clear.
* Each cycle reads for one beam, and at most one phase refreshes in it.

Verification
------------

The unit testbench ``dv/unit/bfsum/tb_apod.sv`` runs eleven lines at 16 or 128 channels
with random beam origins and angles up to 45 degrees, f-numbers from 0.125 to infinity (a
slope of 0), start depths from the minimum, random window tables and dead masks, both banks
and the self-test bank, and lines that follow each other at exactly the gap G. It records
the flags and weights in the second cycle of each sample's period. A NumPy script computes
every flag and weight from the integer form and the refresh rule above and compares them and
the tags. It also fails when the trace has no entry between refresh samples, no entry on a
refresh sample or no held weight that differs from the exact one.

A single index step lands exactly on its bound (c1 = 0) only while R(n) < 64, so only at
start depths below 32 samples, and random lines rarely reach it. The last line is
therefore placed on it: start depth 32, slope 8192, no dead element, and four axial beams
(angle 0), each at a distance Dx from one of channels 0 to 3 (1/16 sample) for which
16 Dx = k (32 + n) in a refresh sample n of that channel-beam. The script counts such steps
from the integer form and fails when there are none.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``apod_unit``
     - eleven lines, each sample and channel-beam checked
   * - ``apod_reset``
     - the same with a reset halfway through the sixth line, later lines checked whole
   * - ``apod_unit_128``
     - ``apod_unit`` at 128 channels (``make regress``)
