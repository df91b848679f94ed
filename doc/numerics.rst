.. ============================================================================
.. numerics.rst : bit-exact arithmetic of binning and rendering
.. ============================================================================

============
7 Numerics
============

Every rule in this chapter is exact. The rasterizer, depth, blend and
load/store units implement it bit for bit, and the reference model computes
the same values, so an image or a byte count that differs in one bit is a
failure. Integers are exact and unbounded unless a width is given. ``>>>``
is an arithmetic shift right, which rounds towards minus infinity.

7.1 Coordinates and Edge Functions
==================================

Vertex coordinates are 24-bit two's complement 16.8 fixed point, so one unit
is 1/256 pixel. Sample positions are programmed per pass on a 1/16-pixel grid.
Sample ``s`` has the offsets ``sx`` and ``sy`` (``sample_pos_t``, 0 to 15)
from the top-left corner of its pixel, and sample ``s`` of pixel ``(x, y)``
lies at

.. code-block:: text

   X = 256*x + 16*sx
   Y = 256*y + 16*sy

in 1/256-pixel units. With S samples per pixel, samples ``0 .. S-1`` are used.

Signed area
-----------

For input vertices ``v0``, ``v1`` and ``v2`` the doubled signed area is

.. code-block:: text

   area = (x1 - x0)*(y2 - y0) - (x2 - x0)*(y1 - y0)

in units of 2^-16 square pixel. With y pointing down, ``area > 0`` is a
clockwise triangle on the screen and ``area < 0`` a counter-clockwise one.
The triangle is culled as shown in the table below.

.. table:: Culling

   =========  ==========================
   Cull mode  Culled when
   =========  ==========================
   any        ``area == 0``
   CULL_NONE  never otherwise
   CULL_CW    ``area > 0``
   CULL_CCW   ``area < 0``
   =========  ==========================

The front face is the clockwise one when ``front_ccw`` is 0 and the
counter-clockwise one when it is 1. A triangle that is not front-facing is
back-facing (``back_face``) and uses the back stencil state.

Edge functions
--------------

Edge 0 runs from ``v1`` to ``v2``, edge 1 from ``v2`` to ``v0`` and edge 2
from ``v0`` to ``v1``. For edge ``k`` from ``va`` to ``vb`` and
``sgn = +1`` when ``area > 0`` and ``-1`` when ``area < 0``:

.. code-block:: text

   A_k = sgn * (ya - yb)
   B_k = sgn * (xb - xa)
   E_k(X, Y) = A_k*(X - xa) + B_k*(Y - ya)

``E_k`` is an exact integer in units of 2^-16 square pixel. The factor
``sgn`` normalizes the orientation, so every ``E_k`` is positive inside the
triangle for both windings (equivalently, ``v1`` and ``v2`` are exchanged
when ``area < 0``).

Fill rule
---------

Edge ``k`` is inclusive when it is a top edge or a left edge. In normalized
terms that is ``A_k > 0``, or ``A_k == 0`` and ``B_k > 0``. In terms of the
input direction ``dx = xb - xa`` and ``dy = yb - ya`` the edges are as listed
in the table below.

.. table:: Top and left edges

   ==============  ==========================  =============
   Winding         Top edge                    Left edge
   ==============  ==========================  =============
   ``area > 0``    ``dy == 0`` and ``dx > 0``  ``dy < 0``
   ``area < 0``    ``dy == 0`` and ``dx < 0``  ``dy > 0``
   ==============  ==========================  =============

A sample is covered when every edge gives ``E_k > 0``, or ``E_k == 0`` on an
inclusive edge, and its pixel lies inside the frame and, with ``scissor_en``
set, inside the scissor rectangle. Two triangles that share an edge therefore
never both cover a sample on it.

7.2 Clipping and Binning
========================

Clip rectangle
--------------

