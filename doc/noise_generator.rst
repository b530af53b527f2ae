Noise generator
===============

The noise generator (``pfc_gng``) makes 2 x lanes Gaussian samples per
cycle, one for each coded bit of a coded beat, so sample i pairs with coded
bit i. Every sample has its own combined Tausworthe generator. One bit of
its 32-bit uniform gives the sign, and the other 31 bits address a
piecewise-quadratic inverse CDF of the half-normal. The unit-normal
magnitude is then multiplied by the programmed standard deviation and
rounded to the output format.

The unit is built from three modules and one generated package:

- ``pfc_gng_urng``, one uniform generator with its seed load
- ``pfc_gng_icdf``, segment select, table and Horner evaluation
- ``pfc_gng_table``, the coefficient table and the seed masks, written by
  ``dv/scripts/gen_gng_table.py``
- ``pfc_gng``, the seed and refill control and the scale stage

Ports
-----

===============  =====  ================================================
Port             Dir    Meaning
===============  =====  ================================================
``clk``          in     clock
``rst_n``        in     asynchronous reset, active low, followed by a
                        seed load of seed 0 at the first edge
``enable``       in     gates ``noise_valid``
``seed_load``    in     one-cycle pulse, restarts every generator from
                        ``seed``
``seed``         in     32-bit seed
``scale``        in     unsigned Q8.8, standard deviation in LLR units
                        (K x sigma)
``noise_valid``  out    high while ``enable`` is high and the pipeline has
                        refilled since the last reset or seed load
``noise``        out    2 x lanes signed 16-bit samples, LSB 1/16 LLR
                        unit
===============  =====  ================================================

Uniform generators
------------------

Each stream runs taus88 from "Maximally Equidistributed Combined Tausworthe
Generators" (L'Ecuyer, Mathematics of Computation, 1996), with three
components of 31, 29 and 28 significant bits and a period near 2^88. The
uniform of a state is the XOR of its three words.

The three words of stream i are loaded from the one seed as

.. code-block:: text

   s1 = (rotl(seed, 1) ^ mask[i][0]) | 0x80000000
   s2 = (seed ^ mask[i][1]) | 0x40000000
   s3 = (seed ^ mask[i][2]) | 0x20000000

where rotl(seed, 1) rotates the 32-bit seed left by one bit and the masks are
random 32-bit constants of the generated package (64 streams). The forced bit
keeps every component above its forbidden range (below 2, 8 and 16).

A step reads only bits 31:1 of s1, 31:3 of s2 and 31:4 of s3, and it maps
these 88 bits one to one. A seed bit that reaches none of them is lost after
the first step. The rotation moves seed bits 29:0 to bits 30:1 of s1, seed
bit 30 reaches bit 30 of s3 and seed bit 31 reaches bit 31 of s2, so no two
seeds give the same streams. Each stream starts at an unrelated point of the
period, and the SciPy test checks that no correlation between two streams
reaches 0.05.

The states have no reset. Instead the first clock edge after a reset loads
seed 0, so that no state flip-flop needs a set or reset pin.

We drop the uniform of the seeded state itself, because it is a plain
function of the seed. Sample k of a stream (k = 1, 2, ...) uses the uniform
after k steps, as a software taus88 returns it on its k-th call.

Inverse CDF
-----------

A uniform u maps to a sample as follows. The sign is u[31], with 1 for a
negative sample. The address A = u[30:0] selects the magnitude

.. code-block:: text

   x(A) = norm.ppf(1 - (A + 0.5) / 2^32)

so the 2^32 uniforms give 2^32 equally likely values of a unit normal. The
smallest address reaches x(0) = 6.338.

The table is addressed by octaves and sub-segments:

- the octave is the number of leading zeros of A in 31 bits (0 to 30, and
  31 for A = 0)
- A is shifted left by the octave to N, whose top bit is then the leading
  one
- the sub-segment is N[29:28] and the offset t is N[27:17]
- the table index is {octave, sub-segment}, 7 bits, of which 120 entries
  are used

In the deep octaves the shift brings in zeros, so a segment there holds only
a few addresses.

Each entry holds three unsigned coefficients, and the magnitude is
evaluated by Horner with truncating shifts:

.. code-block:: text

   slope     = c1 - ((c2 * t[10:5]) >> 6)
   y         = c0 - (P(slope, t) >> 11)
   magnitude = y >> 1

P(slope, t) is the product of slope and t summed without the partial
products slope[i] * t[j] for which i + j < 7. The table is fitted to this
sum, so no correction term is added for the missing columns.

============  =====  ======  =============================================
Value         Bits   LSB     Range
============  =====  ======  =============================================
c0            15     2^-12   0 to 6.338
c1            10     2^-12   0 to 0.196
c2            6      2^-12   0 to 0.011
slope, y      10,15  2^-12   never negative
magnitude     14     2^-11   unit normal, 0 to 12,980 (6.338)
============  =====  ======  =============================================

