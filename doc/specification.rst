Lawndale-BF specification
=========================

Lawndale-BF is a 128-channel, four-beam dynamic-focus receive beamformer with pulse
compression and quadrature output. It is one synchronous block, ``lbf_top``, on one
64 MHz clock. The ADC sample rate is 32 MSa/s, so a sample period is two clock cycles.
``NUM_CHANNELS`` is the one size parameter. It is 128 in the product and 16 in the layout
build, and it must be a multiple of 8. There are always four beams.

Ports and registers are specified in :doc:`interface`. This note specifies the behaviour
behind them, exactly wherever an expected value depends on it. The unit sections that
follow the common rules are kept in ``doc/spec/``.

.. contents::
   :local:
   :depth: 1

Data path
---------

.. code-block:: text

    adc lanes -> ingest -> channel buffer -> interpolate and sum -> cascade -> OLS framer (in)
                              ^ window base     ^ taps  ^ weights                   |
                          delay generator ------+   aperture                    forward FFT
                                                                          |
                                                                  spectral filter
                                                                          |
    AXI4-Stream <- packer <- gain, NCO, decimation <- OLS framer (out) <- inverse FFT
                                                                    (pair reorder first)
    APB4 <-> registers, configuration banks, line sequencer

Each sample period the front end takes one sample per lane and produces one 24-bit sum per
beam. The beams are paired into two complex streams, A = beam 0 + j beam 1 and
B = beam 2 + j beam 3. Overlap-save runs with a 256-point transform and 128 new samples
per block, so each stream needs one transform per 128 sample periods and the forward and
inverse FFT are both busy every cycle while lines run back to back.

Time base
---------

The ADC strobe ``adc_valid_i`` comes every second cycle. The ingest unit locks a
free-running phase to the first strobe after reset. Phase 0 is the strobe cycle and is the
first cycle of a sample period (``tb.tick``). ``tb.period`` counts sample periods from
reset, modulo 2^32.

* A strobe in phase 1 (two strobes in adjacent cycles) is a strobe error. That strobe's
  data is ignored.
* A missing strobe in phase 0 is a strobe error. Every lane repeats its previous sample.
* A strobe error sets the sticky status bit ``STROBE_ERR`` and raises its interrupt. The
  time base never relocks, so a strobe error never moves the schedule.

The sample strobed in period t has buffer position t. A ``tx_fire_i`` pulse in either
cycle of period F fires the line at period F, and the sample strobed in period F is the
line's acoustic time zero. A fire before the lock is evaluated with F = 0, and its line
runs from period 0.

Interface timing inside the block
---------------------------------

Period-rate streams (ingest, delay generator, aperture, channel buffer, sums, framer
output, I/Q) change only in the first cycle of a period. Their ``valid`` is high for
exactly one cycle, the ``tb.tick`` cycle, and their data holds for both cycles of the
period. Block streams (framer to FFT to filter to inverse FFT) carry one pair per cycle,
128 consecutive cycles per block, with ``sop`` and ``eop`` on the first and last cycle.

Every stream carries the descriptor slot of its line, so every unit looks up what it needs
in the slot table. Units work on lines in fire order.

Lines and the schedule
----------------------

A line is described by its scan-table entry (see :doc:`interface`). With N samples
(a multiple of 128, 128 to 8,192), compression delay D (0 to 128 P - 1), P partitions of
128 taps and first-output latency L, the line needs

    B = floor((N + D - 1) / 128) + 1

blocks. For N = 8,192 and D = 511 that is 68 blocks, exactly 8,704 sample periods.

The one schedule is fixed by the fire period F:

* The delay generator and the aperture unit present output sample n in period
  F + L - FE_LEAD + n, with FE_LEAD = 8.
* The channel buffer presents the window of sample n one period later.
* The beam sum of sample n leaves the adder trees in period F + L + n and enters the
  framer in period F + L + K + CAS_LEAD + n, with the cascade latency K (0 to
  CAS_K_MAX = 32) and CAS_LEAD = 2.
