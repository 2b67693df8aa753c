Numerical specification
=======================

This document defines the fixed-point arithmetic of the detection chain
of both modes, from the words read from memory to the LLR bytes written back, so
that a reference model can reproduce every LLR bit for bit. The same
equations with every rounding and saturation removed define the
double-precision model. Arithmetic private to one unit is given in that
unit's own section under ``doc/units``, which this document lists where the
data passes through it.

Conventions
-----------

A value in format Qi.f is an integer V standing for V · 2^−f. Formats
below are named by width and fraction bits, for example "18 bits, 9
fraction".

``rnd_s(v)`` rounds an integer v at bit s, meaning floor((v + 2^(s−1)) /
2^s) for s ≥ 1, and v for s = 0. This is round half up, and it is
implemented as an add and an arithmetic shift right.

``sat_w(v)`` clamps v to [−(2^(w−1) − 1), 2^(w−1) − 1] for a signed result
and to [0, 2^w − 1] for an unsigned one. The signed range is symmetric, so a
saturated value can always be negated.

``lzc_n(x)`` is the number of leading zero bits of x in an n-bit field.

All other operations (add, subtract, multiply, shift left) are exact on
integers wide enough never to overflow.

Stream formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - type in ``aly_pkg``
     - format
     - meaning
   * - ỹ, H̃ (noise-normalized samples)
     - ``sample_t``
     - 18 bits signed, 9 fraction
     - y/σ and H/σ
   * - rotated RE, R entries
     - ``tri_t``
     - 20 bits signed, 9 fraction
     - Q1^H ỹ, R
   * - 1/R_ii
     - ``inv_t``
     - 18 bits unsigned, 17 fraction
     - reciprocal of a diagonal entry (R_ii ≥ 1)
   * - equalized estimate x̂
     - ``eq_t``
     - 18 bits signed, 14 fraction
     - W ỹ, in constellation units
   * - bias μ
     - ``bias_t``
     - 18 bits unsigned, 17 fraction
     - diagonal of W H
   * - gain
     - ``gain_t``
     - 18 bits unsigned, 8 fraction
     - 1/(1 − μ), that is 1 + SINR, saturating
   * - partial distance
     - ``dist_t``
     - 24 bits unsigned, 6 fraction
     - in noise-variance units, saturating
   * - PAM value
     - ``pam_t``
     - 5 bits signed
     - odd integer a in [−(P−1), P−1]
   * - LLR
     - ``llr_t``
     - 8 bits signed
     - [−127, 127]
   * - group inverse G^−1
     - ``ginv_item_t``
     - diagonal 25 bits unsigned, above it 26 bits signed, 24 fraction
     - one channel group of a DFT-spread job (`Whitening`_)
   * - LLR scale
     - ``scale_t``
     - 8 bits unsigned, 4 fraction
     - from the descriptor

Reciprocal square root
----------------------

``aly_rsqrt`` computes 1/√X for an unsigned 40-bit integer X. An input of
zero is treated as one. The input is normalized by an even shift, looked up
in a 96-entry table and refined by one Newton step.

1. z = lzc_40(X) rounded down to even, U = X · 2^z (40 bits), so that
   u = U / 2^38 lies in [1, 4).
2. idx = floor(U / 2^33) − 32, in [0, 95].
3. T = ROOT_TABLE[idx], where ROOT_TABLE[i] = round(2^16 / √((i + 32.5) / 32))
   with round half up. ``scripts/gen_tables.py`` generates the table.
4. a = floor(U / 2^22) (u with 16 fraction bits).
5. t = floor(T² / 2^16), p = floor(a · t / 2^16), r = 3 · 2^16 − p.
6. Y = min(floor(T · r / 2^17), 2^16).
7. E = 19 − z/2.

The result is 1/√X ≈ Y · 2^(−16−E), with Y in [2^15, 2^16]. The relative
error is below 2^−13 over the whole input range, which the unit test of
``aly_rsqrt`` checks exhaustively over the table index and randomly over X.

Reciprocal
----------

``aly_recip`` computes 1/X for an unsigned 32-bit integer X. An input of
zero is treated as one.

