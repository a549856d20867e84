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
  FIFO in 64-row macros, matching by line tag and sample index, and late, mismatched, older-tag and
  FIFO-overflow partner lines counted, flagged in the trailer and raising an interrupt.
- Overlap-save pulse compression with L = 128 and N = 256: one 2-parallel radix-2^2 FFT
  module used forward and inverse, and a 1 to 4 partition spectral filter (128 to 512
  real taps per line).
- Depth gain, NCO mixing with a corrected 12-bit table, and decimation by 2, 4 or 8 to
  16+16-bit I/Q through 19-tap halfbands in polyphase form. Each stage computes only the
  outputs it keeps, from tap chains read at fixed positions, with shift-and-add products,
  and every decimation has the same latency. The tap chains hold between lines and in
  stages that a line's decimation does not use.
- Four line descriptors, admission rules, dropped-line accounting and freeze. Each
  trailer carries the exact count of the line's masked channel-beam samples.
- Two configuration banks with a 128-bit-per-cycle CRC-32 check and commit at a line
  boundary, generation in every packet header. A start depth below 16 samples is refused
  at the shadow write.
- Power-on and requested self-test: one decimation-8 test line on a built-in bank with a
  synthetic point echo, an aperture that grows through the echo over a tapered window, a
  rising gain and an NCO step, so every bit of I and Q toggles, folded into a CRC-32
  signature at the packer's input and compared with the signature of the build's
  channel count from the reference model. A test line that times out is released and reported.
- AXI4-Stream output from registers: a prefetch register behind the output FIFO's RAM
  and a bus register, so every `m_axis_*_o` is a flop output at full throughput.
- APB4 registers, interrupts and a C register header (`sw/lbf_regs.h`). The outcome of
  every pair of requests that can meet on one register or resource, and of a reset, is
  specified in `doc/interface.rst` and tested at the top level (`top_collide_*`).

`NUM_CHANNELS` sets the size: 128 for the product, 16 for the layout build.

## Documents

- `doc/specification.rst` and `doc/spec/`: the behaviour, unit by unit, with the formal
  proofs of the framer, the packer and the cascade in their sections.