* Block j (j = 0 to B - 1) of stream A enters the forward FFT in the first cycle of
  period S_j = F + L_MAX + K + CAS_LEAD + 128 (j + 1) + SLOT_LEAD, with SLOT_LEAD = 2,
  and the block of stream B follows 64 periods later. The block grid therefore does not
  depend on L.
* L lies in [L_MIN, L_MAX] = [464, 719], so a line's sums reach the framer up to 255
  periods ahead of its slots.

Blocks past the line's last input half are tail-flush blocks of zero input. They use the
slots after the last data block, inside the gap before the next line, so the back end
never adds a bubble at a line boundary.

Admission
---------

``lbf_lineseq`` reads the scan entry of every fire from the bank that is active in the
fire cycle, and accepts the line only when all of these hold:

#. the block is running (not frozen, not freezing, no self-test waiting or running) and a
   valid bank exists;
#. the line index is below the bank's ``NUM_LINES``;
#. the entry is legal: N a multiple of 128 in [128, 8192], decimation not 0,
   D < 128 P, L in [L_MIN, L_MAX];
#. the front end is free: F + L >= F_prev + L_prev + N_prev + G, with G = 256;
#. the back-end slots are free: F - F_prev >= 128 B_prev;
#. the pulse repetition interval is at least PRI_MIN: F - F_prev >= 1,280;
#. a descriptor slot is free.

Every bank has ``START_DEPTH`` of 32 (16 samples) or more, because the aperture recursion
is exact only from that depth on (the delay tracker needs 12). The register path enforces
it: a shadow write of that word below 32, or without both low byte strobes, is refused
with PSLVERR and changes nothing (see :doc:`interface`). A bank with a smaller value can
therefore never pass its CRC check, and admission needs no rule for it.

F_prev and the other previous values belong to the last accepted line. K is the same
for every line in flight, so the rules compare lines without it, and the target PRI of
8,704 periods holds 68 blocks at any K. A fire refused for
reason 1 is only counted (``FIRE_REFUSED``). A fire refused for any other reason drops the
line whole: it is counted (``FIRE_DROPPED``), its index is kept in ``LAST_DROP``, the
``LINE_DROP`` interrupt is raised and the next packet's header carries the number of lines
dropped before it. No packet is sent for a dropped line.

PRI_MIN keeps a full-bank commit within two line boundaries. After a swap, the shadow is
busy until the previous line leaves the packer, at most about 1,340 periods later at
K = 32, and the CRC check takes under 700 periods. Two intervals of 1,280 periods cover both.

Descriptors
-----------

An accepted fire takes one of four descriptor slots (``lbf_desc_t``): line index,
generation, bank, the decoded scan entry, B and F. The dead-element mask is latched into
the slot at admission. A slot is valid from E8 of an admitted fire up to and including
the cycle after the packer finishes the line (its trailer written, or for a line cut or
removed by an overrun the later of that event and the arrival of its last sample). The per-line status
(``lbf_line_status_t``) lives in the slot. The cascade bits are written by the cascade
unit one cycle after the evaluation of the line's last sample, the rest by the front end at the line's
last sample.

Configuration banks
-------------------

Every banked table has two physical copies. One is active and one is the shadow, which
the host writes over APB. A commit request starts a CRC-32 over the whole shadow bank
(order in :doc:`interface`). A match arms the commit. An armed commit swaps the banks at
the next fire cycle, or at once when no line is in flight and no fire is being admitted.
The generation increases by one at every swap, and the fire in the swap cycle is admitted
against the new bank. A mismatch keeps the old bank and raises ``CRC_FAIL``. A shadow
write from the request until the swap aborts the commit and raises ``COMMIT_ABORT``. A
write that completes in the swap cycle counts as before the swap.

