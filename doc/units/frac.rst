Fractional offset estimator
===========================

The fractional offset estimator (``mch_frac``) turns the three accumulated
lag correlations that the double correlator read at the decided position
into the fractional carrier offset, in subcarrier spacings. One pipelined
CORDIC gives the angle of each lag, the known pre-compensation phase of each
lag is removed, the lag-N/4 angle unwraps the other two, and a weighted sum
gives the estimate. This is the three-lag estimate with averaging over
preambles of *Timing and frequency synchronization in ultra-high-speed OFDM
links* (chapter 3, sections 3.2 and 3.3). Because the lags were summed as
complex values before the angle is taken, the average over preambles is safe
across the wrap of the angle.

Ports
-----

==================  ======  ==========  ========================================================
Port                Dir     Width       Description
==================  ======  ==========  ========================================================
frac_in_*           in      pulse       Decision of the double correlator, with its
                                        ``cfg`` fields
frac_dec_valid      out     1           Result pulse, one per decision
frac_dec_ctx        out     MCH_CTX_W   Context
frac_dec_status     out     4           OK when found, TIMEOUT otherwise
frac_dec_timing     out     64          Timing, passed through
frac_dec_peak       out     16          Peak, passed through
frac_dec_frac       out     16          Fractional offset, signed, 13 fraction bits, [-2, 2)
frac_dec_flags      out     16          Flags, passed through
==================  ======  ==========  ========================================================

The result leaves exactly ``MCH_ACQ_FRAC_LATENCY`` = 33 cycles after
``frac_in_valid``. The unit works on one decision at a time, so decisions
must be at least 34 cycles apart, which the double correlator guarantees
with one decision per window. A TIMEOUT result carries a zero offset.

The unit takes with the decision (``frac_in_cfg``, read from the record by
the double correlator at the arming): nlog2, the pair count K and spacing S
and CP (as in the double correlator document), the window start ``start``
(descriptor [127:64]), the Doppler word ``dopp`` (descriptor [223:192],
signed, 2^-32 cycles per sample), the ramp (descriptor [255:224], signed)
and FRAC_WEIGHTS: w1 in [7:0], w2 in [15:8] and w3 in [23:16], each
unsigned with 8 fraction bits.

Angles
------

Angles are 32-bit two's complement numbers in units of 2^-32 cycles, and
every angle sum wraps modulo 2^32.

The CORDIC works on x and y of 26 bits, loaded with the sign-extended I and
Q parts of a lag. If x < 0 it negates both and starts with z = 2^31 (half a
cycle), else z = 0. Then for i = 0 .. 19, with arithmetic shifts::

    if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + A[i]
    else:       x, y, z = x - (y >> i), y + (x >> i), z - A[i]

with ``A[i] = floor(atan(2^-i) 2^32 / (2 pi) + 1/2)``. The angle is the
final z. The three lags go through the same CORDIC on consecutive cycles.

Pre-compensation
----------------

The lags were measured before any derotation, so they carry the descriptor's
pre-compensation frequency as well. The unit takes that frequency at the
mean position of the passes::

    tm = timing + N - 1 - (((K-1) S (N + CP)) >> 1)
    f  = dopp + ((ramp (tm - start)) >> 24)          modulo 2^32

where ``tm - start`` is taken as a 32-bit signed number and the product is
exact. The phase of lag k (k = 1, 2, 3) is f k N/4 modulo 2^32, formed by
shifts and one addition, and it is subtracted from the lag's angle to give
a1, a2 and a3.

Unwrapping and combining
------------------------

a1 gives the offset directly, e1 = 4 a1 2^-32 spacings, because a lag of
N/4 turns by a quarter of the offset. The lags N/2 and 3N/4 are more
precise but wrap twice and three times as fast, so their wrap count comes
from a1::

    d2 = 2 a1 - a2          n2 = (d2 + 2^31) >> 32      r2 = d2 - n2 2^32
    d3 = 3 a1 - a3          n3 = (d3 + 2^31) >> 32      r3 = d3 - n3 2^32

Here d2 and d3 are exact signed integers, not wrapped. The estimates of lag
2 and lag 3 differ from e1 by δ2 and δ3, in units of 2^-16 spacings::

    e1 = a1 >> 14
    δ2 = -(r2 >> 15)
    δ3 = -(((r3 >> 14) 21845) >> 16)

and the weighted sum is::

    acc  = (w1 + w2 + w3) e1 + w2 δ2 + w3 δ3
    e16  = acc >> 8
    v    = (e16 + 4) >> 3
    frac = v wrapped into 15 bits and sign-extended to 16

The weights should add up to 256 (1.0). The reset value 0x0040_4080 gives
1/2, 1/4 and 1/4. The offset wraps modulo 4 spacings into [-2, 2), the same
ambiguity that the integer offset search of steps of four spacings resolves,
so an offset near ±2 may come out at either end.
