Self-test
=========

``lbf_selftest`` checks the whole receive chain without the host's configuration. It runs
one short test line on the built-in bank ``BANK_SELFTEST``, drives a synthetic point echo
into the ingest in place of the ADC lanes, and folds the beats that the packer forms for
the test line into a CRC-32 signature. The test line never enters the output FIFO and no
packet is sent for it. The signature is compared with a constant computed by the reference
model, and the result is reported in ``SELFTEST_STATUS``, ``SELFTEST_SIGNATURE`` and the
``SELFTEST_DONE`` interrupt.

The unit sits inside ``lbf_control``. The line sequencer takes the test line into a
descriptor slot, the data path treats it as an ordinary line of bank ``BANK_SELFTEST``, and
the packer diverts its beats to the signature.

Sequence
--------

A test starts when a request is taken, and goes through these steps.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Step
     - What happens
     - Left when
   * - wait
     - ``SELFTEST_STATUS.RUNNING`` is set and done, pass, fail and time-out are cleared.
       Admission stops, and every fire from now on is refused for reason 1 and counted in
       ``FIRE_REFUSED``. Lines already admitted, and a fire under evaluation, run on. The
       CRC register is set to 0xFFFFFFFF.
     - no descriptor slot is valid, no fire is under evaluation and the time base is
       locked, in a phase-1 cycle
   * - lead-in
     - The echo is injected for 16 periods.
     - the tick cycle of the 17th period, which is period F
   * - line
     - In the tick cycle of period F the test line is admitted with fire period F. The echo
       is injected up to period F + 767. Every packer beat of the test line is folded into
       the CRC.
     - the end cycle: the cycle in which the packer reports the test line done, or the
       time-out cycle, the tick cycle of period F + 4,096
   * - result
     - ``SELFTEST_SIGNATURE`` takes the complemented CRC. Pass is set when the line was
       done and the signature equals the block's own entry of ``SELFTEST_SIGNATURE`` in
       ``lbf_selftest_sig_pkg``, fail otherwise. Done is set, running is cleared and
       ``SELFTEST_DONE`` is raised.
     - the cycle after the end cycle

A good chip finishes the test line about 1,500 periods after F. The registers show the
result from the cycle after the end cycle, and admission resumes in that same cycle: a
fire in it is evaluated by the rules as usual. A fire in the end cycle is still refused.

Time-out
--------

A test line that is not done by the tick cycle of period F + 4,096 times out. A done
report in that cycle counts as done, not as a time-out. The test then ends in the
time-out cycle like any test, with these differences:

* fail and ``SELFTEST_STATUS.TIMEOUT`` are set, and pass is cleared;
* ``SELFTEST_SIGNATURE`` holds the complemented CRC of the beats folded so far (0x00000000
  when no beat was folded);
* the test line is released, as below, so that nothing of it stays in the block.

The same ``SELFTEST_DONE`` interrupt is raised, and admission resumes in the cycle after
the time-out cycle, as after a test line that is done.

The release takes effect at the end of the time-out cycle:

* The line sequencer frees the test line's descriptor slot without a done report, so
  ``slot_valid_o`` of that slot is low from the next cycle. The slot can be taken by the
  next admitted line. The freed slot does not count as a line done for any counter.
* The packer closes the test line if it holds it open. It forms no further beat of that
  line, and a later sample of it (first marker clear) is discarded without a beat and
  without a done report. The packer then counts as idle once its FIFO is empty, so a
  freeze requested during or after the test can complete.
* The ingest stopped injecting at period F + 767, and the signature takes no beat after
  the end cycle.