- `doc/interface.rst`: ports, packet format, bank image and register map.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/synthesis.rst`: the synthesis and timing flow of `make synth`.
- `doc/layout.rst`: the layout flow of `make pnr` and the gate-level checks of `make gate`.
- `dv/coverage/README.rst`: what `make coverage` measures and its exclusions.
- `dv/mutants/README.rst`: the mutant table and how `make mutants` runs it.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, EQY,
OpenROAD with the OpenROAD flow scripts, OpenSTA, Icarus Verilog, and Python 3 with NumPy
and SciPy. The macro-model tests read the IHP SG13G2 SRAM models from `$PDK_ROOT`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang, with implicit truncation an error, on the 128- and 16-channel builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test of `dv/tests.txt` through `dv/run.py`, with line, branch and cover-point counters in the 16-channel Verilator models, and the four-state runs in Icarus on a word-level netlist from unknown state, with every known-value check |
| `make coverage` | merges the counters of `make test` and checks 90% of lines and branches per unit and for the block, and every cover point (`dv/coverage/`) |
| `make formal` | SymbiYosys proofs of the commit logic, the framer's input and output sides, the packer and its output FIFO, and the cascade partner FIFO, each with its verdict, depth and time, then each proof on a copy with its deliberate test bug of `dv/formal_bugs.tsv`, where it must fail |
| `make mutants` | the one-line RTL faults of `dv/mutants/table.tsv`, each applied to a copy and run against its unit's tests, with the proof verdicts taken from their record |
| `make regress` | `make test` plus the longer runs of `dv/regress.txt` |
| `make mutants-proofs` | every EQY proof and SymbiYosys miter of `dv/mutants/eqy/`, recorded with a hash of the files it reads in `dv/mutants/eqy/proofs.tsv` |
| `make synth` | Yosys mapping to SG13G2 cells and macros and OpenSTA at the slow corner, table in `build/syn/report.md` |
| `make pnr` | the OpenROAD flow on ihp-sg13g2, unit by unit (`UNIT=<run>` for one run), table in `build/pnr/report.md` |
| `make gate` | in Icarus from X, every output of the synthesized 16-channel control block after reset, then the power-on self-test on the synthesized 8-channel block |

The test command, as CI runs it through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

`.ci/run` runs `make test` (then `make coverage`) and `make mutants` side by side on one
job budget, five eighths of the cores to the tests (`TEST_JOBS`) and the rest to the
mutants (`MUTANT_JOBS`), with lint, elaboration and the formal proofs beside them. It
installs ccache where it can, so that the Verilator runtime is compiled once. Every
model is compiled at `-O1`: the 16-channel top level then builds in about a fifth of the
CPU time of Verilator's default `-Os` and simulates at nearly its speed. Each stream
keeps its log in `build/ci/` and prints its time. `dv/run.py` builds one model per file
list, top and options, so tests that differ only in plusargs share it, builds the
128-channel models first and runs their tests last. It writes the wall and CPU time of
every model build and test step to `build/tests/times.tsv`.

`make mutants` does not run the proofs again. It takes their verdicts from
`dv/mutants/eqy/proofs.tsv` and fails if a proof has no record there or if a file that the
proof reads no longer matches the recorded hash. It also checks the recorded proof of the
self-test bug that is equivalent (`dv/selftest_proofs/`).

CI leaves these runs out to stay within its time:

- `make regress`, the 128-channel runs beyond one per target (`fe_delay_phased128`,
  `fe_delay_convex128`, `fe_frame45_128`, `top_accuracy_128`, `dg_unit128`,
  `chbuf_unit_128`, `bfsum_unit_128`, `apod_unit_128`), the reseeded runs
  (`packer_overrun_reseed`, `ddc_lines_reseed`, `framer_identity_reseed`,
  `cascade_unit_reseed`, `top_random_traffic_2` to `_4`, `top_cascade_random_2` and
  `_3`, `fe_random_2` and `_3`), the macro-model runs `top_alias_tone_macros` and
  `top_cascade_two_chip_macros`, the power-on self-test at 24 and 40 channels
  (`top_selftest_post_24`, `_40`), and the delay generator's corner sweep
  (`dg_corner16`).
- `make mutants-proofs`, and `python3 dv/mutants/mutants.py run --plain <ids>` for the
  survivors listed in `dv/mutants/survivors.txt`.
- `make synth`, `make pnr` and `make gate`.

The expected self-test signatures in `rtl/lbf_selftest_sig_pkg.sv`, one per legal channel
count, are generated from the reference model by
`python3 dv/model/gen_selftest_signature.py` (`--check` compares the committed file with
the model). `dv/selftest_bugs.tsv` lists deliberate test bugs, each one line planted in a
copy of `rtl/` under `build/`, never in the product. The tests `top_selftest_bug_*` build
each copy and require its self-test to report fail.

## Measured results

Every figure below was measured by `make test` (the test named in the last column) at
the stated size, unless another target is named. The `make test`, `make coverage` and
`make mutants` figures come from the `.ci/run` of `1dea939` on a clean clone (154 tests
passed, 14.2 minutes on 8 cores), whose RTL and tests this revision keeps. The `make
regress` figures come from one `make regress` in the same clone of `1dea939` after its CI
run (178 passed, the 154 tests of `make test` and the 24 of `dv/regress.txt` with
`dg_corner16`, 16.6 minutes at four jobs beside `make gate`).

Some figures below, and in `doc/layout.rst`, name revisions that are not in this history
(`3a2d7c5`, `44c1535`, `5ec204f` and others). They were taken on working trees whose
commits were not kept. The same changes were committed here again from their files, so
such a hash names the tree a figure was taken on, not a commit that can be checked out.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Throughput | 8,192-sample lines at a PRI of 8,704, sink stalling 40% at decimation 2, nothing dropped or duplicated | 4 of 4 back-to-back lines complete and bit-exact, 16,384 of 16,384 I/Q samples, 512 taps, 128 channels, sink ready low in 39.9% of cycles | `top_throughput_128` |
| Delay accuracy | every applied delay within 1/32 + 1/512 = 0.0332 sample of the geometric delay | worst 0.0314 sample (16.09/512) over linear, steered to +-45 degrees, phased, convex and a 45-degree frame at 128 channels, and a line at the extreme position codes steered to -43.6 degrees with `START_DEPTH` 4095 at 16 channels, full 8,192-sample lines, against the angle of the s1.30 codes (`1dea939`) | `fe_delay_linear128`, `top_probe_delay` (`make test`), `fe_delay_phased128`, `fe_delay_convex128`, `fe_frame45_128` (`make regress`) |
| Numerical accuracy | 512-tap chirp matched filter, error power 66 dB below the peak of a full-scale echo | 16-bit I/Q against the double-precision chain from the captured beam sums: 90.6, 90.8 and 91.5 dB at decimation 2, 4 and 8 (16 channels), 89.9 dB at decimation 2 (128 channels, `make regress`). Back-end RTL at full-scale beam sums: 94.6, 93.3 and 94.0 dB | `top_accuracy_dec2`, `_dec4`, `_dec8`, `top_accuracy_128`, `ddc_accuracy` |
| Reconfiguration latency | a full-bank commit takes effect by the second line boundary | second boundary at PRI_MIN with the request right after a swap (16 channels, and a full bank of the largest image at 128 channels), first boundary at the target PRI (128 channels) | `top_commit_after_swap`, `top_commit_full_128`, `top_commit_target_128`, `control_latency` |

Other results:

- Decimation: passband +-fs_out/4 with a gain within -0.0006 to +0.0002 dB, alias
  rejection at least 86.9 dB on the RTL (`ddc_response`). At the top level a tone in the
  first alias band is rejected by 87.1 dB at decimation 2 and 91.7 dB at decimation 8
  (`top_alias_tone`). The NCO mix is 88.1 to 88.6 dB from an ideal mix (`ddc_nco`). The
  rebuilt halfband stages give the same output, bit for bit, as the stages they replace.
- A one-partition unit spectrum reproduces the beam sums within 4, 5 and 6 LSB at
  decimation 2, 4 and 8 (`top_unit_spectrum_dec2`, `_dec4`, `_dec8`). After a
  4-partition line, a 1-partition line at the earliest legal period reaches 73.9 dB
  against its own taps (`top_partition_drop`). Decimation 2 and 8 run with two and three
  partitions too (`top_mode_cross`).
- Two 16-channel chips on one 32-element point-target phantom, the first chip's cascade
  output delayed by 0, 16 and 32 periods at K = 32, give packets bit-exact with the model
  of the 32-channel sum, and a delay of 33 flags that line late and no other
  (`top_cascade_two_chip`). Late, gapped, stopped, mismatched, older-tag, overflowing and
  disabled partners, chips that commit on different fires, K changes and a reset in
  mid-line are each flagged and counted as the cascade section says, with every other
  line bit-exact (`top_cascade_*`, `cascade_unit`). Two 8,192-sample lines at the target
  PRI run at K = 32 (`top_cascade_target_pri`).
- The power-on self-test passes at 16, 128 and 8 channels with the sink never ready
  (`top_selftest_post`, `top_selftest_post_128`, `top_selftest_post_8`), and at 24 and
  40 channels in `make regress`. A requested test passes with dead
  elements, lane offsets, generation 7 and lost lines pending (`top_selftest_request`).
  The test line's payload toggles every bit of I and Q on every beam, which the signature
  generator checks on the model. A test line held from the packer times out, reports fail
  and time-out with the signature of the beats folded so far, and releases its slot, so a
  normal line and a freeze follow (`top_selftest_timeout`). A fire in the request cycle
  and one cycle later meet the outcome of the self-test section
  (`top_selftest_request_fire`, `control_selftest`), and a bit held on echo lane 9 (16
  channels) or lane 37 (128 channels) makes the test fail with the model's signature
  (`top_selftest_echo_stuck`, `_128`).
- Of the deliberate test bugs of `dv/selftest_bugs.tsv`, the self-test reports fail for
  sig, d2, d3, f1 (delay generator), f3 (channel buffer) and f4 (aperture edge). The test
  line's aperture grows from 6 of 16 channels through the echo at F# 0.5, over a tapered
  window of 16 distinct entries. d1 and f2 (aperture valid) are proved equivalent by EQY
  (`dv/selftest_proofs/`).
- At the top of the delay generator's range, lines of 8,192 samples whose paths reach
  8,191.97 to 8,191.999 samples (Q = 2^17) on linear and convex arrays run without a fault,
  with every delay within 0.031435 sample of the geometric delay. A line whose paths pass
  about 8,192.03 samples faults exactly the channel-beams beyond it, from the sample where
  each passes, and mutes them (`dg_limit16`). 24 random lines at the corners of the fields
  (extreme position codes on both sides, +-45 degrees, `START_DEPTH` 4095, linear and
  convex) stay within 0.031400 sample (`dg_corner16`, `make regress`).
- A faulted channel-beam never disturbs another. A line whose beam 1 has the largest
  codes the fields allow (not a unit direction) mutes beam 1 on every channel, counts its
  13,696 active samples in the trailer and `MASKED_TAPS`, flags the line and counts it in
  `TRACKING_FAULTS`, and gives beams 0, 2 and 3 bit-exact with the model
  (`top_fault_isolation`). Faults in mid-line beside live beams, channels with every beam
  faulted and codes just outside the unit tolerance keep the live beams' bases and delays
  exact (`dg_fault16`).
- A 16-channel line of 8,192 samples at +45 degrees masks 258,327 channel-beam samples,
  and its trailer carries that count. `MASKED_TAPS` reads 258,327 after it and 287,278
  after a second line at -45 degrees, and a write clears it (`top_masked_45`). The packer
  carries counts up to 4,194,304, the largest line's (`packer_overrun`). At 128 channels
  the two lines of the 45-degree frame mask 1,234,316 and 1,824,731 channel-beam samples,
  exactly as the model counts them (`fe_frame45_128`, `make regress`).
- Resets: an APB read and write, a fire and a line in the first cycles after a reset, a
  reset in mid-line with the sink stalled, and a write offered during reset, which is not
  taken (`top_reset_first_cycle`, `top_reset_stalled_sink`, `top_reset_traffic`). Every
  output is checked in reset and in the two cycles after it in every top-level test, an
  APB transfer across the release of reset and one withdrawn in reset are served as the
  interface note states (`top_collide_reset_apb`), and so is the self-test strap around a
  reset (`top_collide_reset_strap`). From random start states, the block leaves reset
  with no ADC strobe and keeps every output at its reset value for 1,000 cycles with every
  assertion on, reads its reset values, then locks to the late strobe and gives a line
  bit-exact with the model (`top_reset_quiet_16`, `_16_2`, `_16_3` and
  `top_reset_quiet_128`, `_128_2`, `_128_3`, three start states at each size).
- At 128 channels every `DEAD_MASK` word reads back each full and byte-strobed write, and
  lines across lanes 32 to 127 with dead lanes in every word match the model in their
  packets, beam sums and cascade output (`top_dead_mask_128`).
- Colliding requests: a fire against the commit swap, shadow writes and reads against the
  swap, fires right after a dropped and after a refused fire and around a `FREEZE` write,
  a commit and a fire during a self-test, a commit and shadow writes while freezing or
  frozen, a `CASCADE` write against a fire and a line in flight, counters cleared or read
  in their update cycle, an interrupt raised and cleared in one cycle, and a `DEAD_MASK`
  write during a line, each with the outcome of the table in `doc/interface.rst` and every
  packet bit-exact with the model (`top_collide_*`, 12 tests).
- The ramp checker reports no error on 128 clean lanes, and a stuck bit, a skipped and a
  repeated sample on their own lanes alone with the counts of the ingest rule
  (`top_ramp_clean_128`, `top_ramp_faults_128`).
- The SG13G2 SRAM macro models pass every wrapper shape of the design under random
  traffic (`sram_unit_macros`), the channel-buffer, cascade and back-end accuracy unit
  tests, a top-level unit-spectrum line, a full-bank commit, a decimation-8 accuracy line
  and a cascade line (`chbuf_unit_16_macros`, `cascade_unit_macros`,
  `ddc_accuracy_macros`, `top_unit_spectrum_macros`, `top_commit_full_macros`,
  `top_accuracy_dec8_macros`, `top_cascade_early_stale_macros`).
- From unknown state in Icarus, with the SG13G2 macro models, no known-value check of
  the 16-channel block fails (477 checkers): through the power-on self-test, reads of scan
  and spectrum words never written and writes of single words and bytes into rows never
  written (`top_four_state_post`), and through a bank loaded word by word, committed and
  played as a line that matches the model bit for bit (`top_four_state_line`).
- A full bank of the largest image the interface allows is checked in 1,355 to 1,357
  cycles from the request at 128 channels, against 1,355 in the control section and the
  1,500-cycle bound, read through APB every third cycle (`top_commit_full_128`).
- `make formal` proves every property below by k-induction, and each property also runs
  as concurrent SVA in `make test`. Each proof has one deliberate test bug in
  `dv/formal_bugs.tsv`, planted by `dv/formal_bugs.py` in a copy under `build/formal/`,
  never in `rtl/`, and `make formal` requires the proof to fail on that copy. Times are
  wall clock from one `make formal` on a shared machine at a load of about 6.

| Proof | What is proved | Depth | Time | Test bug | Bug found at step |
|---|---|---|---|---|---|
| `control.sby` | on an 8-channel control block, no line straddles two generations, the scan entry comes from the descriptor's bank, no swap happens during admission, the shadow is never written while its lines are in flight | 12 | 55 s | p1, shadow access bank | 2 |
| `framer_input.sby`, `state` | the framer state follows the block schedule from the fire | 4 | 56 s | p2, first sample dropped | 3 |
| `framer_input.sby`, `mark` | every sample of a line enters exactly its block positions, with the zero start and tail flush | 4 | 66 s | (p2 targets `state`) | |
| `framer_output.sby` | every kept word leaves exactly once, as its sample | 8 | 5 s | p3, bit reversal lost | 4 |
| `packer_fifo.sby` | the output FIFO loses, duplicates and reorders no beat, and holds an offered beat | 8 | 2 s | p4, prefetch move | 5 |
| `packer.sby` | the overrun rollback pointer and the dropped trailer | 12 | 6 s | p5, line start | 3 |
| `cascade_fifo.sby` | the partner FIFO keeps its words in order, each once (4 x 8 and 64 x 112 bits) | 8 | 1 s, 2 s | p6, read-ahead ignores a pop | 3 |
| `cascade.sby` | the cascade uses its FIFO within the FIFO's contract | 4 | 1 s | p7, pop while empty | 1 |

- `make coverage` with 129 of the 154 passing tests merged (the models at other sizes than
  16 channels, the self-test bug copies and the four-state models have no counters): lines
  1,324 of 1,334 (99.3%) and branches 1,873 of 1,903 (98.4%) of the block, and every cover property and covergroup bin hit
  (`dv/coverage/README.rst`, report in `build/coverage/report.txt`). Both commit bins are
  hit by `top_commit_boundary` on purpose, one commit timed in a line's last input block
  and one while its last block enters the forward FFT.

| Unit | Lines | Branches |
|---|---|---|
| ingest | 39 / 39 (100.0%) | 64 / 64 (100.0%) |
| channel buffer | 39 / 39 (100.0%) | 98 / 98 (100.0%) |
| delay generator | 285 / 285 (100.0%) | 198 / 203 (97.5%) |
| aperture | 133 / 133 (100.0%) | 155 / 155 (100.0%) |
| beam sum | 65 / 66 (98.5%) | 77 / 77 (100.0%) |
| cascade | 45 / 45 (100.0%) | 154 / 156 (98.7%) |
| framer | 51 / 51 (100.0%) | 160 / 160 (100.0%) |
| FFT | 81 / 83 (97.6%) | 135 / 139 (97.1%) |
| spectral filter | 57 / 59 (96.6%) | 49 / 53 (92.5%) |
| back end | 154 / 157 (98.1%) | 205 / 207 (99.0%) |
| packer | 63 / 64 (98.4%) | 116 / 125 (92.8%) |
| control | 283 / 284 (99.6%) | 393 / 397 (99.0%) |
| self-test | 18 / 18 (100.0%) | 46 / 46 (100.0%) |
| top | 11 / 11 (100.0%) | 23 / 23 (100.0%) |
| block | 1,324 / 1,334 (99.3%) | 1,873 / 1,903 (98.4%) |

  The cover points and their hit counts are listed in `build/coverage/report.txt`: 16
  `LBF_COVER` properties of the RTL and the bins of the two covergroups of
  `dv/tb/lbf_cover_monitor.sv` (a commit in a line's last block, the partition count
  dropping from 4 to 1, a beam masked at plus and minus 45 degrees, an overrun, a late
  cascade partner, decimation 2/4/8 crossed with 1 to 4 partitions, a commit abort, a CRC
  failure, a freeze with lines in flight, a self-test fire and a self-test during
  traffic). Every one was hit in that run. Six bins were hit once each: the two commit
  bins, the CRC failure, and decimation 2 with three partitions and decimation 8 with two
  and three.
- The aperture lookup costs 79,952 generic cells at 128 channels (Yosys `synth -noabc`,
  `syn/apod_cells.ys`, on `7892676`, before the register copies of this revision).
- `make mutants` draws at least six one-line faults per module file with a recorded seed
  (`dv/mutants/table.tsv`) and runs them on schema copies of the RTL
  (`dv/mutants/README.rst`). Earlier refreshes brought back 53 rows that had been retired
  when their line changed, each on the line that now does its job with the same fault
  (`dv/mutants/returned.tsv`), and a refresh stops on a row whose line it cannot follow
  instead of retiring it. The rows on the FFT's delay lines and the delay generator's
  base followed their jobs to the RAM lines and the live-beam base (seeds 1401 and 1402,
  which drew M427 and M428 on the new row counter), and every proof is recorded on this
  RTL. The table below is the `make mutants` of the `.ci/run` of `1dea939` on a clean
  clone, 349 rows. Not built counts the retired rows that do not build. Two are waived
  (M25, and M23, whose start-root bit no unit direction sets, in
  `dv/mutants/waived.txt`), and M267 survives as a listed known issue
  (`dv/mutants/survivors.txt`).

| Unit | Killed | Proved equivalent | Waived | Survived | Not built | Not run |
| `lbf_apod` | 6 | 1 | 0 | 0 | 0 | 0 |
| `lbf_apod_copy` | 5 | 1 | 0 | 0 | 2 | 0 |
| `lbf_apod_init` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_apod_lookup` | 10 | 0 | 0 | 0 | 1 | 0 |
| `lbf_apod_pair` | 9 | 0 | 0 | 0 | 0 | 0 |
| `lbf_bfsum` | 8 | 1 | 0 | 0 | 1 | 0 |
| `lbf_bfsum_lane` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_bfsum_tree` | 6 | 3 | 0 | 0 | 3 | 0 |
| `lbf_cascade` | 9 | 0 | 0 | 0 | 1 | 0 |
| `lbf_cascade_fifo` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_cfgbank` | 5 | 1 | 0 | 0 | 2 | 0 |
| `lbf_chbuf` | 5 | 1 | 0 | 0 | 5 | 0 |
| `lbf_chbuf_group` | 8 | 1 | 0 | 0 | 4 | 0 |
| `lbf_chbuf_window` | 2 | 5 | 0 | 0 | 2 | 0 |
| `lbf_control` | 4 | 0 | 0 | 0 | 0 | 0 |
| `lbf_control_crc` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_crc32` | 4 | 2 | 0 | 0 | 2 | 0 |
| `lbf_ddc` | 11 | 0 | 0 | 0 | 2 | 0 |
| `lbf_ddc_claim_pipe` | 7 | 0 | 0 | 0 | 5 | 0 |
| `lbf_ddc_engine` | 8 | 1 | 0 | 0 | 2 | 0 |
| `lbf_ddc_mix` | 7 | 1 | 0 | 0 | 1 | 0 |
| `lbf_ddc_nco` | 6 | 2 | 0 | 0 | 1 | 0 |
| `lbf_ddc_stage1` | 4 | 2 | 0 | 0 | 0 | 0 |
| `lbf_ddc_stage2` | 7 | 0 | 0 | 0 | 1 | 0 |
| `lbf_ddc_stage3` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ddc_tap_pick` | 0 | 0 | 0 | 0 | 4 | 0 |
| `lbf_ddc_tracker` | 5 | 2 | 0 | 0 | 1 | 0 |
| `lbf_delaygen` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_dg_base` | 2 | 4 | 0 | 0 | 0 | 0 |
| `lbf_dg_copy` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_dg_init` | 5 | 1 | 1 | 0 | 1 | 0 |
| `lbf_dg_isqrt` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_dg_tracker` | 4 | 2 | 0 | 0 | 0 | 0 |
| `lbf_fft` | 4 | 2 | 0 | 0 | 2 | 0 |
| `lbf_fft_delay` | 3 | 2 | 0 | 1 | 0 | 0 |
| `lbf_fft_rotator` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_shuffle` | 2 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_stage` | 8 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ingest` | 7 | 1 | 0 | 0 | 0 | 0 |
| `lbf_lineseq` | 8 | 2 | 0 | 0 | 1 | 0 |
| `lbf_ols_input` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_ols_output` | 4 | 2 | 0 | 0 | 0 | 0 |
| `lbf_packer` | 4 | 2 | 1 | 0 | 0 | 0 |
| `lbf_packer_fifo` | 7 | 0 | 0 | 0 | 1 | 0 |
| `lbf_pair_reorder` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_regs` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_reset_sync` | 2 | 0 | 0 | 0 | 1 | 0 |
| `lbf_selftest` | 7 | 0 | 0 | 0 | 1 | 0 |
| `lbf_specfilt` | 3 | 3 | 0 | 0 | 4 | 0 |
| `lbf_specfilt_fir` | 2 | 4 | 0 | 0 | 0 | 0 |
| `lbf_sram_1p` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_sram_2p` | 4 | 0 | 0 | 0 | 1 | 0 |
| `lbf_tick_copy` | 2 | 0 | 0 | 0 | 1 | 0 |
| `lbf_tick_fanout` | 0 | 1 | 0 | 0 | 0 | 0 |
| `lbf_top` | 4 | 0 | 0 | 0 | 1 | 0 |
| all | 291 | 55 | 2 | 1 | 64 | 0 |

