Control
=======

``lbf_control`` holds four units: the APB slave with its registers and counters
(``lbf_regs``), the configuration banks with the CRC-checked commit (``lbf_cfgbank``), the
line sequencer (``lbf_lineseq``) and the self-test (``lbf_selftest``). The register map, the transfer timing and the
outcome of requests that meet are in :doc:`../interface`. This note gives the behaviour
behind them.

Configuration banks
-------------------

Every banked table has two physical copies, ``BANK_0`` and ``BANK_1``. After reset the
active bank is ``BANK_0``, the shadow is ``BANK_1``, both are invalid and the generation
is 0. A descriptor's ``bank`` field names the physical bank its line uses, and the table
ports (``elem_o``, ``apod_o``, ``gain_o``, ``bank_regs_o``) are indexed by physical bank.

.. list-table::
   :header-rows: 1

   * - Table
     - Bits per bank
     - Storage per bank
     - Readers
   * - scan table
     - 131,072
     - RAM, 1,024 rows of 128 bits (four words, entry e in rows 4 e to 4 e + 3)
     - line sequencer, four rows per fire
   * - filter spectra
     - 32,768
     - 2 RAMs (one per lane), 128 rows of 128 bits, bin k of the lane in row k with
       partition p in bits 32 p + 31 : 32 p
     - spectral filter, both lanes every cycle
   * - element table
     - 32 ``NUM_CHANNELS`` (4,096 at 128 channels)
     - flops
     - line initializers of the delay generator and of the aperture unit, one entry each
       per cycle at their own channel index
   * - apodization window
     - 1,024
     - flops
     - every aperture lookup, 512 per sample period
   * - gain table
     - 1,024
     - flops
     - depth gain of the back end, two adjacent entries per cycle
   * - bank registers
     - 512
     - flops
     - line parameters wired to the front end and the back end

The scan table and the spectra are RAMs behind the wrappers. The other four tables stay
in flops, each at most 4,096 bits per bank at 128 channels, because their readers take
them as whole arrays, several entries in the same cycle:

* The element table is read by the line initializers of the delay generator and of the
  aperture unit. They start at different times, each takes one entry per cycle at its own
  channel index and uses it in the same cycle. A RAM would need two read ports per bank
  and a read request with one cycle of latency from each initializer.
* The apodization window feeds every aperture lookup at once.
* The gain curve is interpolated from two adjacent entries every cycle.
* The bank registers are wired straight to the units as static fields.

The spectral filter requests a bin k on one FFT lane (``coef_req_bin_i``, 0 to 127) and a
physical bank. Lane 0 returns bin k and lane 1 bin k + 128 of every partition. The set
appears on ``coef_o[lane][partition]`` exactly ``COEF_LAT`` = 2 cycles after the request
cycle and holds until the next request's data replaces it.

Shadow access
~~~~~~~~~~~~~

A shadow access is a read-modify-write of the 128-bit row that holds the word (four
consecutive words, or one bin of four partitions for the spectra). The row is
read in the first access cycle, the word is extracted or merged with the strobed bytes in
the second, and a write lands in the third, the cycle with ``pready_o`` high. The host has
priority over the CRC engine on every RAM port.

A write of bank-register word 1 (``START_DEPTH``) whose bits 11:0 are below
``START_DEPTH_MIN`` (32), or whose ``pstrb_i`` 1:0 is not 0b11, is refused like a write
to an unmapped word: it ends with PSLVERR, changes nothing and does not abort a commit.
The check uses the write data and strobes only, so a bank that passes its CRC check always
has a legal start depth.

Commit
~~~~~~

We keep the commit in one small state machine.

.. list-table::
   :header-rows: 1

   * - State
     - Left when
     - Next
   * - idle
     - commit request
     - wait if the shadow is busy, else check
   * - wait
     - the shadow is no longer busy
     - check
   * - check
     - CRC done and equal to ``CRC_EXPECTED``
     - armed
   * - check
     - CRC done and different (``CRC_FAIL``)
     - idle
   * - check, armed
     - a shadow write completes (``COMMIT_ABORT``)
     - idle
   * - armed
     - swap (``COMMIT_DONE``)
     - idle

