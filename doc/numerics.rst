Numerical specification
=======================

Every lane computes fused dot products. It decodes its operands into a
normalized internal form, multiplies them exactly, aligns each group of
products to the largest one within a fixed window, sums the group exactly and
adds the group sum to the accumulator with a single round-to-nearest-even. The
scheme follows the multiprecision dot product article of Imagination
Technologies presented at ARITH 2026, which reuses INT8 multipliers and adders
for FP8, FP16 and BF16 and bounds the rounding error by backward error
analysis. The rules below are complete. The reference model implements them
as written, the formal lane proof compares the lane with them, and the design
must match them bit for bit.

Operand formats
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 12 8 14 18 18 18

   * - Format
     - Fields (s, e, m)
     - Bias
     - Smallest subnormal
     - Largest finite
     - Infinity
     - NaN
   * - INT8
     - two's complement
     - 
     - 
     - 127
     - none
     - none
   * - E4M3
     - 1, 4, 3
     - 7
     - 2^-9
     - 448 (``0x7E``)
     - none
     - ``S.1111.111``
   * - E5M2
     - 1, 5, 2
     - 15
     - 2^-16
     - 57344 (``0x7B``)
     - ``S.11111.00``
     - ``S.11111.01/10/11``
   * - FP4 (E2M1)
     - 1, 2, 1
     - 1
     - 0.5
     - 6 (``0x7``)
     - none
     - none
   * - FP16
     - 1, 5, 10
     - 15
     - 2^-24
     - 65504
     - IEEE
     - IEEE
   * - BF16
     - 1, 8, 7
     - 127
     - 2^-133
     - about 3.39·10^38
     - IEEE
     - IEEE
   * - E8M0 scale
     - 0, 8, 0
     - 127
     - 
     - 2^127
     - none
     - ``0xFF``

MXE4M3, MXE5M2 and MXFP4 are E4M3, E5M2 and FP4 elements with one E8M0 scale
per block of 32 consecutive elements along K. A scale byte ``x`` other than
``0xFF`` stands for ``2^(x − 127)``.

Decoding
~~~~~~~~

Every nonzero finite floating-point element is decoded to a sign ``s``, an
unbounded exponent ``e`` and a significand ``1.f`` with an explicit leading
one and as many fraction bits as the format has mantissa bits, so that its
value is ``(−1)^s · 1.f · 2^e``. A subnormal is normalized during decoding by
shifting its mantissa up until the leading one reaches the integer position
and lowering ``e`` by the same amount, which keeps all of its bits. For
example the E4M3 subnormal ``0x03`` (mantissa ``011``, value 3·2^-9) decodes
to ``1.100 · 2^-8``. Zeros, infinities and NaNs are flagged instead. INT8
elements stay two's complement integers.

Products
~~~~~~~~

The product of two nonzero finite elements has sign ``sa xor sb``, exponent
``E_i = ea + eb`` and significand ``P_i = 1.fa · 1.fb``, which lies in [1, 4)
and is exact with ``fa + fb`` fraction bits (6 for E4M3 × E4M3, 5 for mixed
FP8, 4 for E5M2 × E5M2, 2 for FP4, 20 for FP16 and 14 for BF16). A product is
zero when either element is zero.

Groups
------

The products of one lane are summed in groups of consecutive K indices:

* 32 terms for INT8 and the FP8 formats, so group ``g`` holds K indices
  ``32g`` to ``32g + 31`` and is exactly one MX block.
* 32 terms for FP4 and MXFP4 as well. One FP4 step covers 64 terms and forms
  two independent groups, each with its own window and its own scales.
* 8 terms for FP16 and BF16.

Elements past the end of K count as zeros. Groups never straddle a chunk.

INT8 groups
~~~~~~~~~~~

The group sum of INT8 elements is the exact integer ``Σ a_i·b_i``.

Floating-point groups
~~~~~~~~~~~~~~~~~~~~~

Zero products take no part in what follows. Let ``E`` be the largest ``E_i``
of the nonzero products of the group. The window has ``W`` bits, 16 for FP8
and FP4 and 32 for FP16 and BF16, and its top bit has weight ``2^(E + 1)``,
because every product significand is below 4. Its last place therefore has
weight ``u = 2^(E + 2 − W)``.

Each nonzero product is converted to an integer number of window places by
truncating its magnitude toward zero::

    T_i = floor( P_i · 2^(E_i) / u )

