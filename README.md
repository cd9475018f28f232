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
  modelled bit-true. The DC estimate that a burst is corrected with is frozen
  from a snapshot slot ahead of its first sample, or for a window armed late
  or just in time from a checkpoint 512 to 1,023 samples older, so it holds
  no sample of that burst or of any earlier detected burst.
- A 16,384-sample burst buffer per chain, read back by a window sequencer
  that skips each CP, applies timing shifts, slips and stuffs at a fixed
  window k + D(N) after the symbol that asked for them, and tags any window
  that lost a sample to overflow.
- Multi-lag Schmidl-Cox detection combined across chains, on samples in
  which the AGC loop's own gain steps are undone rather than blanked,
  normalised by the energy of the newer half of the window (so a louder
  burst just before does not move the timing), with
  an energy floor below which no burst is declared, a second
  correlation with a fractional-edge rule, accumulation over up to five
  preamble pairs, a back-off computed per burst from N and CP, a binding
  region that accepts a burst by the position its own edges decide, within
  half a CP of its window, and refuses one whose first and last preamble
  passes disagree, a three-lag
  fractional offset estimate and a differential PN search for the integer
  offset over ±34 subcarrier spacings.
- One radix-2^2 delay-feedback FFT per chain for 256 to 4,096 points with
  constant latency, so the size can change between adjacent symbols. Its
  output waits only for output backpressure: data symbols wait in a reorder
  store of 48 blocks allocated by size, the channel store is 24 blocks of
  512 bins allocated by size (six groups of four blocks on 48 wide macros,
  with registered request and read trees so that no bus crosses the die in
  one cycle), and the integer offset search keeps its grid
  bins in two banks, so a short preamble never waits for the channel pass.
- Least-squares channel estimation on both preambles, smoothing with the
  ramp measured by fine timing removed, an unbiased noise-variance estimate
  and pilot updates interpolated between adjacent pilots, and per-burst tracking of common phase,
  residual frequency and sample clock with a second-order drift loop.
- MMSE combining over the enabled chains and max-log LLRs for QPSK to
  256-QAM (full build), or per-chain symbols and estimates (sync-only build).