After a swap the old bank stays in use by the lines still in flight. Until the last of
them has left the packer the shadow is busy: a shadow write is refused with PSLVERR, a
commit request waits, and ``SHADOW_BUSY`` is set in the status register. After a swap the
shadow holds the previous configuration. Both banks are invalid after reset, and fires are
refused until the first good commit.

Packets
-------

Each line that is not dropped leaves as one AXI4-Stream packet: two header beats, the
payload, and one trailer beat with ``TLAST``. ``TUSER`` is high on the first header beat
only. The formats are in :doc:`interface`. The payload carries M = N / decimation output
samples, two beats per sample (beams 0 and 1, then beams 2 and 3).

Output overrun
--------------

The output FIFO holds 256 beats. When a header, payload or trailer beat of a line finds
it full, the rest of the line is discarded.

* If no beat of the line's header has been offered, the line's beats are removed from the
  FIFO by moving the write pointer back to the line's first beat. The line leaves no trace
  and is counted in the next header's dropped count.
* Otherwise the header stays whole, the write pointer moves back to the end of the header
  and a trailer with status ``dropped`` is written.

A beat is offered once it has left the FIFO for its two-beat output stage (the bus
register and the RAM read register behind it), and it stays until it is taken. Either way the following line
starts with a fresh header, and it is intact once the sink has taken the packets ahead of
it. A sink that keeps stalling can cost that line too, because the FIFO may still hold
earlier packets when it starts. ``OVERRUN`` is raised and ``LINES_DROPPED``
counts the line.

Freeze and reset
----------------

A freeze request stops admission at once. Lines in flight complete and leave, the output
FIFO empties, and then ``FROZEN`` is set and its interrupt raised. Fires while freezing or
frozen are counted in ``FIRE_REFUSED`` only. Clearing the request resumes admission.

``rst_ni`` resets the whole block, which has one clock domain. During reset and in the
first two cycles after its release (the reset synchronizer) ``pready_o`` is low,
``m_axis_tvalid_o`` is low, fires are ignored and strobes are ignored. The banks, the
generation and every counter return to their reset values.

Cascade
-------

Two chips can sum one beam together. The partner's partial sums arrive on ``cas_*_i``
with a tag (line index and the low four generation bits) on the first sample of each
line, and the cascade unit adds each partner sample to our sample with the same tag and
the same index. Our sums always pass through a delay of K + CAS_LEAD periods, whether a
partner is there or not, and the partner's sums wait in a FIFO of 64 samples. A late
partner therefore never moves a line's timing. ``cas_*_o`` carry our own sums with our
tag before the delay, so the next chip can add them.

K and the enable bit are unbanked (register ``CASCADE``) and can change only while no
line is in flight, because the back-end block grid is anchored at F + L_MAX + K +
CAS_LEAD and a change of K between two lines would shift one line's slots onto the next.

A partner sample that is missing when ours leaves the delay (a late partner, a gap or a
stopped partner), a partner line with an unknown tag (another generation or another line
index), a partner line with the tag of a line that already has one (an older tag) and a
partner that runs so far ahead that the FIFO is full are each counted, flagged in the
trailer where a line of ours is affected, and raise the ``CASCADE`` interrupt. The line
then goes on with a zero partner contribution and later lines are not affected. The rules
are exact in the cascade section.

Self-test
---------

After reset with ``post_en_i`` high, and on a write of 1 to ``CTRL.SELFTEST``, the
self-test stops admission, waits until no line is in flight and runs one short test line
on the built-in bank ``BANK_SELFTEST``. A synthetic point echo replaces the ADC lanes, so
lane offsets and the live dead mask have no effect. The test line has an empty dead mask,
generation 0, line index 0, and a dropped count of 0 and a fire period of 0 in its header,
whatever the live settings are, so the signature depends on nothing but the chip. It never
changes the banks, the generation or the real dropped-line count. The packer folds the
test line's beats into a CRC-32 signature instead of writing them to the output FIFO, so a
stalled sink cannot affect the test. Fires are refused for reason 1 and counted in
``FIRE_REFUSED`` from the request until the result. The result is reported in
``SELFTEST_STATUS`` and the ``SELFTEST_DONE`` interrupt. The test line, the echo and the
signature are specified bit-exactly in :doc:`spec/selftest`.