and the group sum is the exact signed integer ``S = Σ (−1)^(s_i) · T_i``. The
32-bit window of FP16 and BF16 is summed as two 16-bit halves on the same
adder tree and joined afterwards, which gives exactly the same ``S``. The
largest product always fits the window without loss, and a smaller product
loses bits only if ``E_i < E − (W − 2 − f)``, where ``f`` is the number of
fraction bits of the product. For E4M3 × E4M3 that means a product more than
8 binades below the largest. FP4 products span at most 6 binades, so FP4 and
MXFP4 group sums are always exact.

MX scales are applied to the whole group. With scale bytes ``xa`` and ``xb``
of the A and B blocks, the value of the group is::

    G = S · u · 2^(xa − 127 + xb − 127)

``S`` needs at most 22 bits with sign for 32 terms in a 16-bit window and 36
bits with sign for 8 terms in a 32-bit window.

Special values
~~~~~~~~~~~~~~

The group is special, and its window sum is not used, in these cases, taken
in order:

#. If either scale byte is ``0xFF``, the group is NaN, even if every element
   is zero.
#. If any product has a NaN operand or is an infinity times a zero, the group
   is NaN.
#. If there are products of +∞ and of −∞, the group is NaN.
#. Otherwise any infinite product makes the group that infinity, with the sign
   of the product.

A zero element never hides an infinity or NaN in the other operand, so the
product of E5M2 ``0x7C`` (+∞) and zero makes the group NaN.

Accumulation
------------

Every output element has one accumulator in INT32, FP32 or FP16. It starts
from zero (``+0`` in floating point), from the column's bias or from the prior
C value. An FP32 bias is rounded to nearest even into FP16 for FP16
accumulation. The group sums of the element then join the accumulator one at a
time in increasing K order. In FP4 the lower-K group of a step joins first and
the second group joins the rounded result.

INT32 accumulation adds each INT8 group sum modulo 2^32, so the result is the
exact sum modulo 2^32 whatever the grouping.

For FP32 and FP16 accumulation each group is added as follows:

#. A group sum that is exactly zero (``S = 0`` and not special) leaves the
   accumulator unchanged, including the sign of a zero and the payload of a
   NaN. This is also the case for a group whose products are all zero, which
   makes zero skipping exact.
#. If the accumulator or the group is NaN, or one is +∞ and the other −∞, the
   result is the canonical NaN.
#. If either is infinite, the result is that infinity.
#. Otherwise the exact value ``acc + G`` is rounded once to nearest, ties to
   even, into the accumulator format with IEEE subnormals. A result beyond the
   largest finite value after rounding becomes ±∞. An exact sum of zero gives
   ``+0``, and a nonzero exact sum that rounds to zero keeps its sign.

There is no intermediate rounding between the group sum and the accumulator,
also not for FP16 accumulation. The canonical NaN is ``0x7FC00000`` in FP32
and ``0x7E00`` in FP16.

Post-processing
---------------

Post-processing works on each accumulator value with the parameters of its
column. INT32 and INT8 output are defined for INT32 accumulation only, and
floating-point output for every accumulation. The column's bias enters only as
the accumulator start value, so it is added before the output scale.

INT32 output
~~~~~~~~~~~~

The accumulator value is stored unchanged. No activation is applied.

INT8 output
~~~~~~~~~~~

With the column's signed 32-bit ``mult`` and 6-bit ``shift``::

    p = acc · mult                          exact, fits 64 bits signed
    y = round_half_even( p / 2^shift )
    y = max(y, 0)                           ReLU
    y = min(max(y, clamp_lo), clamp_hi)     clamp, bounds signed 8-bit
    q = min(max(y, −128), 127)

For example with ``mult = 0x40000000`` and ``shift = 33`` the accumulator
values 1000, 1004 and 1012 give 125, 126 (125.5 rounds to even) and 126
(126.5 rounds to even). If ``clamp_lo`` is above ``clamp_hi`` the clamp
returns ``clamp_hi``.

Floating-point output
~~~~~~~~~~~~~~~~~~~~~

#. The accumulator value ``v`` (an exact integer, an FP32 or an FP16 value) is
   multiplied by the column's FP32 ``scale`` and the exact product is rounded
   once to FP32, nearest even, with IEEE subnormals, overflow and specials.
   A scale of 1.0 leaves an FP32 value unchanged.
#. The activation is applied in FP32, with the job's FP32 clamp bounds
   ``clamp_lo_f`` and ``clamp_hi_f`` and its ``leaky_slope``. ReLU gives
   ``y`` if ``y > 0``, NaN if ``y`` is NaN and ``+0`` otherwise. Clamp gives
   ``clamp_lo_f`` if ``y < clamp_lo_f``, then ``clamp_hi_f`` if the result is
   above ``clamp_hi_f``, and leaves NaN alone. Leaky ReLU gives ``y`` if
   ``y ≥ 0`` or NaN, and otherwise ``y · leaky_slope`` rounded once to FP32.
