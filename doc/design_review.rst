Design review
=============

The plan was read by reviewers who had no part in it, with only the requirements and the
plan in hand, and later by a second reading of the plan. Each row is a case they showed to
fail, the fix taken into the plan or the specification, and the test or run that covers it
today. "None yet" means that no test in ``dv/tests.txt`` exercises the case at present. The
tests named here pass in ``make test``, and ``make formal`` runs the commit proof.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The forward FFT emits bins in bit-reversed order and the filter keeps it, so the
       inverse FFT (natural order in) receives the wrong bins and every compressed line is
       wrong.
     - high
     - A 128-word pair-reorder buffer between the spectral filter and the inverse FFT.
     - ``fft_unit`` (forward, pair reorder, inverse), ``pulse_chain``, ``top_unit_spectrum``
   * - R2
     - The two FFT lanes carry bins k and k + 128, of equal parity, so a delay line split
       by parity needs two accesses per cycle on one single-port memory, and the
       coefficient store delivered an eighth of the bandwidth needed.
     - high
     - Delay line and coefficients split by bin bit 7. Each lane and bank has one
       coefficient memory with the four partitions side by side, 128 bits a word.
     - ``specfilt_unit`` (four partitions, two bins every cycle), ``pulse_chain`` (512 taps), ``top_throughput_128``
   * - R3
     - Cascade lines paired by arrival order only: one missing partner line shifts the
       pairing for good, and chips that commit on different fires mix generations.
     - high
     - A tag of line index and low generation bits with the first sample, and a sample
       index counted in periods from it. Older tags are dropped, a generation mismatch
       leaves the line with a zero partner contribution like a late partner and is
       counted and flagged on its own.
     - ``cascade_unit``, ``cascade_unit_reseed`` (missing partner line, gap, stopped
       partner, generation and line-index mismatch, older tag, reset in mid-line,
       checked cycle by cycle against a model of the cascade section),
       ``top_cascade_two_chip_commit`` (two chips committing on different fires),
       ``top_cascade_generation``, ``top_cascade_stop``, ``top_cascade_early_stale`` (older
       tag), ``top_cascade_reset`` (reset in mid-line with the partner running)
   * - R4
     - Waiting for a late partner changes the line latency, and at the 68-slot PRI the lag
       never recovers, so half-buffers are overwritten before they are read.
     - high
     - Fixed cascade latency K, partner sums wait in a FIFO.
     - ``cascade_unit`` (partner delays 0 to K + 1 at K = 0, 4, 8 and 32, a full FIFO,
       lines after each case intact, the fixed-latency assertion on every sample),
       ``top_cascade_two_chip`` (partner chip delayed 0 to K + 1 periods),
       ``top_cascade_late`` (late, gap), ``top_cascade_target_pri`` (a missed sample at the
       target PRI, K = 32, the next line intact)
   * - R5
     - Fires refused while frozen or in self-test each produced a packet and an interrupt,
       so a frozen block never went quiet and the self-test signature took in outside
       beats.
     - high
     - Refusals while frozen, in self-test or without a valid bank are only counted.
       Refusals while running are counted, kept, raise an interrupt and show in the next
       header. No packet for a refused line.
     - ``control_admission``, ``control_freeze``, ``control_selftest`` (fires while the test
       waits and runs, beats outside the test line), ``top_freeze_firing``,
       ``top_early_fire``, ``top_selftest_request`` (two fires during the test refused and
       counted, no packet for them or for the test line)
   * - R6
     - A 45-degree steered linear frame needs about 490 periods of first-output latency
       for some lines and about 700 for others, and no fixed latency keeps both inside the
       buffer.
     - medium
     - Per-line latency L and transmit offset t0 in the scan entry, block grid anchored at
       fire + L_MAX, two spare half-buffers per stream in the framer.
     - ``dg_unit128``, ``fe_frame45_128`` (first and last lines at L from the scan entry)
   * - R7
     - The line initializer gave the start delay but not the start step, and one root per
       cycle overran the gap at the target PRI.
     - medium
     - Four pipelined roots, two channel-beams per cycle, 256 cycles for 512
       channel-beams.
     - ``dg_unit16``, ``dg_unit128``, ``fe_delay_linear128`` and the other delay-accuracy tests from sample 0, ``fe_back_to_back``
   * - R8
     - The self-test wrote and committed the host's shadow bank and changed the generation.
     - medium
     - A built-in third bank of constants, selected by the descriptor, used only after the
       slots drain.
     - ``control_selftest`` (request with lines in flight and a commit armed, generation
       and drop records after the test, no busy shadow from the test line),
       ``control_selftest_post`` (host writes during the power-on test),
       ``top_selftest_request`` (request with a line in flight after seven swaps, the
       generation and the next packet checked against the model), ``top_selftest_post``
       and ``top_selftest_post_128`` (power-on test on the state after reset),
       ``top_selftest_reset`` (reset in mid-test)
   * - R9
     - An overrun near the end of a line left the FIFO full of the dropped line's beats,
       so the next line was lost too.
     - medium
     - The unsent beats of the cut line are removed by moving the write pointer back.
     - ``packer_overrun``, ``packer_overrun_reseed``, ``top_overrun``
   * - R10
     - A CRC at 32 bits per cycle takes 5,600 cycles, so a full-bank commit missed the
       second line boundary at short lines, and a commit right after a swap read a bank
       still in use.
     - medium
     - CRC at 128 bits per cycle, PRI_MIN in the specification, a commit request waits
       while the shadow is busy.
     - ``control_latency``, ``control_busy``, ``top_commit_after_swap``, ``top_commit_target_128``
   * - R11
     - The 16-channel build is far over the 40,000 cells that the layout flow takes whole.
     - medium
     - The layout runs unit by unit from one configuration.
     - none yet: the layout flow is not set up. ``make synth`` maps the 16-channel block
       whole (``top16``) and times the units that scale with the channel count at 128
       channels on their own; their cells, flops and slack are in the README
   * - R12
     - The window base from the beams' mean muted beam sets that fit one window.
     - low
     - Base floor((min + max) / 2) - 2 and a stated 4-sample beam-spread limit.
     - ``dg_unit16`` (beam spread wider than the window), ``fe_window_mask``
   * - R13
     - Full 64-to-1 weight muxes for 256 ports cost about 190k cells.
     - low
     - No cheaper exact structure exists (the aperture section gives the reason), so each
       channel-beam's weight is refreshed once every four samples, staggered across
       channels, from one read port per two channels, with the aperture edge exact in
       every sample.
     - ``apod_unit``, ``apod_reset`` (refresh rule and edge entry), ``apod_unit_128`` in ``make regress``,
       ``fe_random_1`` (random tables against the model), and 79,952 generic cells for the
       lookup at 128 channels (``syn/apod_cells.ys``)
   * - R14
     - The decimator flushed between lines, which does not fit a one-sample gap.
     - low
     - Taps of the adjacent line are masked, each line is filtered as if zero-padded.
     - ``ddc_lines`` (one-sample gap, decimation 8 then 2), ``backend_order``
   * - S1
     - At a full-rate boundary with different D or decimation, the next line's beams 0
       and 1 reached the packer before the last line's beams 2 and 3.
     - high
     - The framer releases the four beams of a sample together, and every decimation has
       the same latency, so lines leave the back end in order.
     - ``backend_order`` (D 511 then 0, decimation 8 then 2, at the shortest intervals)
   * - S2
     - An overrun after the first header beat was offered left a lone header beat on the
       bus and corrupted the next packet.
     - high
     - Once a header beat is offered, the header stays whole and a dropped trailer closes
       the packet.
     - ``packer_overrun`` (header offered to a stopped sink, then the FIFO fills), ``top_overrun``
   * - S3
     - The block grid ignored the cascade latency K, so a large K let the FFT read a
       half-buffer before it was written, and changing K between lines made slots
       overlap.
     - medium
     - K is unbanked, changes only with no line in flight, and the grid is anchored at
       fire + L_MAX + K + CAS_LEAD.
     - ``control_apb`` and ``control_admission`` (K above 32 and a write with a line in
       flight refused), ``cascade_unit`` (K changed between lines),
       ``top_cascade_k_change`` (K changed while idle, writes refused in flight),
       ``top_cascade_two_chip`` (K = 32), ``top_cascade_target_pri`` (68 blocks at K = 32)
   * - S4
     - A swap or abort between the scan-table read and admission gave a line the entry of
       one bank and the generation of the other.
     - high
     - The bank is chosen in the fire cycle for both the entry and the descriptor, and a
       swap waits until that fire is accepted or refused.
     - ``control_swap_race`` (fires around the arming cycle, shadow writes around the fire), ``make formal``
   * - S5
     - A requested self-test failed on a good chip because its signature took in live
       offsets, the dead mask, the generation and the dropped count, and it used up the
       dropped count.
     - medium
     - The test line uses zero offsets, an empty mask and fixed header fields, and leaves
       the real dropped count alone.
     - ``control_selftest`` (empty dead mask in the test slot with a live mask set, fixed
       descriptor, echo per lane and period), ``packer_overrun`` (self-test lines: fixed
       header fields, dropped count kept, no FIFO write with the FIFO full),
       ``top_selftest_request`` (pass with two dead elements, lane offsets, generation 7
       and two lost lines pending, then the next packet carries generation 7 and a
       dropped count of 2 and matches the model)
   * - S6
     - With short lines, a commit requested right after a swap took effect at the third
       line boundary, because the drain time after a swap was left out.
     - medium
     - PRI_MIN of 1,280 periods, checked at admission, covers the drain time plus the CRC
       time in two intervals.
     - ``control_latency`` (fires PRI_MIN apart), ``top_commit_after_swap``
   * - D1
     - The rebuilt decimator does not reset its tap chains and pipelines, so in four-state
       simulation, and in the gate-level run from X, a masked tap that is multiplied by a zero
       mask or added before masking carries X into the sum.
     - medium
     - Each tap is forced to zero by a select before the pre-add.
     - ``ddc_lines``, ``ddc_lines_reseed`` (every test starts chains and pipelines from
       random values, ``--x-initial unique``, the reset in mid-line included)
   * - D2
     - The phase of a shared engine (channel and lane) was not specified. Taken from a
       free-running counter, it reads the wrong channel for a whole line that starts half or
       a quarter index off the grid of the line before.
     - medium
     - Every engine claim comes from the tracker of the line served, started at its first
       sample.
     - ``ddc_lines`` (one-sample gaps at decimation 4 and 8, random gaps of zero to three
       periods), ``backend_order``
   * - D3
     - The self-test bank values change in parallel work on the same lines of the back end.
     - low
     - The self-test output shift stays a named constant of ``lbf_ddc`` and the mixer's
       self-test values keep their form.
     - ``ddc_lines`` (self-test bank lines)
   * - D4
     - The fields of a word in the alignment RAM (tag and saturation flag) were not
       specified.
     - low
     - The row layout is in the back-end section, and the decimation-8 word register holds
       the same fields.
     - ``ddc_lines`` (tag and saturation flag of every output checked)

