Numerics
========

The engine's arithmetic is fixed here to the bit, so that a reference model
written from this page agrees with the RTL on the support, the stop reason,
the iteration count, the final energy and every coefficient. The lanes work
in integers with one exponent per vector. Everything that needs dynamic
range (R, z, 1/R(k,k), energies, coefficients) is binary32. Together these
span far more than a 32-bit fixed-point word holds, since z and the
energies fall with the residual by many orders of magnitude over a job.
This is the dynamic-range argument of "A Single-Precision Compressive
Sensing Signal Reconstruction Engine on FPGAs", Section 4.2.

Notation
--------

- Complex values are pairs of integers or binary32 numbers. ``conj(a) * b``
  is ``(a.re*b.re + a.im*b.im) + j (a.re*b.im - a.im*b.re)`` and ``a * b``
  is ``(a.re*b.re - a.im*b.im) + j (a.re*b.im + a.im*b.re)``, both exact.
- ``rhu(x, s)`` rounds half up: ``(x + 2**(s-1)) >> s`` with an arithmetic
  shift for s > 0, and x for s = 0. Applied to a complex value it acts on
  each component.
- ``sat(x, w)`` clamps each component to ``[-2**(w-1), 2**(w-1) - 1]``.
- ``bitlen(x)`` of a non-negative integer is the number of bits needed to
  write it, zero for zero.
- ``f32(v, e)`` is the binary32 number nearest to ``v * 2**e`` (v an
  integer), ties to even, with gradual underflow. Every conversion from
  the lanes to binary32 uses it.
- ``fma(a, b, c)`` is the IEEE 754 fused multiply-add in binary32 with
  round to nearest even, gradual underflow, and the canonical quiet NaN
  ``0x7FC00000`` as every NaN result. ``mul(a, b)`` is ``fma(a, b, -0)``,
  which equals the correctly rounded product. Comparisons of binary32
  numbers are numeric.

Formats
-------

==========================  ===========  =====================================
quantity                    format       real value
==========================  ===========  =====================================
pilot y(m), dictionary      16-bit I/Q   integer times 2^-15
entry phi(m, n)
residual mantissa rm(m)     18-bit I/Q   rm(m) times 2^er, one exponent er
working column xi(m)        18-bit I/Q   xi(m) times 2^-16 (fixed)
Q entry q(j, m)             16-bit I/Q   q(j, m) times 2^-15
broadcast residual rb(m)    16-bit I/Q   rb(m) times 2^(er+2)
lane accumulator            40-bit I/Q   integer
adder-tree sum              48-bit I/Q   integer
lane coefficient            18-bit I/Q   see each step
R, z, 1/R(k,k), energies,   binary32     as stated
coefficients
==========================  ===========  =====================================

Lane multipliers are 18 by 18 bits signed. Dictionary and Q operands are
16-bit values sign-extended. Folds are invisible to the arithmetic, because
every sum below is an exact integer sum, whatever the order in which the lanes
and folds produce it.

The working column has a fixed exponent because its norm never exceeds
that of a dictionary column (about 1), and the pivot test keeps the smallest
accepted norm far above its resolution. The residual needs the block
exponent because its energy falls by many orders of magnitude over a job.

Job start
---------

The residual is loaded from the pilots, ``rm(m) = y(m)`` sign-extended to
18 bits, with ``er = -15``. The integer energy
``Emant = sum |rm(m)|^2`` over m < M gives ``E(0) = f32(Emant, 2*er)``.
If ``E(0) <= threshold`` the job stops with stop reason ENERGY, support
zero and iteration count zero. Otherwise the residual is renormalized as
below and the first atom search starts.

Renormalization
---------------

After every energy, with L = bitlen(Emant):

