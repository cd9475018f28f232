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
  meter and AGC loop with settle blanking and hold, specified to the cycle and
  modelled bit-true.
- A 16,384-sample burst buffer per chain, read back by a window sequencer
  that skips each CP, applies timing shifts, slips and stuffs at a fixed
  window k + D(N) after the symbol that asked for them, and tags any window
  that lost a sample to overflow.
- Multi-lag Schmidl-Cox detection combined across chains, a second
  correlation with a fractional-edge rule, accumulation over up to five
  preamble pairs, a back-off computed per burst from N and CP, a three-lag
  fractional offset estimate and a differential PN search for the integer
  offset over ±34 subcarrier spacings.
- One radix-2^2 delay-feedback FFT per chain for 256 to 4,096 points with
  constant latency, so the size can change between adjacent symbols. Its
  output waits only for output backpressure: data symbols wait in a reorder
  store of 48 blocks allocated by size, and the channel store is 24 blocks
  of 512 bins allocated by size.
- Least-squares channel estimation on both preambles, smoothing with the
  ramp measured by fine timing removed, an unbiased noise-variance estimate
  and pilot updates, and per-burst tracking of common phase, residual
  frequency and sample clock.
- MMSE combining over the enabled chains and max-log LLRs for QPSK to
  256-QAM (full build), or per-chain symbols and estimates (sync-only build).
- Per-burst numerology (FFT size, CP from L(N) = 16, 16, 24, 32, 56 up to
  N/4, chain mask, modulation, pilots) bound at detection, with shadowed
  registers, two software-loaded table sets that read back, 56 burst
  contexts whose records sit in two RAMs behind one arbitrated read port,
  and a peak-backlog register.
- Every stream between units registered on valid and ready, with skid stages
  where a consumer's ready is combinational.

The specification is in `doc/`: `doc/interface.rst` (ports, streams,
descriptor, report and the throughput budget), `doc/registers.rst` (register
map and tables), `doc/units/` (one document per unit, with its exact
arithmetic, and `core.rst` for the unit boundaries),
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
| `formal` | SymbiYosys proofs of the controller, reorder buffer, sync-only last stage and FIFOs (`dv/formal/README.rst`) |
| `mutants` | the planted-fault table `dv/mutants/mutants.rst`, each fault applied to a copy and run against its test |
| `coverage` | line, branch and cover-point coverage in Verilator (outside CI for now, see known issues) |
| `targets` | the 1,000-burst target measurements and the long continuous-reception runs (outside CI) |
| `synth` | synthesis at the ASAP7 slow corner (outside CI, `syn/README.rst`) |
| `pnr` | synthesis, layout and equivalence per unit (outside CI, `pnr/README.rst`) |
| `gatesim` | the synthesized netlist of each build in the simulator from an unknown state (outside CI) |

The reference model is a Python package under `dv/model/` (NumPy only). The
tools behind the simulator, synthesis, layout and equivalence steps, and
their versions, are described in `tools/README.rst`.

## Measured results

| Item | Result | Requirement | Measured by |
| --- | --- | --- | --- |
| Timing inside the CP, 0 dB, four chains, N = 1,024, CP = N/8 | 1,000 of 1,000 (1) | 99 % | `make targets` |
| Timing inside the CP, -3 dB, one chain, five preambles | 994 of 1,000 (1) | 99 % | `make targets` |
| Integer offset, -3 dB, one chain | 1,000 of 1,000 correct (1) | 999 of 1,000 | `make targets` |
| Fractional RMS error, same bursts | 0.0250 spacings, floating-point model 0.0250 (1) | within 10 % of the model | `make targets` |
| Short target runs in CI (20 bursts each, reset registers) | timing inside the CP 20 of 20 in both timing runs; integer offset 20 of 20; fractional RMS error 0.0239 against 0.0239 spacings | | `make test` (`target_*`) |
| EVM, 256-QAM, 30 dB, 3-tap channel, 20 ppm | RTL -23.18 dB against -23.15 dB (200 bursts) and -22.80 against -22.77 dB (400 more); model -23.05 against -23.03 dB (1,000 bursts) (2) | within 0.5 dB of the model | `make targets` (EVM part); `mchmodel.targets evm` |
| The same over 90-symbol bursts, reset registers | RTL -21.84 dB against -21.90 dB (20 bursts); model -23.49 against -23.57 dB (20 bursts) (3) | within 0.5 dB of the model | `targets.py run evm_long --bursts 20 --chunk 20`; `mchmodel.targets evm_long --bursts 20` |
| Noiseless timing inside the CP, 300 table sets per size, offsets over ±34 | inside for CP from L(N) = 16, 16, 24, 32, 56 with max(4, N/256) samples of margin; table spread at N = 1,024, CP = 16 down from 47 to 9 samples | every legal numerology | `mchmodel.timing_sweep` (`doc/units/dcor.rst`) |
| The same in the RTL, every size at L(N) and N/4, ±34 and ±2 | every burst inside the CP, bit-exact; CP = L(N) - 8 refused | | `make test` (`est_noiseless_*`) |
| Floating-point EVM against the known-channel EVM, 30 dB, N = 1,024, 3 taps | 0.66 dB (one chain), 0.82 dB (four chains) | within 1 dB | `mchmodel.estimation evm` |
| Mean noise variance against the truth, -3 to 30 dB | +0.03 to +0.06 dB (model, 200 bursts per point) | within ±0.5 dB | `mchmodel.estimation noise` |
| FFT output waits with every sink ready | 0 cycles in every top-level test, the long-then-short pattern included (peak backlog 4,558 samples there) | none | `make test` (core checker, `top_b2b_long_short_*`) |
| Peak burst-buffer backlog, ten-symbol bursts at N = 4,096, CP = 64, one CP apart | 7,924 samples (budget 11,872), all eight bursts received | 16,384 less a 2,048 margin | `make test` (`top_b2b_s3_rx`, `BUF_PEAK` and core checker) |
| FFT latency | 4,144 cycles for every size, no bubble at a size change | constant | `make test` (`fft_sizes_each`, `fft_size_switch`) |
| Channel pass (two sweeps) | N + 137 cycles at every size | inside the budget of `doc/interface.rst` | `make test` (`chest_*`) |
| Decision after the window end plus right span | at most 109 cycles in the worst test | span/2 + 64 (110) | `make test` (`dcor_*`) |
| Synthesis at the slow corner, 2,222 ps, per unit | every unit meets by the estimate (controller +2 ps at 132,876 cells with 56 contexts in the record store, against 339,554 cells with 32 flop records; channel estimator +4 ps) | 450 MHz | `make synth UNIT=...` (`syn/README.rst`) |
| Layout, 450 MHz, WC and BC | `mch_eqdm_recip`, `mch_cond_chain`, `mch_reorder`, `mch_frac`, `mch_dcor`: routed, no DRC, no negative setup or hold slack, equivalent to the RTL | every unit | `make pnr UNIT=...` (`pnr/README.rst`) |
| Gate-level top-level test from X | `top_noiseless` passes on both synthesized builds (840,852 and 813,424 cells) | | `make gatesim` |
| Line and branch coverage, unit suites | 99.4 % of line points, 99.2 % of branch points | 90 % | `make coverage` (unit half) |

