Derotator
=========

The derotator (``mch_derot``) removes the carrier offset from the samples
that the burst buffer reads, just before the FFT. One NCO serves the four
chains. Its phase is computed afresh for every beat from the beat's ``rel``
(sample index minus the descriptor's window start), so skipped cyclic
prefixes and window shifts advance the phase by exactly the right amount.
The pipeline never stalls. Backpressure from the FFT is absorbed by an
output queue, and ``derot_in_ready`` only admits a beat that the queue is
sure to hold.

Ports
-----

==================  ======  ===========  ===============================================
Port                Dir     Width        Description
==================  ======  ===========  ===============================================
derot_in_*          in      valid/ready  Samples (4 x 24), ``rel``, ``first``, ``last``, ``tag``,
                                         ``freq`` (the window's frequency step, 32 bits)
derot_job_*         in      pulse        Job handshake of the burst buffer: ``ctx``, ``doppler``, ``ramp``,
                                         ``nlog2``, ``frac`` (the burst's fields, below)
derot_out_*         out     valid/ready  Samples (4 x 32, 16-bit {Q, I}), ``first``, ``last``, ``tag``
==================  ======  ===========  ===============================================

Frequency and phase
-------------------

Phases are in units of 2^-32 cycle and frequencies in 2^-32 cycle per
sample, all modulo 2^32. From the fields of the beat's burst (see `Burst
fields`_):

* ``fd``: the descriptor's Doppler pre-compensation (signed 32 bits),
* ``a``: the descriptor's ramp (signed 32 bits, see below),
* ``nlog2``: the FFT size,
* ``frac``: the bound fractional offset, signed 16 bits with 13 fraction
  bits, in subcarrier spacings.

One spacing is 2^(32 - nlog2) units, so the base frequency is

``fb = fd + frac * 2^(19 - nlog2)``

with frac sign-extended. The burst state adds the residual correction
``fc`` and a phase offset ``C`` (below). For a beat with index rel:

``f = fb + fc``

``lin = f * rel``

``rs`` = rel[25:0] read as a signed 26-bit number, ``m = min(|rs|, 2^25 - 1)``

``q = floor(m^2 / 2^18)`` (32 bits)

``ramp = floor(a * q / 2^7)``

``phase = lin - C + ramp``

The ramp term is therefore about ``a * rel^2 / 2^25`` units, which makes
the instantaneous frequency ``f + a * rel * 2^-24`` units, so ``a`` is the
frequency rate in 2^-56 cycles per sample squared. Legal bursts have
rel of magnitude below 2^25 (the longest burst is about 21 million samples), so m is
exact for them.

The rotation angle is taken from the top 12 bits of the rounded phase,
``idx = (phase + 2^19)[31:20]``, and the sample is multiplied by
``exp(-j * 2*pi * idx / 4096)``.

Burst fields
------------

The derotator reads no context record. The controller's job carries the
fields it needs, and the derotator takes them from the burst buffer's job
handshake (``derot_job_valid``, the cycle in which the reader takes the
job). It keeps two copies: the current one, used by every beat in the
pipeline, and the next one, filled by the handshake. At the first beat of
a SHORT window the next copy becomes the current one.

The reader takes a job only after the last read of the previous burst, and
every burst starts with its SHORT window of N beats, so at most one burst
is ever waiting in the next copy. A SHORT window's first beat waits at the
input (``derot_in_ready`` low) while the next copy is empty. This never
happens in operation, because the reader's first beat of a burst comes
several cycles after the handshake.

==================  ============  ===========================================
Field               Width         Source
==================  ============  ===========================================
``doppler``         32            Descriptor Doppler pre-compensation ``fd``
``ramp``            32            Descriptor ramp ``a``
``nlog2``           4             Descriptor FFT size
``frac``            16            Bound fractional offset
==================  ============  ===========================================

Residual correction and epoch
-----------------------------

A beat with ``first`` set and kind SHORT starts a burst: the derotator
clears ``fc``, ``C`` and the epoch. The residual correction arrives with
the windows themselves. The burst buffer puts the frequency step p of each
window's correction record on every beat of the window (``derot_in_freq``,
signed, 2^-32 cycles per sample), and it decides which window a step acts
on (see the burst buffer's Corrections section). At the first beat of every
other window, if p is not zero:

``C = C + p * rel0``, ``fc = fc + p``, ``epoch = epoch + 1`` (mod 16)

where rel0 is that first beat's rel. The phase is thereby continuous across
the change: the new frequency only acts on the samples after rel0. The epoch
is written into the tag of every beat of the window. ``derot_in_freq`` is
ignored on every other beat and on a SHORT window's first beat.

Sine table and rounding
-----------------------

The table holds ``T[j] = round(32767 * sin(2*pi*j/4096))`` for j = 0 to
1,024 (a quarter wave plus the end point). With ``k = idx[9:0]``:

==========  ============  ============
idx[11:10]  sin           cos
==========  ============  ============
0           T[k]          T[1024-k]
1           T[1024-k]     -T[k]
2           -T[k]         -T[1024-k]
3           -T[1024-k]    T[k]
==========  ============  ============

For each chain, with x and y the 12-bit input I and Q and c, s the values
above:

``I = (x*c + y*s + 2048) >>> 12``

``Q = (y*c - x*s + 2048) >>> 12``

The input lands at 8 times its scale. The magnitude of the result is at
most ``2048 * sqrt(2) * 8 = 23,170``, so the 16-bit output never saturates.

The table is a constant ROM (``mch_derot_sin``), generated by
``rtl/derot/mch_derot_sin_gen.py``.

Timing
------

A beat leaves the pipeline 14 cycles after it is accepted and then waits in
an output queue of 16 beats. ``derot_in_ready`` is high while the beats in
the pipeline and the queue number fewer than 16, so it never depends on
``derot_out_ready`` in the same cycle. With the FFT always ready the unit
passes one beat per clock.

While ``rst_n`` is low, ``derot_out_valid`` is low. ``derot_in_ready`` can be
high, which is safe because the burst buffer, reset with it, presents no beat.
Reset clears the pipeline, the queue, the burst state and both copies of
the burst fields. The burst buffer is reset with the derotator, so every
burst after the reset starts with a job handshake.

Verification
------------

The unit testbench (``dv/unit/derot``) sends bursts with random Doppler,
ramp and fractional offset, rel near zero, near +2^25 and near -2^25, and
random frequency steps on random windows (with a different value on the
beats after the first, which must be ignored), under random input gaps and
output backpressure. It plays each burst's job handshake up to eight beats
before the end of the previous burst, or after it, with random fields on
the job port in every other cycle. Every output beat
is compared with the reference model's derotator (``mchmodel.fixed.derot``).
A full-rate case checks that the input never stalls while the FFT is ready.
The bound checker (``dv/checkers/mch_derot_chk.sv``) asserts the handshakes,
the queue bound, whole windows and one epoch per window. It also asserts
that a handshake never meets a waiting next copy and that a SHORT window
starts only on a next copy of its own context.