1. n = lzc_32(X), U = X · 2^n, so that u = U / 2^31 lies in [1, 2).
2. idx = floor(U / 2^25) − 64, in [0, 63].
3. T = RECIP_TABLE[idx], where RECIP_TABLE[i] = round(2^17 / ((i + 64.5) / 64)).
4. a = floor(U / 2^14) (u with 17 fraction bits).
5. p = floor(a · T / 2^17), r = 2^18 − p.
6. Y = min(floor(T · r / 2^17), 2^17).
7. E = 31 − n.

The result is 1/X ≈ Y · 2^(−17−E), with Y in [2^16 − 1, 2^17]. The relative
error is below 2^−13.

Input normalization
-------------------

``aly_rd`` scales every RE and channel sample of a symbol by 1/σ, so that
all later distances are in units of the noise variance. Per symbol, with
the header fields of ``interface.rst``:

1. The noise variance σ² = NOISE_MANT · 2^NOISE_EXP is compared with the
   NOISE_FLOOR register value F_MANT · 2^F_EXP, and the larger is kept as
   (m, e), the noise variance when the two are equal. A floor mantissa of
   zero counts as one. A noise mantissa of zero
   always loses, so a zeroed header takes the floor.
2. With p = e mod 2 (0 or 1, also for negative e) and e' = e − p, the
   rsqrt input is X = m · 2^p, giving (Y, E).
3. The shift for samples with exponent x (RE_EXP or CH_EXP) is
   s = x − e'/2 − E − 7.
4. Each 16-bit component v becomes sat_18(v · Y · 2^s) when s ≥ 0 and
   sat_18(rnd_(−s)(v · Y)) when s < 0.

This gives v · 2^x / σ with 9 fraction bits. Components of antennas beyond
NUM_ANTENNAS, and of layers beyond the job's layer count, are zero.

QAM mapping
-----------

Modulation follows 3GPP TS 38.211 Section 5.1 with unit average energy.
A layer's symbol is x = c_m (a_re + j a_im) with odd integers a, where
c_m = √(3 / (2(Mod − 1))) and Mod = 2^Qm. The real part carries the
even-numbered bits and the imaginary part the odd-numbered bits. For
Qm = 8,

  a_re = (1 − 2b0) (8 − (1 − 2b2) (4 − (1 − 2b4) (2 − (1 − 2b6)))),

and the shorter modulations drop the innermost factors in the same way
(QPSK is a_re = 1 − 2b0). The integer constants used for c_m are

.. list-table::
   :header-rows: 1

   * - modulation
     - P (points per dimension)
     - C_m = round(2^16 · c_m)
     - c_m²
   * - QPSK
     - 2
     - 46341
     - 1/2
   * - 16-QAM
     - 4
     - 20724
     - 1/10
   * - 64-QAM
     - 8
     - 10112
     - 1/42
   * - 256-QAM
     - 16
     - 5026
     - 1/170

``dv/tests`` checks this mapping against py3gpp's for every modulation.

Sorted QR decomposition
-----------------------

``aly_qr`` decomposes the augmented matrix [H̃; I] (R + L rows, L columns)
by modified Gram-Schmidt. At step i the remaining column with the smallest
squared norm, as computed, is taken, ties going to the lowest original layer
index. The column's norm is its squared norm times its reciprocal square
root, and its unit vector is the column times the reciprocal square root.
The result is R (upper triangular, real positive diagonal, R_ii ≥ 1), the
reciprocals 1/R_ii, and the permutation perm, where perm[i] is the original
layer of sorted position i. Every RE of the group is rotated to
Q1^H ỹ, where Q1 is the top R rows of Q.

The bit-true arithmetic is in ``units/aly_qr.rst``.

Linear MMSE
-----------

``aly_mmse`` forms G = H̃^H H̃ + I, inverts it through its Cholesky factor,
and gives W = G^−1 H̃^H, held in factored form (``units/aly_mmse.rst``), μ_l = 1 − [G^−1]_ll and gain_l = 1 / [G^−1]_ll for
every layer l of the job, in natural layer order. Every RE gets
x̂ = W ỹ. The bit-true arithmetic is in ``units/aly_mmse.rst``.

``aly_lin`` slices each layer of x̂/μ to the nearest constellation point
for the seed and computes max-log LLRs for linear jobs. The bit-true
arithmetic is in ``units/aly_lin.rst``.

