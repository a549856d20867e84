Lawndale-BF interface
=====================

This note specifies what is seen at the ports of ``lbf_top``: the signals, the packet
format, the configuration bank image and the register map. Widths use the names of
``lbf_pkg``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 128
     - element channels, a multiple of 8, at most 128 (16 in the layout build)

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 64 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released through a two-stage synchronizer
   * - ``adc_valid_i``
     - in
     - 1
     - common ADC strobe, every second cycle
   * - ``adc_data_i[NUM_CHANNELS]``
     - in
     - 12
     - offset-binary ADC code per lane, valid with the strobe
   * - ``tx_fire_i``
     - in
     - 1
     - one-cycle pulse that fires a line
   * - ``tx_line_i``
     - in
     - 8
     - scan-table index of the fired line, valid with ``tx_fire_i``
   * - ``paddr_i``
     - in
     - 18
     - APB4 byte address, bits 1:0 ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``
     - out
     - 1
     - APB4 ready, low in reset
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error: unmapped address or refused access
   * - ``m_axis_tdata_o``
     - out
     - 64
     - packet beat
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - beat valid, held with stable data until taken
   * - ``m_axis_tready_i``
     - in
     - 1
     - sink ready
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat of a packet (the trailer), low while ``m_axis_tvalid_o`` is low
   * - ``m_axis_tuser_o``
     - out
     - 1
     - first beat of a packet, low while ``m_axis_tvalid_o`` is low
   * - ``cas_valid_i``, ``cas_first_i``
     - in
     - 1
     - partner sample valid, first sample of a partner line
   * - ``cas_tag_i``
     - in
     - 12
     - partner tag: line index in 7:0, generation bits 3:0 in 11:8
   * - ``cas_sum_i``
     - in
     - 4 x 24
     - partner partial sums, beam b in bits 24 b + 23 : 24 b
   * - ``cas_valid_o``, ``cas_first_o``, ``cas_tag_o``, ``cas_sum_o``
     - out
     - as above
     - our own sums with our tag, before the cascade delay, one period-rate sample per
       period
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of the enabled raw interrupt bits
   * - ``post_en_i``
     - in
     - 1
     - strap that runs the self-test after reset

Packet format
-------------

Each field is unsigned unless marked signed. Reserved bits are zero.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - line index
   * - 23:8
     - generation of the line's bank
   * - 37:24
     - output sample count M = N / decimation
   * - 39:38
     - decimation code (1: by 2, 2: by 4, 3: by 8)
   * - 42:40
     - beam count minus one (3)
   * - 47:43
     - reserved
   * - 63:48
     - lines dropped since the previous packet, saturating

.. list-table:: Header beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - fire period F
   * - 45:32
     - N
   * - 54:46
     - D
   * - 57:55
     - P
   * - 63:58
     - reserved

.. list-table:: Payload beats for output sample m
   :header-rows: 1

   * - Beat
     - Bits 15:0
     - Bits 31:16
     - Bits 47:32
     - Bits 63:48
   * - 2 m + 2
     - beam 0 I
     - beam 0 Q
     - beam 1 I
     - beam 1 Q
   * - 2 m + 3
     - beam 2 I
     - beam 2 Q
     - beam 3 I
     - beam 3 Q

.. list-table:: Trailer beat
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - dropped: the line was cut by an overrun and must be discarded. In a dropped
       trailer only bit 0 and the reserved bits are defined.
   * - 1
     - tracking fault in the delay generator
   * - 2
     - cascade partner late or missing
   * - 3
     - saturation in the back end
   * - 4
     - cascade partner tag mismatch
   * - 5
     - cascade partner FIFO overflow
   * - 15:6
     - reserved
   * - 38:16
     - masked channel-beam samples of the line, exact
   * - 63:39
     - reserved

The masked count adds, over the N samples of the line, the active channel-beams that were
muted or whose window was missed (line status in :doc:`spec/bfsum`). It never saturates,
because the largest line (128 channels, 4 beams and 8,192 samples) gives 4,194,304, which
needs 23 bits.

Output stream
~~~~~~~~~~~~~

Every ``m_axis_*_o`` port is driven by a register, and ``m_axis_tready_i`` reaches only
register enables and the read enable of the output FIFO. ``m_axis_tvalid_o`` is low in
reset and never falls without a transfer, and the beat stays unchanged while it waits.
While the FIFO holds beats, every cycle with ``m_axis_tready_i`` high transfers one,
whatever the pattern of ``m_axis_tready_i``. Only the cycles that refill the output stage
after the FIFO ran empty or after an overrun can leave the bus idle. A beat reaches the
bus at the earliest three cycles after it is written into the FIFO.