- CI time: the `.ci/run` of `1dea939` on a clean clone with an empty HOME passed in 14.2
  minutes on this 8-core machine, held to 14 GiB, and used 93.9 CPU minutes. Lint,
  elaboration and formal took 3.7 minutes, `make test` 14.1 minutes at five jobs (49.9 CPU
  minutes, 30.7 of them model builds, and the longest test `top_four_state_line` at 9.9
  minutes) and `make coverage` 2 seconds after it, and `make mutants` 13.2 minutes at
  three jobs (schema builds 10.6, schema runs 11.4 and plain reruns 18.3 CPU minutes). A run held to 8 GiB
  has had its 128-channel Yosys elaboration killed by the limit.

### Synthesis

`make synth` maps to the SG13G2 cells and SRAM macros and times at 64 MHz at the slow
corner (`doc/synthesis.rst`). The rows below are its runs (`syn/run.sh`, then
`syn/report.py`), taken on the revision given, on a shared machine. Cells and area are
before the fanout repair, whose buffers are counted apart. `make synth` as a whole has not
been run in one piece.

| Run | Revision | Cells | Area (mm^2) | Flops | Macros | Repair buffers | Worst setup (ns) | Flop to flop (ns) | At a port (ns) | Worst hold (ns) |
|---|---|---|---|---|---|---|---|---|---|---|
| `top16` (`lbf_top`, 16 channels) | `7b8c0e8` | 914,478 | 19.83 | 78,884 | 74 | 4,451 | +3.345 | +3.649 | +3.345 | -0.799 |
| `top128` (`lbf_top`, 128 channels) | `9a576a6` | 4,097,086 | 67.40 | 261,541 | 102 | not run | not timed | not timed | not timed | not timed |
| `chbuf128` | `7d3d931` | 289,861 | 13.00 | 50,734 | 32 | 18,535 | +1.102 | +1.102 | +2.941 | -0.582 |
| `delaygen128` | `7d3d931` | 1,116,042 | 14.25 | 72,305 | 0 | not run | +3.710 | +4.611 | +3.710 | +0.223 |
| `apod128` | `7d3d931` | 578,973 | 7.97 | 42,313 | 0 | 25,000 | +1.736 | +2.021 | +1.736 | +0.223 |
| `bfsum128` | `7d3d931` | 1,604,344 | 18.39 | 33,780 | 0 | 32,030 | +2.022 | +4.100 | +2.022 | +0.199 |
| `backend128` | `7d3d931` | 81,074 | 1.81 | 15,391 | 3 | 2,682 | +2.123 | +3.990 | +2.123 | -0.684 |
| `control128` | `7b8c0e8` | 86,863 | 4.44 | 20,419 | 20 | 19,604 | +2.471 | +6.600 | +2.471 | -0.527 |
| `fft` (`lbf_fft`, before the RAM lines) | `421eb74` | 85,566 | 1.467 | 15,212 | 0 | 406 | +5.372 | +5.372 | +5.603 | +0.223 |
| `fft` (`lbf_fft`) | `48d14b7` | 79,323 | 1.421 | 5,628 | 8 | 403 | +4.604 | +4.604 | +5.228 | -0.758 |
| `delaygen16` (before the direction check) | `421eb74` | 175,922 | 2.281 | 12,268 | 0 | not recorded | +4.32 | +4.94 | not recorded | not recorded |
| `delaygen16` | `8984e86` | 188,414 | 2.428 | 12,995 | 0 | 4,677 | +4.190 | +4.424 | +4.190 | +0.223 |