1. ``k = 0`` when L is zero, otherwise ``k = floor((34 - L) / 2)``
   (k is negative only when the pilots' energy is at or above 2^34).
2. ``k = min(k, er - ErMin)`` with ``ErMin = -60``, so every energy and
   z stays a normal binary32 number.
3. For k >= 0, ``rm(m) = rm(m) << k``. For k < 0,
   ``rm(m) = sat(rhu(rm(m), -k), 18)``.
4. ``er = er - k``.
5. The search shift is ``sh = max(0, ceil((L + 2k) / 2) - 3)`` when L is
   positive and 0 otherwise. It is 14 unless step 2 limited k.

Step 1 keeps ``Emant * 4^k`` below 2^34, so ``||rm|| < 2^17`` and no
component needs saturation after a left shift.

Atom search
-----------

The broadcast residual is ``rb(m) = sat(rhu(rm(m), 2), 16)``. For every
atom n < N the correlation is ``c(n) = sum over m < M of
conj(phi(m, n)) * rb(m)``, an exact integer that fits the 40-bit
accumulator. It is rounded for the square as ``cs(n) = sat(rhu(c(n), sh),
18)`` and its magnitude is ``mag(n) = cs.re^2 + cs.im^2``.

The selected atom is the unmasked atom with the largest magnitude, the
lowest index on a tie. The mask holds the atoms already in the support
and the atoms rejected by the pivot test during this job. When every atom
is masked the job stops with stop reason PIVOT_LIMIT. Atoms in the packed
last group go through the adder tree instead of the lane accumulators,
and their magnitude is the same number.

Orthogonalization
-----------------

Let n be the support size after this atom is accepted, and q(1) to q(n-1)
the Q columns of the atoms already in the support.

1. Column fetch: ``xi(m) = 2 * phi(m, i)`` for m < M, zero above.
2. MGS pass, for j = 1 to n-1 in order:
   ``P = sum conj(q(j, m)) * xi(m)``, ``c1(j) = sat(rhu(P, 15), 18)``,
   ``xi(m) = sat(xi(m) - rhu(c1(j) * q(j, m), 15), 18)`` for every m.
3. Reorthogonalization pass, once: every ``P2(j) = sum conj(q(j, m)) *
   xi(m)`` is taken from the column left by step 2, ``c2(j) =
   sat(rhu(P2(j), 15), 18)``, the lane accumulator forms ``A(m) = sum over
   j of c2(j) * q(j, m)`` exactly, and ``xi(m) = sat(xi(m) - rhu(A(m),
   15), 18)``.
4. ``R(j, n) = f32(c1(j) + c2(j), -16)`` per component, for j < n.

For n = 1 steps 2 to 4 are empty.

Pivot test and reciprocal square root
-------------------------------------

``S = sum |xi(m)|^2`` and ``s = f32(S, -32)``. The atom is rejected when
``s < pivot_threshold``: it joins the mask, the rejection count rises by
one, and the search repeats on the same residual. When the rejection
count exceeds the rejection limit the job stops with stop reason
PIVOT_LIMIT. The test counts every rejection, so a limit of 255 stops the
job at its 256th rejection, which the count reports as 255.

An accepted s is a positive normal number ``1.F * 2^E``. The reciprocal
square root is formed as follows.

1. For even E, ``mr = 1.F`` and ``h = E / 2``. For odd E, ``mr = 2 * 1.F``
   and ``h = (E - 1) / 2``. Both are exact binary32 numbers.
2. The seed is ``y = T(i) * 2^-8`` with ``i = 32 * (E odd) + F[22:18]`` and
   the table T below. ``T(i)`` is ``256 / sqrt(mid)`` rounded to the
   nearest integer, where mid is the midpoint of the interval of mr that
   the index covers.
3. Two Newton steps, each exactly:
   ``a = mul(y, y)``, ``b = fma(-mr, a, 1.0)``, ``c = y * 0.5`` (exact),
   ``y = fma(c, b, y)``.
4. ``rs = y * 2^-h`` (exact).

The unit keeps ``rs`` as 1/R(n, n).

======  ==========================================================================
i       T(i)
======  ==========================================================================
0-15    254 250 247 243 240 236 233 230 228 225 222 220 217 215 212 210
16-31   208 206 204 202 200 198 196 194 193 191 189 188 186 185 183 182
32-47   180 177 174 172 169 167 165 163 161 159 157 155 154 152 150 149
48-63   147 146 144 143 141 140 139 137 136 135 134 133 132 131 130 129
======  ==========================================================================

Q column and residual update
----------------------------

The scale goes to the lanes as an 18-bit mantissa. With rs = ``1.G *
2^Er``, ``rsm = rhu(1.G * 2^23, 7)``. If rsm equals 2^17 it becomes 2^16
and Er rises by one. The shift is ``t = 17 - Er``. It lies between 1 and
18 for unit-norm columns, and between 1 and 23 for any column (see the end
of this page).

1. ``q(n, m) = sat(rhu(xi(m) * rsm, t), 16)`` per component, written to
   the Q store.
2. ``Z = sum conj(q(n, m)) * rm(m)`` and ``zc = sat(rhu(Z, 15), 18)``.
3. ``rm(m) = sat(rm(m) - rhu(zc * q(n, m), 15), 18)`` for every m < M.
4. ``z(n) = f32(zc, er)`` per component, and the atom enters the support
   at position n.

Energy and stop tests
---------------------

``Emant = sum |rm(m)|^2`` and ``E(n) = f32(Emant, 2*er)``. The tests run
in this order, and the first that holds decides:

1. ``E(n) > E(n-1)``: the atom of this iteration is dropped, the support
   is n - 1, the reported energy is E(n-1), and the stop reason is
   STALLED.
2. ``E(n) <= threshold``: ENERGY.
3. n equals K: K_REACHED.
4. ``E(n) >= fma(-rho, E(n-1), E(n-1))``: STALLED, and the atom stays.

Otherwise the residual is renormalized and the next search starts. The
reported energy is that of the last atom kept, so it never rises within a
job.

Back substitution
-----------------

With support size S, R x = z is solved in binary32 in column order.
``acc(k)`` starts at z(k) for every k. For k = S down to 1:

1. ``x(k) = (mul(acc(k).re, rs(k)), mul(acc(k).im, rs(k)))``.
2. For every i < k, in exactly this order per component:
   ``acc(i).re = fma(-R(i,k).re, x(k).re, acc(i).re)``,
   ``acc(i).re = fma(R(i,k).im, x(k).im, acc(i).re)``,
   ``acc(i).im = fma(-R(i,k).re, x(k).im, acc(i).im)``,
   ``acc(i).im = fma(-R(i,k).im, x(k).re, acc(i).im)``.

The coefficients x are in the pilots' units, so y is close to the sum of
x(k) times column i(k), with y and the columns read as Q1.15 fractions.

Counts
------

- The iteration count is the number of atom searches run, including
  searches whose atom was rejected or dropped and a search that found
  every atom masked.
- The rejection count is the number of pivot rejections.
- Both counts saturate at 255.
- Support entries are listed in selection order.

Reference bounds
----------------

The reference model follows this page operation by operation, so support,
stop reason, counts, final energy and coefficients must all match the RTL
bit for bit. The scoreboard of ``make test`` compares every job of every
test this way. Against double-precision OMP on the same data, the engine's
accuracy is measured rather than bounded, by the targets in the README.
For noisy channels the figure of merit is the LS crossing point of the
thesis "VLSI Architectures for Compressive Sensing and Sparse Signal
Recovery", Section 2.5, the SNR up to which the sparse estimate has a
lower error than a plain least-squares estimate.

For unit-norm dictionary columns, the columns of Q stay orthonormal to
within ``|q(i)^H q(j) - delta(i,j)| <= 2^-9`` (q read as Q1.15 fractions)
while the pivot threshold is at least 2^-10, its reset value. The
testbench reads Q back after every job, compares it with the model, and
checks that bound on every job run at a threshold of 2^-10 or more. The
worst case was measured on the reference model only, with near-parallel
stress columns (``make study``). The same run also tries a pivot
threshold of 2^-12, where those columns reach about 2^-8.4.

Columns that are not unit-norm
------------------------------

The interface requires unit-norm columns, and the engine does not check
them. A column of another norm is still computed exactly as this page
defines, so the model and the RTL agree on it bit for bit.

The lane coefficients c1 and c2 have 16 fraction bits in 18, so a
projection of magnitude 2 or more saturates. A column of norm above 2 that
overlaps an earlier Q column is then only partly orthogonalized, and the
bound on Q above does not hold for it.

The Q scale shift lies between 1 and 23 for every job of legal shape, and
a job can reach 23. We bound it from the widths above:

- Every component of xi is saturated to 18 bits, so ``S <= M * 2^35`` and
  ``s <= M * 2^3``, at most 2^11 at M = 256. An accepted s is positive,
  so S is at least 1 and s at least 2^-32.
- For s at most 2^11, ``1/sqrt(s)`` is at least ``1.41 * 2^-6``, far
  above any error of the seed and the Newton steps, so Er is at least -6
  and t at most 23. For s at least 2^-32, rs stays below 2^17 and t is at
  least 1. We also ran every binary32 s between these ends through the
  model's reciprocal square root and rounding of rsm. The shift runs
  from 1 to 23 and is 23 exactly from s = 1024.0079 (``0x44800041``) up,
  so a job needs M above 128 to reach it, and at M_MAX = 64 it stays
  within 22.
- A fetched column has components of at most 2^16, so s is at most 2M,
  which is 2^9 (t = 22) at M = 256. An MGS step subtracts a clamped copy
  of the column's projection on a Q column of norm 1, so it never raises
  S by more than its rounding. Only the reorthogonalization pass can take
  s to 2^10 and beyond.
- The reorthogonalization pass subtracts every ``c2(j) * q(j)`` at once.
  When Q is far from orthonormal, its Gram matrix has an eigenvalue far
  above 2, and that sum can be much larger than xi, which then grows
  until its components saturate.

The test ``qshift_reach`` reaches t = 23 at M = 256 and K = 32. Its 32
columns have norms of 10 to 14.2, and each repeats one pair of entries
down its rows, so all of them lie in the two-dimensional space of those
patterns. The 31 Q columns before the last pick then have a Gram matrix
with an eigenvalue of about 29. The last column leaves the
reorthogonalization pass with almost every component of xi saturated,
s = 1928.6 and t = 23, which the RTL applies and the model matches. A
search on the model over dictionaries of that kind found this case. The
lanes apply every shift from 1 to 23 without loss.