The FIFO holds 256 beats, and up to two more wait in its output stage: one on the bus and
one read behind it. A beat in the output stage is offered and is never removed, so the
overrun outcome of a line depends on whether a header beat of it had been read into the
stage (output overrun in :doc:`specification`).

Configuration bank image
------------------------

The shadow bank is mapped at byte address ``SHADOW_BASE`` + 4 x word offset. Every word
is 32 bits. Fields are two's complement where signed.

.. list-table::
   :header-rows: 1

   * - Word offset
     - Words
     - Content
   * - 0x0000
     - 4,096
     - scan table, 256 entries of 16 words, entry e at 16 e
   * - 0x1000
     - ``NUM_CHANNELS``
     - element table, element c at 0x1000 + c: x in 15:0, z in 31:16 (s11.4 samples)
   * - 0x1080
     - 64
     - apodization window, weight in 15:0 (unsigned, 1.0 = 0x8000)
   * - 0x10C0
     - 64
     - depth gain table, gain in 15:0 (u4.12)
   * - 0x1100
     - 16
     - bank registers
   * - 0x1400
     - 1,024
     - filter spectra, partition p and bin k at 0x1400 + 256 p + k: re in 15:0, im in
       31:16 (signed, scaling in the spectral filter section)

Distances are in sample units, one sample being the path sound travels in 1/32 us.

.. list-table:: Scan entry words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 13:0
     - N, the line's sample count
   * - 0
     - 15:14
     - decimation code (0 is illegal)
   * - 0
     - 17:16
     - P - 1
   * - 0
     - 26:18
     - D
   * - 1
     - 15:0
     - t0, transmit time offset, s11.4 samples
   * - 1
     - 25:16
     - L, first-output latency in sample periods
   * - 2 + 3 b
     - 31:0
     - beam b origin: x in 15:0, z in 31:16 (s11.4)
   * - 3 + 3 b
     - 31:0
     - beam b sin(theta), s1.30
   * - 4 + 3 b
     - 31:0
     - beam b cos(theta), s1.30
   * - 14, 15
     - 31:0
     - reserved, included in the CRC

The direction codes of a beam must be a unit vector to within their rounding: with s and
k the two codes as integers, abs(s^2 + k^2 - 2^60) <= 2^33, which codes rounded to
nearest from any angle meet. A beam whose codes miss this is muted on every channel for
the whole line. Each of its active channel-beam samples counts in the masked count, and
the line carries the tracking-fault flag. The other beams of the line are not affected.
The delays are exact (within 1/32 + 1/512 sample) for the angle atan2(s, k) of the codes,
for steering up to 45 degrees and elements on or behind the line of the beam origins.
A channel-beam that faults for any other reason is muted from that sample to the end of
the line and never changes the delays of the other beams of its channel.