#. The result is converted to the output format with one rounding to nearest
   even:

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - Output
     - Finite overflow
     - Infinity
     - NaN
   * - FP32
     - already FP32
     - kept
     - ``0x7FC00000``
   * - FP16
     - ±∞
     - kept
     - ``0x7E00``
   * - BF16
     - ±∞
     - kept
     - ``0x7FC0``
   * - E4M3
     - saturates to ±448
     - NaN
     - ``0x7F``
   * - E5M2
     - saturates to ±57344
     - kept (``0x7C``, ``0xFC``)
     - ``0x7E``

Saturation means that a finite value whose magnitude is at least the largest
finite value is stored as that value with its sign. Below it, normal rounding
applies, subnormals included, and a value that rounds to zero keeps its sign.
We saturate finite FP8 output because an inference result slightly outside
the FP8 range is far more useful clamped than turned into a NaN or an
infinity. E4M3 has no infinity, so an infinite result becomes NaN and the
overflow stays visible. E5M2 has an infinity and keeps it. Note that ml-dtypes
conversions do not saturate, so the Python checks clamp before converting.

MX output
~~~~~~~~~

MX output cuts each output row into blocks of 32 consecutive columns
(``32q`` to ``32q + 31``, the last block ending at column ``N − 1``). For one
block of activated FP32 values ``y_n``:

#. ``amax`` is the largest magnitude of the finite values of the block, or 0.
#. The shared exponent is ``X = floor(log2 amax) − emax``, clamped to
   [−127, 127], and ``X = −127`` when ``amax`` is 0. ``emax`` is 8 for
   MXE4M3, 15 for MXE5M2 and 2 for MXFP4. The scale byte is ``X + 127``.
#. Each element is ``y_n / 2^X`` (exact) converted to the element format with
   the rules of the table above. FP4 saturates finite overflow to ±6.

For MXE4M3 and MXE5M2 an infinite or NaN value is encoded in its own element
as in the table, and the scale is taken from the finite values. FP4 has no
special encodings, so a block of MXFP4 output that holds an infinity or a NaN
gets the scale byte ``0xFF`` and all of its elements are stored as ``0x0``.

The floor rule can saturate. A block of MXE4M3 whose largest value is 1000
gets ``X = 9 − 8 = 1`` (scale byte 128), and 1000/2 = 500 saturates to 448, so
the stored value is 896.

Error bound
-----------

Apart from special values and overflow, two things separate the stored
accumulator from the exact value ``c + Σ a_k·b_k``: the truncation inside each
group and the rounding of each group into the accumulator. We bound both by
backward error analysis.

Within group ``g`` with ``n_g`` nonzero products ``t_i`` (MX scales included),
window place ``u_g`` and largest product magnitude ``M_g``, each product loses
less than one window place, always toward zero, and the largest loses
nothing. The computed group sum is therefore the exact sum of perturbed
products::

    G_g = Σ (t_i − ε_i),   0 ≤ ε_i·sign(t_i) < u_g,   ε = 0 for the largest
    |G_g − Σ t_i| < (n_g − 1) · u_g ≤ (n_g − 1) · 2^(2 − W) · M_g

because ``M_g ≥ 2^(E_g)`` times the scales. For 32 FP8 or FP4 terms the factor
is ``31 · 2^-14 ≈ 1.89·10^-3``, and for 8 FP16 or BF16 terms it is
``7 · 2^-30 ≈ 6.5·10^-9``. For FP4 the truncation is zero.

The accumulator adds ``G`` groups by recursive summation with one rounding
each. With unit roundoff ``μ`` (2^-24 for FP32, 2^-11 for FP16), the underflow
quantum ``η`` (2^-150 for FP32, 2^-25 for FP16) and ``γ_m = mμ / (1 − mμ)``,
the stored value is::

    D = c·(1 + θ_0) + Σ_g G_g·(1 + θ_g) + ζ,   |θ_g| ≤ γ_G,   |ζ| ≤ G·η

Together the forward bound on one accumulator value is::

    |D − (c + Σ a_k·b_k)| ≤ Σ_g (n_g − 1)·u_g + γ_G·(|c| + Σ_g |G_g|) + G·η

and since ``|G_g| ≤ Σ |t_i|``, a simpler form is
``(31·2^(2−W) + γ_G)·(|c| + Σ |a_k·b_k|) + G·η`` for 32-term groups (7 in
place of 31 for 16-bit formats). The bound holds when no partial sum overflows
and no special value occurs. It covers the accumulator. The output scale and
the output conversion each add one rounding of their own format.

