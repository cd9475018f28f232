Verification plan
=================

The block is checked against one transaction-level reference model, written
in Python with NumPy from the specification by engineers who do not read the
RTL. The model has a bit-true part, which follows the arithmetic of each unit
document exactly, and a floating-point twin of the same algorithms, which
gives the error bounds of the targets. Both share one burst generator.

Testbenches
-----------

The top-level testbench is module-based SystemVerilog. Bus-functional models
drive the four ADC streams with the sample-time counter, the AGC front end,
the AXI4-Lite port and the descriptor queue, and sinks take the LLR or symbol
stream and the report stream under random backpressure. Every beat is
compared in order with the model's expected files, and a missing or extra
beat fails the test. Each test has a cycle watchdog and starts from a random
initial register state drawn from its seed.

The hardest units have testbenches of their own: the FFT, the double
correlator, the equalizer and demapper, the burst buffer and the burst
controller. The RAM wrapper has a scoreboard test in both its behavioural and
its macro-tiled form.

Suites are the ``*.tests`` files under ``dv/``. ``make test`` runs all of
them and closes with the number passed and failed. A test that fails for a
known reason is listed with the reason in ``dv/known_failures.txt``, and the
run then still succeeds. Such a test is never removed or weakened.

Assertions
----------

Every handshake, FIFO and invariant carries concurrent assertions in bound
checkers under ``dv/checkers/``. The invariants of the requirements are
checked there:

* no input sample is used twice within a burst, and a burst's FFT windows
  are contiguous apart from requested shifts (burst buffer checker);
* each burst runs on the configuration bound at its detection (controller
  checker);
* every stream holds valid and data while stalled, and nothing transfers
  during reset.

Corner cases
------------

==========================================================  ==========================
Case                                                        Test
==========================================================  ==========================
Carrier offset at the fractional wrap of ±2 spacings        top level, not yet passing
Register or descriptor write in the detection cycle         controller testbench
AGC step during the preamble                                not yet written
Size change from 4,096 to 256 between adjacent bursts       FFT testbench
Sink stall until overflow in mid-burst                      burst buffer testbench
Reset in mid-traffic, access in the first cycle after it    controller testbench, top level
==========================================================  ==========================

Targets
-------

The targets are measured in simulation on bursts from the generator. Short
versions run in CI. The 1,000-burst runs are make targets outside CI.

===================================================================  ================
Target                                                               Status
===================================================================  ================
Timing inside the CP in 99 % of bursts, 0 dB, four chains, N = 1,024  not yet measured
The same at -3 dB, one chain, five preambles                          not yet measured
Integer offset correct in 999 of 1,000 bursts at -3 dB, one chain     not yet measured
Fractional RMS error within 10 % of the floating-point model          not yet measured
EVM within 0.5 dB of the floating-point model, 30 dB, 256-QAM         not yet measured
Back-to-back bursts of differing numerology at 450 Msps               not yet measured
===================================================================  ================
