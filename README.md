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
| `make mutants` | the one-line RTL faults of `dv/mutants/table.tsv`, each applied to a copy and run against its unit's tests, with the proof verdicts taken from their record |
| `make mutants-proofs` | every EQY proof of `dv/mutants/eqy/`, recorded with a hash of the files it reads in `dv/mutants/eqy/proofs.tsv` |
| `make synth` | Yosys mapping to SG13G2 cells and macros and OpenSTA at the slow corner, table in `build/syn/report.md` |

The test command, as CI runs it through `.ci/run`, is

```
make lint elab test formal mutants
```

`.ci/run` runs `make test` and `make mutants` side by side on one job budget, five eighths
of the cores to the tests (`TEST_JOBS`) and the rest to the mutants (`MUTANT_JOBS`), with
lint, elaboration and the formal proof beside them. Each stream keeps its log in
`build/ci/` and prints its time. `dv/run.py` builds one model per file list, top and
options, so tests that differ only in plusargs share it, builds the 128-channel models
first and runs their tests last. It writes the wall and CPU time of every model build and
test step to `build/tests/times.tsv`. `make mutants` prints the wall and CPU time of each
phase.

`make mutants` does not run the EQY proofs again. It takes their verdicts from
`dv/mutants/eqy/proofs.tsv` and fails if a proof has no record there or if a file that the
proof reads (its configuration, the mutant's row, the RTL files it names and the include
files) no longer matches the recorded hash. A change to those files is therefore committed
with the record that `make mutants-proofs` writes.

CI leaves these runs out to stay within its time, and they run before a landing that
touches what they cover:

- `make regress`, the 128-channel runs beyond one per target: the delay runs
  `fe_delay_phased128`, `fe_delay_convex128` and `fe_frame45_128`, the accuracy run
  `top_accuracy_128`, and the unit runs `dg_unit128`, `chbuf_unit_128`, `bfsum_unit_128`
  and `apod_unit_128`, which repeat the default-size runs of their testbenches at 128
  channels.
- `make regress`, the reseeded runs: `packer_overrun_reseed`, `ddc_lines_reseed`,
  `framer_identity_reseed`, `cascade_unit_reseed`, `top_random_traffic_2` to `_4`,
  `top_cascade_random_2` and `_3`, and `fe_random_2` and `_3`.
- `make mutants-proofs`, the EQY proofs of surviving mutants, whose recorded verdicts CI
  checks against the hashes of their inputs.
- `python3 dv/mutants/mutants.py run --plain <ids>`, the rerun on a plain copy of the
  surviving mutants listed in `dv/mutants/survivors.txt`.
- `make synth`, three runs at once, whose time as a whole has not been measured.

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
| Reconfiguration latency | a full-bank commit takes effect by the second line boundary | second boundary at PRI_MIN with the request right after a swap (16 channels, and a full bank of the largest image at 128 channels), first boundary at the target PRI (128 channels) | `top_commit_after_swap`, `top_commit_full_128`, `top_commit_target_128`, `control_latency` |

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
- The `make regress` runs at 128 channels (`fe_delay_phased128`, `fe_delay_convex128`,
  `fe_frame45_128`, `dg_unit128`, `top_accuracy_128`, `chbuf_unit_128`, `bfsum_unit_128`,
  `apod_unit_128`) pass on this RTL, with the worst delay error 0.0316 sample and 89.9 dB
  at 128 channels. The reseeded runs and `top_alias_tone_macros` of `make regress`
  pass on it too.
- The SG13G2 SRAM macro models pass the channel-buffer, cascade and back-end accuracy
  unit tests, a top-level unit-spectrum line, a full-bank commit, a decimation-8 accuracy
  line and two cascade lines (`chbuf_unit_16_macros`, `cascade_unit_macros`,
  `ddc_accuracy_macros`, `top_unit_spectrum_macros`, `top_commit_full_macros`,
  `top_accuracy_dec8_macros`, `top_cascade_two_chip_macros`,
  `top_cascade_early_stale_macros`), and the alias-tone line in `make regress`
  (`top_alias_tone_macros`).
- A full bank of the largest image the interface allows is checked in 1,355 to 1,357
  cycles from the request at 128 channels, against 1,355 in the control section and the
  1,500-cycle bound, read through APB every third cycle (`top_commit_full_128`).
- `make formal` proves by induction on an 8-channel control block that no line straddles
  two generations, that the scan entry comes from the descriptor's bank, that no swap
  happens during admission and that the shadow is never written while its lines are in
  flight.
