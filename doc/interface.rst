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
     - last beat of a packet (the trailer)
   * - ``m_axis_tuser_o``
     - out
     - 1
     - first beat of a packet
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
     - dropped: the line was cut by an overrun and must be discarded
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
   * - 31:16
     - masked channel-beam samples, saturating
   * - 63:32
     - reserved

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
     - 21:0
     - beam b sin(theta), s1.20
   * - 4 + 3 b
     - 21:0
     - beam b cos(theta), s1.20
   * - 14, 15
     - 31:0
     - reserved, included in the CRC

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
     - sum of the per-line masked channel-beam counts reported by the front end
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
     - self-test state: running in 0, done in 1, pass in 2, fail in 3. A test starts
       when its request is taken: running is set and done, pass and fail clear. Running
       stays set through the wait for lines in flight, until the result.
   * - 0x05C
     - ``SELFTEST_SIGNATURE``
     - RO
     - 0
     - CRC-32 signature of the last completed self-test, after the final complement
   * - 0x080 + 4 i
     - ``DEAD_MASK[i]``
     - RW
     - 0
     - dead lanes 32 i to 32 i + 31, one bit per lane, i < ceil(``NUM_CHANNELS`` / 32)
   * - 0x100 + 4 c
     - ``LANE_OFFSET[c]``
     - RW
     - 0
     - offset of lane c, signed, in 11:0. Bits 31:12 read as copies of bit 11, and
       only byte lanes 0 and 1 of a write are used.
   * - 0x300 + 4 i
     - ``RAMP_FAIL[i]``
     - RO
     - 0
     - sticky ramp-check fail bits of lanes 32 i to 32 i + 31, cleared by reset and
       when ``CTRL.TEST_PATTERN`` is set after being clear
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
``pstrb_i`` per byte. Shadow contents are undefined after reset.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - shadow write and commit swap
     - A shadow write that completes while a commit is checking or armed aborts it
       (``COMMIT_ABORT``), also in a cycle where the swap would otherwise happen, so a
       write completing in the swap cycle counts as before the swap. A swap never happens
       while a shadow access is in its first two access cycles. A refused shadow write
       does not abort.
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
   * - fire and commit
     - An armed commit swaps in the cycle of the next fire that finds the sequencer idle,
       and that fire is admitted against the new bank and generation. With no line in
       flight and no fire being evaluated, an armed commit swaps in its first armed cycle.
       A fire that arrives while an earlier fire is evaluated neither swaps nor is
       admitted.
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
   * - interrupt event and W1C
     - An event in the clearing cycle leaves the bit set. The same holds for
       ``STATUS.STROBE_ERR``.
   * - register read and update
     - A read returns the value held in its first access cycle.
   * - ``GENERATION`` read and swap
     - A read sampled in the swap cycle returns the old generation.
   * - self-test request and lines in flight
     - Admission stops at the request, every later fire is refused and counted in
       ``FIRE_REFUSED``, and the test line starts once every admitted line has left the
       packer. A fire in the request cycle is still evaluated. The test line is always
       alone in the data path.
   * - self-test and commit
     - Neither waits for the other. The test uses no bank and no generation, and a
       commit may check, arm or swap while a test waits or runs.
   * - self-test and freeze
     - A test may run while freezing or frozen. ``FROZEN`` is reached only after the test
       line has left, and the block stays frozen after the test.
   * - self-test request and a running test
     - The request is ignored.
   * - ``TEST_PATTERN`` and lines in flight
     - The check reads the raw ADC codes and never changes the samples, so it can be
       enabled or disabled at any time without affecting a line. With the pattern
       applied to the lanes the lines carry the ramp.