The CRC engine reads the scan table and the register tables (the prefix) row by row in
the order of the bank image's CRC definition, one 128-bit row per cycle. The row is
registered after the RAM, and the CRC update is split in two stages: the 32-bit
contribution of the row is registered first, and the next cycle adds it to the running
state shifted over 128 bits. The update is linear, so each stage is a balanced tree of
exclusive ors. A row holds four
consecutive words and the CRC takes them word 0 first, each word least significant bit
first (the reflected CRC-32 over bytes sent least significant byte first). The prefix has
R = 1,060 + ``NUM_CHANNELS`` / 4 rows (1,092 at 128 channels).

The spectra cannot be read in word order at 128 bits per cycle, because a spectrum row
holds four partitions. We split them into eight segments of 128 words (partition p,
lane l), in the CRC order p0 l0, p0 l1, p1 l0 and so on. While the prefix is read, both
lane RAMs are read bin by bin and each segment's CRC is taken from a zero state, 32 bits
per cycle, in 128 cycles. After the prefix the running CRC is shifted over each segment
in turn by 32 rows of zeros, and the segment's CRC is added to it (exclusive or) with the
last zero row. This equals the CRC over the segment's words because the CRC register is
linear. The combination takes 256 cycles.

``CRC_COMPUTED`` is written at the end of every check, matched or not, and not on an
abort.

Let X be the last access cycle of the ``CTRL`` write that requests the commit. With the
shadow not busy, the request reaches the bank logic in X + 1, the first row is read in
X + 2 and the last in X + R + 1, the combination runs from X + R + 5 to X + R + 260, its
last step reaches the state in X + R + 261, and the commit is armed (or fails) in cycle
X + R + 263, which is X + 1,355 at 128 channels.
Every cycle in which a host access takes the row port before the prefix is read (the
first access cycle of any shadow access, the last access cycle of a shadow write) delays
this by one cycle.

A swap happens in a cycle when the commit is armed, no accepted shadow write completes, no
shadow access is in its first two access cycles, no fire is being evaluated (E1 to E7
below), and either a fire arrives or no descriptor slot is valid. An idle sequencer
therefore swaps in the first armed cycle. In the swap cycle the active bank flips, the
generation increases by one and the banks become valid. A fire in the swap cycle is
evaluated against the new bank and generation.

The shadow is busy while any valid descriptor slot names the shadow bank. This is the
case from a swap until the packer has finished the last line of the old bank.

Line sequencer
--------------

Admission pipeline
~~~~~~~~~~~~~~~~~~

Every fire is handled in a fixed pipeline counted from its fire cycle E0.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - E0
     - Rule 1 is checked with the freeze request, the freeze state and the bank validity of
       this cycle (after a swap in it). A refused fire ends here. It is counted in
       ``FIRE_REFUSED``, which shows it from E0 + 2. Otherwise the line index, the fire period F and the bank and
       generation active in this cycle are latched.
   * - E1 to E4
     - The four rows of the scan entry are read from the latched bank.
   * - E5
     - The last row arrives.
   * - E6
     - The entry is decoded (``lbf_decode_scan``), B is computed (``lbf_num_blocks``) and
       rules 2 to 6 are checked.
   * - E7
     - Rule 7 is checked against the slots valid in this cycle. An admitted line is
       written into the lowest free slot with its dead mask, and the slot status is
       cleared.
   * - E8
     - ``admit_valid_o`` and ``admit_slot_o`` pulse, and the slot is visible on
       ``slot_valid_o``, ``desc_o`` and ``dead_mask_o``.

A fire in E1 to E7 of an earlier fire is dropped at once (counted in ``FIRE_DROPPED`` when
rule 1 holds, otherwise in ``FIRE_REFUSED``). It never changes the evaluated line. A swap
is held from E1 to E7, so the entry and the descriptor always come from one bank.

The rules are those of the specification's admission section. F_prev, L_prev, N_prev and
B_prev belong to the last admitted line. We compute the interval F - F_prev modulo 2^32
and treat the previous line as absent when no line has been admitted since reset or when
at least 16,383 periods have passed since the last admission, so rules 4 to 6 hold then.