* The delay generator, the aperture unit, the beam sum, the cascade, the framer, the
  spectral filter and the back end are scheduled from the fire period of a line, not from
  its completion. On the test line they finish their last work well before F + 4,096 and
  keep nothing that a later line reads, because a line starts from zero in every one of
  them (the framer's zero start, the filter's earlier spectra counted as zero, the
  halfbands' masked taps). They need no action at the time-out.

A good chip cannot make its test line miss the time-out, so a test reaches it only
through a fault in the data path. Verification makes the test line unable to finish with
a testbench force on the sample valid between the back end and the packer, the net
``iq_valid`` of ``lbf_top``, during a power-on test or a requested test with no line in
flight:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Force
     - Expected
   * - ``iq_valid`` forced to 0 from before the test line's first sample until after
       ``SELFTEST_DONE``
     - The packer never opens the line. The time-out ends the test with fail and
       time-out set and a signature of 0x00000000.
   * - ``iq_valid`` forced to 0 after the packer has taken j samples of the test line
       (1 <= j <= 31), until after ``SELFTEST_DONE``
     - The line stays open in the packer until the time-out. Fail and time-out are set
       and the signature is the CRC of the first 2 + 2 j beats of the test line as
       defined under Signature.

In both cases the next fire after the result is evaluated as usual, a normal line is
admitted into a free slot and its packet is complete, and a freeze requested after the
result completes once that line has left. Between the test line's samples the net is
low for 15 of every 16 cycles, so a force that starts after the j-th sample has been
taken and before the next one meets no sample halfway.

Requests
--------

A request comes from a write of 1 to ``CTRL.SELFTEST`` (with ``pstrb_i[0]`` set), or from
``post_en_i``. The request cycle of a write is the cycle after its access phase completes
(``pready_o`` high). The strap is sampled once, in the first cycle after the block leaves
reset, which is then the request cycle. A request waits for the first ADC strobe, because
the test line is timed by the time base.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Situation
     - Outcome
   * - lines in flight
     - The test waits until every admitted line has left the packer. Admission is
       stopped from the cycle after the request cycle, so the wait ends, and the test
       line is always alone in the data path.
   * - a fire in the request cycle
     - The fire is evaluated by the rules with the state before the request, as if no
       test had been requested. If it is admitted, the test waits until its line has left
       the packer. If a rule refuses it, it is dropped, counted and reported as any
       dropped fire (``FIRE_DROPPED``, ``LAST_DROP``, ``LINE_DROP``), and the test starts
       after its evaluation. A fire in the next cycle is refused for reason 1.
   * - a commit pending, checking or armed
     - The test neither waits for the commit nor stops it. The test line uses neither
       bank nor the generation. An armed commit that finds no line in flight swaps at
       once, so it never swaps during the test line unless a fire arrives, and a swap
       during the test changes nothing in the test.
   * - freeze
     - A test may run while freezing or frozen. The freeze completes only when the test
       line has left or was released at a time-out, and the block stays frozen after the
       test.
   * - a request during a test
     - Ignored, whether the test waits or runs.
   * - reset
     - Ends the test without a result. ``SELFTEST_STATUS`` and ``SELFTEST_SIGNATURE`` are
       0 after reset, and a test runs again only when ``post_en_i`` is high or a new
       request is written.

The test never writes a bank, never reads the host's banks, never changes the generation,
and leaves ``FIRE_DROPPED``, ``LINES_DROPPED``, ``LAST_DROP`` and the dropped count of the
packer unchanged. The next real packet therefore reports every line lost before it.
``MASKED_TAPS`` and ``TRACKING_FAULTS`` count the test line like any line (0 on a good
chip). The next real fire is checked by the admission rules against the last real line.

Test line
---------

The line sequencer writes this descriptor into the lowest free slot and the dead mask of
the slot is empty.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - line index
     - 0
   * - generation
     - 0
   * - bank
     - ``BANK_SELFTEST``
   * - fire period
     - F, the admission period
   * - N, decimation code
     - 256, 3 (by 8), so M = 32
   * - P, D
     - 1, 0, so B = 2 blocks
   * - t0, L
     - 0, 512
   * - beam b origin
     - x = 0, z = 0
   * - beam b ``sin_theta``
     - -28,107,284, -9,370,046, 9,370,046 and 28,107,284 for b = 0 to 3
   * - beam b ``cos_theta``
     - 1,073,373,879, 1,073,700,939, 1,073,700,939 and 1,073,373,879 for b = 0 to 3

The beams are steered by -1.5, -0.5, 0.5 and 1.5 degrees (s1.30, rounded to nearest).

Built-in bank
~~~~~~~~~~~~~

A test line reads no value of the host's banks. Every unit takes the values of a
``BANK_SELFTEST`` line from these constants, so the test gives the same result on a block
whose banks were never written, whatever they hold after reset.

.. list-table::
   :header-rows: 1

   * - Value
     - Built-in constant
     - Unit
   * - element c
     - x = 48 (2 (c mod 16) - 15), z = 0 (1/16 sample), a 6-sample pitch
     - delay generator, aperture
   * - ``START_DEPTH``
     - 32 (16 samples)
     - delay generator, aperture
   * - ``APERTURE_SLOPE``
     - 0x4000 (F# 0.5)
     - aperture
   * - window entry k, k = 0 to 63
     - 0x8000 - 0x0200 floor(k^2 / 256), from 0x8000 for k up to 15 to 0x6200 for k = 62
       and 63
     - aperture
   * - spectra
     - one-partition unit spectrum, H_0[k] = 2^14
     - spectral filter
   * - gain entry k, k = 0 to 63
     - 0x0B00 + 0x0200 k (0.6875 + 0.125 k in u4.12)
     - back end
   * - ``NCO_STEP``
     - 0x0763
     - back end
   * - ``OUTPUT_SHIFT``
     - 0
     - back end

Every group of 16 channels sits on the same 16 positions, centred on x = 0. Channels
c and c + 16 therefore have the same delays, so the test line of a 128-channel build has
the delays, aperture and window behaviour of the 16-channel build on every channel.

The ingest injects the echo in place of the lanes, so lane offsets and the live dead mask
have no effect on the test line.

The aperture grows during the test line. In sample 0 channels 5 to 10 of each group of 16
are inside on every beam. The other channels enter in pairs on every beam, channels 4 and
11 in sample 10, 3 and 12 in sample 22, 2 and 13 in sample 34, 1 and 14 in sample 46 and
0 and 15 in sample 58. The echo peaks in sample 48 of every beam sum, when channels 1 and
14 have just entered and channels 0 and 15 are still outside. Channels 4, 5, 10 and 11
take index steps of two in the first 16 samples. The signature therefore depends on the
aperture edge, on the index recursion with its single and double steps, and on the window
entries that the channels hold as the echo passes.

Output range
~~~~~~~~~~~~

The line is chosen so that the signature covers every output bit. Decimation by 8 runs
all three halfband stages, the gain segments rise so that the depth gain interpolates,
and the odd NCO step takes every phase residue. In the payload of every beam, I and Q
each toggle all 16 bits, and each reaches a magnitude of at least 2^14 (the largest of
all is below 28,000), with no saturation. The point echo gives one large output sample
per beam, in which I and Q are both negative. Verification checks these properties on
the reference model's payload of the test line at every legal size.

The magnitude of 2^14 is not reached at two sizes, where every other property holds:

* at 8 channels only lanes 0 to 7 carry the echo, and the peaks of beams 0 to 3 are 11,754,
  11,561, 11,105 and 10,604 in I and 7,227, 8,007, 8,739 and 9,389 in Q;
* at 40 channels the Q of beam 0 peaks at 15,821.

In those payloads bit 14 never differs from the sign bit, so the signature does not cover
a fault that acts only on the largest magnitudes of the output.

Synthetic echo
--------------

The echo is injected in periods F - 16 to F + 767. In those periods ``echo_valid_i`` of
the ingest is high and the sample of period F + k on lane c is e_c(k), signed 12 bits.
Outside the pulse defined below the lanes 0 to 15 carry 0.

Lanes 0 to 15 carry a point echo from a target at x = 1, z = 40 samples. Lane c carries the
pulse w = (-400, 900, 1800, 900, -400) in periods F + A_c - 2 to F + A_c + 2, so e_c(A_c) =
1800, where A_c = round(40 + sqrt((3 (2c - 15) - 1)^2 + 40^2)):

.. list-table::
   :header-rows: 1

   * - c
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A_c
     - 101
     - 97
     - 92
     - 89
     - 86
     - 83
     - 81
     - 80
     - 80
     - 81
     - 82
     - 85
     - 88
     - 91
     - 95
     - 99

Lanes 16 and up carry a constant in every injected period, e_c = f_j u_c, where
j = floor(c / 16) is the lane's group of 16. The base level u_c is v for even c and -v
for odd c, with v = 682 when bit 1 of c is 0 and v = 341 when it is 1. The group factors
f_1 to f_7 are 1, 1, -2, 1, -1, 1 and -1.

Lanes c and c + 16 sit on the same element position, so they have the same delays,
aperture flags and weights in every sample. A constant window is interpolated exactly
(every row of the interpolator table sums to 2^14), and every window entry of the
built-in bank is a multiple of 0x0200, so each weight scales a constant lane exactly. The
group factors add up to zero, so the constant lanes add exactly zero to every beam sum of
the 128-channel build (and of a 64- or 96-channel build). The beam sums, and with them the
signature, are the same in the 16- and 128-channel builds, while a stuck or swapped bit on
any lane from 16 up still changes them.

Signature
---------

The packer forms the beats of the test line exactly as for a packet, in the same order,
with two fields fixed, and passes each beat to the self-test instead of the FIFO:

* header beat 0: line index 0, generation 0, M = 32, decimation code 3, beam count field
  3 and a dropped count of 0;
* header beat 1: 0 in the fire-period field (bits 31:0), N = 256, D = 0, P = 1;
* 64 payload beats, two per output sample as in the packet format;
* the trailer, with the status of the line (0 on a good chip).

The signature is the CRC-32 of the IEEE 802.3 polynomial, reflected, with initial value
0xFFFFFFFF and final complement, over the 67 beats in that order, each beat as eight bytes
with the least significant byte first. This is the CRC of the bank image applied to the
beats as 64-bit little-endian words. Nothing else enters it: no beat of another line, no
``TUSER`` or ``TLAST``.

The dropped bit of the trailer stays 0, because the test line has no FIFO to overrun. The
cascade partner is not used for the test line, so its trailer's cascade bits are 0.

The expected value depends on the channel count, because the lanes that a build has
change the beam sums. ``SELFTEST_SIGNATURE`` (``localparam logic [31:0]``, one entry per
legal size) of the package ``lbf_selftest_sig_pkg`` in ``rtl/lbf_selftest_sig_pkg.sv``
holds entry k for ``NUM_CHANNELS`` = 8 (k + 1), and the block selects its own entry at
elaboration. A generator in ``dv/`` runs the reference model on the test line defined here
at every legal size and writes that file. It is the only source of the values.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Description
   * - ``tb_i``
     - in
     - time base
   * - ``post_en_i``
     - in
     - strap, sampled in the first cycle after reset
   * - ``request_i``
     - in
     - one-cycle pulse for a write of 1 to ``CTRL.SELFTEST``
   * - ``lines_idle_i``
     - in
     - no descriptor slot valid and no fire under evaluation
   * - ``hold_o``
     - out
     - admission stopped (waiting or running)
   * - ``admit_o``, ``desc_o``
     - out
     - one-cycle pulse that admits the test line, and its descriptor
   * - ``line_done_valid_i``
     - in
     - the packer has finished a line
   * - ``echo_valid_o``, ``echo_sample_o[c]``
     - out
     - echo injection, to the ingest
   * - ``sig_valid_i``, ``sig_data_i``
     - in
     - one beat of the test line from the packer
   * - ``status_o``, ``signature_o``
     - out
     - running, done, pass, fail and time-out, and the last signature
   * - ``done_o``
     - out
     - one-cycle pulse when a test ends, for ``SELFTEST_DONE``
   * - ``release_o``
     - out
     - one-cycle pulse in the time-out cycle, to the line sequencer and the packer

Verification
------------

The unit is tested in the control testbench with a stand-in for the packer: a request
while lines are in flight waits and refuses fires, the test line's descriptor and dead
mask, the echo timing and values, a signature computed by the testbench from the beats it
feeds, a beat outside the test not folded, a time-out with the slot released and a line
admitted after it, a request during a test, and the power-on request. The packer test sends test lines into a full FIFO with dropped fires.
The top-level tests run the whole design against the reference-model signature, and force
``iq_valid`` as given under Time-out.

Deliberate test bugs check that the signature catches faults. Each row of
``dv/selftest_bugs.tsv`` is one line planted in a copy of the RTL under ``build/``, never
in ``rtl/``, and its test ``top_selftest_bug_<id>`` requires the power-on test of that copy
to report fail. The copies run with the stop on a failed assertion lifted, because the chip
has no assertions and only the self-test's own result counts. The front-end rows (``f<n>``) are drawn with the mutant operators from the
delay generator, the aperture unit and the channel buffer, in the order that ``shuf``
gives the candidate lines with the seed recorded in ``dv/top/selftest.py``
(``python3 dv/top/selftest.py draw <count>`` adds the next rows). A row that the self-test
does not catch stays, and its test is listed in ``dv/known_failures.txt`` with the reason.
A row proved equivalent with EQY leaves the table for ``dv/selftest_proofs/proofs.tsv``,
which keeps the line, the verdict and a hash of the proof inputs
(``python3 dv/selftest_proofs/prove.py`` proves and records, ``--check`` compares).
