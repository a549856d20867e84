# Lawndale-BF

Lawndale-BF is a 128-channel, four-beam dynamic-focus receive beamformer for the probe
head of a handheld ultrasound scanner. It focuses every channel and beam on the fly at
1/16-sample resolution, compresses pulses with a partitioned FFT filter of up to 512 taps,
mixes to quadrature, decimates and sends one AXI4-Stream packet per line. Configuration
is written into a shadow bank over APB and committed between lines after a CRC-32 check.
A second chip can add its partial sums through the cascade ports. The block runs on one
64 MHz clock, with a 32 MSa/s sample rate, and targets IHP SG13G2.

```
 ADC lanes -> ingest -> channel buffer -> interpolate and sum -> cascade -> OLS framer (in)
   (self-test echo) ^ base     ^ taps  ^ weights     ^ partner sums            |
                delay generator ---+   aperture                           forward FFT
                                                                               |
                                                                       spectral filter
                                                                               |
 AXI4-Stream <- packer <- gain, NCO, decimation <- OLS framer (out) <- inverse FFT
        (self-test signature)                                      (pair reorder first)
 APB4 <-> registers, configuration banks and CRC, line sequencer, self-test
```

## Features

- 128 lanes of 12-bit ADC data with offset removal, a dead-element mask and a ramp
  test-pattern checker with per-lane fail bits and error counts.
- Channel buffer of 1,024 samples per channel in SRAM groups, eight banks interleaved by
  sample address, one 8-sample window per channel per sample period.
- Exact geometric receive delays for linear, steered, phased and convex arrays from an
  integer recursion on squared distance, with a shared line initializer and no delay
  tables.
- Dynamic aperture at a programmable f-number with an exact edge in every sample, and a
  64-entry apodization window whose weight each channel-beam reads again every four
  samples, staggered across channels.
- 16-phase, 4-tap fractional-delay interpolation and four 128-input adder trees.
- Cascade: our sums delayed by a fixed K of 0 to 32 periods plus two, a 64-sample partner
  FIFO, matching by line tag and sample index, and late, mismatched, older-tag and
  FIFO-overflow partner lines counted, flagged in the trailer and raising an interrupt.
- Overlap-save pulse compression with L = 128 and N = 256: one 2-parallel radix-2^2 FFT
  module used forward and inverse, and a 1 to 4 partition spectral filter (128 to 512
  real taps per line).
- Depth gain, NCO mixing with a corrected 12-bit table, and decimation by 2, 4 or 8 to
  16+16-bit I/Q through 19-tap halfbands, every decimation at the same latency.
- Four line descriptors, admission rules, dropped-line accounting and freeze.
- Two configuration banks with a 128-bit-per-cycle CRC-32 check and commit at a line
  boundary, generation in every packet header. A start depth below 16 samples is refused
  at the shadow write.
- Power-on and requested self-test: one test line on a built-in bank with a synthetic
  point echo, folded into a CRC-32 signature at the packer's input and compared with a
  constant from the reference model.
- APB4 registers, interrupts and a C register header (`sw/lbf_regs.h`).

`NUM_CHANNELS` sets the size: 128 for the product, 16 for the layout build.

## Documents