Notes on the rows:

- `top16` and `control128` were taken on `7b8c0e8`, whose synthesized RTL this revision
  keeps: the RTL commits after it change only assertions and the registers kept for them,
  which synthesis leaves out, and Yosys reads both revisions into the same RTLIL at 16 and
  128 channels, source locations aside.
  `top16` is the whole 16-channel block with no failing setup path. Its worst path runs
  from the APB address to a flop of the register block, and its worst flop-to-flop path
  from the channel-buffer window through the tap select of a beam-sum lane, so the
  delay-generator initializer's product meets the clock in the block too. The run took
  4.7 minutes in Yosys, 2.0 in the fanout repair (3.6 GB) and 1.0 in OpenSTA. Its 74
  macros include the 16 two-port macros of the FFTs' shuffle lines.
- The other rows of `make synth`'s list were taken on `7d3d931`, in three `make synth`
  invocations with `SYNTH_RUNS` set to parts of the list. Since then the window base is 15
  bits (`chbuf128`, `delaygen128`), the masked count 23 bits (`bfsum128`), the self-test
  bank has an aperture (`apod128`), the alignment RAM takes 64-row macros
  (`backend128`), and these rows were not taken again. The 128-channel timing figures are
  unit runs, and the whole-block figure is `top16`.
- `top128` is the whole 128-channel block, synthesized with the hierarchy kept in 10.9
  minutes and 1.4 GB on `9a576a6`, whose synthesized RTL this revision keeps (as for
  `7b8c0e8` above). Its timing was not
  taken (see the known issues). The largest units in it are the beam sum (18.4 mm^2), the
  delay generator (14.6 mm^2), the channel buffer (12.8 mm^2 with its 32 macros) and the
  aperture unit (8.0 mm^2).