The generator fits each segment by least squares to the midpoints of the
address runs that share an offset, rounds the coefficients, and then
searches c0 and c1 nearby for the smallest worst error, with the Horner
steps computed exactly as the core does them. It accepts only coefficients
for which the slope and y stay non-negative at every offset, whether or not
an address reaches it, and the core asserts this on its stage 1 registers.
The worst error over every address is 0.965 LSB of 2^-11, in the first
segment of octave 3.

We keep the coefficients in two case tables, one for c0 and one for c1
and c2, so that neither is inferred as a ROM above the 4,096 bits that the
synthesis flow accepts without a RAM macro.

Scaling
-------

The scale is split once for all samples into a 10-bit mantissa m and an
exponent e, and both are registered with a bias term:

.. code-block:: text

   e    = leading zeros of scale (15 for scale 0 or 1)
   m    = min(1023, round((scale << e) / 64))       round half up
   bias = ((popcount(m) << 11) - m) >> 1  +  (1 << (8 + e))

so that scale is m * 2^(6-e) up to the rounding of m. Each sample then
computes

.. code-block:: text

   product = bias + Q(magnitude, m)
   rounded = product[24:9] >> e
   noise   = sign ? -rounded : rounded

Q(magnitude, m) is the product summed without the partial products
magnitude[i] * m[j] for which i + j < 11. The first part of the bias is
their mean value when the magnitude bits are equally likely 0 or 1, and
the second part rounds the shift half up. The largest result is 25,935, so
the output never leaves 16 bits and no saturation stage is needed.

Widths
------

Two targets set every width. Each segment must lie within one LSB
(2^-11) of ``norm.ppf``, and the sample variance within 1% of the
programmed value.
We took the smallest table widths that meet the first, and gave the scale
stage a small share of the second.

The table widths come from the generator. With the other widths held, a
step down in any one of them breaks the 1-LSB target:

=================  ======  ==========================================
Width              Chosen  With one bit less (or one column more
                           dropped)
=================  ======  ==========================================
offset t           11      1.136 LSB
t bits into c2     6       1.093 LSB
guard bits of y    1       1.357 LSB (no guard, c1 9 and c2 5 bits)
dropped columns    7       1.067 LSB (8 dropped)
c1, c2             10, 6   the largest coefficient does not fit
=================  ======  ==========================================

The magnitude has 14 bits, because the tail reaches 6.338 sigma and the
LSB is fixed at 2^-11 by the segment target. The offset is the widest
field. The steepest segment (the first of octave 0) spans 0.186 sigma, or
about 380 LSB, so with 11 offset bits the two ends of one offset's
address run are 0.19 LSB apart, and with 10 bits 0.37 LSB.

The scale stage works to the variance target. Its errors are relative to
the programmed deviation, so the product only needs a fixed number of
significant bits, which is why the scale is a mantissa and exponent:

- Rounding the scale to 10 significant bits changes the deviation by at
  most 2^-10 and the variance by at most 0.2% (0.19% at 0xFFFF, where m
  stops at 1023).
- The dropped columns of Q are worth at most 19,457 product units against
  a deviation of 2^11 * m, at least 2^20 units, so under 2% of the
  deviation, and the bias restores their mean. We compared the variance
  with exact rounding of magnitude times the rounded scale on 400,000
  model samples at 24 scales from 0x0040 to 0xFFFF, and the largest change
  was 0.11% (at 0x0880). With 12 dropped columns it was 0.31% (at 0x1000),
  because a single column was then left below the output LSB and the
  rounding was biased.
- The output rounding itself adds 1/12 LSB^2, which is 0.06% of the
  variance at K x sigma = 0.75 (12 LSB) and reaches 1% only below
  K x sigma = 0.18, where the 1/16 LLR output format cannot meet the
  target with any scale stage.

Pipeline
--------

Every stage advances at every clock edge, whether ``enable`` is high or
low, and ``enable`` only gates ``noise_valid``. Sample k of a stream is
therefore presented in the cycle after the (4 + k)-th edge that follows
the seed load. Holding the pipeline would cost a multiplexer on each of
the 180 or so registers of a sample, because the library has no enable
flip-flop. In the loopback the generator is enabled and seeded together
by a write to BIST_CTRL, so a beat meets the same samples either way.

=====  ===============================================================
Stage  Work
=====  ===============================================================
0      generator state, uniform as the XOR of its words
1      leading-zero count and normalizing shift
2      c1 and c2 read, c2 multiply, slope
3      c0 read, slope multiply, magnitude
4      scale multiply, shift, rounding and sign, ``noise`` register
=====  ===============================================================