- `doc/specification.rst` and `doc/spec/`: the behaviour, unit by unit.
- `doc/interface.rst`: ports, packet format, bank image and register map.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/synthesis.rst`: the synthesis and timing flow of `make synth`.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, EQY,
OpenROAD and OpenSTA, and Python 3 with NumPy and SciPy. The macro-model tests read the
IHP SG13G2 SRAM models from `$PDK_ROOT`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 128- and 16-channel builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test of `dv/tests.txt` through `dv/run.py` |
| `make regress` | `make test` plus the longer runs of `dv/regress.txt` |
| `make formal` | SymbiYosys proof of the commit logic (`dv/unit/control/formal/`) |
| `make mutants` | the one-line RTL faults of `dv/mutants/table.tsv`, each applied to a copy and run against its unit's tests |
| `make synth` | Yosys mapping to SG13G2 cells and macros and OpenSTA at the slow corner, table in `build/syn/report.md` |

The test command, as CI runs it through `.ci/run`, is

```
make lint elab test formal mutants
```

`make regress` adds what CI leaves out to stay within its time: the 128-channel delay
runs `fe_delay_phased128`, `fe_delay_convex128` and `fe_frame45_128`, the delay-generator
unit run `dg_unit128`, the 128-channel accuracy run `top_accuracy_128`, and the reseeded
runs `packer_overrun_reseed`, `ddc_lines_reseed`, `framer_identity_reseed`,
`cascade_unit_reseed`, `top_random_traffic_2` to `_4`, `top_cascade_random_2` and `_3`,
and `fe_random_2` and `_3`. `make synth` runs outside CI (about two hours).

The expected self-test signature in `rtl/lbf_selftest_sig_pkg.sv` is generated from the
reference model by `python3 dv/model/gen_selftest_signature.py` (`--check` compares the
committed file with the model). `dv/selftest_bugs.tsv` lists deliberate test bugs, each
one line planted in a copy of `rtl/` under `build/`, never in the product. The tests
`top_selftest_bug_*` build each copy and require its self-test to report fail.

## Measured results

Every figure below was measured by `make test` (the test named in the last column) at
the stated size, unless another target is named.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Throughput | 8,192-sample lines at a PRI of 8,704, sink stalling 40% at decimation 2, nothing dropped or duplicated | 4 of 4 back-to-back lines complete and bit-exact, 16,384 of 16,384 I/Q samples, 512 taps, 128 channels, sink ready low in 39.9% of cycles | `top_throughput_128` |
| Delay accuracy | every applied delay within 1/32 + 1/512 = 0.0332 sample of the geometric delay | worst 0.0316 sample over linear, steered to +-45 degrees, phased, convex and a 45-degree frame, full 8,192-sample lines, 128 channels | `fe_delay_linear128` (`make test`), `fe_delay_phased128`, `fe_delay_convex128`, `fe_frame45_128` (`make regress`) |
| Numerical accuracy | 512-tap chirp matched filter, error power 66 dB below the peak of a full-scale echo | 16-bit I/Q against the double-precision chain from the captured beam sums: 90.6, 90.8 and 91.5 dB at decimation 2, 4 and 8 (16 channels), 89.9 dB at decimation 2 (128 channels, `make regress`). Back-end RTL at full-scale beam sums: 94.6, 93.3 and 94.0 dB | `top_accuracy_dec2`, `_dec4`, `_dec8`, `top_accuracy_128`, `ddc_accuracy` |
| Reconfiguration latency | a full-bank commit takes effect by the second line boundary | second boundary at PRI_MIN with the request right after a swap (16 channels), first boundary at the target PRI (128 channels) | `top_commit_after_swap`, `top_commit_target_128`, `control_latency` |

Other results:

- Decimation: passband +-fs_out/4 with a gain within -0.0006 to +0.0002 dB, alias
  rejection at least 86.9 dB on the RTL (`ddc_response`). At the top level a tone in the
  first alias band is rejected by 87.1 dB at decimation 2 and 91.7 dB at decimation 8
  (`top_alias_tone`). The NCO mix is 88.1 to 88.6 dB from an ideal mix (`ddc_nco`).
- A one-partition unit spectrum reproduces the beam sums within 4, 5 and 6 LSB at
  decimation 2, 4 and 8 (`top_unit_spectrum_dec2`, `_dec4`, `_dec8`). After a
  4-partition line, a 1-partition line at the earliest legal period reaches 73.9 dB
  against its own taps (`top_partition_drop`).
- Two 16-channel chips on one 32-element point-target phantom, the first chip's cascade
  output delayed by 0, 16 and 32 periods at K = 32, give packets bit-exact with the model
  of the 32-channel sum, and a delay of 33 flags that line late and no other
  (`top_cascade_two_chip`). Late, gapped, stopped, mismatched, older-tag, overflowing and
  disabled partners, chips that commit on different fires, K changes and a reset in
  mid-line are each flagged and counted as the cascade section says, with every other
  line bit-exact (`top_cascade_*`, `cascade_unit`). Two 8,192-sample lines at the target
  PRI run at K = 32 (`top_cascade_target_pri`).
- The power-on self-test passes at 16 and 128 channels with the sink never ready
  (`top_selftest_post`, `top_selftest_post_128`), and a requested test passes with dead
  elements, lane offsets, generation 7 and lost lines pending, after which the next
  packet reports both (`top_selftest_request`). Three of the four deliberate test bugs
  make it report fail (`top_selftest_bug_*`).
- The ramp checker reports no error on 128 clean lanes, and a stuck bit, a skipped and a
  repeated sample on their own lanes alone with the counts of the ingest rule
  (`top_ramp_clean_128`, `top_ramp_faults_128`).
- Of the `make regress` runs, the 16-channel and reseeded ones (`fe_random_2`, `_3`,
  `top_random_traffic_2` to `_4`, `ddc_lines_reseed`, `framer_identity_reseed`,
  `packer_overrun_reseed`, `cascade_unit_reseed`, `top_cascade_random_2`, `_3`) pass on
  this revision. The 128-channel ones were not run on it: the delay figures of
  `fe_delay_phased128`, `fe_delay_convex128` and `fe_frame45_128` come from the delay
  generator as it is, before the cascade and the self-test were wired in, and
  `top_accuracy_128` ran on the new back end before the merge.
- The SG13G2 SRAM macro models pass the channel-buffer unit test and a top-level
  unit-spectrum line (`chbuf_unit_16_macros`, `top_unit_spectrum_macros`).
- `make formal` proves by induction on an 8-channel control block that no line straddles
  two generations, that the scan entry comes from the descriptor's bank, that no swap
  happens during admission and that the shadow is never written while its lines are in
  flight.
- The aperture lookup costs 79,888 generic cells at 128 channels (Yosys `synth -noabc`,
  `syn/apod_cells.ys`).
- `make mutants` draws at least six one-line faults per module file with a recorded seed
  (245 rows in `dv/mutants/table.tsv`) and runs them on schema copies of the RTL
  (`dv/mutants/README.rst`). The latest result of every row, joined from one schema run of
  all rows, the plain reruns of its survivors, the proofs, a run of the SRAM wrapper
  rows against the macro-model tests and a run of the rows drawn last (decimation, cascade,
  self-test) (`python3 dv/mutants/mutants.py report`), is:

| Unit | Killed | Proved equivalent | Waived | Survived | Not built | Not run |
|---|---|---|---|---|---|---|
| `lbf_apod` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_apod_init` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_apod_lookup` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_apod_pair` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_bfsum` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_bfsum_lane` | 5 | 0 | 0 | 0 | 0 | 0 |
| `lbf_bfsum_tree` | 0 | 3 | 0 | 3 | 0 | 0 |
| `lbf_cascade` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_cascade_fifo` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_cfgbank` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_chbuf` | 4 | 0 | 0 | 2 | 0 | 0 |
| `lbf_chbuf_group` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_chbuf_window` | 3 | 3 | 0 | 0 | 0 | 0 |
| `lbf_control` | 2 | 0 | 0 | 0 | 0 | 0 |
| `lbf_control_crc` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_crc32` | 2 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ddc` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ddc_halfband` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ddc_mix` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ddc_nco` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_delaygen` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_dg_base` | 2 | 3 | 0 | 1 | 0 | 0 |
| `lbf_dg_init` | 3 | 0 | 1 | 2 | 0 | 0 |
| `lbf_dg_isqrt` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_dg_tracker` | 4 | 1 | 0 | 1 | 0 | 0 |
| `lbf_fft` | 4 | 2 | 0 | 0 | 1 | 0 |
| `lbf_fft_delay` | 3 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_rotator` | 4 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_stage` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ingest` | 7 | 0 | 0 | 1 | 0 | 0 |
| `lbf_lineseq` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ols_input` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ols_output` | 4 | 0 | 0 | 2 | 0 | 0 |
| `lbf_packer` | 4 | 0 | 1 | 1 | 0 | 0 |
| `lbf_packer_fifo` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_pair_reorder` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_regs` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_reset_sync` | 2 | 0 | 0 | 0 | 0 | 0 |
| `lbf_selftest` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_specfilt` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_specfilt_fir` | 3 | 0 | 0 | 3 | 0 | 0 |
| `lbf_sram_1p` | 3 | 0 | 0 | 3 | 1 | 0 |
| `lbf_sram_2p` | 1 | 0 | 0 | 4 | 1 | 0 |
| `lbf_top` | 2 | 0 | 0 | 2 | 0 | 0 |
| all | 188 | 12 | 2 | 43 | 3 | 0 |