- `delaygen128` is timed without the fanout repair, which takes over an hour on this
  unit (`make synth` passes `norepair` for it). The group copies of the step terms, the
  load enable, the window-base terms and the initializer's write close it (an earlier run
  without them failed by 6.67 ns at the 513 loads of each term register).
- `chbuf128` passes since the period carry mask is registered (-0.72 ns in an earlier run
  without it). Its unit constraints give the `dg_*`, `tb_i` and `tick_next_i` inputs the
  delay of the registers that drive them in the block (`syn/unit_ports.sdc`).
- `bfsum128` and `apod128` pass since each group of eight channels keeps its own copy of
  the tick and of the aperture registers that drove every datapath (-23.1 and -12.4 ns
  before).
- `backend128` is the rebuilt decimator with the enable of its tap chains: the three
  halfband stages take 48,043 cells (17,763, 15,079 and 15,201), against 146,900 in the
  stages they replace, and `lbf_ddc` 81,074 cells against 180,355, with 3 macros instead
  of 15. The flow maps the chain enable as a multiplexer in front of each of the 11,148
  chain flops, because it inserts no clock gates. The run before the enable, on
  `588caf4`, gave 35,630 cells for the stages, 68,705 for `lbf_ddc` and +1.873 ns. The
  mixer and NCO take 28,706.

- `fft` and `delaygen16` are unit runs by `syn/run.sh` (the script of `make synth`), not
  runs of its list. The FFT's shuffle lines of 32 and 64 words moved into two-port macros
  (`48d14b7`, the RTL of this revision): 9,584 fewer flops, 6,243 fewer cells and 0.046
  mm^2 less area, with 0.368 mm^2 of it now in macros. Its hold figure is at the macro data
  inputs before the clock tree. The delay generator's s1.30 directions, direction check
  and live-beam base (`8984e86`; the delay generator of this revision differs only in the base offsets and
  assertions of `33aa973`) add 727 flops and 12,492 cells at 16 channels. Its longest new
  path is the 32 x 17 product of the initializer, 11.2 ns. `delaygen128` was not taken
  again on this RTL.

### Layout

`make pnr` runs the stock OpenROAD flow on ihp-sg13g2 unit by unit, from one
`syn/pnr/config.mk` and the SDC of `make synth` (`doc/layout.rst`), because the
16-channel block is about 900,000 cells, far past what the flow routes in a few hours here.
The list is the packer, the framer, the cascade, the control block at 16 channels, the
channel buffer at 16 channels, the spectral filter, one FFT, the aperture unit, the delay
generator and the beam sum at 8 channels, and the decimator. The table below is written by
`syn/pnr/report.py` from the reports of each run, taken by `syn/pnr/run.sh` (the runner
of `make pnr`) with two to four threads on our 8-core machine beside other jobs, with
timing from the extracted parasitics of a finished run and from placement estimates at the
last stage of a stopped one (the Parasitics column). The
packer meets every criterion of the release: every net routed, no router violation and no
negative slack at either corner. So does the cascade on the flow of `ab3146a`, whose
repair after the clock tree aims 0.5 ns higher at the macros: on the flow before that
change it had missed hold by 28 ps at the data inputs of a partner-FIFO macro. The
control block did not get through global route (below). The framer's
run on `381a76d` routed cleanly but missed hold at its SRAM data and address pins (-0.143
ns slow, -0.083 ns fast), so the repair after the clock tree now aims 0.5 ns higher at the
macros. With that margin (flow of `35f787c`) the framer meets every criterion. On the
same flow the FFT and the decimator stopped in detailed routing when they reached their
4 GiB memory caps (peak 4.2 GB resident, exit 2), and the spectral filter was stopped by
hand in detailed routing at the end of the working time (exit 143). The decimator and the
spectral filter were run again on the flow of `ab3146a` with caps of 7 and 5 GiB and were
stopped by hand in detailed routing after 200 minutes, at the end of the working time.
Their rows give the placement estimates at global route, where the decimator has
-0.039 ns of hold at the slow corner. The channel buffer at 16 channels meets every
criterion on the flow of `ab3146a` (201 minutes). The aperture unit, delay generator and
beam sum at 8 channels have not been run on this flow. The earlier runs are listed in `doc/layout.rst`.