K-best search
-------------

The complex problem of L layers in sorted order is searched as a real tree
of 2L levels. Level 2n is the real part and level 2n + 1 the imaginary part
of sorted position L − 1 − n, so the search starts at the last sorted
position. Because R_ii is real, the real and imaginary levels of one
position do not interact, and each level depends only on the symbols
chosen at the levels above it.

At a level, a parent with partial distance d expands into the P points of
its position's modulation. For child a, the level's residual e is the
component of the rotated RE at that position, less the interference of the
symbols already chosen and less the diagonal term for a, all in the
fixed-point arithmetic of ``units/aly_kb.rst``. The child's distance is
sat(d + Δ(e)), where Δ(e) is the rounded square of e and is nondecreasing
in ``|e|``.

Child order. The children of one parent are ranked by ``|e|`` computed
exactly, ties going to the smaller a. On a uniform grid this is the
Schnorr-Euchner order: the nearest point, then a zigzag about the
residual. Where the residual lies exactly between two points, the smaller
point comes first.

Survivors. The survivors of a level are the K children with the smallest
key (distance, parent rank, child rank), compared in that order, among all
children of all parents. Parent rank is the parent's position in the
previous level's survivor list, and the root is the single parent of
level 0. The survivor list is kept in key order. A level with at most K
children keeps them all.

Seed. When the job has SEED set, the seed vector (below) is carried through
every level as an extra path whose distance is computed like any child's.
It takes no part in survivor selection and is never dropped.

The candidate list is the survivor list of the last level, entries 0 to
K − 1 in key order, with entry 16 holding the seed path. Entries beyond the
number of survivors, and entry 16 of an unseeded job, are marked invalid.

Seed vector
-----------

The seed holds, for each layer, the constellation point nearest to x̂_l/μ_l
in each dimension, with ties going to the smaller point, and points beyond
the constellation clamped to its edge. The dispatcher reorders it by perm
into sorted positions.

LLRs
----

``aly_llr`` computes each list entry's max-log metric by removing the
symbol energy that the augmentation added:

  m = d − Σ over the 2L dimensions of ENERGY_m(a),

where ENERGY_m(a) is 64 · a² · c_m² rounded half up to an integer (a table
in dist_t units) and m is signed.

For every layer l and bit b of the job, in natural layer order,

* D0 is the smallest m over valid entries whose symbol has bit b of layer l
  equal to 0, and D1 the same for 1;
* if both exist, LLR = sat_8(rnd_10((D1 − D0) · LLR_SCALE));
* if only entries with bit value v exist, LLR = LLR_CLIP for v = 0 and
  −LLR_CLIP for v = 1.

The shift of 10 removes the 6 fraction bits of the distance and the 4 of the
scale. The best entry is the valid entry with the smallest m, ties going to
the lowest entry index. Every LLR has the sign of the best entry's bit (zero
counts as either), and ``aly_llr`` asserts this.

A list with no valid entry gives zero for every LLR of the RE. Bits of
layers beyond the job's layer count are not written. For linear jobs
``aly_llr`` passes the LLRs of ``aly_lin`` unchanged.

DFT-spread
----------

In a DFT-spread job ``aly_mmse`` equalizes every subcarrier, ``aly_idft``
transforms each layer of the symbol back to the time domain, and
``aly_white`` whitens the time samples before ``aly_qr`` and the engines
detect them as in CP-OFDM. The whitening arithmetic is given under
`Whitening`_.

NOISE_FLOOR is a received power and is used only to clamp σ² in the input
normalization. The residual-interference covariance Σ_w = Φ − Φ² is
dimensionless, so its diagonal is loaded with a dimensionless constant of
one least significant bit of the Σ_w format, never with NOISE_FLOOR.
Scaling y, H and σ together then leaves every LLR unchanged in both modes.

Inverse DFT
~~~~~~~~~~~

For a symbol of M subcarriers (M = 12 · PRB), ``aly_idft`` computes
for every layer l of the job the unnormalized inverse transform

  Z_t,l = Σ over k of x̂_k,l · e^(+j2πkt/M),   t = 0 … M − 1,