The clip rectangle in pixels is ``[cx0, cx1) x [cy0, cy1)``, with
``cx0 = 0``, ``cx1 = width``, ``cy0 = 0`` and ``cy1 = height``. With
``scissor_en`` set, ``cx0 = max(0, scissor_x0)``, ``cx1 = min(width,
scissor_x1)`` and likewise for y. The scissor maximum is exclusive.

Bounding box
------------

A sample of pixel ``x`` lies between ``256*x`` and ``256*x + 240``, so the
box below holds every pixel that can have a covered sample:

.. code-block:: text

   px0 = max(cx0,     min(x0, x1, x2) >>> 8)
   px1 = min(cx1 - 1, max(x0, x1, x2) >>> 8)
   py0 = max(cy0,     min(y0, y1, y2) >>> 8)
   py1 = min(cy1 - 1, max(y0, y1, y2) >>> 8)

A triangle with ``px0 > px1`` or ``py0 > py1`` is culled. The tile range of
a triangle is ``tx = px0/tw .. px1/tw`` and ``ty = py0/th .. py1/th``
inclusive, for a tile of ``tw`` by ``th`` pixels.

Tile test
---------

Tile ``(tx, ty)`` is the closed rectangle

.. code-block:: text

   256*tw*tx <= X <= 256*tw*(tx + 1)
   256*th*ty <= Y <= 256*th*(ty + 1)

For each edge the test corner is the right side when ``A_k > 0`` and the
left side otherwise, and the bottom when ``B_k > 0`` and the top otherwise.
The tile passes edge ``k`` when ``E_k`` at its test corner is at least 0.
A triangle that is not culled is binned into exactly the tiles of its tile
range that pass all three edges.

With the bounding box, the corner tests form a separating-axis test of the
closed triangle against the closed rectangle. The rule is conservative,
because a covered sample lies in its tile's rectangle with every
``E_k >= 0``. A coarse walk over blocks of 4x4 tiles
must give the same set of tiles. A block whose corner test fails an edge
holds no passing tile, and a block that has the minimum corner at or above 0
for all three edges holds only passing tiles.

The tile rectangle is never clipped to the frame or scissor, because the
bounding box already limits the tile range. A tile in the last column or row
is binned by the same rule even when part of it lies outside the frame, and
its pixels outside the frame are never covered, loaded or stored.

7.3 Binary32 Arithmetic
=======================

Binary32 operations are ``fadd`` and ``fmul``, each a separate unit. No
operation is fused. Every operation follows the steps below.

1. A subnormal input is replaced by zero of the same sign.
2. If an input is a NaN, the result is the canonical quiet NaN
   ``0x7fc00000``. An invalid operation (``inf - inf`` in ``fadd``,
   ``0 * inf`` in ``fmul``) gives the same NaN.
3. An infinite input gives the IEEE 754 infinite result.
4. Otherwise the exact result is rounded to 24 significant bits, to nearest
   with ties to even, with an unbounded exponent.
5. A rounded magnitude of 2^128 or more gives infinity of the result's sign.
   A rounded magnitude below 2^-126 gives zero of the result's sign.

The sign of a zero result is as in IEEE 754 under round to nearest: an exact
zero sum of operands with opposite signs is ``+0``, ``(-0) + (-0)`` is
``-0``, and a product takes the exclusive-or of the input signs. A flushed
result keeps the sign of the exact result. Negation (``-x``) flips bit 31
and is not an operation, so it neither flushes nor canonicalizes.

``i2f(n)`` converts a signed integer to binary32 with round to nearest even.
It is exact for ``|n| <= 2^24``. ``rint(x)`` rounds a finite binary32 value
to an integer with ties to even.

``min(a, b)`` and ``max(a, b)`` flush subnormal inputs, give the canonical
NaN if either input is a NaN, and otherwise order the values numerically
with ``-0`` below ``+0``.

7.4 Depth Plane
===============

The depth plane of a triangle is formed from the vertices in input order
(not the normalized order) with the sequence below. The differences of
x and y are exact integers in 1/256-pixel units, ``area`` is the signed area
of section 7.1, and ``256.0`` is ``0x43800000``.