Code review at the range limits
-------------------------------

A later code review of the RTL worked the block at the ends of its legal ranges and at the
small memories. Each row gives the finding, the case that showed it, the fix and the test
that now covers it. Rows L7 and L8 come from the gate-level checks of ``make gate``, and
rows L9 to L12 from a later reading of the known issues and of the first FFT layout.

.. list-table::
   :header-rows: 1
   :widths: 4 18 26 8 26 18

   * - #
     - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The delay generator read a root of 2^17 as negative, although the specification makes
       a path below 8,192 samples legal and such a path rounds to Q = 2^17.
     - A 16-channel linear line at ``START_DEPTH`` 4095 with 8,192 samples, steered 14.5
       degrees from the end of the array, ends with paths of 8,191.97 to 8,191.999 samples.
       At the last sample channel 0 faulted, its four beams were muted and its base jumped
       from 16,479 to 95.
     - medium
     - Q and the prediction are 19 bits signed and the start step 19 bits. A root above 2^17
       (a path beyond about 8,192.03 samples) faults, taken from one of the tracker's
       existing compares, and the initializer faults a start root above it. The word-width
       section of the delay generator's specification gives the exact ranges again.
     - ``dg_limit16`` (linear and convex lines to 8,191.999 samples, a line beyond the
       range, the largest codes), ``dg_unit16``, ``dg_reset16``
   * - L2
     - The masked-tap count of a line was 16 bits and saturated on legal lines at maximum
       steering.
     - A 16-channel line of 8,192 samples at +45 degrees masks 258,327 channel-beam samples.
       The trailer reported 65,535 and ``MASKED_TAPS`` gained 65,535.
     - medium
     - The count is exact in 23 bits (``MASKED_W``), enough for 128 channels, four beams and
       8,192 samples, and travels in trailer bits 38:16. ``MASKED_TAPS`` is the 32-bit sum
       since the last clear, saturating at 0xFFFFFFFF.
     - ``top_masked_45``, ``packer_overrun`` (counts up to 4,194,304), ``bfsum_unit``,
       ``control_commit`` (saturation)
   * - L3
     - The built-in self-test line had no aperture limit and a flat window, so a fault in
       the aperture edge or the window index left the signature unchanged.
     - The planted aperture-edge step (``top_selftest_bug_f4``) let the power-on test pass.
     - medium
     - The built-in bank has an aperture slope of 0x4000 (F# 0.5) on the built-in element
       positions and a tapered window of 16 distinct entries. The aperture grows from 6 of
       16 channels through the echo. The constant lanes are scaled per group of 16 so that
       they still cancel. The signature was regenerated from the model.
     - ``top_selftest_bug_f4``, ``top_selftest_post``, ``top_selftest_post_128``,
       ``apod_unit``. The planted extra aperture valid (f2) is not caught, because that
       valid feeds only assertions (row L12).
   * - L4
     - RAMs of at most 64 words sat in 256-row macros.
     - The 64 x 112 partner FIFO took three 256 x 32 and one 256 x 16 macro (0.346 mm^2),
       and the 64 x 146 alignment RAM three 256 x 64 macros (0.280 mm^2), each using 64 of
       256 rows.
     - low
     - The wrappers map a RAM of up to 64 words to the 64-row macros (one-port 64 x 64,
       two-port 64 x 32 and 64 x 22), the fewest macros first and then the least area. The
       layout configuration names every macro the wrappers use and stops on a missing view.
     - ``sram_unit_macros`` (64 x 146, 64 x 112, 32 x 129 and 64 x 133 against the PDK
       models), ``cascade_unit_macros``, ``ddc_accuracy_macros``
   * - L5
     - The window base was carried as 32 bits per channel, with 32-bit period copies in every
       channel-buffer group, although 15 bits hold its range.
     - On an admitted line the base lies within -11,860 to 10,937 periods of the current
       period. At 12 bits a base 4,096 periods off would alias into the
       readable range (L 464 and a start path of 4,100 samples give -3,657, read as 439),
       so the buffer would present samples of the wrong period.
     - low
     - ``BASE_W`` = 15 from the delay generator's base adder through the channel buffer,
       with the period copies and the carry mask at 15 bits. The channel buffer's
       specification states the range it needs. This saves 3,842 flops at 128 channels.
     - ``chbuf_unit_16`` and ``chbuf_unit_128`` (bases far from the buffer at both ends, past
       period 2^15), ``dg_unit16``, ``fe_sums_steered``, ``top_accuracy_dec2``
   * - L6
     - The one-port wrapper finished a 256-row array with a 64-bit macro, whatever bits
       remained.
     - Each of the spectral filter's eight 256 x 48 delay-line RAMs took a 256 x 64 macro,
       0.745 mm^2 for the eight where 256 x 48 macros need 0.567 mm^2.
     - low
     - A row ends with the narrowest macro of its depth that holds the remaining bits (8,
       16, 32 or 48 at 256 rows, 8, 16 or 32 at 1,024 rows), and the layout configuration
       names these macros.
     - ``sram_unit_macros`` (a shape for every one-port macro against the PDK models),
       ``top_unit_spectrum_macros``
   * - L7
     - Seven outputs of the control block came from registers without a reset: the slot
       descriptors and dead masks, the four register tables of both banks and the
       coefficient set.
     - The 16-channel ``lbf_control`` netlist, started from X in Icarus and held in reset
       for 8 cycles with idle inputs, kept unknown bits on ``desc_o``, ``dead_mask_o``,
       ``elem_o``, ``apod_o``, ``gain_o``, ``bank_regs_o`` and ``coef_o``.
     - medium
     - These registers are reset to zero. Every SG13G2 flop has a reset pin, so the flop
       count is unchanged and the reset tree takes the extra load. The register tables
       read zero after reset, and the scan table and the spectra in RAM stay undefined
       until written.
     - the control block check of ``make gate`` (every output known for 1,000 cycles
       after reset), ``top_reset_tables``
   * - L8
     - The self-test failed on a good block at every legal size but 16, 64, 96 and 128
       channels, because one expected signature, that of the 16-channel line, served every
       size.
     - ``top_selftest_post`` at 8 channels read ``DONE`` and ``FAIL`` with signature
       0x28515B23, the model's signature of the 8-channel test line.
     - low
     - The generator writes one expected signature per legal size into
       ``lbf_selftest_sig_pkg``, and the block takes the entry of its own
       ``NUM_CHANNELS`` at elaboration.
     - ``top_selftest_post_8``, ``top_selftest_post_24`` and ``top_selftest_post_40``
       (``make regress``), ``top_selftest_post``, ``top_selftest_post_128``
   * - L9
     - The delay bound did not hold at the far end of the position fields, because s1.20
       direction codes are a unit vector only to about 2^-21.
     - A linear line at the extreme position codes, steered to -43.6 degrees with
       ``START_DEPTH`` 4095, reached 0.033825 sample against the geometric delay of the
       codes' angle, over the bound of 0.0332.
     - high
     - The codes are s1.30 in the whole 32-bit word, and the projection is rounded from
       the exact 48-bit product. A beam whose codes miss a unit vector by more than 2^-28
       is faulted on every channel from sample 0. The norm error then moves a delay by at
       most 2^-15 sample at any position and depth. The aperture reads the codes shifted
       right by 10 bits, so its arithmetic is unchanged.
     - ``top_probe_delay`` (worst 0.03141 sample), ``dg_corner16`` (``make regress``),
       ``dg_limit16``, ``dg_fault16``
   * - L10
     - A faulted channel-beam could disturb the other beams of its channel.
     - With direction codes that are not of unit length, the root of a faulted
       channel-beam kept stepping and could wrap, which moved its channel's window base and
       muted the other beams.
     - high
     - A faulted channel-beam holds its state and leaves the window base. The base follows
       the middle of the live beams by at most one sample per output sample and never goes
       back, so without a fault it is the same as before.
     - ``top_fault_isolation`` (beam 1 at the largest non-unit codes, beams 0, 2 and 3
       bit-exact, masked count and fault flag in the trailer and registers),
       ``dg_fault16``
   * - L11
     - The FFT shuffle lines were shift registers, so every stored word moved in every
       cycle.
     - ``lbf_fft`` mapped to 15,212 flops, about 26,000 flops switched at 64 MHz in the two
       FFTs, and the first layout of one FFT put 13,412 hold buffers between line flops.
     - medium
     - Lines of 32 and 64 words are kept in a 64-row two-port RAM of four macros, one per
       shuffle for both lanes, and the 16-word lines in the wrapper's flop array, each
       word written once and read once at a rotating address. Lines of 8 words or fewer
       stay shift registers and the block starts are counted down. ``lbf_fft`` maps to
       5,628 flops in the unit run of ``make synth``'s script.
     - ``fft_unit``, ``pulse_chain``, ``top_unit_spectrum`` (and ``_dec2`` to ``_dec8``,
       ``_macros``), ``top_accuracy_dec2`` to ``_dec8``, ``top_partition_change``,
       ``top_partition_drop``, ``top_point_echo``, ``sram_unit_macros``
   * - L12
     - The planted extra aperture valid (deliberate test bug f2) left the self-test
       passing, with only a Yosys run as evidence that nothing reads it.
     - ``top_selftest_bug_f2`` passed its self-test and was a listed known failure.
     - low
     - EQY proves the planted copy equal to the product at every output of the 16-channel
       ``lbf_top``, so the row moved to the self-test proofs.
     - ``dv/selftest_proofs/f2.eqy``, checked by ``make mutants``
   * - L13
     - A ``DEAD_MASK`` write at 128 channels passed the 128-bit mask, write data and byte
       mask through the 32-bit merge function of the register block.
     - Words 1 to 3 read 0 after every write, and lanes 32 to 127 marked dead added their
       samples at full weight to every line.
     - high
     - The write takes each lane's bit from the addressed word under its byte strobe.
       ``make lint`` runs slang with implicit truncation as an error.
     - ``top_dead_mask_128``, ``make lint``
   * - L14
     - Checks looked at values that no cycle had computed yet. A beam-sum lane's
       second-beam output loads only in tick cycles and is not reset, so before the first
       ADC strobe it held its start value. The RAM wrappers' checks, which reset does not
       disable, sampled the ports at the first clock edge, before a block reset that
       starts low had reached the flops that drive them in simulation.
     - Leaving reset with the strobe held off, ``a_second_in_range`` failed five cycles
       later on some start states, and ``a_no_same_row`` of a framer RAM at the first
       edge on others. The sum and delay monitors also recorded the valids of that edge,
       and ``top_e2e_linear`` failed its check on four of its first twelve seeds.
     - low
     - The second-beam check follows each tick, and the wrapper checks start at the
       second clock edge. The monitors record nothing while the block is in reset. No
       synthesized logic changed.
     - ``top_reset_quiet_16``, ``_16_2``, ``_16_3``, ``top_reset_quiet_128``, ``_128_2``,
       ``_128_3``
   * - L15
     - Known-value checks were applied to data that no cycle had computed. The RAM
       wrappers checked every written word, but the FFT shuffle lines are written in every
       cycle from an unreset datapath, the channel buffer's first rows carry staging slots
       not yet filled, and a host write of one word carries the other words of its table
       row from the RAM. The read-data check of ``lbf_top`` also covered the scan table and
       the filter spectra, which are undefined until written.
     - In Icarus from unknown state, the power-on self-test failed ``a_write_known`` of the
       FFT line RAMs from the first cycles, inside reset, and ``a_wdata_known`` of the
       channel-buffer RAMs at their first writes. A read of a never-written scan or
       spectrum word failed ``a_response_known``, and a write of one word of a
       never-written row failed the table RAM's write-data check.
     - medium
     - The wrappers check enables and addresses only. Each unit checks its own write data
       in the cycles in which it has computed them: the FFT stage within a block, the
       channel buffer per lane once its staging slot has been filled, the bank in the bytes
       the host has written to the row. The top level requires known read data except from
       a scan-table or spectrum word. No synthesized logic changed.
     - ``top_four_state_post``