in block floating point. It delivers an 18-bit mantissa z_t,l
(``idft_t``, both components) and one block exponent E_l per layer and
symbol (``idft_exp_t``, 5 bits unsigned), with

  Z_t,l ≈ z_t,l · 2^(E_l − 14).

The 1/√M of a unitary transform is not applied by ``aly_idft``.
``aly_white`` applies 2^E_l / √M together with its whitening.

Radix plan. M = 2^α · 3^β · 5^γ with α ≥ 2 and β ≥ 1. The transform runs
P passes with radices r_1 … r_P in this order: ⌊α/2⌋ passes of radix 4, one
pass of radix 2 if α is odd, β passes of radix 3, then γ passes of radix 5.
For example 1,200 runs 4, 4, 3, 5, 5 and 3,240 runs 4, 2, 3, 3, 3, 3, 5.

Passes. Each layer is held in an array A[0 … M − 1] of complex integers,
loaded with A[k] = x̂_k,l as the integers of ``eq_t`` (14 fraction bits),
and its exponent starts at E_l = 0. Pass p has radix r = r_p, block length
N_p = M / (r_1 · … · r_(p−1)) and span S_p = N_p / r. For every block
b in [0, M/N_p) and every j in [0, S_p), with base = b · N_p + j:

1. x_n = A[base + n · S_p] for n = 0 … r − 1.
2. y_m = Σ over n of x_n · Ω_r((n · m) mod r) for m = 0 … r − 1, exactly.
3. u_m = rnd_(15 + s)(y_m), each component, where s is the pass shift
   below.
4. A[base + m · S_p] = sat_18(rnd_15(u_m · W(j · m · M / N_p))), each
   component of the exact complex product.

E_l grows by s after every pass. Ω_r(q) = round(2^15 cos(2πq/r)) + j
round(2^15 sin(2πq/r)), rounded half up:

.. list-table::
   :header-rows: 1

   * - r
     - Ω_r(0)
     - Ω_r(1)
     - Ω_r(2)
     - Ω_r(3)
     - Ω_r(4)
   * - 2
     - 32768
     - −32768
     -
     -
     -
   * - 3
     - 32768
     - −16384 + 28378j
     - −16384 − 28378j
     -
     -
   * - 4
     - 32768
     - 32768j
     - −32768
     - −32768j
     -
   * - 5
     - 32768
     - 10126 + 31164j
     - −26510 + 19261j
     - −26510 − 19261j
     - 10126 − 31164j

Block floating point. Before each pass, the peak P of a layer is the
largest max(``|re|``, ``|im|``) over its M array entries (over the loaded
input before pass 1). With h = 17 − bitlength(P), where bitlength(0) = 0,
the shift of the pass is s = max(0, g_r − h), with g_2 = 2 and
g_3 = g_4 = g_5 = 3. A radix-r pass grows a component by less than r√2,
so every u_m and every stored entry stays below 2^17 and the saturation
in step 4 never acts. Each layer has its own shift, so a weak layer keeps
its precision beside a strong one.

Twiddles. W(q) for an integer q in [0, M) is read from a quarter-wave
table at a turn index of 12 bits:

1. a = rnd_20(q · STEP_M) mod 4096, where STEP_M = round(2^32 / M) from a
   table of the 53 sizes.
2. With QW[i] = round(2^15 · sin(2πi / 4096)) for i = 0 … 1024, rounded
   half up, and a = 1024h + i (h = 0 … 3, i = 0 … 1023), W(q) is
   QW[1024 − i] + j QW[i] for h = 0, −QW[i] + j QW[1024 − i] for h = 1,
   −QW[1024 − i] − j QW[i] for h = 2, and QW[i] − j QW[1024 − i] for h = 3.

W(0) is exactly 2^15, so a twiddle of index zero leaves u_m unchanged.
``scripts/gen_tables.py`` generates QW and STEP_M.

Output order. After the last pass, Z_t,l is at position
ρ(t) = Σ over p of t_p · S_p, where t = t_1 + r_1 (t_2 + r_2 (t_3 + …))
writes t in mixed radix with the digits of the passes in order. The unit
drains the samples in natural order t = 0 … M − 1, all layers of one t in
one item.