.. code-block:: text

   dx1 = x1 - x0          dy1 = y1 - y0
   dx2 = x2 - x0          dy2 = y2 - y0

   dz1 = fadd(z1, -z0)
   dz2 = fadd(z2, -z0)

   na  = fadd(fmul(dz1, i2f(dy2)), -fmul(dz2, i2f(dy1)))
   nb  = fadd(fmul(dz2, i2f(dx1)), -fmul(dz1, i2f(dx2)))
   r   = recip(i2f(area))

   dzdx = fmul(fmul(na, r), 256.0)
   dzdy = fmul(fmul(nb, r), 256.0)

The plane (``depth_plane_t``) holds ``z0`` (vertex 0's z unchanged),
``dzdx``, ``dzdy`` (per pixel) and vertex 0's fixed-point ``x0`` and ``y0``.
``i2f(area)`` rounds the 50-bit area, and the other ``i2f`` are exact.

Reciprocal
----------

``d = i2f(area)`` is a normal, nonzero binary32 value with sign ``s``,
biased exponent ``e`` (between 127 and 176) and mantissa ``m[22:0]``. The
seed is built from a constant table of 128 entries indexed by ``i = m[22:16]``:

.. code-block:: text

   T[i] = floor((2^19 + 257 + 2*i) / (2*(257 + 2*i)))
   y0   = { s, 8'(253 - e), 9'(T[i] - 512), 14'b0 }

``T[i]`` is ``2^18 / (257 + 2*i)`` rounded to the nearest integer (the
quotient never ends in one half) and lies between 513 (``i = 127``) and 1020
(``i = 0``), so ``y0`` approximates ``1/d`` to about 2^-8. Two Newton-Raphson
steps follow, and ``2.0`` is ``0x40000000``:

.. code-block:: text

   t1 = fmul(d, y0)     u1 = fadd(2.0, -t1)     y1 = fmul(y0, u1)
   t2 = fmul(d, y1)     u2 = fadd(2.0, -t2)     y2 = fmul(y1, u2)

   recip(d) = y2

Depth at a sample
-----------------

For a sample at ``(X, Y)`` (section 7.1), ``ex = X - x0`` and ``ey = Y - y0``
are integers of magnitude below 2^24, so the conversion below is exact. The
scale ``2^-8`` is ``0x3b800000``.

.. code-block:: text

   fx = fmul(i2f(ex), 2^-8)
   fy = fmul(i2f(ey), 2^-8)
   z  = fadd(fadd(z0, fmul(dzdx, fx)), fmul(dzdy, fy))

The value does not depend on the tile or on the order in which samples are
evaluated.

7.5 Depth Formats and the Depth Test
====================================

The depth formats are converted from the sample depth ``z`` as shown in the
table below. ``clamp(z)`` gives ``+0`` for a NaN, ``-0`` or any negative
value, ``1.0`` for any value above 1.0, and ``z`` otherwise.

.. table:: Depth formats

   =======  ====================  ======================================
   Format   Stored bits           Value from ``z``
   =======  ====================  ======================================
   D16      15:0                  ``rint(fmul(clamp(z), 65535.0))``
   D24S8    23:0 (stencil 31:24)  ``rint(fmul(clamp(z), 16777215.0))``
   D32F     31:0                  ``z`` unchanged
   S8       7:0 (stencil only)    none
   =======  ====================  ======================================

The clear depth (``DESC_DS_CLEAR``, binary32) is converted by the same rule.
The depth and stencil parts of a D24S8 word take their own load and store
actions. A load of one part with a clear of the other reads the word and
replaces the cleared part, and a part under a don't-care load is undefined.

The test compares the new value with the stored one in the stored format:
D16 and D24 as unsigned integers and D32F as binary32 numbers, with
subnormal operands taken as zero, ``-0`` equal to ``+0``, and a NaN operand
failing every function except CMP_NOTEQUAL and CMP_ALWAYS. CMP_LESS passes
when ``new < stored``, and the other functions follow the same order of
operands. The depth test is performed only when ``depth_test`` is set and the
format holds depth, and otherwise it passes. The depth is written when the
sample passes both tests and ``depth_write`` and ``depth_test`` are both set.

Early and late mode
-------------------

In early mode the stencil and depth tests, and their writes, take place
before shading, for every covered sample in primitive order. A sample that
fails either test loses its coverage. A shader discard then removes only the
colour write of the pixel's remaining samples.

In late mode the tests take place after shading, in primitive order. The
samples of a discarded pixel are neither tested nor written. The remaining
covered samples are tested and written as in early mode, and only those that
pass get the colour write.

7.6 Stencil
===========

The stencil value is bits 31:24 of D24S8 or bits 7:0 of S8. The face state
(``front`` or ``back``) is chosen by the facing of section 7.1. With the
face's ``ref``, ``read_mask`` and function, the test passes when
``(ref & read_mask) FUNC (stored & read_mask)``, with ``ref`` on the left as
in the depth test. The stencil test is performed only when ``stencil_test``
is set and the format holds stencil, and otherwise it passes and no stencil
is written.

The stencil test runs first. The operation applied is ``fail_op`` when the
stencil test fails, ``zfail_op`` when it passes and the depth test fails, and
``zpass_op`` when both pass. The operations are listed in the table below,
on the 8-bit stored value ``st``.

.. table:: Stencil operations

   =============  ==========================
   Operation      Result
   =============  ==========================
   SOP_KEEP       ``st``
   SOP_ZERO       ``0``
   SOP_REPLACE    ``ref``
   SOP_INCR_SAT   ``min(st + 1, 255)``
   SOP_DECR_SAT   ``max(st - 1, 0)``
   SOP_INVERT     ``~st``
   SOP_INCR_WRAP  ``(st + 1) mod 256``
   SOP_DECR_WRAP  ``(st - 1) mod 256``
   =============  ==========================

The new value is ``(st & ~write_mask) | (result & write_mask)``. The
stencil clear value is ``DESC_DS_CONTROL[7:0]``.

7.7 Blending
============

Each channel ``c`` of a colour target is blended separately from the source
``Sc`` (the shader's binary32 colour), the destination ``Dc`` (the stored
sample converted to binary32 by section 7.8) and the constant ``Kc``
(``DESC_BLEND_CONST``). The RGB channels use ``src_rgb``, ``dst_rgb`` and
``op_rgb``, and alpha uses ``src_alpha``, ``dst_alpha`` and ``op_alpha``.
``1 - x`` is ``fadd(1.0, -x)``. The factors are listed in the table below
for the RGB channels and for alpha.

.. table:: Blend factors

   ========================  ==========================  =================
   Factor                    RGB channel ``c``           Alpha
   ========================  ==========================  =================
   BF_ZERO                   ``0.0``                     ``0.0``
   BF_ONE                    ``1.0``                     ``1.0``
   BF_SRC_COLOR              ``Sc``                      ``Sa``
   BF_ONE_MINUS_SRC_COLOR    ``1 - Sc``                  ``1 - Sa``
   BF_DST_COLOR              ``Dc``                      ``Da``
   BF_ONE_MINUS_DST_COLOR    ``1 - Dc``                  ``1 - Da``
   BF_SRC_ALPHA              ``Sa``                      ``Sa``
   BF_ONE_MINUS_SRC_ALPHA    ``1 - Sa``                  ``1 - Sa``
   BF_DST_ALPHA              ``Da``                      ``Da``
   BF_ONE_MINUS_DST_ALPHA    ``1 - Da``                  ``1 - Da``
   BF_CONST_COLOR            ``Kc``                      ``Ka``
   BF_ONE_MINUS_CONST_COLOR  ``1 - Kc``                  ``1 - Ka``
   BF_CONST_ALPHA            ``Ka``                      ``Ka``
   BF_ONE_MINUS_CONST_ALPHA  ``1 - Ka``                  ``1 - Ka``
   BF_SRC_ALPHA_SATURATE     ``min(Sa, 1 - Da)``         ``1.0``
   ========================  ==========================  =================

Factor code 15 is reserved. With the source factor ``F`` and the destination
factor ``G``, the operations are as listed in the table below.

.. table:: Blend operations

   ===========  ============================================
   Operation    Result
   ===========  ============================================
   BOP_ADD      ``fadd(fmul(Sc, F), fmul(Dc, G))``
   BOP_SUB      ``fadd(fmul(Sc, F), -fmul(Dc, G))``
   BOP_REV_SUB  ``fadd(fmul(Dc, G), -fmul(Sc, F))``
   BOP_MIN      ``min(Sc, Dc)``
   BOP_MAX      ``max(Sc, Dc)``
   ===========  ============================================

MIN and MAX ignore the factors. Codes 5 to 7 are reserved. With blending
disabled the result is ``Sc``. The result is converted to the target's format
by section 7.8, and only the channels set in the target's write mask are
written. The other channels, and every sample that is not covered, failed a
test or belongs to a discarded pixel, keep their stored bits.

7.8 Colour Formats
==================

The colour formats are laid out as shown in the table below. A pixel is
little-endian in memory, and a channel that the format lacks reads as 0.0
for G and B and 1.0 for alpha.

.. table:: Colour formats

   ========  =====  ======================================================
   Format    Bytes  Channels
   ========  =====  ======================================================
   RGBA8     4      R 7:0, G 15:8, B 23:16, A 31:24, unsigned normalized
   RGB10A2   4      R 9:0, G 19:10, B 29:20, A 31:30, unsigned normalized
   RGBA16F   8      R 15:0, G 31:16, B 47:32, A 63:48, binary16
   R32F      4      R 31:0, binary32
   ========  =====  ======================================================

Unsigned normalized channels
----------------------------

An n-bit code ``v`` reads as the binary32 value nearest to ``v / (2^n - 1)``.
A tie cannot occur. The exact value's binary expansion is ``v`` repeated
without end, so the hardware can form it by replicating the code and rounding.

A binary32 value ``x`` is written as ``rint(fmul(c, 2^n - 1))``, where ``c``
is ``+0`` for a NaN or any value below or equal to zero, 1.0 for any value
above 1.0, and ``x`` otherwise. For example ``0.5`` becomes 128 in RGBA8,
because ``127.5`` rounds to even.

Binary16 channels
-----------------

A binary16 channel reads as its exact binary32 value, except that a
subnormal reads as zero of the same sign and a NaN as ``0x7fc00000``.
A binary32 value is written by the steps below.

1. A subnormal input is taken as zero of the same sign.
2. A NaN gives ``0x7e00``, and an infinity the infinity of its sign.
3. Otherwise the value is rounded to 11 significant bits with ties to even
   and an unbounded exponent.
4. A rounded magnitude of 2^16 or more gives infinity, and one below 2^-14
   gives zero, each with the value's sign.

Binary32 channel
----------------

R32F reads with a subnormal taken as zero of the same sign and a NaN as
``0x7fc00000``, and is written unchanged.

Clear values
------------

``RT_CLEAR_LO`` and ``RT_CLEAR_HI`` hold the clear colour in the target's
memory format (the low word for 32-bit formats, bits 31:0 and 63:32 of the
pixel for RGBA16F). A clear writes those bits to every sample, whatever the
write mask.

7.9 Box Resolve
===============

A resolve converts every sample of a pixel to binary32 per channel by
section 7.8, sums them in the tree below, multiplies by ``1/S`` and converts
the result back. ``v0`` to ``v7`` are the samples in order.

.. table:: Resolve sums

   ===  ===========================================================
   S    Sum
   ===  ===========================================================
   1    ``v0``
   2    ``fadd(v0, v1)``
   4    ``fadd(fadd(v0, v1), fadd(v2, v3))``
   8    ``fadd(fadd(fadd(v0, v1), fadd(v2, v3)), fadd(fadd(v4, v5), fadd(v6, v7)))``
   ===  ===========================================================

The multiply is ``fmul(sum, 1/S)`` for every S, including ``fmul(v0, 1.0)``
at one sample. The resolved pixel is written at ``resolve_base + y *
resolve_pitch + x * bytes``. Depth and stencil have no resolve.

7.10 Render-Target Byte Count
=============================

The counters ``RT_RD`` and ``RT_WR`` count the bytes that load, reload,
store and resolve move, over every render since reset or since ``CTRL[1]``
cleared them. A render
(partial or final) of a tile moves, per attachment, the pixels of the tile
that lie inside the frame, row by row. Each in-frame row segment of a tile
is moved as one or more whole bursts of exactly its own bytes. A burst that
starts or ends inside a bus beat counts only the bytes of the segment, so no
overfetch is counted. A read counts every byte of the segment, and a write
counts the bytes whose strobes are set.

Tiles visited
-------------

A partial render at fence ``N`` visits the tiles into which a triangle with
sequence number ``M`` was binned, where ``M < N`` and ``M`` is at or above
the previous fence of the same pass (or any ``M`` before the first fence).
The final render visits every tile of the frame. Each visited tile is loaded
and then stored as shown in the table below. A tile's stored bit is set by
its first store in a partial render and stays set until the pass ends.

.. table:: Load and store per visit

   =======  ==========  ===================  ===================
   Render   Stored bit  Load                 Store
   =======  ==========  ===================  ===================
   partial  set         reload full samples  store full samples
   partial  clear       pass load action     store full samples
   final    set         reload full samples  pass store action
   final    clear       pass load action     pass store action
   =======  ==========  ===================  ===================

Bytes per visit
---------------

With ``P`` in-frame pixels in the visited tile and ``S`` samples, every
attachment moves the bytes listed in the table below. A colour target has
4 bytes per sample (8 for RGBA16F). D16 has 2, D24S8 and D32F have 4, and
S8 has 1.

.. table:: Bytes per attachment and visit

   ==================================  ===============  ====================
   Action                              Read             Written
   ==================================  ===============  ====================
   clear or don't-care load            0                none
   load or reload                      ``P*S*bytes``    none
   store, or full samples (partial)    none             ``P*S*bytes``
   resolve (final, colour only)        none             ``P*bytes``
   don't-care store                    none             0
   ==================================  ===============  ====================

D16 and D32F use the depth actions and S8 the stencil actions. D24S8 reads
the whole word (4 bytes per sample) when either of its actions loads, or on a
reload. A final store writes 4 bytes per sample when both actions store, 3
(bits 23:0) when only the depth store action is STORE_STORE, and 1
(bits 31:24) when only the stencil store action is. A resolve writes only
the single-sample image, and the multisample image is left unwritten.

7.11 Testbench Shading Function
===============================

The shader model of the testbench computes every colour with the function
below. The arithmetic is on unsigned 32-bit integers modulo 2^32.

.. code-block:: text

   mix32(h):
     h ^= h >> 16;  h *= 0x7feb352d
     h ^= h >> 15;  h *= 0x846ca68b
     h ^= h >> 16
     return h

For pixel ``(x, y)`` of a quad with pass identity ``p`` and sequence number
``s``, for target ``t``:

.. code-block:: text

   h1 = mix32((p << 24) ^ s)
   h2 = mix32(h1 ^ ((y << 16) | x))
   h3 = mix32(h2 ^ (t * 0x9e3779b9))

Channel ``c`` (0 R, 1 G, 2 B, 3 A) is ``((h3 >> (8*c)) & 0xff) / 256.0``,
which is an exact binary32 value. With ``+SHADE_ALPHA=0`` the alpha channel
is 1.0. With ``+SHADE_DISCARD=1`` the pixel is discarded when
``(mix32(h2 ^ 0x0d15ca4d) & 0xf) == 0``, the same for every target. The
shader returns one beat per colour target (one beat when the pass has none),
target 0 upwards, with ``last`` on the final beat and the same discard bits
on every beat.