Numerical accuracy
------------------

The numerical target is measured on the 16-bit I/Q that leaves the block. The measurement
compares the I/Q of a line with a double-precision computation of the same chain from the
same beam sums, and it is defined once here.

* Echo: a point echo of the 512-tap Hann-windowed linear chirp c[n] = w[n] cos(2 pi
  phi[n]), n = 0 to 511, where phi[n] is the cumulative sum of 0.0625 + 0.1875 n / 512
  cycles per sample (2 to 8 MHz at 32 MSa/s) up to and including n, and w[n] is the
  Hann window of 514 points without its two end zeros (``numpy.hanning(514)[1:-1]``).
* Filter: the matched filter h[n] = 0.9 c[511 - n] / (sum of c[n]^2), loaded as four
  partitions of 128 taps (H_p[k] = round(2^14 DFT256 of partition p zero-padded to 256
  points), both parts rounded half up). A full-scale echo compresses to 90% of the beam-sum
  full scale.
* Line: N = 2,048 samples, D = 511, the echo starting at beam-sum sample 1,000 of the line
  on every beam (with signs +, -, +, - on beams 0 to 3), so the compressed peak falls on
  RF sample 1,000.
* Back end: gain entries G[k] = 3,000 + 37 k, ``NCO_STEP`` 10,247 and the smallest
  ``OUTPUT_SHIFT`` at which no I/Q value saturates (7 for a full-scale echo at the beam
  sums), at decimation 2, 4 and 8.
* Reference: the linear convolution of each beam's sums with h in double precision, the
  first D outputs discarded, multiplied by the straight-line gain curve through G[k] / 2^12
  (no rounding), by exp(-j 2 pi n ``NCO_STEP`` / 2^16), filtered by the halfband stages of
  :doc:`spec/ddc` with h[j] / 2^16 and zero padding, the even samples kept, and divided
  by 2^``OUTPUT_SHIFT``, with no rounding or saturation anywhere.
* Figure: for each beam, the peak power max |r[m]|^2 of the reference r over the line's
  M = N / dec outputs, divided by the mean error power of the M outputs,
  mean |y[m] - r[m]|^2, where y is the I/Q seen. The figure is the worst beam, in dB, and
  the target is at least 66 dB at every decimation.

Full scale is the largest echo that saturates no stage. The stages saturate at these
points:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stage
     - Saturation
   * - Ingest
     - the 12-bit code range, [-2,048, 2,047], after offset removal
   * - Beam sum
     - 24 bits, [-2^23, 2^23 - 1]. A full-scale in-phase echo at unit weight reaches at
       most 327,675 / 8 per channel (655,350 at 16 channels, 5,242,800 at 128), so through the
       front end the ADC range is reached first at both sizes.
   * - Forward FFT
     - 24-bit output. The 1/256 scaling keeps the chirp echo of two full-scale beams at about
       0.15 of it.
   * - Spectral filter
     - 24-bit output per bin
   * - Inverse FFT
     - 24-bit output, a compressed RF peak of 2^23. With the filter above the compressed
       peak is 0.9 of the echo, so the beam-sum range is reached first.
   * - Gain, NCO mixing, halfbands
     - none, the words grow instead (28, 28, 29, 30, 31 bits)
   * - Output
     - 16 bits after ``OUTPUT_SHIFT``

So an echo fed as beam sums is full scale at an amplitude of 2^23 - 1 at the beam sums,
and an echo through the front end is full scale at the ADC range on every channel. The
error budget of the chain, stage by stage, is in :doc:`spec/ddc`.

Unit sections
-------------

.. toctree::
   :maxdepth: 1
   :glob:

   spec/*