(1) Measured before the back-off became per burst, with the old back-off
register at CP/2. The 20-burst versions in CI run at the reset values; the
1,000-burst runs have not been repeated at them.
(2) Measured with the smoother taps (128, 64, 32), before their reset values
became (146, 146, 146), and with 600 of the 1,000 bursts on the RTL.
(3) The same runs gave RTL -21.20 against -21.34 dB and model -22.85 against
-23.01 dB before the pilot update was interpolated between pilots, and RTL
-11.37 against -10.17 dB with the earlier first-order drift loop at kt = 3.
With that loop at its old reset gain the model gave -2.47 against -0.45 dB
(`mchmodel.targets evm_long --loop 0x0604`).

## Known issues

These are open. Each is also described where it arises.

- After an output stall that overflows one burst, the next burst's report
  differs from the model by 2 in its peak field, and in the sync-only build
  about 150 of its symbol beats differ (`top_overflow_next_*`); after a stall
  past overflow with short bursts, burst 63 differed in both builds, and the
  full build's `top_b2b_overflow_rx` passes since the record store, while
  `top_b2b_overflow_sync` (long suite) has not been run again; after an abort, the next burst's noise variances differ by one LSB
  (`top_b2b_abort_slip_*`); one LLR or symbol word of the S3 case differs
  by one step (`top_b2b_s3_*`). Not yet diagnosed between the RTL and the
  model.
- With DC removal on (its reset value), the 30 dB chain of
  `est_noise_4ch_*` reports a noise variance 1.1 dB above the truth, against
  the ±0.5 dB bound; with DC removal off it meets the bound.
- The slot count of 56 rests on the channel store's 24 blocks, which bound
  the bursts past their FULL window during an output stall; it must be
  worked again whenever the channel store changes. Tracking's and the
  reorder buffer's per-burst state is still indexed by slot.
- The output-pass proof (`dv/formal/outp.sby`) binds the eight-stage output
  pass that preceded the channel estimator's hold queue, so it does not
  elaborate and `make formal` fails on it until it is reworked for the queue.
  Its simulation checker (`mch_formal_outp_chk`) has been reworked: it counts
  the bins in the taking stages, the queue, the prefetch and the releasing
  stages, and bounds a bin's wait only after the queue has released it
  (84 output-ready cycles), because a held bin waits for the next pilot.
- The 1,000-burst target runs have not been repeated with the reset
  registers, and the EVM target covered 600 RTL bursts with the earlier
  smoother taps.
- `make coverage` is not in CI: its top-level half has not been measured
  (its Verilator build did not finish on a loaded machine), `cover_slip`,
  `cover_stuff` and the FFT's `c_bad_mid_window` are not hit, and
  `ram_macro` fails under Verilator only.
- Neither build has been synthesized since the queue changes; the whole-build
  figures (+3 ps) come from earlier RTL with the array limit raised. The
  address nets into the channel estimator's Y-store macros carry about 1 ns
  of logic. The channel store's 96 block RAMs tile into 384 half-used
  fakeram7_256x32 macros. Only five units have been laid out, and the
  gate-level reset check has not been rerun since `tlast` and `tuser` were
  gated.
- The controller, reorder buffer and sync-only last-stage proofs are bounded
  (12 to 28 cycles); the window and burst progress bounds, the channel-store
  blocks and the path from the FFT output to the last stage are not proved.
- In a noiseless scene the DC residual after a burst is detected as a burst
  in an empty window (the normalised metric of a constant is 1.5); any noise
  floor prevents it.
