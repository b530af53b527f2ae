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
``rst_n``        in     asynchronous reset, active low, acts as a seed
                        load of seed 0
``enable``       in     every generator and stage advances while high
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

   s1 = (seed ^ mask[i][0]) | 0x80000000
   s2 = (seed ^ mask[i][1]) | 0x40000000
   s3 = (seed ^ mask[i][2]) | 0x20000000

where the masks are random 32-bit constants of the generated package (64
streams). The forced bit keeps every component above its forbidden range
(below 2, 8 and 16), and it is a different bit in each component, so no two
seeds give the same streams. Each stream starts at an unrelated point of
the period, and the test checks that no two streams are correlated. Reset
loads seed 0.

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

   slope     = c1 - ((c2 * t[10:4]) >> 7)
   y         = c0 - ((slope * t) >> 11)
   magnitude = y >> 3

============  =====  ======  =============================================
Value         Bits   LSB     Range
============  =====  ======  =============================================
c0            17     2^-14   0 to 6.34
c1            12     2^-14   0 to 0.196
c2            8      2^-14   0 to 0.011
slope, y      12,17  2^-14   never negative
magnitude     14     2^-11   unit normal, 0 to 12,980 (6.338)
============  =====  ======  =============================================

The generator fits each segment by least squares to the midpoints of the
address runs that share an offset, rounds the coefficients, and then
searches c0 and c1 nearby for the smallest worst error. It accepts only
coefficients for which the slope and y stay non-negative at every offset,
whether or not an address reaches it, and the core asserts this on its
stage 1 registers. The worst error over every address is 0.754 LSB of
2^-11, in the first segment of octave 1.

We keep the coefficients in two case tables, one for c0 and one for c1
and c2, because a single table of 128 x 37 bits is inferred as a ROM
larger than the 4,096 bits that the synthesis flow accepts without a RAM
macro.

Scaling
-------

The output is

.. code-block:: text

   rounded = (magnitude * scale + 2^14) >> 15
   noise   = sign ? -rounded : rounded

with the magnitude in units of 2^-11 and the scale in units of 2^-8. The
largest magnitude code times the largest scale gives 25,960, so the
output never leaves 16 bits and no saturation stage is needed.

Pipeline
--------

Every stage is enabled by ``enable``, so with ``enable`` low the whole
generator holds and each sample is presented in exactly one enabled cycle.

=====  ===============================================================
Stage  Work
=====  ===============================================================
0      generator state, uniform as the XOR of its words
1      leading-zero count and normalizing shift
2      table read, c2 multiply, slope
3      slope multiply, magnitude
4      scale multiply, rounding and sign, ``noise`` register
=====  ===============================================================

After a reset or a seed load, ``noise_valid`` is raised in the sixth
enabled cycle, that is after five enabled clock edges, because the seeded
state is dropped and four stages follow it. ``seed_load`` takes priority
over ``enable`` and its cycle does not count. ``scale`` is sampled by
stage 4, so a new scale applies from the next presented sample. The two
multiplies of the core and the scale multiply each have a stage of their
own.

Verification
------------

``make unit UNIT=pfc_gng`` replays vector files from the reference model
(``dv/model/gng_model.py``) on generators of 1, 4 and 32 lanes and compares
every sample bit for bit. The stimulus has random gaps in ``enable``, seed
loads with ``enable`` high and low and back to back, scale changes
including 0 and 0xFFFF, and a reset in mid-run. The vectors are written by
``python3 dv/model/gng_model.py`` into ``dv/tests/cases/gng``.

``dv/tests/test_gng.py``, run by ``make py-tests``, works on samples
captured from the 32-lane RTL with seed 0x1F2E3D4C and ``enable`` held
high. It fails when SciPy, the simulator or a capture is missing. Its
checks are:

- the committed table and vectors match their generators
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
Worst segment error                    0.754 LSB (limit 1)
Largest magnitude, address 0           6.338 sigma
Largest captured sample (4 x 10^6)     4.750 sigma
Variance error at 0.75, 2, 8.5 and 40  +0.076%, +0.054%, +0.011%, +0.016%
KS test at 2 (10^6 samples)            D = 0.000538, p = 0.93
Largest stream or lag-1 correlation    0.027
=====================================  ===================================

Cell estimates are Yosys generic cells, from ``read_slang
--ignore-assertions`` of the four files, then ``synth -flatten`` and
``stat`` on ``pfc_gng`` with 4 and 32 lanes. No make target runs this.
They are not ASAP7 cells.

=================  ========  ===========
Build              Samples   Cells
=================  ========  ===========
4 lanes            8         34,004
32 lanes           64        270,800
=================  ========  ===========

Limitations
-----------

- A sample costs about 4,250 generic cells. Its uniform generator takes
  370, the inverse-CDF core 2,550 (of which 970 for the table and 1,040 for
  the two multiplies), and the scale multiply with rounding and sign 1,350.
  At 4 lanes the unit takes more than half of the 60,000-cell layout
  budget.
- The streams are taus88 sequences from states that differ by fixed masks.
  Because the generator is linear over GF(2), the XOR of two streams is the
  same sequence whatever the seed. That sequence is itself a taus88 stream,
  and we measure no correlation between streams, but they are not
  independent in a stronger sense.
- The tail ends at 6.338 sigma, and values beyond 6 sigma come only from
  the 4 smallest addresses of each sign.