- Per-burst numerology (FFT size, CP from L(N) = 32, 32, 48, 64, 96 up to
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
make lint test elab coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` and inline, each with its reason |
| `test` | every suite (`dv/**/*.tests`): unit testbenches, the top-level testbench of both builds against the reference model, and the model's own checks |
| `elab` | both builds read in synthesis, refusing latches, loops and undriven or multiply driven nets |
| `coverage` | line, branch and cover-point coverage in Verilator of the tests in `dv/coverage/tests.txt`; fails below 90 % of line or branch points, on any unhit cover point or on a failing test |
| `formal` | SymbiYosys proofs of the controller and its record-store arbiter, reorder buffer, channel-store allocation and input skid, output pass and hold queue, tap-power range, divider, derotator job rule, sync-only last stage and FIFOs, the double correlator's arming, decision bounds and arming guard and the spacing of decisions, and the progress of a bound burst link by link (job, read start and read job, derotator, FFT latency, integer offset decision, channel pass, pilot walk and estimate, tracking output) (`dv/formal/README.rst`) |
| `mutants` | the planted-fault table `dv/mutants/mutants.rst`, each fault applied to a copy and run against its test |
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
| Timing inside the CP, 0 dB, four chains, N = 1,024, CP = N/8 | 1,000 of 1,000 (1) | 99 % | `make targets` (`targets.py run timing_4ch --bursts 600 --chunk 100 --seed 3001`, then `--bursts 400 --chunk 25 --seed 3007`, summed by `targets.py sum timing_4ch`) |
| Timing inside the CP, -3 dB, one chain, five preambles | 1,000 of 1,000 (1) | 99 % of 1,000 | `make targets` (`targets.py run timing_1ch_k5 --bursts 1000 --chunk 25 --seed 3001`) |
| Integer offset, -3 dB, one chain | 1,000 of 1,000 correct (1) | 999 of 1,000 | `make targets` (`targets.py run offset_1ch --bursts 1000 --chunk 25 --seed 3001`) |
| Fractional RMS error, same bursts | 0.0247 spacings, floating-point model 0.0248 (1) | within 10 % of the model | `make targets` (same run) |
| Timing inside the CP with the burst 3 positions after its window's opening (half the windows opened 200 positions late, half armed 4 to 100 positions ahead of their start), 0 dB, four chains, N = 1,024, CP = N/8 | 1,000 of 1,000 found and inside the CP (1) | 99 % | `make targets` (`targets.py run timing_4ch_open --bursts 1000 --chunk 25 --seed 3001`) |
| The same at -3 dB, one chain, five preambles | 1,000 of 1,000 found and inside the CP (1) | 99 % of 1,000 | `make targets` (`targets.py run timing_1ch_k5_open --bursts 1000 --chunk 25 --seed 3001`) |
| Integer offset, the same openings, -3 dB, one chain | 1,000 of 1,000 correct, and every burst inside the CP (1) | 999 of 1,000 | `make targets` (`targets.py run offset_1ch_open --bursts 1000 --chunk 25 --seed 3001`) |
| EVM, 256-QAM, 30 dB, 3-tap channel, 20 ppm | RTL -18.78 dB, floating-point model -18.78 dB, 1,000 bursts (2) | within 0.5 dB of the model | `make targets` (`targets.py run evm --bursts 1000 --chunk 20 --seed 3001`) |
| Long-burst EVM, 90 data symbols, same conditions | RTL -19.00 dB, floating-point model -19.03 dB (20 bursts, reset registers) (2) | within 0.5 dB of the model | `make targets` (`targets.py run evm_long --bursts 20 --chunk 20`) |
| Back-to-back, 100 random bursts one CP apart | every burst received bit-exact with a good report in order and timed inside its CP, peak backlog 7,544 samples, peak 6 contexts, FFT never waits, in both builds (3) | every burst received | `make targets` (`targets.py run back_to_back --bursts 100 --seed 5001`) |
| Long continuous-reception runs (S3 case, long-then-short, 2,000-symbol N = 256 burst, stalls, overflows, long tracking bursts), both builds | 19 of 19 pass bit-exact with the model | every burst received | `make targets` (`dv/tb/continuous_long.suite`) |
| Short target runs in CI (reset registers) | the three target scenes, 20 bursts each: timing inside the CP and integer offset 20 of 20 in all three, fractional RMS error in the offset run 0.0246 spacings against the floating-point model's 0.0247; the three opening scenes, 10 bursts each (the offset scene in both builds), and 20 bursts at N = 256 near a window's end and after late openings: every burst found, inside the CP and with the integer offset right | | `make test` (`target_*`) |
| Noiseless timing inside the CP, 300 table sets per size, offsets over ±34 | inside for CP from L(N) = 32, 32, 48, 64, 96 with max(4, N/256) samples of margin, over one to five pairs at the smallest spacing (1,500 bursts per size and CP); spread at N = 1,024, CP = 48 down from 62 to 29 samples against the earlier edges | every legal numerology | `mchmodel.timing_sweep --tables 300 --pairs 1,2,3,4,5` (`doc/units/dcor.rst`) |
| Noiseless burst one CP after a louder burst of another size, every size at L(N), N/8 and N/4, 40 table sets | inside the CP at every step up to 9 dB; at 12 dB, 6 of 40 outside at N = 2,048, CP = 64 and 14 of 40 at N = 4,096, CP = 96 | noiseless bursts inside the CP (the interface document supports 9 dB) | `mchmodel.timing_sweep --tables 40 --steps 0,4.4,6,9,12` (`doc/units/dcor.rst`) |
| The same in the RTL, every size at L(N) and N/4, ±34 and ±2 | every burst inside the CP, bit-exact; CP = L(N) - 8 refused | | `make test` (`est_noiseless_*`) |
| Floating-point EVM against the known-channel EVM, 30 dB, N = 1,024, 3 taps | 0.66 dB (one chain), 0.82 dB (four chains) | within 1 dB | `mchmodel.estimation evm` |
| Mean noise variance against the truth, -3 to 30 dB, DC removal on | +0.01 to +0.06 dB (model, 200 bursts per point) | within ±0.5 dB | `mchmodel.estimation noise` |
| Reported noise variance per chain, four chains at different SNR, both builds | within 0.25 dB of the truth on every chain | within ±0.5 dB | `make test` (`est_noise_4ch_*`) |
| One AGC loop step in each quarter of the short preamble, N = 256 and 4,096 (CP = 128), on every chain and on one chain of four, an 8 dB step late in the preamble, and a step in almost every period at N = 4,096, CP = L(N) = 96 | timing inside the CP in all 24 tests of both builds, bit-exact with the model | timing inside the CP | `make test` (`top_agc_n256_*`, `top_agc_n4096_q*`, `top_agc_*_one_chain_*`, `top_agc_n4096_cp96_p32_*`) |
| Receive-path corner cases, both builds: odd windows (W = 1 and 5 after W = 64), an abort in every cycle around the lag read, a late window's extent, a burst 4.4 to 9 dB weaker one CP after a louder one, two to five pairs at L(N), the DC estimate with several pairs, after earlier bursts' preambles and soon after reset, empty windows at a burst's end, the snapshot port's rate | bit-exact with the model; every noiseless burst timed inside its CP with noise variance at most 2 and every data bin decoded against the transmitted data | | `make test` (`top_odd_window_*`, `top_abort_lag_read*`, `top_late_window_extent_*`, `top_louder_before_*`, `top_pairs_cp_low_*`, `top_dc_*`, `top_empty_after_burst_*`, `top_snapshot_rate_*`) |
| The binding region, both builds: noiseless bursts 60 and 100 positions before a window's start and 20 to 128 past its end, bursts 120 to 300 positions before a late window's opening, a window armed during a burst's short preamble with `SPAN` = 64, bursts of two to five pairs at spacings 2 to 4 one or more pair spacings outside their window, and bursts just inside a window's ends and after late openings at N = 256, 1,024 and 4,096 (DC removal on in the on-time windows) | every burst outside the region refused with a TIMEOUT report, bit-exact with the model, but for the neighbouring-preamble case of Known issues (`top_pair_neighbour_*`, a listed failure); every burst inside it timed inside its CP with every data bin decoded, the DC estimate holding none of its samples but its first ones in a window armed late (Known issues) | a noiseless burst that is bound is timed inside its CP | `make test` (`top_reach_*`, `top_pair_k2_k3_*`, `top_pair_k4_k5_*`, `top_region_*`, `top_dc_old_load_*`) |
| Empty noiseless windows with the DC residual of an earlier burst, N = 256 and 1,024 | both close with TIMEOUT at the reset `DET_FLOOR`, in both builds, bit-exact with the model | a window without a burst closes with a timeout | `make test` (`top_timeout_dc_residual_*`) |
| FFT output waits with every sink ready | 0 cycles in every top-level test, the long-then-short pattern included (peak backlog 4,562 samples there) | none | `make test` (core checker, `top_b2b_long_short_*`) |
| Peak burst-buffer backlog, ten-symbol bursts at N = 4,096, CP = 96, one CP apart | 7,548 samples (the interface's budget for this case 9,648, the bench's limit 11,952), all eight bursts received | 16,384 less a 2,048 margin | `make test` (`top_b2b_s3_rx`, `BUF_PEAK` and core checker) |
| Output stall just short of overflow, a short burst every 896 samples | all 90 bursts received, at most 44 contexts in use, peak backlog 12,562 | no burst lost before the buffer overflows | `make test` (`top_b2b_slots_stall_rx`) |
| FFT latency | 4,144 cycles for every size, no bubble at a size change | constant | `make test` (`fft_sizes_each`, `fft_size_switch`) |
| Channel pass (two sweeps) | N + 137 cycles at every size | inside the budget of `doc/interface.rst` | `make test` (`chest_*`) |
| Synthesis of both builds at the slow corner, 2,222 ps | full build 1,167,998 cells, +1 ps by the estimate, -357 ps on the netlist's own timing; sync-only build 1,119,366 cells, +29 ps by the estimate, -328 ps on the netlist (commit 0075c1c); no array over 4,096 bits | 450 MHz on the netlist | `make synth` (`syn/README.rst`) |
| Synthesis per unit | every unit meets by the estimate; the conditioner (0 ps) and the double correlator (+14 ps) on the RTL of commit 0075c1c, the other units on earlier RTL and constraints, the controller's row (134,955 cells, +8 ps) before its last change, which its layout run synthesized to 136,779 cells | 450 MHz | `make synth UNIT=...` (`syn/README.rst`) |
| Layout, 450 MHz, WC and BC | all 14 units of the build list pass, the conditioner, double correlator and controller in runs of their own on the final RTL: routed, no DRC, no negative setup or hold slack at WC and BC, port delays counted from the clock tree, equivalent to the RTL, with the released reset timed into every data and reset pin; lowest WC setup +33 ps and BC hold +14 ps (`mch_chest`, on 56 fakeram7_256x256 macros), lowest recovery +442 ps and removal +26 ps (4) | every unit | `make pnr` (`pnr/README.rst`) |
| Gate-level runs from X, both synthesized builds | `top_noiseless` passes, and every control output is known after reset | | `make gatesim GATESIM_NETLIST_DIR=build/synth` (`pnr/README.rst`) |
| Hold buffers added by layout, `mch_ctrl` and `mch_fft` | 6,389 and 17,950, against 65,914 and 96,446 before; hold uncertainty 20 ps (50 ps kept for setup), BC hold +21.8 and +16.5 ps after routing | | `make pnr UNIT=mch_ctrl`, `make pnr UNIT=mch_fft` (`pnr/README.rst`, Hold repair cost) |
| Model vector generation, 100 random back-to-back bursts | 96 s, against 2,132 s before the model conditioned each scene once; the vectors of 126 scenario and build pairs byte-identical | grows with the burst count | `python3 -m mchmodel.vectors` (`dv/model/README.rst`) |
| Line and branch coverage, with the plan's cover points | 99.5 % of line points (3,277 of 3,292), 99.6 % of branch points (1,888 of 1,896), 37 of 37 cover points, no exclusions, 441 tests, 439 passing and the 2 listed failures (`top_pair_neighbour_*`), in 440 s at -j 8 | 90 %, every cover point | `make coverage` |
| Proofs | 48 tasks pass in 237 s at -j 4; every property unbounded (k-induction or pdr) at the sizes stated, but for the channel estimator's snapshot-port rate, which is proved to a depth of 20 cycles: the controller's report order, the record store's grant bound (9 cycles), the report bound after DONE (14 cycles), the double correlator's arming guard, its first beat within 22 cycles of arming and its decision between 51 and max(span/2 + 36, 51) cycles after its last pass, the spacing of decisions, and every link from binding to DONE on its own ports (FFT 4,144 steps exactly, read start and read job, integer offset, channel pass N + 136 exactly, walk and estimate, reorder, tracking, equalizer), with the composed bound stated | | `make formal` (`dv/formal/README.rst`) |
| Planted faults | 30 rows: 25 killed, 3 proved equivalent (M32, M41, M42), 2 waived (M17, M30), no survivors | 30, at most two waived | `make mutants` (`dv/mutants/mutants.rst`) |

(1) Measured with the reset registers on this release's RTL (commit
0075c1c), in chunks that each start from reset, with the commands given;
every chunk also matched the model beat for beat. The offset run's bursts
(one chain, one preamble, -3 dB) are also timed inside the CP in 1,000 of
1,000, which is not a target.
(2) On the same RTL, in chunks of 20 bursts that each start from reset, with
the model's points limited to the output's ranges (`doc/verification.rst`,
Targets). Every burst was timed inside the CP. The absolute figures are
about 3 dB lower than those of the earlier release (-21.33 and -20.88 dB),
for the RTL and the model alike, because the scene's bursts lie 1,024
samples apart, closer than 2(N + CP), so the DC estimate never learns after
the first window's snapshot, about 770 samples after the first sample
(see Known issues). The first 40 bursts give -19.20 dB against the model's
-19.19 dB, and the same bursts 4,000 samples apart give -22.32 against
-22.31 dB (`targets.py run evm --bursts 40 --chunk 20 --seed 3001`, then
with `--gap 4000`). The scene's IQ imbalance, uncorrected at the reset
registers, lowers the absolute figure by about 1.5 dB more.
(3) Both builds on the same RTL (seed 5001). In each, all 100 bursts were
timed inside the CP, and the core checker and `BUF_PEAK` gave the same peak
backlog. The ten-burst version in `make test` (`top_b2b_random10_*`) passes
too.
(4) On commit d05ab4f, 72 minutes for the 14 units, then `mch_cond` and
`mch_ctrl` again on commit c946ced and `mch_dcor` on commit 0075c1c, whose
RTL is that of this release for all three. The router's figures
for each unit and the earlier failing attempts at `mch_chest` are in
`pnr/README.rst`.
## Known issues

The block is not yet at version 1.0: what is missing is listed here, and each
item is also described where it arises.

- The smallest legal CP, L(N), is 32, 32, 48, 64 and 96 for N = 256 to
  4,096. One to five preamble pairs at the smallest spacing, and a louder
  burst one CP before, spread the decision too far for smaller CPs, and a
  descriptor below L(N) gets an invalid report. A noiseless burst up to
  9 dB weaker than the burst one CP before it is timed inside its CP. At
  12 dB some bursts at N = 2,048 and 4,096 at the smallest CP are not
  (`doc/units/dcor.rst`, A louder burst before).
- The DC estimate learns only in samples outside every armed window's span
  and every bound burst (`doc/units/cond.rst`, DC estimate of a burst).
  Bursts closer together than about 2(N + CP) never update it, so an offset
  not learned before the first of them stays (70.8 LSB in the model's check
  of twelve bursts 1,024 samples apart), and an empty window freezes it for
  its whole span. In the EVM target runs, whose bursts lie 1,024 samples
  apart from reset, this costs about 3 dB of the absolute EVM (note 2 of
  Measured results). The estimate also stays at the gain of its snapshot
  slot through any AGC step inside the burst. A burst that a window refuses
  is not held either, so the loop learns its samples after the window
  closes, as it does those of any burst that no window binds.
- Where CP/2 exceeds the lead plus 80 (CP above 160 in a late window), the
  binding region starts less than CP/2 before the opening, so a noisy burst
  right after the opening that noise decides early in its CP can be
  refused with a TIMEOUT report. The review's model runs refused 5 of 150
  one-pair bursts at -3 dB at N = 4,096, CP = 1,024, which would have been
  timed inside the CP (`doc/design_review.rst`, M3). A larger allowance
  would bind noiseless bursts that began long before the arming, whose
  first samples the detector counts as zero, and time them past their CP.
  At the target numerology (N = 1,024, CP = 128) the region starts CP/2
  before every opening.
- A window armed late or just in time can bind a burst that began before
  its DC snapshot slot (up to 156 samples before the arm time in the
  model's sweep). The samples of that burst up to the snapshot slot, at
  most 188 and all within its first CP, are corrected with the live
  estimate, which has taken in its earlier samples. Later samples get the
  older estimate, which holds none of them (`doc/units/cond.rst`, DC
  estimate of a burst).
- With K > 1, a burst one or more pair spacings outside its window is
  refused, unless another burst's preamble lies where its missing pair
  would be: for example at N = 256, CP = 32, K = 2, S = 3, a one-pair burst
  with one data symbol that ends one CP before it. The window then binds
  the burst a spacing away from its own position under an OK report
  (`doc/design_review.rst`, M2). `top_pair_neighbour_*` shows it and is
  listed in `dv/known_failures.txt`.
- In the opening scenes (`target_*_open_*`, `targets.py run *_open`) the
  floating-point twin's fractional offset misses by about a spacing (RMS 1.01
  to 1.24 spacings printed, against 0.008 to 0.047 for the RTL, which matches
  the bit-true model), so the fractional error is not judged there. The
  cause in the twin's handling of these windows is not yet traced.
- A write that clears `DC_EN` during a burst takes effect in the next slot,
  not at the burst boundary (`doc/design_review.rst`, K6).
- With the AGC and DC removal both on, the DC estimate of an offered preset
  window or a late window depends on the commit cycle, which the ports fix
  only to within four cycles, so the model cannot follow it bit for bit.
  `top_preset_alone_*` (on two of its four chains), `top_late_open_*`,
  `top_late_window_extent_*` and `top_reach_late_k*_*` therefore run with
  DC removal off.
- Software must change a chain's `AGC_EN` only between windows. Toggling it
  inside a window can move the loop offset more than 512 codes from the
  detector's reference and flip the compensation's sign
  (`doc/units/cond.rst`).
- No top-level test arms a weak burst's window while a loud burst's hold
  freezes the loop, the case in which the energy floor judges compensated
  samples (`doc/design_review.rst`, J1). A unit test covers steps on both
  sides of the relatch sample.
- Layout is unit by unit: `make pnr` lays out every unit of the build list
  in its own run, and all 14 pass with the released reset timed. The top,
  which holds the reset synchronizer, and the skid stages of the core are
  in no layout, so the release from the synchronizer to each unit's
  port is a budget (the unit's input delay) that no run checks
  (`syn/README.rst`, `pnr/README.rst`). A unit's port delays count from
  its median register's clock arrival, an estimate of its neighbours'
  clock. The macro placer puts each channel-store block's two macros on
  opposite edges of the die, so a group's request bits still cross it in
  one cycle.
- Synthesis: the builds' netlist slack before layout repair is -357 ps (full
  build) and -328 ps (sync-only build), both at an FFT twiddle product, in
  stages of nine or ten units (`syn/README.rst`).
  Both builds meet by the estimate, and each of these units meets the clock
  in its own layout.
- Clock uncertainty on hold is 20 ps (setup keeps 50 ps), an estimate for a
  check that sees no period jitter; the platform gives no derating to
  measure it against. `mch_chest` ends routing with +14.0 ps of BC hold,
  under the 20 ps repair margin but not negative.
- Every link from binding to DONE is proved on its own ports and the
  composed bound is their sum (`dv/formal/README.rst`, Binding to DONE), but
  no single proof covers the chain. The controller, reorder, channel-store,
  channel-pass and output-pass proofs run at reduced sizes, and the FFT's
  RAM delay lines are proved at depths 32 and 64 only. The record rule of
  the coarse detector and double correlator (one arming per record read)
  is asserted in simulation only.
- The slot count of 56 rests on the channel store's 24 blocks, which bound
  the bursts past their FULL window during an output stall; it must be
  worked again whenever the channel store changes. Tracking's and the
  reorder buffer's per-burst state is still indexed by slot (each array
  under 4,096 bits).
- The snapshot port's rate (at most (5L + 23)/8 writes in any L cycles,
  on which the pilot walk's bound rests) is proved only to a depth of 20
  cycles from reset; k-induction and pdr did not close it. The bound
  checkers assert it in every simulation (`dv/formal/README.rst`).
