# Lawndale-BF

Lawndale-BF is a 128-channel, four-beam dynamic-focus receive beamformer for the probe
head of a handheld ultrasound scanner. It focuses every channel and beam on the fly at
1/16-sample resolution, compresses pulses with a partitioned FFT filter of up to 512 taps,
mixes to quadrature, decimates and sends one AXI4-Stream packet per line. Configuration
is written into a shadow bank over APB and committed between lines after a CRC-32 check.
The block runs on one 64 MHz clock, with a 32 MSa/s sample rate, and targets IHP SG13G2.

```
 ADC lanes -> ingest -> channel buffer -> interpolate and sum -> OLS framer (in)
                           ^ base           ^ taps  ^ weights          |
                       delay generator -----+   aperture          forward FFT
                                                                       |
                                                               spectral filter
                                                                       |
 AXI4-Stream <- packer <- gain, NCO, decimation <- OLS framer (out) <- inverse FFT
                                                                 (pair reorder first)
 APB4 <-> registers, configuration banks and CRC, line sequencer
```

## Features

- 128 lanes of 12-bit ADC data with offset removal, a dead-element mask and a ramp
  test-pattern checker.
- Channel buffer of 1,024 samples per channel in SRAM groups, eight banks interleaved by
  sample address, one 8-sample window per channel per sample period.
- Exact geometric receive delays for linear, steered, phased and convex arrays from an
  integer recursion on squared distance, with a shared line initializer and no delay
  tables.
- Dynamic aperture at a programmable f-number and a 64-entry apodization window.
- 16-phase, 4-tap fractional-delay interpolation and four 128-input adder trees.
- Overlap-save pulse compression with L = 128 and N = 256: one 2-parallel radix-2^2 FFT
  module used forward and inverse, and a 1 to 4 partition spectral filter (128 to 512
  real taps per line).
- Depth gain, NCO mixing and decimation by 2, 4 or 8 to 16+16-bit I/Q.
- Four line descriptors, admission rules, dropped-line accounting and freeze.
- Two configuration banks with a 128-bit-per-cycle CRC-32 check and commit at a line
  boundary, generation in every packet header.
- APB4 registers, interrupts and a C register header (`sw/lbf_regs.h`).

`NUM_CHANNELS` sets the size: 128 for the product, 16 for the layout build.

## Documents

- `doc/specification.rst` and `doc/spec/`: the behaviour, unit by unit.
- `doc/interface.rst`: ports, packet format, bank image and register map.
- `doc/design_review.rst`: the review findings and the tests that cover them.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 128- and 16-channel builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | every self-checking test of `dv/tests.txt` through `dv/run.py` |
| `make mutants` | the one-line RTL faults of `dv/mutants/table.tsv` against their tests |

The test command, as CI runs it through `.ci/run`, is

```
make lint elab test
```

## Measured results

RESULTS

## Known issues

KNOWN
