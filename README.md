# Machias-OFDM

Machias-OFDM is a four-chain burst OFDM synchronization and inner receiver
for the gateway demodulator of a low-earth-orbit broadband system. It detects
scheduled uplink bursts, estimates their timing and carrier offset, runs one
variable-size FFT (256 to 4,096 points) per chain at up to 450 Msps, estimates
and tracks the channel, and delivers 6-bit LLRs up to 256-QAM. A sync-only
build instead delivers each chain's symbols, channel estimates and noise
variances to an external MIMO detector.

The design is Verilog-2005 with SystemVerilog testbenches and bound checkers,
and targets ASAP7 at 450 MHz with one clock.

```
ADC x4 --> conditioner x4 --+--> burst buffer x4 --reader--> derotator --> FFT x4 --+
  AGC gain/hold <--/        |                                                      |
                            +--> coarse detector --> double correlator --> fractional estimator
                                                                                   |
descriptors --> burst controller (registers, tables, contexts, reports, irq)       |
                                                                                   v
      integer offset + fine timing --> channel estimator --> tracking --> equalizer/demapper --> LLR
                                                                     \--> per-chain Y, H, noise (sync-only)
```

## Features

- Four AXI4-Stream ADC inputs of 12-bit I and Q, a 64-bit sample-time input,
  an AXI4-Lite register port, a descriptor queue in and a report stream out.
- Multi-lag Schmidl-Cox detection combined across chains, a second
  correlation with a fractional-edge rule, accumulation over up to five
  preamble pairs, a three-lag fractional offset estimate and a differential
  PN search for the integer offset over ±34 subcarrier spacings.
- Per-burst numerology (FFT size, CP, chain mask, modulation, pilots) bound
  at detection, with shadowed registers and two software-loaded table sets.

## Status

The block is being built. The specification is in `doc/` (start with
`doc/interface.rst`). The state of each unit, what has been run and what
has not, and the known issues are listed below.

## Build and test

```
make lint test elab
```

`lint` runs Verilator (`-Wall`) and slang on both builds, `test` runs every
simulation suite (`dv/**/*.tests`), and `elab` reads both builds in synthesis
and refuses latches, loops and undriven or multiply driven nets. The tools
behind the simulator and synthesis steps are described in `tools/README.rst`.

## Known issues

See `dv/known_failures.txt` for failing tests with their reasons.