- CI time, measured on clean clones on this 8-core machine: `make lint elab` 3.3 minutes,
  `make test` 28 minutes with 108 passed and the one listed known failure (while
  `make mutants` ran beside it), `make formal` 2 minutes and `make mutants` 30 minutes while a full
  `make test` ran beside it (schema builds 4, schema runs 6, plain reruns 3 and proofs
  17 minutes). The whole `.ci/run` was not timed in one piece, and it is expected to take
  more than the 40-minute aim.

### Synthesis

`make synth` maps to the SG13G2 cells and SRAM macros and times at 64 MHz at the slow
corner (`doc/synthesis.rst`). The figures below were taken with its scripts run by run
(`syn/run.sh`, then `syn/report.py`), on the RTL before the cascade, the self-test, the
19-tap decimation and the staggered aperture refresh were added, and they have not been
taken since (see the known issues). Cells and area are before the fanout repair, whose
buffers are counted apart.

| Run | Cells | Area (mm^2) | Flops | Macros | Repair buffers | Worst setup (ns) | Flop to flop (ns) | At a port (ns) | Worst hold (ns) |
|---|---|---|---|---|---|---|---|---|---|
| `top16` (`lbf_top`, 16 channels) | 967,418 | 20.32 | 101,922 | 51 | 4,187 | -11.468 | -11.468 | 3.270 | -0.799 |
| `chbuf128` | 349,394 | 12.95 | 65,161 | 32 | 18,861 | -5.981 | 4.517 | -5.981 | -0.582 |
| `delaygen128` | 1,101,602 | 13.95 | 68,258 | 0 | 21,842 | -4.877 | 0.388 | -4.877 | 0.223 |
| `apod128` (earlier 64-to-1 lookup) | 689,519 | 10.59 | 44,630 | 0 | 24,586 | -54.012 | -46.409 | -54.012 | 0.223 |
| `bfsum128` | 1,602,186 | 18.51 | 36,451 | 0 | 35,868 | -3.875 | 4.969 | -3.875 | 0.199 |
| `control128` | 84,043 | 4.39 | 19,814 | 20 | 19,173 | 3.390 | 6.540 | 3.390 | -0.527 |