Accuracy. Against the exact transform Σ x̂_k e^(+j2πkt/M) of the same
input, the output error over a symbol, ‖z · 2^(E − 14) − Z‖ / ‖Z‖, is at
most 2^−9 for every size and full-scale random input. The twiddle phase
resolution of 1/4096 turn dominates this error. ``verification.rst`` gives
the measured error per size.

Whitening
~~~~~~~~~

The design works in the noise-normalized units of the CP-OFDM chain. With
G_k = H̃_k^H H̃_k + I, the equalizer gives W_k H̃_k = I − G_k^−1 on every
subcarrier, so after the inverse DFT each time sample of the symbol is

  z_t = Φ s_t + w_t,   Φ = I − D,   D = mean over k of G_k^−1,

where s_t holds the unit-power data symbols and w_t has the covariance
Σ_w = Φ − Φ² = D − D². ``aly_white`` computes D from one matrix per channel
group, which ``aly_mmse`` delivers, factors Σ_w = R^H R and whitens with
the lower triangular V^H, where V = R^−1. The whitened channel V^H Φ goes to
``aly_qr`` as a channel group that serves the whole symbol, and every
sample is whitened to V^H z_t. Per layer, z_t,l = Φ_ll s_t,l plus noise
and interference of variance Φ_ll (1 − Φ_ll), which is the form of the
CP-OFDM estimate with μ_l = Φ_ll. ``aly_lin`` therefore takes the scaled
samples with bias Φ_ll and gain 1/D_ll and uses its CP-OFDM arithmetic
unchanged.

Σ_w is formed as D − D² rather than Φ − Φ², because at high SNR Φ is close
to I and the second form loses the small difference. Σ_w has 24 fraction
bits, and its diagonal is loaded with one least significant bit (2^−24).

The symbols below are L (the job's layer count), M (the symbol's
subcarriers), G (``gran_size(gran)``) and N = M/G (the symbol's channel
groups). All indices run over layers below L, and every output lane at or
beyond L is zero. A rounding shift rnd_s with s ≤ 0 means the exact
product v · 2^−s.

.. list-table::
   :header-rows: 1

   * - quantity
     - width, fraction bits
     - range
   * - γ (group inverse, diagonal)
     - 25 unsigned, 24
     - ``ginv_diag_t``, at most 2^24
   * - γ (group inverse, above the diagonal)
     - 26 signed, 24
     - ``ginv_off_t``, saturated
   * - A (accumulated γ), diagonal and above
     - 36 unsigned and 37 signed, 24
     - exact
   * - D (mean), diagonal and above
     - 25 unsigned and 26 signed, 24
     - diagonal at most 2^24, above saturated
   * - Φ
     - 26 signed, 24
     - exact from D
   * - S (Σ_w and its trailing matrices)
     - 26 signed, 24
     - saturated
   * - R (above the diagonal)
     - 26 signed, 24
     - saturated
   * - V, N (inverse factor, negated inverse sums)
     - 30 signed, 16
     - saturated, diagonal of V exact
   * - xs (scaled sample)
     - 20 signed, 16
     - saturated

Group inverse. For every channel group of a DFT-spread job, ``aly_mmse``
delivers G^−1 = V V^H of its own factorization (``units/aly_mmse.rst``),
with its d and V:

* γ_ll = min(d_l, 2^24),
* γ_ij = sat_26(Σ_(k=j)^(L−1) rnd_24(V_ik · conj(V_jk))), per component,
  for i < j.

``diag[l]`` holds γ_ll and ``off[off_index(i, j)]`` holds γ_ij, in the
order (0,1), (0,2), (0,3), (1,2), (1,3), (2,3) of ``r_off``. Lanes at or
beyond L are zero.

Accumulation and mean. Per symbol and layer pair, A_ij is the exact sum of
γ_ij over the symbol's N groups. With (Yn, En) = ``aly_recip(N)``,

* D_ll = min(rnd_(17+En)(Yn · A_ll), 2^24),
* D_ij = sat_26(rnd_(17+En)(Yn · A_ij)), per component, for i < j,

and D_ji = conj(D_ij). Φ_ll = 2^24 − D_ll and Φ_ij = −D_ij for i ≠ j.

Residual covariance. For i ≤ j, with P_ij = Σ_(k=0)^(L−1) D_ik · D_kj
formed exactly,