.. list-table:: Worked bounds (relative to ``|c| + Σ |a_k·b_k|``)
   :header-rows: 1
   :widths: 34 10 10 23 23

   * - Job
     - K
     - Groups
     - Truncation
     - Accumulation ``γ_G``
   * - FP8, FP32 accumulation (one shipped chunk)
     - 256
     - 8
     - 1.89·10^-3
     - 4.77·10^-7
   * - FP8, FP32 accumulation
     - 1024
     - 32
     - 1.89·10^-3
     - 1.91·10^-6
   * - FP8, FP16 accumulation
     - 1024
     - 32
     - 1.89·10^-3
     - 1.59·10^-2
   * - MXFP4, FP32 accumulation
     - 1024
     - 32
     - 0
     - 1.91·10^-6
   * - FP16 or BF16, FP32 accumulation
     - 1024
     - 128
     - 6.5·10^-9
     - 7.63·10^-6
   * - INT8, INT32 accumulation
     - any
     - 
     - 0
     - 0 (modulo 2^32)

The truncation term is a worst case that needs 31 small products just below
one window place each. It is far below the quantization step of the FP8
inputs themselves (2^-4 relative for E4M3).

Worked examples
---------------

Truncation near the bound (E4M3 × E4M3, FP32 accumulation, start value
``+0``). Term 0 is ``0x7E × 0x7E`` = 448 · 448 = 200704 = 1.53125·2^17, with
``E = 16``, so the window place is ``u = 2^(16+2−16) = 4``. Terms 1 to 31 are
``0x3F × 0x40`` = 1.875 · 2 = 3.75 each. Each of them is 0.9375 places and
truncates to 0, so ``S = 50176`` places and the group sum is 200704. The exact
sum is 200820.25, and the error of 116.25 is within the bound of 31 · 4 = 124.
The accumulator holds ``0x48440000`` (200704.0).

Subnormal next to a large product. ``0x03 × 0x7A`` is 3·2^-9 · 320 = 1.875,
where the subnormal decodes to ``1.100 · 2^-8`` and the product is
``1.111 · 2^0`` with every bit kept. In a group whose largest product is
``0x58 × 0x58`` = 256 (``E = 8``, ``u = 2^-6``) it is 120 places and is summed
exactly, giving 257.875. In a group with ``0x7E × 0x7E`` (``u = 4``) it
truncates to 0 and the group sum is 200704.

Near-total cancellation where truncated bits decide the sign. The group holds
``0x58 × 0x58`` = +256, ``0xD8 × 0x58`` = −256, four products
``0x1E × 0x20`` = 0.109375 · 0.125 = +0.013671875 and ``0xA8 × 0x20`` =
−0.25 · 0.125 = −0.03125, and 25 zero terms. ``E = 8`` and ``u = 2^-6``. Each
small positive product is 0.875 places and truncates to 0, while the negative
one is exactly −2 places. The exact sum is +0.0234375, and the group sum is
−0.03125, so the sign is decided by the truncated bits. The error of 0.0546875
is within the bound of 6 · 2^-6 = 0.09375. If the negative product is replaced
by a zero, the group sum is exactly zero and the accumulator keeps its value
and its sign, even though the exact sum is +0.0546875.

Two MXFP4 groups in one step. Group 0 (K 0 to 31) holds 32 products 1.0 · 1.0
with both scales 127. Group 1 (K 32 to 63) holds one product 1.0 · 1.0 and 31
zeros, with the A scale 147 (2^20). Group 0 joins first and gives 32. Group 1
then gives 2^20 + 32 = 1048608, which FP32 holds exactly. Had the step been
one 64-term window with the scales folded into the exponents, the window place
would be 2^6 and every product of group 0 would have been lost.

Specials. An E5M2 ``0x7C`` (+∞) times an E5M2 zero makes its group NaN, so the
FP32 accumulator becomes ``0x7FC00000`` and stays NaN. An MXE4M3 block whose
scale byte is ``0xFF`` makes its group NaN even if all 32 of its elements are
zero. An E4M3 NaN (``0x7F`` or ``0xFF``) makes its group NaN.

FP16 accumulator overflow against FP8 output saturation. An FP16 accumulator
at 65504 (``0x7BFF``) receives a group sum of 16. The exact value 65520 lies
halfway between 65504 and 2^16, and ties to even round up to 2^16, which
overflows, so the accumulator becomes +∞ (``0x7C00``). With a scale of 1.0,
E4M3 output stores NaN (``0x7F``) and E5M2 output stores +∞ (``0x7C``). Had the
accumulator stayed at 65504, E4M3 output would store 448 (``0x7E``) and E5M2
would store 57344 (``0x7B``).
