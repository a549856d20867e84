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
     - our sums with our tag, one period-rate sample per period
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
     - late or mismatched cascade partner
   * - 3
     - saturation in the back end
   * - 15:4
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
     - ``START_DEPTH`` r0, u11.1 samples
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

Register map
------------