Every drop pulses ``refuse_drop_o`` for one cycle in the cycle after the drop, sets
``LINE_DROP`` and updates ``LAST_DROP``. When an E7 drop and an E0 drop meet in one cycle, the second pulse
follows in the next cycle.

Slots and status
~~~~~~~~~~~~~~~~

A slot is freed in the cycle after ``line_done_valid_i`` names it. ``fe_status_valid_i``
writes ``fe_status_i`` into the named slot's status. ``MASKED_TAPS`` adds its 23-bit masked
count, and a set ``trk_fault`` increments ``TRACKING_FAULTS`` and raises
``TRACKING_FAULT``. ``overrun_drop_i`` increments ``LINES_DROPPED`` and raises
``OVERRUN``.

Self-test line
~~~~~~~~~~~~~~

The self-test unit (:doc:`selftest`) sits in ``lbf_control``. While it waits or runs, rule
1 refuses every fire. When it admits its test line, the sequencer writes the descriptor it
supplies into the lowest free slot, with an empty dead mask and a cleared status, and
pulses ``admit_valid_o`` in the next cycle as for any admission. The test line does not
change the previous-line values of rules 4 to 6, and it marks neither physical bank as in
use, so it never makes the shadow busy.

At a self-test time-out the unit pulses ``release_o`` in the time-out cycle. The
sequencer then clears the valid bit of every slot that holds a ``BANK_SELFTEST`` line, at
the same clock edge as a done report would, but without one. The packer takes the same
pulse and closes the test line if it has it open. Admission resumes in the next cycle, as
after a test line that is done.

Freeze
~~~~~~

``FREEZE`` moves the sequencer from running to draining. It becomes frozen, sets
``FROZEN`` and raises its interrupt once no slot is valid, no fire is evaluated and
``packer_idle_i`` is high. Clearing ``FREEZE`` in either state returns it to running at
the edge that ends the first cycle with the request low. A fire in that cycle, the cycle
after the write completes, still meets the old state and is refused. An armed commit
swaps while frozen, because no line is in flight.

Reconfiguration latency
~~~~~~~~~~~~~~~~~~~~~~~

PRI_MIN (1,280 periods, 2,560 cycles) keeps a full-bank commit within two line boundaries
even when it is requested right after a swap at fire F_k.

* The shadow stays busy until line k - 1 leaves the packer. Its last block of stream B
  enters the forward FFT at most L_MAX + K + CAS_LEAD + 66 periods after F_k, because
  F_k - F_(k-1) is at least 128 B_(k-1). The forward FFT, the filter, the pair reorder, the
  inverse FFT, the output reorder, the back end and the packer add about 520 periods, so
  the shadow is free by about F_k + 1,340 at K = 32.
* The check then takes R + 263 = 1,355 cycles, under 680 periods.
* The commit is armed by about F_k + 2,020, before F_k + 2 PRI_MIN = F_k + 2,560, which is
  the earliest second line boundary after the request. The swap takes place at that fire.

The slot of a line is freed when its trailer enters the output FIFO, so a stalling sink
does not lengthen the busy time. Host reads of the shadow during the check lengthen it
by at most one cycle each. The unit test ``control_latency`` runs this case with lines that
alternate between B = 10 at L = 464 and B = 6 at L = 719, fired exactly PRI_MIN apart,
and a packer that frees each line L_MAX + 128 B + 586 periods after its fire.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

Counters are 32 bits and saturate. Each interrupt source sets its ``IRQ_RAW`` bit in the
cycle after the event. ``RAMP_FAIL`` is raised by any ramp fail bit rising, and
``STROBE_ERR`` by every ``strobe_error_i`` pulse.

Reset
-----

Reset returns every register to the value in the register map, empties the slots,
invalidates both banks, sets the generation to 0 and the active bank to ``BANK_0`` and
drops a commit in any state. The tables in flops (element, apodization, gain and bank
registers) of both banks, the descriptors and dead masks of the slots and ``coef_o`` are
cleared to zero. The scan table and the spectra are in RAM, which is not reset, and are
undefined until written. ``pready_o`` is low while ``lbf_control`` is in reset and in the
first cycle after its own reset ends, and a fire in the first cycle after reset is refused
because no bank is valid.

