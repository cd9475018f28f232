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
- Input conditioning per chain: DC removal, IQ-imbalance correction, power
  meter and AGC loop with settle blanking and hold.
- A 16,384-sample burst buffer per chain, read back by a window sequencer
  that skips each CP, applies timing shifts, slips and stuffs, and tags any
  window that lost a sample to overflow.
- Multi-lag Schmidl-Cox detection combined across chains, a second
  correlation with a fractional-edge rule, accumulation over up to five
  preamble pairs, a three-lag fractional offset estimate and a differential
  PN search for the integer offset over ±34 subcarrier spacings.
- One radix-2^2 delay-feedback FFT per chain for 256 to 4,096 points with
  constant latency, so the size can change between adjacent symbols, and a
  three-bank reorder buffer.
- Least-squares channel estimation on both preambles with frequency
  smoothing, noise-variance estimation and pilot updates, and per-burst
  tracking of common phase, residual frequency and sample clock.
- MMSE combining over the enabled chains and max-log LLRs for QPSK to
  256-QAM (full build), or per-chain symbols and estimates (sync-only build).
- Per-burst numerology (FFT size, CP, chain mask, modulation, pilots) bound
  at detection, with shadowed registers, two software-loaded table sets and
  sixteen burst contexts.

The specification is in `doc/`: `doc/interface.rst` (ports, streams,
descriptor and report), `doc/registers.rst` (register map and tables),
`doc/units/` (one document per unit, with its exact arithmetic),
`doc/design_review.rst` and `doc/verification.rst`. The C register header
is `sw/include/mch_ofdm_regs.h`.

## Build and test

```
make lint test elab formal mutants
```

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` and inline, each with its reason |
| `test` | every simulation suite (`dv/**/*.tests`): unit testbenches and the top-level testbench of both builds against the reference model |
| `elab` | both builds read in synthesis, refusing latches, loops and undriven or multiply driven nets |
| `formal` | SymbiYosys proofs of the controller, reorder buffer and FIFOs (`dv/formal/README.rst`) |
| `mutants` | the planted-fault table `dv/mutants/mutants.rst`, each fault applied to a copy and run against its test |
| `targets` | the 1,000-burst target measurements (outside CI) |
| `synth` | synthesis at the ASAP7 slow corner (outside CI, `syn/README.rst`) |

The reference model is a Python package under `dv/model/` (NumPy only). The
tools behind the simulator and synthesis steps, and their versions, are
described in `tools/README.rst`.

## Measured results

| Item | Result | Requirement | Measured by |
| --- | --- | --- | --- |
| Timing inside the CP, 0 dB, four chains, N = 1,024, CP = N/8 | 1,000 of 1,000 | 99 % | `make targets` |
| Timing inside the CP, -3 dB, one chain, five preambles | 994 of 1,000 | 99 % | `make targets` |
| Integer offset, -3 dB, one chain | 1,000 of 1,000 correct | 999 of 1,000 | `make targets` |
| Fractional RMS error, same bursts | 0.0250 spacings, floating-point model 0.0250 | within 10 % of the model | `make targets` |
| EVM, 256-QAM, 30 dB, 3-tap channel, 20 ppm | -23.18 dB, floating-point model -23.15 dB (200 bursts), -22.80 dB against -22.77 dB (400 more); bit-true model -23.05 dB against -23.03 dB (1,000 bursts) | within 0.5 dB of the model | `make targets` (EVM part), `mchmodel.targets evm` |
| Short target runs in CI (20 bursts each) | 20 of 20 inside the CP, 20 of 20 integer offsets | | `make test` |
| FFT latency | 4,144 cycles for every size, no bubble at a size change | constant | `make test` (`fft_sizes_each`, `fft_size_switch`) |
| Channel pass | at most N/2 + 66 cycles | N/2 + 256 | `make test` (`chest_*`) |
| Decision after the window end plus right span | at most 108 cycles in the worst test | span/2 + 64 (114) | `make test` (`dcor_*`) |
| Synthesis estimate at the slow corner, 2,222 ps | both builds meet by 3 ps and 17 ps; the channel estimator alone misses by 16 ps | 450 MHz | `make synth` (see `syn/README.rst`) |

The target runs keep every register at its reset value. The EVM runs of the
RTL covered 600 bursts of the planned 1,000, and the model's 1,000
(`doc/verification.rst`). Place and route has not been run.

## Known issues

These are open. Each is also described where it arises.

- Review case S3 is only partly fixed: the third reorder bank is built, but
  data symbols 0 and 1 of each burst still wait at the FFT output for the
  channel pass, because tracking reduces their pilots against snapshots
  that the pass builds. Long runs of back-to-back bursts at N = 4,096 with a
  short CP can therefore still overflow the buffer. No test shows it yet.
- With the reset smoother taps (128, 64, 32) the floating-point model's EVM
  lies 1.2 dB (one chain) and 1.6 dB (four chains) above the known-channel
  EVM, against the specification's 1 dB, which equal taps (146, 146, 146)
  meet.
- `make synth` fails on both builds: two register FIFOs exceed 4,096 bits
  (the tracking beat queue and the sync-only output queue) and must move
  behind the RAM wrapper. The channel estimator misses 2,222 ps by 16 ps on
  its slope products. Place and route (`make pnr`) is not written.
- Line and branch coverage is not measured in CI. Under Verilator the unit
  checkers' reset assertions fire at the first edge from a random initial
  state, because a reset held low from time zero gives the flops no edge.
- The controller and reorder proofs are bounded (24 to 30 cycles); their
  unbounded runs did not finish in ten minutes.
- The context records are 880-bit flop arrays read by ten ports (the
  controller is about 223,000 cells), and the FFT's ready is the AND of four
  units' combinational readies.
- Not yet tested: an AGC step during a preamble at the top level, a
  descriptor push in the detection cycle, and the 1,000-burst back-to-back
  run.