* S_ij = sat_26(D_ij − rnd_24(P_ij)), per component, for i < j,
* S_ii = sat_26(max(D_ii − rnd_24(P_ii.re), 0) + 1), with a zero
  imaginary part.

The + 1 is the diagonal loading. Together with the pivot clamp below it
keeps every pivot at least 2^−24, so 1/R_kk is at most 2^12. A whitened
channel or sample component above 256 saturates in ``sample_t``, as a
normalized CP-OFDM sample does at 256 noise standard deviations.

Cholesky and inverse factor. Set N_ij = 0 for all i < j, then for k = 0 to
L − 1 in turn:

1. X = max(S_kk.re, 1), and (Y, E) = ``aly_rsqrt(X)``. E lies in [0, 12],
   and 1/R_kk ≈ Y · 2^(−4−E).
2. V_kk = Y · 2^(12−E). Its imaginary part is zero.
3. For i < k, V_ik = sat_30(rnd_(4+E)(Y · N_ik)), per component.
4. For j > k, R_kj = sat_26(rnd_(4+E)(Y · S_kj)), per component.
5. For k < i ≤ j, S_ij = sat_26(S_ij − rnd_24(conj(R_ki) · R_kj)), per
   component.
6. For i ≤ k < j, N_ij = sat_30(N_ij − rnd_24(V_ik · R_kj)), per component.

Step 3 uses the N of earlier steps, and step 6 uses the V of steps 2 and 3,
as in ``aly_mmse``. The clamp in step 1 keeps every pivot at least the
loading value.

Whitened channel. For every row a and column l,

  Hw_al = sat_18(rnd_31(Σ_(k=0)^(a) conj(V_ka) · Φ_kl)), per component.

Column l of Hw is layer l of a ``chan_item_t``, with antenna a = row a and
zero for a ≥ L. ``aly_qr`` adds the identity below it as for any channel.

Sample scaling. The inverse DFT leaves the 1/√M of the unitary transform
and the block exponents to this step. With (Ym, Em) = ``aly_rsqrt(M)``,
once per job, every time sample t of layer l becomes

  xs_l = sat_20(rnd_(14+Em−E_l)(Ym · z_t,l)), per component,

which is z_t,l · 2^(E_l − 14)/√M with 16 fraction bits. Em lies in [1, 5]
for the sizes of DFT-spread jobs. The exponents and 1/√M are applied to the
samples rather than folded into V, because ``aly_lin`` needs the scaled
samples as well.

Whitened samples. For every row a,

  w_a = sat_18(rnd_23(Σ_(k=0)^(a) conj(V_ka) · xs_k)), per component,

in ``sample_t`` format, as the y of a ``re_item_t``, zero for a ≥ L.

Linear estimate. Each time sample gives ``aly_lin`` an ``eq_item_t`` with,
for every layer l,

* x̂_l = sat_18(rnd_2(xs_l)), per component,
* bias_l = 0 when D_ll ≥ 2^24, else rnd_7(2^24 − D_ll),
* (Yg, Eg) = ``aly_recip(D_ll)``, and gain_l = sat_18(Yg · 2^(15−Eg))
  when Eg ≤ 15, else sat_18(rnd_(Eg−15)(Yg)), saturating unsigned at
  2^18 − 1.

These are the bias and gain formulas of ``aly_mmse`` with d_l replaced by
D_ll, so bias_l is Φ_ll and gain_l is 1/(1 − Φ_ll). ``aly_lin`` slices
x̂_l/Φ_ll for the seed and computes the LLRs of linear and single-layer jobs
with its own arithmetic (``units/aly_lin.rst``).

Which outputs a job uses depends on its detector, as in CP-OFDM. A K-best
job with more than one layer uses Hw and w, and x̂, bias and gain only when
its seed is enabled. A linear job, or a job with one layer, uses x̂, bias
and gain only. For one layer the whitening is a scalar that the gain
already accounts for, so no factorization is needed. ``units/aly_white.rst``
gives the streams that carry each output.

Double precision. The same equations with every rounding and saturation
removed, the loading kept at 2^−24 and the pivot clamp kept, define the
double-precision model. Every result of ``aly_rsqrt`` and ``aly_recip`` then
becomes exact.