The `control128` row was taken on its own with `syn/run.sh control128 lbf_control 128`
and `syn/report.py`, after the bank CRC was pipelined. It has no failing setup endpoint,
and its worst hold slack is at SRAM macro inputs.

## Known issues

- Timing is not met. `make synth` showed a -11.5 ns path in the 16-channel block from the
  scan-table SRAM of the configuration bank through the 128-bit CRC-32 update, and a
  -1.2 ns path from the ingest into the channel-buffer groups, most of it a buffer chain
  on the time base. The 128-channel unit runs fail at their ports, where the SDC's input
  budget meets unbuffered time-base nets of over 1,000 loads. The CRC path has since been
  split by a row register and a data stage, which adds two cycles to the bank check; the
  16-channel block has not been timed again.
- The `make synth` figures below were taken with the flow's scripts on the RTL as it was
  before the cascade, the self-test, the 19-tap decimation and the staggered aperture
  refresh were added, and have not been taken again since. The `apod128` row is the
  earlier 64-to-1 lookup. The whole block at 128 channels is not synthesized, because its
  fanout repair needs more memory than the 24 GB machine gives one run.
- There is no layout: `make pnr` is not set up.
- `.ci/run` is expected to take more than its 40-minute aim on eight cores, most of it the
  128-channel model build, the mutant proofs and the plain reruns of mutants.
- Area is over the plan. Flops: channel buffer 65,161 against about 48k (the 96-bit output
  window and a 32-bit row position per channel on top of the budgeted rows and staging),
  delay trackers and aperture state about 99k against about 70k, beam sum 36,451. Storage
  over 4,096 bits still in flops: two halfband delay lines of the back end (6,209 and
  11,419 bits), the cascade's 64 x 112-bit partner FIFO, whose sample written in one cycle
  is compared in the next, and 13,312 bits of element, window, gain and bank-register
  tables for the two configuration banks at 128 channels. These tables are at most
  4,096 bits per bank, and their readers take several entries in the same cycle, as the
  control section of the specification gives per table. The element table (4,096 bits
  per bank) could move to a RAM only if the two line initializers that read it asked for
  their entries through a read port.