Verification
------------

The unit testbench (``dv/unit/control``) drives ``lbf_control`` with an APB master, a
fire driver, a packer stand-in that frees each line after a set latency and a filter
stand-in that reads coefficients. Expected CRCs come from a byte-wise model in the
testbench, which is itself checked against ``zlib.crc32`` on an image written by
``make_image.py``. Descriptors are checked against the image of their generation at
every admission.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``control_apb``
     - reset values, read and write, strobes, every PSLVERR case, stored shadow bits,
       W1C and counter clear against a same-cycle event, ramp and strobe inputs, an
       access and a fire in the first cycle after reset
   * - ``control_commit``, ``control_commit_128``
     - idle swap within 1,500 cycles, swap at the next fire with lines in flight, table
       ports, coefficient latency, line status and counters, the count of the largest
       line in a slot and in ``MASKED_TAPS``, which saturates after 1,024 such lines
   * - ``control_crc_fail``
     - mismatch keeps the old bank, retry after a mismatch
   * - ``control_abort``
     - shadow write while checking and while armed, shadow reads during the check
   * - ``control_busy``
     - refused shadow accesses and a waiting request while old-bank lines are in flight
   * - ``control_admission``
     - every admission rule alone and at its boundary, a fire during evaluation, two
       drops in one cycle, no free slot, a fire while freezing
   * - ``control_freeze``
     - drain, the wait for ``packer_idle_i``, a commit while frozen, a withdrawn freeze
   * - ``control_reset``
     - reset during a shadow write, a check and a line, then a read and a fire in the
       first cycle after it
   * - ``control_swap_race``, ``control_swap_race_128``
     - a fire in each cycle from ten before to four after the arming cycle, with and
       without a line in flight, and a shadow write completing in, before, at the start
       of and after the fire cycle
   * - ``control_latency``
     - a commit requested right after a swap at PRI_MIN takes effect by the second fire
   * - ``control_zlib``, ``control_zlib_128``
     - the CRC of a random image against ``zlib.crc32``
   * - ``control_random``
     - random legal and illegal entries fired near the rule thresholds against a
       reference of the admission rules, with good and bad commits in between
   * - ``control_start_depth``
     - start-depth writes below the minimum, with every partial strobe and at the
       minimum, a refused write during a check that does not abort it
   * - ``control_selftest``, ``control_selftest_128``
     - a self-test request with two lines in flight and a commit armed, fires refused
       while it waits and runs, the test descriptor and empty dead mask, the echo on every
       lane and period, the signature against a byte-wise model, a forged pass, beats
       outside the test, a second request, the time-out with its slot released, a fire
       refused in the time-out cycle and one admitted in the next cycle, and a reset in
       mid-test
   * - ``control_selftest_post``
     - the power-on request, a fire and shadow writes during it

``dv/unit/control/formal/control.sby`` proves by k-induction, at 8 channels and with the
RAM contents left free, that the scan entry is always read from the active bank during an
evaluation, that the active bank follows the generation parity, that every valid slot's
bank matches its generation, that a valid descriptor never changes, that no swap happens
during an evaluation and that a shadow access never targets a bank with lines in flight.
It runs from its own folder with ``sby -f control.sby``. With the self-test unit in the
block it took 55 to 81 seconds of wall time in ``make formal`` on a shared machine. The
same properties are concurrent assertions in the simulations. The proof does not cover
the CRC value or the arming time, which the simulations check.

``make formal`` also runs the proof on a copy of the RTL with the deliberate test bug p1
of ``dv/formal_bugs.tsv``, in which a host access takes the active bank in place of the
shadow bank. The proof must fail there, and it does at step 2. A commit needs a full CRC
pass over the shadow bank, which takes far more than the 12 cycles of the base case, so a
bug that acts only at a swap would show up as a failed induction step, not as a trace from
reset.