After a seed load, ``noise_valid`` is raised in the sixth cycle, that is
after five clock edges, because the seeded state is dropped and four
stages follow it. After a reset it is raised one cycle later, because the
load of seed 0 takes the first edge. The split
scale (m, e and the bias) is registered at every clock edge, and stage 4
uses that register. A new ``scale`` therefore applies from the first
sample presented at an edge at least one cycle after the change.
The three multiplies each have a stage of their own.

Verification
------------

``make unit UNIT=pfc_gng`` replays vector files from the reference model
(``dv/model/gng_model.py``) on generators of 1, 4 and 32 lanes and compares
every sample bit for bit. The stimulus has random gaps in ``enable``, seed
loads with ``enable`` high and low and back to back, scale changes
including 0 and 0xFFFF, and a reset in mid-run with a stretch before the
next seed load. The vectors are written by
``python3 dv/model/gng_model.py`` into ``dv/tests/cases/gng``.

``dv/tests/test_gng.py``, run by ``make py-tests``, works on samples
captured from the 32-lane RTL with seed 0x1F2E3D4C and ``enable`` held
high. It fails when SciPy, the simulator or a capture is missing. Its
checks are:

- the committed table and vectors match their generators
- the model's uniforms match a separate taus88 written from L'Ecuyer's
  recurrences, and every single-bit change of a seed changes every stream
- the inverse-CDF core is driven with both ends of every run of addresses
  that share a segment and offset (294,912 addresses), and every segment is
  within 1 LSB of ``norm.ppf`` at each of them
- the address 0 gives at least 6 sigma
- the sample variance is within 1% of scale^2 at K x sigma of 0.75, 2, 8.5
  and 40 LLR units, with 10^6 samples each
- at K x sigma = 2, a KS test of the 10^6 samples against the normal
  convolved with the output rounding (samples dithered by a uniform over one
  LSB, fixed dither seed) gives p > 0.01
- at K x sigma = 2, no correlation between two streams, or between
  successive samples of one stream, reaches 0.05

Results
-------

The results below were measured by ``make py-tests``.

=====================================  ===================================
Check                                  Result
=====================================  ===================================
Worst segment error                    0.965 LSB (limit 1)
Largest magnitude, address 0           6.338 sigma
Largest captured sample (4 x 10^6)     4.833 sigma
Variance error at 0.75, 2, 8.5 and 40  +0.125%, +0.178%, +0.028%, +0.174%
KS test at 2 (10^6 samples)            D = 0.000887, p = 0.41
Largest stream or lag-1 correlation    0.032
=====================================  ===================================

Cells are ASAP7 standard cells after synthesis of ``pfc_syn_gng``, which
fixes the layout build's configuration (4 lanes, so 8 samples):

.. code-block:: sh

   syn/synth.sh pfc_syn_gng SYNTH_HIERARCHICAL=1

Slack is setup at WC and hold at BC, post-synthesis with an ideal clock.
The rows follow the design's steps. The first had a 14 x 16 scale
multiply, a full 12 x 11 slope multiply and 37-bit table entries. The
second added the truncated products, the floating-point scale stage and
the narrower table. The third runs the pipeline at every edge and drops
the reset of the generator states.

===================  =======  ==========  ==============  =============
Step                 Cells    Per sample  WC setup slack  BC hold slack
===================  =======  ==========  ==============  =============
first                37,247   4,656       +1,090.4 ps     +47.2 ps
second               28,154   3,519       +1,312.9 ps     +47.2 ps
third                25,857   3,232       +1,328.0 ps     +36.7 ps
===================  =======  ==========  ==============  =============

Of the 3,232 cells of a sample, 2,022 are the inverse-CDF core and 1,210
the uniform generator, the scale stage and the output register. The flow
gives the same count for the same RTL, but three runs with the same
inverse-CDF core and changes only in the seed load and reset gave between
14,912 and 16,176 cells for its eight copies, so differences of a few
percent are not resolved. The free-running pipeline alone, with the states
still reset, gave 25,752 cells. Dropping the state reset then took the
rest of the generator from 10,520 to 9,681 cells, while the unchanged cores
rose from 15,232 to 16,176.

Limitations
-----------

- A sample costs about 3,200 cells, against an aim of 2,500. Each part
  mapped alone by Yosys with the flow's ABC script (a side run, not a make
  target) gives about 700 cells for the coefficient table, 590 for the
  uniform generator, 300 for the leading-zero count and normalizing shift,
  and 760 for the slope and curvature multiplies with their subtracts
  (figures of the second step).
- The streams are taus88 sequences from states that differ by fixed masks.
  Because the generator is linear over GF(2), the XOR of two streams is the
  same sequence whatever the seed. That sequence is itself a taus88 stream,
  and we measure no correlation between streams, but they are not
  independent in a stronger sense.
- The tail ends at 6.338 sigma, and values beyond 6 sigma come only from
  the 4 smallest addresses of each sign.