- The aperture lookup is 112 cells under its 80k-cell limit. A channel-beam's weight can
  be up to three samples old, and one that enters the aperture takes the edge entry
  until its next refresh, as the aperture section specifies.
- Coverage is not measured (`make coverage` is not set up).
- The framer has no formal proof of "nothing lost or duplicated". Only the commit logic is
  proved.
- The top-level accuracy echo comes from one point target, so it has the same sign on
  every beam, and through the front end it reaches beam sums of about 256,000 at 16
  channels and 461,000 at 128 channels, below the full scale of the measurement
  definition. The back-end figure at full-scale sums comes from `ddc_accuracy`, which
  feeds the back-end RTL from the bit-exact compression models, not the RTL FFTs.
- The alias-tone figures include the in-band noise of the unit-spectrum round trip and
  the ADC quantization, so they lie up to 2.5 dB from the rejection of the specified
  stages at those tones (89.6 and 91.9 dB). Decimation 4 is covered at unit level only.
- The FFT error bounds in the FFT section were measured on the model with about twice the
  margin, not derived as worst cases.
- With four beams half a pitch apart, the 45-degree frame mutes 34% (first line) and 50%
  (last line) of active channel-beam samples, because the beam spread passes the
  4-sample window limit of the specification (`fe_frame45_128`).
- Lines whose distance from a beam origin to an element falls below 4 samples are not
  refused at admission. They fault under the tracking rule (`fe_tracking_fault`).
- The spectral filter's delay-line memories are not cleared by reset, so every stream must
  restart at block 0 of a line after a reset, as the specification requires.
- `cas_*_o` carry our own sums, not our sums plus the partner's, so only two chips can be
  chained. The cascade adds two periods to every line, partner or not. A partner tag is
  known as older only while it belongs to one of our last four admitted lines, and an
  older one counts as a mismatch. A partner so early that its next line meets our
  previous line in the FIFO, and a partner line that starts right after our fire, are
  covered by the unit test only, and no two-chip test runs at 128 channels.
- The self-test line drives the Q outputs with zeros (NCO step 0 in the built-in bank) and
  uses about 11 of the 16 I/Q bits, so the signature covers the Q path and the upper
  I/Q bits only through sign extension. The deliberate test bug `d1` (adder-tree loop
  bound `j <= LEAVES`) is not detected (`top_selftest_bug_d1`, listed in
  `dv/known_failures.txt`); the beam-sum unit tests pass on that copy too, so it looks
  equivalent, but no proof has been run. After a self-test time-out the stuck test line
  keeps its descriptor slot while admission resumes. The time-out, a fire in the cycle of
  the request and a stuck bit on the internal echo lanes 16 and up are not tested at the
  top level.
- A self-test line multiplies bank 0's start depth, which is unwritten after reset, by
  zero, so a gate-level run from X can carry unknown values there.
- 43 mutants survive without a kill, a proof or a waiver. They are listed in
  `dv/mutants/survivors.txt` with their reasons: reset values that the next cycle
  overwrites, loop bounds that write past an array end (Verilator drops the write, and the
  M44 proof shows Yosys mapping it onto another element), generate-time checks that the
  tests do not reach, SRAM wrapper lines that the macro-model tests do not kill, mutants
  believed equivalent without a proof, M07 whose proof no longer finishes, and nine not
  yet analysed. `make mutants` fails only on a survivor not in that list, and in CI a
  listed survivor is not run again on a plain copy.
- `lbf_bfsum_lane` and `lbf_sram_2p` have five candidate lines, and `lbf_control`, `lbf_crc32`, `lbf_fft_delay`, `lbf_fft_rotator`,
  `lbf_reset_sync` and `lbf_top` have fewer than six candidate lines (`lbf_fft_shuffle`
  and `lbf_ols_framer` have none). The three mutants that do not build (M100, M170,
  M178) have not been replaced by new draws yet.