<!-- pnr table start -->

| Run | Top | NUM_CHANNELS | Cells | Area (mm^2) | Utilization (%) | Macros | Setup slow WNS / TNS (ns) | Hold slow WNS / TNS (ns) | Setup fast WNS / TNS (ns) | Hold fast WNS / TNS (ns) | Router DRC | Unrouted nets | Last stage | Parasitics | Minutes | Revision |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `packer` | `lbf_packer` | default | 4087 | 0.286 | 54.4 | 3 | 0.892 / 0.000 | 0.250 / 0.000 | 3.943 / 0.000 | 0.053 / 0.000 | 0 | 0 | finish | spef | 51 | `fb1ec31` |
| `cascade` | `lbf_cascade` | default | 27522 | 0.738 | 53.1 | 4 | 1.300 / 0.000 | 0.368 / 0.000 | 6.865 / 0.000 | 0.181 / 0.000 | 0 | 0 | finish | spef | 74 | `381a76d` |
| `framer` | `lbf_ols_framer` | default | 11490 | 1.310 | 54.8 | 13 | 3.001 / 0.000 | 0.327 / 0.000 | 7.685 / 0.000 | 0.105 / 0.000 | 0 | 0 | finish | spef | 58 | `381a76d` |
| `fft` | `lbf_fft` | default | 139151 | 2.071 | 43.9 | 0 | 4.264 / 0.000 | 0.424 / 0.000 | 8.820 / 0.000 | 0.120 / 0.000 | not routed | not routed | global route (stopped in 5_2_route, exit 2) | placement | 61 | `381a76d` |
| `specfilt` | `lbf_specfilt` | default | 98794 | 1.690 | 29.5 | 8 | 3.975 / 0.000 | 0.352 / 0.000 | 8.039 / 0.000 | 0.201 / 0.000 | not routed | not routed | global route (stopped in 5_2_route, exit 2) | placement | 200 | `381a76d` |
| `ddc` | `lbf_ddc` | default | 144848 | 2.405 | 46.8 | 3 | 0.045 / 0.000 | -0.039 / -0.071 | 5.868 / 0.000 | 0.015 / 0.000 | not routed | not routed | global route (stopped in 5_2_route, exit 143) | placement | 200 | `381a76d` |
| `chbuf16` | `lbf_chbuf` | 16 | 63633 | 1.917 | 60.7 | 4 | 2.469 / 0.000 | 0.401 / 0.000 | 7.320 / 0.000 | 0.161 / 0.000 | 0 | 0 | finish | spef | 201 | `381a76d` |
| `control16` | `lbf_control` | 16 | 84294 | 4.047 | 48.0 | 20 | 0.079 / 0.000 | 0.478 / 0.000 | 3.945 / 0.000 | 0.163 / 0.000 | not routed | not routed | clock tree (stopped in 5_1_grt, exit 2) | placement | 117 | `9a576a6` |

<!-- pnr table end -->

The revision column is the RTL the run read. The packer ran with the flow of `fb1ec31`,
before the clock pin got its own place on the die edge. The runs skip the repair after
global route, because the installed OpenROAD stops with GRT-0183 in the reroute that
follows it, so hold after routing rests on the repair after the clock tree, with its
0.2 ns margin and 0.5 ns at the macro pins. The RTL of the FFT and of the delay generator
has changed since these runs (see the synthesis table), and neither has been laid out on
it.

The control block (`control16`, its row above) ran in full on RTL `9a576a6`, whose
synthesized logic this revision keeps, with the frame floorplan of `syn/pnr/floorplan.py`:
a frame of cells 100 um deep around the macro rows and the pins spread over all four die
edges on two layers each, on a 1,975 x 4,434 um die. It had 84,294 cells and 20 macros
after the clock tree, at 48.0% utilization, with the placement estimates of the row. Its
global route did not remove the routing overflow. The overflow of the congestion reports
stayed between 12,394 and 17,663 through 30 extra iterations and two more rounds of them,
each begun with the wiring rule of one more clock net dropped, and the run was stopped by
hand 116 minutes after its start, in global route. The overflow is on the nets of the
configuration bank and of its table outputs (`gain_o`, `apod_o`, `elem_o`), so the 8,620
port bits of the block's unit run, which the whole block connects inside, are the likely
cause.

`make pnr UNIT=control16` runs one run of the list (`PNR_RUNS` in the Makefile), and a
name that is not in it fails. Without `UNIT`, `make pnr` runs the whole list, two flows at
a time (`PNR_JOBS`), each with its share of the cores. The flow can also be called
directly, with the unit and its size as make variables, for example for its synthesis:

```
make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk UNIT=lbf_control NUM_CHANNELS=16 synth
```

The stages after synthesis also need the floorplan that `syn/pnr/run.sh` plans from it
(`doc/layout.rst`). `syn/pnr/report.py` builds the table above from the reports of the
runs, and rewrites the rows of the runs it is given between its two marker lines,
keeping the other rows, with

```
python3 syn/pnr/report.py --readme README.md build/pnr packer cascade control16
```

`make gate` checks two synthesized netlists in Icarus from unknown state, with the PDK
cell and SRAM models and without cell delays (`doc/layout.rst`). It passed on `1dea939`
in 30 minutes beside `make regress`, held to 8 GiB by its own memory control group:

| Check | Netlist | Result | Wall time | Peak memory |
|---|---|---|---|---|
| Control block, 8 cycles of reset with every input idle, then every output port known in each of 1,000 cycles, with `post_en_i` high and low | `lbf_control` at 16 channels, 50,427 cells | passed, all 24 ports known in every cycle | 32 s synthesis, 8 s model build, 10 s and 7 s per run | 0.6 GB |
| Power-on self-test (`top_selftest_post_8`'s script and check), with the block's eight control outputs known in every cycle after reset | `lbf_top` at 8 channels, the smallest size the RTL builds, 687,143 cells | passed in 3,109 cycles, status `DONE` and `PASS`, signature `28515b23` (the model's 8-channel signature), no packet | 469 s synthesis, 55 s model build, 895 s run | 6.3 GB |

## Known issues

- Timing at 128 channels comes from unit runs of `make synth`, and the whole-block figure
  from `top16`. Every unit run meets 64 MHz at the slow corner on `7d3d931` (`control128`
  on `7b8c0e8`), and `top16` meets it on `7b8c0e8`. The 128-channel block (`top128`, on
  `9a576a6`) is synthesized only, not timed, a miss after two attempts: OpenSTA needs more
  than 10 GB for its four million cells. The first attempt held more than 8 GB and was
  stopped after 17 minutes, and the second was stopped by its 10 GiB limit after 194
  seconds. The `delaygen128` figure is without the fanout repair, which takes over an
  hour on that unit. Hold is negative before the clock tree at SRAM macro inputs (-0.58
  ns in `chbuf128`, -0.68 ns in `backend128`, -0.80 ns in `top16`); the layout flow
  repairs hold, and that repair is shown only where a layout run reached it.
- CI time on two cores: `.ci/run` used 93.9 CPU minutes on `1dea939` (164.5 on
  `a06d864`, with more layout threads beside it), so on a two-core machine it needs about
  47 to 94 minutes, within CI's 120-minute limit. It has not been run on two cores.
- Layout. Of the runs of the list, the packer, the framer, the cascade and the channel
  buffer at 16 channels meet the release criteria of `make pnr`. The control block at 16
  channels did not get through global route in three runs, the last in full with the
  frame floorplan on RTL `9a576a6`, where the congestion reports' overflow stayed between
  12,394 and 17,663 over three rounds of extra iterations: a miss at global route, with
  the placement estimates of its row as its best figures. The FFT and
  the decimator stopped in detailed routing at 4 GiB memory caps and the spectral filter
  was stopped by hand there, each on RTL `381a76d`. The decimator and the spectral filter
  were stopped by hand in detailed routing again after 200 minutes, so neither has
  finished in two attempts: their best figures are the global-route estimates of the
  table (decimator hold -0.039 ns at the slow corner). The FFT has not been laid out on its
  RAM lines, so the hold buffers of its layout are not known on this RTL. The aperture
  unit, delay generator and beam sum at 8 channels have no run on this flow. The runs skip the repair after global route (GRT-0183 in the installed
  OpenROAD), so hold after routing rests on the margin of the repair after the clock tree.
  KLayout DRC and LVS have not run. The gate-level checks run on synthesized netlists only,
  without cell delays, and the self-test is the only test run on the whole block (Icarus,
  because Verilator needs more than 8.6 GB for the netlist).
- FFT storage. The 32- and 64-word shuffle lines sit in two-port macros, but the 16-word
  lines of stage 3 are flop arrays (1,700 flops in the forward FFT, 1,904 in the inverse)
  and the lines of 8 words or fewer stay shift registers (30 words per FFT). In the unit
  run of `lbf_fft` (the script of `make synth`, `48d14b7`) the flops fell from 15,212 to
  5,628 but the cells only from 85,566 to 79,323 and the area from 1.467 to 1.421 mm^2,
  with stage 3 growing from 0.094 to 0.153 mm^2. Hold at the macro data inputs is
  -0.758 ns before the clock tree, left to the layout flow's repair, and no FFT layout has
  run on this RTL. The mutant M267 (the write row of a RAM line reset to all ones)
  survives: it changes only the words read from unwritten rows in the first cycles after
  reset, and no proof of that is recorded (`dv/mutants/survivors.txt`).
- At 8 channels, the size of the gate-level self-test, slang warns that the group decode
  of the delay generator's initializer write (`init_index_next >> GROUP_PATH_W`) shifts a
  4-bit index by its whole width. The result is 0, the only group at that size, so the
  write is right, but `make lint` covers only the 128- and 16-channel builds.
- `lbf_selftest` indexes the per-size signature table with its own `NUM_CHANNELS` and does
  not check the size itself. Only the size check of `lbf_top` keeps an illegal size from
  indexing past the table.
- The path from the channel-buffer window (`lbf_chbuf_window`, combinational) through the
  tap select, coefficient table, four multipliers and adder of a beam-sum lane is timed
  only inside `top16`, never at 128 channels, because `chbuf128` and `bfsum128` are
  separate runs.
- The initializer reads the element table through a 128-to-1 multiplexer, 32 bits wide,
  although it reads the channels in order; a sequential read would need a change of the
  bank interface.
- The NCO reads two copies of its quarter-wave table in one cycle. A single-port version
  was built and was bit-exact, but cut the decimator's flop-to-flop slack from +4.4 to
  +0.67 ns for 1,283 cells, so it was not taken. The gain table is read twice per sample
  through 64-to-1 multiplexers; a one-port version failed timing from the tag port and was
  not taken either.
- Area over the plan. Flops at 128 channels: channel buffer 50,734 (`chbuf128`) against
  about 48k; delay generator 72,305 (`delaygen128`) and aperture 42,313 (`apod128`), about
  115k together against about 70k, with the reasons in their sections (the tracker's
  two-stage pipeline, registered outputs, the aperture's own recursion and held weights,
  and the group copies that close timing); beam sum 33,780 (`bfsum128`), which also holds
  a copy of the aperture weights one period later than the aperture unit.
- Storage. The configuration tables stay in flops, 13,312 bits for both banks at 128
  channels, because each is at most 4,096 bits per bank and its readers take several
  entries in one cycle (the control section gives the reason per table). The element
  table is walked in order by both line initializers and could sit in one RAM read in
  sequence. A one-port RAM row ends with one macro, the narrowest of its depth that holds
  the remaining bits. Two narrower macros can be smaller (32 + 8 bits against 48 at 256
  rows), but no RAM of the design has such a width.
- The halfband tap chains hold outside the span from a line's first sample to its last
  output, but the flow of `make synth` inserts no clock gates (the SG13G2 clock-gate
  cells are marked dont_use there), so each of the 11,148 chain flops gets a multiplexer,
  each stage's enable drives up to 4,230 flop enables, and `lbf_ddc` maps to 81,074
  cells against its 80k budget (stages 2 and 3 each about 3k cells over their own). No
  clock-gate wrapper has been written. The engine pipelines and the stage-1 results
  still load every cycle.
- The delay bound is shown for steering up to 45 degrees with the elements on or behind
  the line of the beam origins (flat and convex arrays), where the delay generator's error
  budget holds. Other geometries that the fields can express are not bounded.
- With unit directions, two faults of the delay generator's initializer cannot show at the
  ports: a start step outside [-8, 8] and a start root above 2^17 (no start path of a unit
  direction reaches 7,842 samples). They stay as guards. The mutant M23, which drops the
  root bit that only such a path sets, is waived on this reason (`dv/mutants/waived.txt`).
- A faulted channel-beam's held state is not visible at the delay generator's outputs,
  because it is muted and out of the window base. Only the assertion `a_fault_hold`
  checks that the faulting step writes the fault bit alone: a tracker that wrote its whole
  next state there passed `dg_fault16` in a copy.
- The aperture unit reads the s1.30 codes shifted right by 10 bits (floor). Its tests do
  not tell floor from truncation: the distance H differs on 10 channel-beams of
  `apod_unit` and 105 of `apod_unit_128`, but no weight or aperture flag changes.
- Three kinds of delay-generator register are not reset: the initializer's arithmetic
  stages, its square roots and each tracker's d/Qp stage (12,032 flops at 128 channels).
  Each loads every cycle and is read only under a reset valid bit.
- The tick copies equal the tick only if the ingest's tick register and the unit leave
  reset together, as they do in `lbf_top`. An assertion in each unit checks every copy.
- The ingest has no unit run in `make synth`. Its per-group tick copies and enables of
  this revision (no net above about 136 loads at 128 channels) are counted from the RTL,
  not from a netlist.
- Coverage: the 128-channel models (top level and control block) are built without
  counters, so code that only a 128-channel build elaborates is not measured. Toggle and
  expression coverage are not measured. `top_overrun_header` reaches its cover point only
  with a sink window of exactly one cycle, but `packer_overrun` reaches the same point,
  so the point does not depend on that window alone.
- The known-value checks are evaluated only in the four-state runs at 16 channels
  (`top_four_state_*`), because Verilator is two-state, and every other assertion only in
  the Verilator tests. The bank's checks of table RAM data follow the last row the host
  wrote, so a spectrum word, whose row changes at every write of a load in address order,
  is checked in its own strobed bytes only, and a read of a scan or spectrum word is
  checked only while its row is the last one written. A word written with unknown data
  and read back after a write to another row passes every check (a probe with an unknown
  `pwdata_i` byte failed only the write check). Of the write-data checks, the decimator's
  alignment RAM (decimation 2 and 4) and the cascade FIFO (a partner chip) never see
  their condition true in these runs.
- The clamp of each beam-sum tree cannot be reached at the current widths: 128 terms of
  20 bits, rounded and shifted right by 3, always fit the 24-bit sum. Its comparators are
  dead logic and `a_no_clamp` cannot fail.
- Formal: the framer's input-side proof holds the other descriptor slots invalid, so it
  does not cover another line's block reads picking up a marked sample. The cascade proof
  covers the FIFO contract only; tag matching and the fixed latency are covered by the
  cascade tests.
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
- At 8 and 40 channels the self-test line misses the output-range rule of the self-test
  specification: at 8 channels no beam's I or Q peaks at 2^14 (beam 0 to 3 I 11,754,
  11,561, 11,105, 10,604 and Q 7,227, 8,007, 8,739, 9,389), and at 40 channels beam 0's Q
  peaks at 15,821. There the self-test never drives the top magnitude bit of those
  outputs (bit 14 always equals the sign bit), so a fault on it goes unseen.
- Self-test coverage: no self-test can catch the deliberate test bug f2 (an extra
  aperture valid in the second cycle of a period), because the aperture valid and tag are
  read only by assertions in the beam sum and the top level. EQY proves the planted copy
  equal to the product at every output of the 16-channel `lbf_top`, with every unit other
  than the top level, the aperture unit and the beam sum kept as a matched black box
  (`dv/selftest_proofs/f2.eqy`, checked by `make mutants`). The test line gives one large output sample
  per beam, with I and Q both negative, so large positive values are covered only through
  smaller samples. The packer does not guard against a stray non-first sample after a line
  has closed; only a data-path fault can send one.
- M49, M220 and M409 are proved at 8 or 16 channels only, M07 and the contract task of
  M424 at 16 channels, and M380 on one channel group of eight channels, with each group of
  the 128-channel build taken to hold the same logic.
- M07, M138, M245, M325, M380, M418 and M424 are proved by SymbiYosys miters with
  k-induction, because EQY drops assertions from its partitions and these equivalences
  rest on invariants. The M07, M138 and M380 miters assume that the registers without
  reset (the scan rows excepted in M07, the FIFO RAM, the window rows) start equal in both
  copies. The M138 miter leaves self-test lines out as the packer proof does. The M380
  lemma drives the time base with its first tick straight out of reset and zero ingest
  samples, and its miter leaves out the window samples of a hit that starts past offset
  16, which only a violation of `a_shift_keeps_window` (not proved formally) reaches. The
  M325 and M418 miters make the read past the array end a free value by deleting the
  register that Yosys adds for it, and nothing checks that the name pattern matched. The
  M245 miter edits the mutated copy to read the products and NCO outputs of the original
  where their operands are proved equal, and takes the NCO registers without reset to
  start equal. The M424 proof joins a miter of the CRC register and a contract of the
  bank check through the bank unit's use of `crc_o` only with `done_o`, which is read in
  the RTL. The M324 and M251 proofs mask the table inputs by the mixer's valid flags in
  both copies, and the M398 proof joins two EQY proofs through the latency of the tag
  pipeline. Each of these steps is argued in its configuration, not proved.
- Every recorded EQY proof fails on a deliberate test bug on its line
  (`dv/mutants/eqy/bugs.tsv`), except M19, whose bug run ended undecided, and M106, whose
  copy edit leaves no room for one. The miters' bug runs end undecided at their induction
  depth. M138, M245, M325, M380 and M418 failed in a BMC run by hand, and M07 and M424
  fail on their bugs. These runs are not repeated by any make
  target.
- Verilator writes an index past the end of an unpacked array onto an element inside it,
  where the language ignores the write, so a test can fail on a loop-bound mutant that is
  equivalent. `make mutants` then takes the proof's verdict and prints the disagreement
  (M63, M106, M107 and M166). M65, the same fault as M63 on the same line, has no schema
  form of its own and, with its proof, no plain copy, so it is not simulated.
- 71 mutant rows had left the table because a rewrite of their line made them lose it.
  53 are back on the line that now does their job, with the same fault, 5 reset-polarity
  rows among them went to the not-built rows, and 13 stay retired because their logic is
  gone (the macro stacking of the RAM wrappers and the tick, centre-delay RAM and tap ring
  of the old halfband stage). `dv/mutants/README.rst` lists them. M185, M233 and M275 were
  placed by judgement, because their old operator has no counterpart on the new line.
- The reset-polarity rows (`if (!rst_ni)` made `if (rst_ni)` in a process on `negedge
  rst_ni`), which slang and Verilator accept and Yosys refuses, count as not built, 42 of
  them. Most were counted as killed until the seed-1306 refresh.
- Mutants that slang cannot elaborate count as not built: generate loops and conditions
  made to index past an array end with a constant, parameter checks made to fire at a
  legal size, and a read past the end of the data in the CRC's constant function (M73,
  counted as killed until this revision). Loop bounds of procedural loops whose extra pass
  only writes past an array end are proved on a copy that declares the array one element
  larger or guards the extra pass.