- The aperture lookup costs 79,952 generic cells at 128 channels (Yosys `synth -noabc`,
  `syn/apod_cells.ys`).
- `make mutants` draws at least six one-line faults per module file with a recorded seed
  (`dv/mutants/table.tsv`) and runs them on schema copies of the RTL
  (`dv/mutants/README.rst`). After the RTL changes of this revision the rows were
  relocated by `mutants.py refresh` (seed 1301), which retired the rows whose line was gone
  and drew their replacements, the proofs were recorded again (`make mutants-proofs`), and
  the table below comes from one `make mutants` run of every row on this RTL, with the six
  rows of the SRAM wrappers rerun with the PDK models (`python3 dv/mutants/mutants.py
  report`). Not built counts the retired rows that do not build.

| Unit | Killed | Proved equivalent | Waived | Survived | Not built | Not run |
|---|---|---|---|---|---|---|
| `lbf_apod` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_apod_init` | 5 | 1 | 0 | 0 | 0 | 0 |
| `lbf_apod_lookup` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_apod_pair` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_bfsum` | 5 | 1 | 0 | 0 | 0 | 0 |
| `lbf_bfsum_lane` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_bfsum_tree` | 4 | 2 | 0 | 0 | 3 | 0 |
| `lbf_cascade` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_cascade_fifo` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_cfgbank` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_chbuf` | 4 | 0 | 0 | 2 | 1 | 0 |
| `lbf_chbuf_group` | 6 | 0 | 0 | 0 | 2 | 0 |
| `lbf_chbuf_window` | 4 | 1 | 0 | 1 | 0 | 0 |
| `lbf_control` | 4 | 0 | 0 | 0 | 0 | 0 |
| `lbf_control_crc` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_crc32` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ddc` | 5 | 1 | 0 | 0 | 0 | 0 |
| `lbf_ddc_halfband` | 3 | 0 | 0 | 2 | 1 | 0 |
| `lbf_ddc_mix` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ddc_nco` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_delaygen` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_dg_base` | 2 | 3 | 0 | 1 | 0 | 0 |
| `lbf_dg_init` | 3 | 0 | 1 | 2 | 0 | 0 |
| `lbf_dg_isqrt` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_dg_tracker` | 4 | 1 | 0 | 1 | 0 | 0 |
| `lbf_fft` | 4 | 2 | 0 | 0 | 1 | 0 |
| `lbf_fft_delay` | 4 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_rotator` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_shuffle` | 2 | 0 | 0 | 0 | 0 | 0 |
| `lbf_fft_stage` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_ingest` | 7 | 1 | 0 | 0 | 0 | 0 |
| `lbf_lineseq` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ols_input` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_ols_output` | 4 | 0 | 0 | 2 | 0 | 0 |
| `lbf_packer` | 4 | 0 | 1 | 1 | 0 | 0 |
| `lbf_packer_fifo` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_pair_reorder` | 6 | 0 | 0 | 0 | 0 | 0 |
| `lbf_regs` | 5 | 0 | 0 | 1 | 0 | 0 |
| `lbf_reset_sync` | 3 | 0 | 0 | 0 | 0 | 0 |
| `lbf_selftest` | 6 | 0 | 0 | 0 | 1 | 0 |
| `lbf_specfilt` | 5 | 1 | 0 | 0 | 1 | 0 |
| `lbf_specfilt_fir` | 3 | 3 | 0 | 0 | 0 | 0 |
| `lbf_sram_1p` | 3 | 0 | 0 | 2 | 3 | 0 |
| `lbf_sram_2p` | 1 | 0 | 0 | 5 | 2 | 0 |
| `lbf_top` | 3 | 0 | 0 | 0 | 1 | 0 |
| all | 209 | 17 | 2 | 28 | 18 | 0 |

- CI time, on this 8-core machine while it also ran synthesis and regression jobs (load
  average about 20): in one `.ci/run` on a clean clone with an empty HOME, the lint,
  elaboration and formal stream took 19.4 minutes and `make test` 35.6 minutes at five
  jobs (112 passed, the listed known failure, 120.6 CPU minutes of which 101.0 in model
  builds). Its mutant stream was stopped after a schema build failed (fixed since), and
  `make mutants` was then run on a clean clone of the fix at four jobs beside the end of
  that run: 23.8 minutes (schema builds 13.5, schema runs 5.8 and plain reruns 4.5 minutes, 79.0 CPU
  minutes), with six SRAM-wrapper rows rerun afterwards because that run lacked the PDK
  path that `.ci/run` sets. From the CPU minutes, the three streams need about 220 CPU minutes, so a two-core
  machine needs about 110 minutes, close to CI's 120-minute limit. The 40-minute aim on
  eight cores is not shown to be met, and the whole `.ci/run` was not timed again in one piece.

### Synthesis

`make synth` maps to the SG13G2 cells and SRAM macros and times at 64 MHz at the slow
corner (`doc/synthesis.rst`). The rows below are its runs (`syn/run.sh`, then
`syn/report.py`), each taken on its own on the revision given, on a shared machine. A
revision other than this tree's changed no file of that run's unit afterwards, except
where the row says so. Cells and area are before the fanout repair, whose buffers are
counted apart. `make synth` as a whole has not been run in one piece.

| Run | Revision | Cells | Area (mm^2) | Flops | Macros | Repair buffers | Worst setup (ns) | Flop to flop (ns) | At a port (ns) | Worst hold (ns) |
|---|---|---|---|---|---|---|---|---|---|---|
| `top16` (`lbf_top`, 16 channels) | `e424055` (before the last aperture entry-enable change) | 1,009,619 | 22.66 | 99,060 | 70 | 4,950 | -2.729 | -2.729 | 2.583 | -0.799 |
| `chbuf128` | `de0f790` | 289,523 | 12.99 | 50,702 | 32 | 22,501 | -1.026 | 0.706 | -1.026 | -0.582 |
| `delaygen128` | `e424055` | 1,104,290 | 13.94 | 66,727 | 0 | 22,730 | -5.212 | 0.141 | -5.212 | 0.223 |
| `apod128` | `7892676` | 575,885 | 7.89 | 40,807 | 0 | 25,314 | -12.446 | -12.446 | -5.212 | 0.223 |
| `bfsum128` | `de0f790` | 1,595,771 | 18.35 | 33,540 | 0 | 60,196 | -23.107 | -23.107 | 2.088 | 0.199 |
| `backend128` | `f89992d` | 180,355 | 4.27 | 17,316 | 15 | 3,183 | -2.700 | -2.700 | 2.197 | -0.657 |
| `control128` | `be75eac` | 84,043 | 4.39 | 19,814 | 20 | 19,173 | 3.390 | 6.540 | 3.390 | -0.527 |

The failing paths of each run, read from its path report:

- `chbuf128`: the base input `dg_base_i` under the SDC's input budget of 30% of the
  period into the fetch decision of every group. Flop to flop passes. In the block this
  input comes from a register of the delay generator.
- `bfsum128`: each tick copy of the beam sum, one per eight channels, drives 2,177 loads,
  and the repair without placement leaves such a net unbuffered (23.0 ns on the copy's
  output alone). The earlier run on the RTL before the tick copies, with the tick at a
  port, had -3.875 ns at the port and +4.969 ns flop to flop.
- `apod128`: registers of the aperture unit that drive every datapath pair (about 1,550
  loads each), which the repair without placement leaves unbuffered (16.3 ns on one
  flop's output), and the `tick_next_i` input into the 257 tick copies (-5.2 ns).
- `backend128`: the tap select of a halfband stage, from the centre tag through the
  16-slot ring multiplexer, which ABC buffers as a chain of 30 small buffers inside the
  stage module.
- `delaygen128`: the input `tick_next_i`, under the input budget, into the 257 toggling
  tick copies (-5.2 ns). Flop to flop passes (+0.14 ns). In the block this input is one
  flop of the ingest, which also feeds the copies of the other units.
- `top16`: only the halfband tap select of the three back-end stages fails (1,168
  endpoints, -2.73 ns). The bank CRC and the time-base paths of the earlier run (-11.4 and
  -3.4 ns) pass.

## Known issues

- Timing is not met, after two rounds of fixes. Pipelined or moved to flops so far: the
  bank CRC (a row register and a data stage, so `control128` passes with +3.4 ns), the
  tick of the ingest (every unit that fans it out keeps its own copies), the channel
  buffer's period bits, the aperture width and bank selects and the delay generator's
  step. The runs still failing, with their best figures, are in the synthesis table:
  `bfsum128` (-23.1 ns) and `apod128` (-12.4 ns) at flops with 1,500 to 2,200 loads, which the repair without placement
  leaves unbuffered; `backend128` (-2.7 ns) at an ABC buffer chain on the halfband tap
  select; `chbuf128` (-1.0 ns) and `delaygen128` (-5.2 ns) at inputs under the SDC's budget. In the 16-channel block
  (`top16`) only the halfband tap select fails (-2.7 ns). Whether a
  placed buffer tree closes the high-fanout paths has not been shown. The hold slack is
  negative at SRAM macro inputs, which the layout flow repairs with delay cells. The
  whole block at 128 channels is not synthesized, because its fanout repair needs more
  memory than the 24 GB machine gives one run.
- There is no layout: `make pnr` is not set up.
- CI time is a miss after two rounds. Under load, `make test` alone took 35.6 minutes of
  `.ci/run` at five jobs, so the 40-minute aim on eight cores is not shown to be met, and
  the 220 CPU minutes of the whole run give about 110 minutes on two cores, close to CI's
  limit. Most of it is model builds (101 of the 121 CPU minutes of `make test`). The proof
  record holds no tool version, so a new Yosys or EQY does not call for new proofs.
- Area is over the plan. Flops at 128 channels: channel buffer 50,702 (`chbuf128`)
  against about 48k, 5% over, the reason in the channel-buffer section; delay generator
  and aperture state 107,534 counted from the RTL (66,727 and 40,807) against about 70k,
  the reasons in their sections (the tracker's two-stage pipeline, registered outputs and
  the aperture's own recursion and held weights); beam sum 33,540 (`bfsum128`).
- Storage. The configuration tables stay in flops, 13,312 bits for both banks at 128
  channels, because each is at most 4,096 bits per bank and its readers take several
  entries in one cycle (the control section gives the reason per table). The element table
  could move to a RAM only if the line initializers of the delay generator and the
  aperture read it through a port with one cycle of latency. The halfband delays of the
  back end use 15 two-port macros of 256 rows for 32 to 128 rows, and the cascade FIFO of
  64 words four 256-row macros, because 256 rows is the smallest shape the RAM wrappers
  offer. The macros of the back end (about 1.3 mm^2 from their sizes) take more area than
  the 19,464 flops they replace. The odd-tap rings of the halfbands stay in flops, 3,584 to
  3,840 bits per stage.
- The tick copies equal the tick only if the ingest's tick register and the unit leave
  reset together, as they do in `lbf_top`. An assertion in each unit checks every copy.
  The channel buffer's groups take two time-base ports that feed assertions only.
- The aperture lookup is 48 cells under its 80k-cell limit. A channel-beam's weight can be
  up to three samples old, and one that enters the aperture takes the edge entry until
  its next refresh, as the aperture section specifies.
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
- 28 mutants survive without a kill, a proof or a waiver. They are listed in
  `dv/mutants/survivors.txt` with their reasons: reset values that the next cycle
  overwrites (M56, M69, M89, M132, M134, M277), SRAM wrapper lines that no RAM of this
  design reaches or that change only the area (M171, M176, M177, M181, M273, M284), M49,
  which is equivalent by the language rules but whose proof does not finish, M07, whose
  proof no longer finishes, M173 and M301, not fully analysed, M265, M298 and M300 on
  lines that this revision changed, argued equivalent in the list without a proof, and
  mutants believed equivalent on legal input without a proof. An EQY proof of the SRAM wrapper lines at
  every RAM size of the design was tried and split into some 14,000 partitions, which
  did not finish. `make mutants` fails only on a survivor not in that list, and in CI a
  listed survivor is not run again on a plain copy.
- Mutants that slang cannot elaborate count as not built: generate loops and conditions
  made to index past an array end with a constant, and parameter checks made to fire at
  a legal size (M43, M47, M57, M59, M61, M90, M161, M175, M180, M183, M195 and M256, and
  M276 as soon as it was drawn). M61 and M161 had been counted as killed, because the
  Verilator build of the mutant runs lets such an index through with a warning. Loop
  bounds of procedural loops whose extra pass only writes past an array end are proved on
  a copy that declares the array one element larger or guards the extra pass.
- `lbf_control` (4 rows), `lbf_fft_delay` (4), `lbf_fft_shuffle` (2), `lbf_reset_sync`
  (3) and `lbf_top` (3) keep fewer than six mutants, because the operator list, with
  second faults on lines already drawn, applies to no more of their lines.
  `lbf_ols_framer` holds only instances and has none.