.. list-table:: Bank registers
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 8:0
     - ``NUM_LINES``, scan entries in use, 1 to 256
   * - 1
     - 11:0
     - ``START_DEPTH`` r0, u11.1 samples, 32 (16 samples) or more. A shadow write of
       this word whose bits 11:0 are below 32, or whose ``pstrb_i`` 1:0 is not 0b11, is
       refused with PSLVERR and changes nothing.
   * - 2
     - 15:0
     - ``APERTURE_SLOPE`` = 1 / (2 F#), u2.14
   * - 3
     - 15:0
     - ``NCO_STEP``, phase step per input sample, 2^16 is a full turn
   * - 4
     - 3:0
     - ``OUTPUT_SHIFT``, right shift before rounding to 16-bit I/Q
   * - 5 to 15
     - 31:0
     - reserved, included in the CRC

The CRC-32 is the IEEE 802.3 polynomial, reflected, initial value 0xFFFFFFFF and final
complement, over the bytes of the following words, each word least significant byte first,
in this order: the scan table (4,096 words), the element table (``NUM_CHANNELS`` words),
the apodization window, the gain table, the bank registers (16 words) and the filter
spectra (1,024 words).

Bits 31:16 of the apodization and gain words are not stored. They read as zero and enter
the CRC as zero. Every other bit of these words is stored, reads back as written and
enters the CRC, reserved fields included.

Register map
------------

The control registers sit at byte addresses 0x00000 to 0x0FFFF and the shadow bank at
``SHADOW_BASE`` (0x10000). Every register is 32 bits wide and word aligned. Bits not
listed are reserved: they read as zero and writes to them are ignored.

Access types:

* RO: read only. A write is refused with PSLVERR and changes nothing.
* RW: read and write. A write honours ``pstrb_i`` per byte.
* W1C: writing 1 to a bit clears it, writing 0 has no effect.
* W1S: writing 1 starts an action. The bit reads as zero.
* WC: any write with at least one strobe set clears the counter.

.. list-table:: Control registers
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4C42_0100
     - constant: 0x4C42 ("LB") in 31:16, major version 1 in 15:8, minor version 0 in 7:0
   * - 0x004
     - ``PARAMS``
     - RO
     - 0x0000_0480
     - ``NUM_CHANNELS`` in 7:0 (0x80 in the product, 0x10 in the layout build),
       descriptor slots (4) in 11:8
   * - 0x008
     - ``CTRL``
     - RW, W1S
     - 0
     - see below
   * - 0x00C
     - ``STATUS``
     - RO, W1C
     - 0
     - see below. A write is accepted and affects only ``STROBE_ERR``.
   * - 0x010
     - ``GENERATION``
     - RO
     - 0
     - generation of the active bank in 15:0, increased by one (modulo 2^16) at every swap
   * - 0x014
     - ``CRC_EXPECTED``
     - RW
     - 0
     - CRC-32 the host expects over the shadow bank
   * - 0x018
     - ``CRC_COMPUTED``
     - RO
     - 0
     - CRC-32 of the last completed check (after the final complement)
   * - 0x01C
     - ``LAST_DROP``
     - RO
     - 0
     - line index of the last dropped fire in 7:0
   * - 0x020
     - ``IRQ_RAW``
     - W1C
     - 0
     - raw interrupt bits, set by their events (bit list below)
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per interrupt bit
   * - 0x028
     - ``IRQ_STATUS``
     - RO
     - 0
     - ``IRQ_RAW`` AND ``IRQ_ENABLE``
   * - 0x030
     - ``FIRE_REFUSED``
     - WC
     - 0
     - fires refused while frozen, freezing, during a self-test or without a valid bank
   * - 0x034
     - ``FIRE_DROPPED``
     - WC
     - 0
     - fires refused while running (lines dropped whole)
   * - 0x038
     - ``LINES_DROPPED``
     - WC
     - 0
     - lines cut or removed by an output overrun
   * - 0x03C
     - ``MASKED_TAPS``
     - WC
     - 0
     - sum of the per-line masked counts (the trailer field) of every line whose last
       sample has left the front end since the last clear, the self-test line and lines
       dropped by an overrun included, saturating at 0xFFFF_FFFF
   * - 0x040
     - ``TRACKING_FAULTS``
     - WC
     - 0
     - lines that ended with a tracking fault
   * - 0x044
     - ``CASCADE``
     - RW
     - 0
     - cascade latency K in 5:0 (0 to ``CAS_K_MAX`` = 32 sample periods), partner
       enable in 8. A write is refused with PSLVERR and changes nothing when, in its
       first access cycle, a line is in flight or a fire is evaluated, or when it would
       leave K above 32.
   * - 0x048
     - ``CAS_LATE``
     - WC
     - 0
     - lines whose partner sample was missing when ours left the delay (late partner,
       gap or partner stopped in mid-line), unless the line is flagged mismatch or
       overflow
   * - 0x04C
     - ``CAS_MISMATCH``
     - WC
     - 0
     - partner lines discarded because their tag matches none of our last four lines
       (another generation or another line index)
   * - 0x050
     - ``CAS_STALE``
     - WC
     - 0
     - partner lines discarded for an older tag (the tag of a line that already has a
       partner line)
   * - 0x054
     - ``CAS_OVERFLOW``
     - WC
     - 0
     - partner lines cut because the partner FIFO was full
   * - 0x058
     - ``SELFTEST_STATUS``
     - RO
     - 0
     - self-test state: running in 0, done in 1, pass in 2, fail in 3, time-out in 4. A
       test starts when its request is taken: running is set and done, pass, fail and
       time-out clear. Running stays set through the wait for lines in flight, until the
       result. Time-out is set with fail when the test line was not done 4,096 periods
       after its fire.
   * - 0x05C
     - ``SELFTEST_SIGNATURE``
     - RO
     - 0
     - CRC-32 signature of the last completed self-test, after the final complement
   * - 0x080 + 4 i
     - ``DEAD_MASK[i]``
     - RW
     - 0
     - dead lanes 32 i to 32 i + 31, one bit per lane, i < ceil(``NUM_CHANNELS`` / 32).
       Bits of lanes at or above ``NUM_CHANNELS`` are reserved.
   * - 0x100 + 4 c
     - ``LANE_OFFSET[c]``
     - RW
     - 0
     - offset of lane c, signed, in 11:0. Bits 31:12 read as copies of bit 11, and
       only byte lanes 0 and 1 of a write are used. A write acts on the lane's samples
       from the first phase-1 cycle after it completes.
   * - 0x300 + 4 i
     - ``RAMP_FAIL[i]``
     - RO
     - 0
     - sticky ramp-check fail bits of lanes 32 i to 32 i + 31, cleared by reset and
       when ``CTRL.TEST_PATTERN`` is set after being clear. Bits of lanes at or above
       ``NUM_CHANNELS`` are reserved.
   * - 0x400 + 4 c
     - ``RAMP_ERRORS[c]``
     - RO
     - 0
     - ramp-check error count of lane c in 15:0, saturating at 0xFFFF, cleared like
       ``RAMP_FAIL``

Registers exist for c < ``NUM_CHANNELS`` only. Every other offset in 0x00000 to 0x0FFFF
is unmapped.

.. list-table:: CTRL fields
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bit
     - Field
     - Access
     - Meaning
   * - 0
     - ``FREEZE``
     - RW
     - freeze request, a level. Clearing it resumes admission.
   * - 1
     - ``COMMIT``
     - W1S
     - commit request. Reads as zero.
   * - 2
     - ``SELFTEST``
     - W1S
     - self-test request, taken when ``pstrb_i[0]`` is set. Reads as zero. Ignored
       while a test waits or runs.
   * - 3
     - ``TEST_PATTERN``
     - RW
     - ramp test-pattern check enable. The first sample period with it set clears
       every ``RAMP_FAIL`` bit and ``RAMP_ERRORS`` count and only seeds the comparison.
       Clearing it stops the check and keeps the bits and counts.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bit
     - Field
     - Access
     - Meaning
   * - 0
     - ``FROZEN``
     - RO
     - the freeze has completed
   * - 1
     - ``SHADOW_BUSY``
     - RO
     - a line of the shadow bank is still in flight
   * - 2
     - ``COMMIT_PENDING``
     - RO
     - a commit request waits for the shadow or its CRC check runs
   * - 3
     - ``COMMIT_ARMED``
     - RO
     - the check matched, the swap waits for a fire or an idle sequencer
   * - 4
     - ``BANK_VALID``
     - RO
     - a good commit has happened since reset
   * - 5
     - ``ACTIVE_BANK``
     - RO
     - physical bank used by new lines (0: ``BANK_0``, 1: ``BANK_1``)
   * - 6
     - ``STROBE_ERR``
     - W1C
     - sticky, set by every strobe error
   * - 7
     - ``FREEZING``
     - RO
     - a freeze has been requested and lines are still draining

.. list-table:: Interrupt bits (IRQ_RAW, IRQ_ENABLE, IRQ_STATUS)
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LINE_DROP``
     - a fire is refused while running (the line is dropped)
   * - 1
     - ``OVERRUN``
     - the packer reports a line cut by an output overrun
   * - 2
     - ``CRC_FAIL``
     - a commit check ends with a mismatch
   * - 3
     - ``COMMIT_ABORT``
     - a shadow write completes while a commit is checking or armed
   * - 4
     - ``COMMIT_DONE``
     - the banks swap
   * - 5
     - ``FROZEN``
     - the freeze completes
   * - 6
     - ``STROBE_ERR``
     - a strobe error is detected
   * - 7
     - ``RAMP_FAIL``
     - a lane's ramp fail bit rises, also again after a clear by ``TEST_PATTERN``
   * - 8
     - ``TRACKING_FAULT``
     - the front end reports a line with a tracking fault
   * - 9
     - ``CASCADE``
     - a cascade counter (``CAS_LATE``, ``CAS_MISMATCH``, ``CAS_STALE``,
       ``CAS_OVERFLOW``) counts an event
   * - 10
     - ``SELFTEST_DONE``
     - a self-test completes, pass or fail

``irq_o`` is a register, high one cycle after any bit of ``IRQ_RAW`` AND ``IRQ_ENABLE``
is set, and low one cycle after none is.

Transfers
~~~~~~~~~

Every transfer has wait states, so ``pready_o`` is a register output.

* A register access takes two access cycles (``psel_i`` and ``penable_i`` high): one with
  ``pready_o`` low, then one with ``pready_o`` high.
* A shadow access takes three access cycles: two with ``pready_o`` low, then one with
  ``pready_o`` high.
* An access at 0x20000 and above takes two access cycles, like a register access.
* A refused access takes the same number of cycles as an accepted one, ends with
  ``pslverr_o`` high, changes nothing and reads as zero.

Read data is sampled in the first access cycle. A write takes effect at the clock edge
that ends its last access cycle (the cycle with ``pready_o`` high), which is the cycle in
which it "completes". ``pready_o`` is low in reset and in the first two cycles after
``rst_ni`` rises, while the reset synchronizer releases the block.

PSLVERR is returned for:

* an unmapped address (control or shadow region, or 0x20000 and above);
* a write to an RO register;
* any shadow access (read or write) while ``SHADOW_BUSY`` is set, because the old bank's
  filter spectra are still being read by the lines in flight.

The shadow map follows the bank image above. Word offsets 0x1000 + ``NUM_CHANNELS`` to
0x107F, 0x1110 to 0x13FF and 0x1800 to 0x1FFF are unmapped. Shadow writes honour
``pstrb_i`` per byte. Reset clears the tables held in flops in both banks, so the
element, apodization, gain and bank-register words read as zero until written. The scan
table and the filter spectra are held in RAM and are undefined after reset until written.
Because the CRC check covers every word of the bank image, the host must have written
every scan and spectrum word of the shadow bank since reset before it requests a commit.
The outcome of a check over a word never written is undefined.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - shadow read and CRC check
     - The read is served first. The check reads the shadow in the cycles the host
       leaves free, so each read lengthens the check by at most one cycle. Reads never
       abort a commit.
   * - commit request and a pending commit
     - A request while a commit waits, checks or is armed is ignored.
   * - commit request and busy shadow
     - The request waits (``COMMIT_PENDING``) until ``SHADOW_BUSY`` clears, then the check
       starts.
   * - ``CRC_EXPECTED`` write and check
     - The comparison uses the value held when the check ends.
   * - fire and freeze
     - Rule 1 of the admission is evaluated in the fire cycle. A fire accepted for
       evaluation before ``FREEZE`` is set can still be admitted, and the drain waits for
       it.
   * - fire and fire
     - A fire that arrives during the evaluation of the previous fire (the seven cycles
       after its fire cycle) is dropped. When it and the evaluated fire are both dropped in one
       cycle, ``LAST_DROP`` holds the later fire's index.
   * - counter increment and clear
     - An event in the clearing cycle is counted, so the counter restarts at the event's
       increment. Counters saturate at 0xFFFF_FFFF.
   * - self-test request and lines in flight
     - Admission stops at the request, every later fire is refused and counted in
       ``FIRE_REFUSED``, and the test line starts once every admitted line has left the
       packer. A fire in the request cycle (the cycle after the write completes) is still
       evaluated by the rules, and the test waits for its line. The test line is always
       alone in the data path.
   * - self-test and freeze
     - A test may run while freezing or frozen. ``FROZEN`` is reached only after the test
       line has left, and the block stays frozen after the test.
   * - self-test request and a running test
     - The request is ignored.
   * - self-test time-out and a fire
     - The test line's slot is released at the time-out and admission resumes in the next
       cycle, the cycle in which ``SELFTEST_STATUS`` first shows the result. A fire in
       that cycle is evaluated by the rules.
   * - ``TEST_PATTERN`` and lines in flight
     - The check reads the raw ADC codes and never changes the samples, so it can be
       enabled or disabled at any time without affecting a line. With the pattern
       applied to the lanes the lines carry the ramp.

Collisions and reset
~~~~~~~~~~~~~~~~~~~~

This table gives the outcome of the remaining cases where two requests meet, and of a
reset, as seen at the ports. Cycles are named as follows:

* A is the first access cycle of an APB transfer and W the cycle in which it completes
  (``pready_o`` high).
* E0 is the cycle with ``tx_fire_i`` high, and E1 to E7 are the seven cycles after it, in
  which an accepted fire is evaluated.
* S is the cycle in which the banks swap. ``GENERATION`` changes at the edge that ends it.
* R0 is the first cycle with ``rst_ni`` high after a reset. The block leaves reset at the
  start of R2, and R2 is its first cycle out of reset.

A register changed at the clock edge that ends cycle c shows the new value from cycle
c + 1 on. The block has one clock and one reset, so every reset resets the whole block.

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Case
     - Outcome
     - Checked at the ports
   * - shadow write while a commit checks or is armed
     - The write is accepted, because ``SHADOW_BUSY`` is never set while a commit checks
       or is armed. The word is written and the commit is aborted at the edge that ends
       W. ``CRC_FAIL`` is not raised, ``CRC_COMPUTED`` keeps its value and the banks do
       not swap. A write completing in the cycle in which the check ends, or in which the
       swap would happen, counts as before it, so it aborts. A swap never happens in A
       or A + 1 of a shadow access, or in W of an accepted shadow write. A shadow write
       refused with PSLVERR does not abort. The host must request the commit again.
     - From W + 1: ``COMMIT_PENDING`` and ``COMMIT_ARMED`` clear, ``IRQ_RAW.COMMIT_ABORT``
       set, ``IRQ_RAW.CRC_FAIL`` clear, ``CRC_COMPUTED`` and ``GENERATION`` unchanged, the
       word reads back as written. A new request with the CRC of the new image swaps.
   * - shadow write while freezing or frozen
     - The freeze has no effect on shadow accesses. A write is refused with PSLVERR when
       ``SHADOW_BUSY`` is set in A, which can happen while freezing with lines of the
       previous bank still draining. While frozen no line is in flight, so every mapped
       write is accepted. An accepted write aborts a commit that checks or is armed, as
       in the row above. While frozen an armed commit swaps in its first armed cycle
       unless a shadow access holds it, so a write meets an armed commit only when its
       access cycles cover the arming cycle, and then it aborts it.
     - PSLVERR and an unchanged word when ``SHADOW_BUSY`` was set, otherwise the written
       value on read-back. ``FROZEN`` stays set.
   * - commit request while freezing or frozen
     - The commit runs as usual: it waits while ``SHADOW_BUSY`` is set, then checks and
       arms. While freezing, an armed commit swaps at the first fire that finds no fire
       under evaluation, although rule 1 refuses that fire, or in the first cycle with no
       valid descriptor slot and no fire under evaluation. While frozen it swaps in its
       first armed cycle. The freeze state does not change. Fires stay refused until
       ``FREEZE`` is cleared, and the first line admitted after that carries the new
       generation.
     - ``COMMIT_DONE`` and ``GENERATION`` + 1 while ``FROZEN`` (or ``FREEZING``) stays
       set, no second ``FROZEN`` interrupt, the new generation in the header of the
       first packet after ``FREEZE`` is cleared.
   * - commit request during a self-test
     - Neither waits for the other. The test uses no bank and no generation, and a commit
       may check, arm or swap while a test waits or runs. An armed commit swaps under the
       usual rule. The test line holds a descriptor slot, so during the test line only a
       fire swaps, and that fire is refused. Before the test line is admitted and after
       it has left, an armed commit with no line in flight swaps at once.
     - The test result and ``SELFTEST_SIGNATURE`` equal those of a test without the
       commit. ``COMMIT_DONE`` and ``GENERATION`` + 1, and the first line admitted after
       the result carries the new generation.
   * - fire during a self-test
     - Every fire from the cycle after the request cycle up to and including the end
       cycle of the test (the cycle before ``SELFTEST_STATUS`` shows the result) is
       refused by rule 1. It is counted in ``FIRE_REFUSED`` only, so it sets no
       ``LINE_DROP``, leaves ``LAST_DROP`` alone and does not enter the dropped count of a
       header. The request cycle of a ``CTRL.SELFTEST`` write is W + 1, and a fire in it is
       evaluated as if no test were requested. A refused fire still swaps an armed commit
       when no fire is under evaluation.
     - ``FIRE_REFUSED`` up by the number of these fires, ``FIRE_DROPPED``, ``LAST_DROP``
       and ``IRQ_RAW.LINE_DROP`` unchanged, no packet for them and a dropped count of 0 in
       the next header.
   * - fire during a commit swap
     - A fire in S reads its scan entry from the new bank and, when admitted, carries the
       new generation. A swap is held in E1 to E7 of an accepted fire. A fire that
       arrives then is dropped as in "fire and fire" and does not swap, and the evaluated
       line keeps the old bank. The armed commit swaps at the next fire after E7, or in
       E8 when the evaluated fire was dropped and no other line is in flight. A fire that
       meets a shadow access which holds the swap (row one) is evaluated against the old
       bank.
     - The header generation of every line equals ``GENERATION`` read with A = E0, plus
       one when E0 = S. A read with A = S returns the old generation.
   * - fire right after a refused fire
     - A fire refused by rule 1 starts no evaluation, so the fire in the next cycle,
       also in the same sample period, is evaluated with the state of its own cycle. It is
       admitted when rule 1 holds by then, for example after ``FREEZE`` was cleared or in
       S of the first commit, and its fire period is the period of its own cycle. A fire
       after a fire that was accepted for evaluation is dropped up to E7 and evaluated
       from E8 on, whether the earlier fire was admitted or dropped.
     - ``FIRE_REFUSED`` counts each refused fire once. The admitted fire gives a packet
       with its line index and fire period.
   * - ``CASCADE`` write with a line in flight
     - The write is refused with PSLVERR when, in A, a descriptor slot is valid or a fire
       is in E1 to E7. A slot is valid from E8 of an admitted fire up to and including
       the cycle after the packer finishes the line: the write of its trailer, for a line
       cut by an overrun the write of its dropped trailer or the arrival of its last
       sample, whichever is later, and for a line removed without trace the overrun or
       the arrival of its last sample, whichever is later. The self-test line holds a
       slot too, and at a self-test time-out it leaves it at the end of the time-out
       cycle. K and the enable keep
       their values. A fire in A or W does not refuse the write, and its line runs with
       the new values. The self-test line counts as fired in its admission cycle, the
       tick cycle of its F: a write with A up to that cycle is accepted and the line runs
       with the new values. A write that would leave K above 32 is refused in the same
       way. While ``FROZEN`` is set no line is in flight.
     - PSLVERR, and ``CASCADE`` reads the old value. A write while frozen or before the
       first fire reads back, and a line fired in A of an accepted write follows the new
       K.
   * - register read in the cycle of an update
     - A read returns the value held in A. A change made at the edge that ends A (a count,
       a status bit, a swap) is returned from A = c + 1 on. The cycles in which events
       change the registers are listed below.
     - Reads with A on either side of each change in the list below.
   * - interrupt raised and cleared in one cycle
     - Setting wins. An ``IRQ_RAW`` write clears the written bits at the edge that ends W,
       except a bit that an event sets at the same edge, which stays set. The same holds
       for ``STATUS.STROBE_ERR``. ``irq_o`` follows ``IRQ_STATUS`` one cycle later, so it
       stays high without a low cycle when the bit stays set, and it falls in W + 2 when no
       enabled bit is left.
     - ``IRQ_RAW`` reads the bit set after the clear, and ``irq_o`` has no low cycle. For
       ``LINE_DROP`` the bit is set at the end of drop cycle + 1, so a clear with W = drop
       cycle + 1 leaves it set.
   * - ``DEAD_MASK`` write during a line
     - The mask has two users with different timing. The ingest applies the live mask to
       every sample: the sample of period t of lane l is 0 when bit l is set in the
       phase-1 cycle of period t, so from the first phase-1 cycle after W. The aperture
       applies the mask latched into the descriptor in E7. A line with E7 up to W keeps
       the old mask's weights over its whole depth, a line with E7 after W uses the new
       one. A lane marked dead during a line therefore keeps its weight in the lines in
       flight and adds 0 from the write on. A lane cleared during a line stays out of the
       lines in flight, and later lines read 0 for its samples taken while it was dead.
       To change the mask without changing a line, write it while ``FROZEN`` is set.
     - Lines match the reference model with the mask latched at E7 for the weights and,
       period by period, the live mask for the samples. A write while frozen gives lines
       that match the model with the new mask.
   * - APB transfer across the release of reset
     - Access cycles before R2 do not count. An access phase present in R2 is taken with
       A = R2, so a register access completes in R3 and a shadow access in R4, and a write
       takes effect at the end of that cycle, on the reset state. A transfer whose access
       began before the reset and is still offered after it is served in the same way,
       once, from R2. A write whose last access cycle is cut by the reset does not take
       effect.
     - ``pready_o`` low in reset and in R0 to R2, high in R3 (register) or R4 (shadow).
       The written value reads back. A write to ``ID`` with A = R2 ends with PSLVERR in R3.
   * - APB transfer withdrawn in reset
     - A transfer offered while ``rst_ni`` is low or in R0 or R1 and withdrawn
       (``psel_i`` low) before R2 leaves no trace. No register or shadow word changes and
       no freeze, commit or self-test request is made.
     - ``pready_o`` and ``pslverr_o`` low in every cycle of the attempt, every register
       at its reset value afterwards.
   * - outputs during and after reset
     - ``rst_ni`` low clears the control state at once, without a clock edge. During reset
       and in R0 and R1 ``pready_o``, ``pslverr_o``, ``irq_o``, ``m_axis_tvalid_o``,
       ``m_axis_tlast_o``, ``m_axis_tuser_o``, ``cas_valid_o`` and ``cas_first_o`` are 0,
       and ``prdata_o``, ``cas_tag_o`` and ``cas_sum_o`` are 0. ``m_axis_tdata_o`` is not
       reset and is undefined while ``m_axis_tvalid_o`` is low. From R2 the outputs
       follow the normal rules. ``pready_o`` is high at the earliest in R3, ``irq_o`` stays
       low until an enabled ``IRQ_RAW`` bit is set, which needs an ``IRQ_ENABLE`` write
       after the reset, and ``m_axis_tvalid_o`` and ``cas_valid_o`` stay low until a line
       has been admitted. A packet on the bus when the reset starts is cut without its
       trailer and is not counted anywhere. Fires, ADC strobes and partner samples in
       reset and in R0 and R1 are ignored, and a fire in R2 is refused (no valid bank).
     - The output values in reset, in R0 to R2 and up to the first event, ``FIRE_REFUSED``
       of 0 after a fire in R1 and of 1 after a fire in R2, a dropped count of 0 in the
       first header.
   * - self-test strap or request as reset ends
     - ``post_en_i`` is sampled in R2 only. When it is high in R2, R2 is the request
       cycle of a test, which waits for the first ADC strobe. Its value before R2 or
       after it has no effect until the next reset. A ``CTRL.SELFTEST`` write with
       A = R2 completes in R3 and its request cycle is R4. It starts a test when the strap
       did not, and it is ignored when the strap did.
     - ``SELFTEST_STATUS.RUNNING`` from R3 with the strap high in R2, from R5 for the
       write alone, never with the strap high only outside R2. One result per reset when
       both request.

.. list-table:: When events change the registers
   :header-rows: 1
   :widths: 45 55

   * - Event
     - First cycle in which a read (A) sees the change
   * - fire refused by rule 1 in E0
     - ``FIRE_REFUSED`` in E0 + 2
   * - fire dropped in cycle d (d = E0 for a fire during an evaluation, E7 for a fire
       refused by rules 2 to 7)
     - ``LAST_DROP`` in d + 1, ``FIRE_DROPPED`` and ``IRQ_RAW.LINE_DROP`` in d + 2. The
       second of two drops in one cycle one cycle later. When two drops meet in one
       cycle, ``LAST_DROP`` shows the later fire's index from d + 1 and never the earlier
       one's.
   * - ``CTRL`` write completing in W
     - ``CTRL`` in W + 1. Rule 1 refuses a fire from W + 1 when ``FREEZE`` is set, and
       passes one from W + 2 when it is cleared, because the freeze state returns to
       running at the edge that ends W + 1. ``FREEZING``, ``COMMIT_PENDING`` and
       ``SELFTEST_STATUS.RUNNING`` in W + 2, and ``FREEZING`` or ``FROZEN`` clear in
       W + 2 after a clearing write. With no line in flight ``FROZEN`` and
       ``IRQ_RAW.FROZEN`` in W + 3
   * - swap in S
     - ``GENERATION``, ``ACTIVE_BANK``, ``BANK_VALID``, ``COMMIT_ARMED`` clear and
       ``IRQ_RAW.COMMIT_DONE`` in S + 1
   * - shadow write completing in W during a check or while armed
     - ``COMMIT_PENDING`` or ``COMMIT_ARMED`` clear and ``IRQ_RAW.COMMIT_ABORT`` in W + 1
   * - self-test end cycle e
     - ``SELFTEST_STATUS`` and ``SELFTEST_SIGNATURE`` in e + 1,
       ``IRQ_RAW.SELFTEST_DONE`` in e + 2
   * - cascade event decided in cycle d, the registration cycle (the cycle after
       arrival) of the partner's first sample (mismatch, older tag) or of the sample
       that finds the FIFO full (overflow), or the evaluation cycle of the missing
       sample (late)
     - the counter and ``IRQ_RAW.CASCADE`` in d + 2
   * - ``IRQ_RAW`` bit first read as set in cycle c
     - ``IRQ_STATUS`` in c when enabled, ``irq_o`` high in c + 1