- `lbf_control` (4 rows), `lbf_fft_delay` (4), `lbf_fft_shuffle` (2), `lbf_reset_sync` (2),
  `lbf_sram_2p` (2), `lbf_top` (4), `lbf_tick_copy` (2) and `lbf_tick_fanout` (1) keep
  fewer than six mutants, because the operator list, with second faults on lines already
  drawn, applies to no more of their lines that build. `lbf_ols_framer` holds only
  instances and has none, and the faults drawn on `lbf_ddc_tap_pick`, all in its generate
  conditions, do not build.
- House style: some widths are still written as literals: in `lbf_pkg` (the shift of
  `lbf_num_blocks`, the bit positions of `lbf_decode_scan`,
  `partitions_m1` and the bank register widths of the output shift, NCO step and aperture
  slope), parts of the delay-generator initializer, `ramp_errors` on the ports of the
  ingest, control and register units, and `selftest_status_i` of the register unit. The
  packet header and trailer are built from literals in the packer rather than from
  structs of the package. `GROUP_SIZE = 8` is declared separately in the channel buffer,
  its group and the beam sum. Verible formatting is not checked by `make lint`, and eight
  files of `rtl/` differ from its output.
- A `DEAD_MASK` write takes effect at once in the ingest, which zeroes the lane, while
  the aperture keeps the mask latched at admission, so a lane marked dead during a line
  keeps its weight in that line but adds zeros from the write on. `doc/interface.rst`
  states this and has the host write the mask while frozen (`top_collide_dead_mask`).
- The register read-back of `LANE_OFFSET` and `RAMP_ERRORS` is a 128-to-1 multiplexer at
  128 channels.
