Equalizer numerics
==================

fi_eq turns one data symbol of a job at a time into equalized layer symbols on m_eq. For every data element it reads the page word (four antennas) and the interpolated channel row (16 links) with its bundle covariance from fi_tinterp. The covariance R of a bundle is factored once as R = L D L^H. Each solve whitens the channel, F = L^-1 H, forms A = F^H D^-1 F + I (MMSE) or A = F^H D^-1 F (ZF), factors A in the same way and builds the weights W = A^-1 F^H D^-1 L^-1. The element is x = W y, divided by its gain, with an SINR from the diagonal of A^-1. This section gives the arithmetic exactly, so that a model written from it agrees with the RTL bit for bit.

Conventions
-----------

``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s of at least 1, x itself for s = 0 and ``x * 2^-s`` for negative s. ``sat(x, n)`` clamps to the signed n-bit range. ``bitlen(v)`` is the number of bits of a non-negative v (0 for 0). Every value is two's complement unless it is called unsigned. Complex products are exact. ``conj`` is the complex conjugate.

Block normalization works on a set of n-bit signed values. ``lrs_n`` of the set is ``n - 1 - bitlen(OR of m(v))`` with ``m(v) = v`` for v >= 0 and ``-1 - v`` otherwise, the number of redundant sign bits that every member has. With ``k = lrs_n``:

* rounded normalization: every member becomes ``sat(rnd(v * 2^k, n - 16), 16)``
* truncated normalization: every member becomes ``floor(v * 2^k / 2^(n-16))``

and the exponent grows by ``d = n - 16 - k`` (the value is the new member times 2^d). The real and imaginary parts of every complex member belong to the set. For a positive value v, ``top16(v)`` is ``floor(v / 2^(b-16))`` for ``b = bitlen(v)`` of at least 16 and ``v * 2^(16-b)`` otherwise, a mantissa in [2^15, 2^16) with ``v`` about ``top16(v) * 2^(b-16)``.

``recip(X)`` is the reciprocal of the shared fi_recip (W = 16) as the leaf-module numerics specify it: X unsigned in [2^15, 2^16) stands for X / 2^15, and the result is unsigned Q1.15 in (2^14, 2^15].

Exponents inside fi_eq are 12-bit signed and cannot overflow for any input. Link i of a row is layer ``floor(i / 4)`` and antenna ``i mod 4``.

Work items and element order
----------------------------

A work item is one data symbol of one job. Its PRB range is the carrier subcarriers ``12 * start`` to ``12 * (start + count) - 1``. In a symbol without DMRS (ISRS clear) every subcarrier of the range is a data element. In a symbol with DMRS (ISRS set) the pattern word decides, as the register map defines it: with the phase ``p = sc mod SPACING``, a subcarrier is not data when a CDM group g with bit g of NODATA set has ``p = OFFSET + g * GSTEP`` (comb) or p equal to that value or the next (pair). Elements leave in ascending subcarrier order. The rank is PORTS[2:0], taken as 1 below 1 and 4 above 4.

The work item is failed when PVALID is clear or when the failed flag of one of its first NENT entries is set. A failed work item reads neither the page nor fi_tinterp and sends no ti_set. Each of its elements leaves with I, Q and exponent zero, the minimum SINR, the failed flag set and the ill flag clear.

Every other work item sends one ti_set before its first ti_rd. The ti_set word is SYM, NENT, ENT, ENTSYM, the time mode (MODE[9:8]), the weight set (MODE[10]), the extrapolation flag (MODE[11]) and the PRB field, placed at the FI_TISET fields.

EQMODE is MODE[1:0]. ZF is used when EQMODE[1] is set. The covariance record is used (IRC) only for EQMODE 0, and otherwise R is the record's noise variance times the identity. EQMODE 3 is refused at commit, and fi_eq would treat it as ZF.

At ranks 3 and 4 with MODE[2] (PERRE) clear, consecutive data elements of one bundle are solved in pairs from the mean of their two channel rows. An element that is the last of its bundle or of the symbol without a partner is solved alone. Otherwise every element is solved alone.

Input alignment
---------------

The page header of the work item's page gives the antenna exponents ``ea[a]`` and clip flags. With ``ey = max ea[a]``, antenna a of the page word becomes ``y[a] = rnd(word[a], min(ey - ea[a], 16))`` for I and Q. The true sample is ``y * 2^ey``.

fi_tinterp gives the row h and one exponent ``eh[l]`` per layer. With ``eH = max eh[l]`` over the layers below the rank, each link of layer l below the rank becomes ``rnd(h, min(eH - eh[l], 16))`` for I and Q, and links of other layers are zero. This aligned row H (antenna a, layer l) with exponent eH is the element's own channel.

For a pair, with ``e = max(eH1, eH2)``, the solve uses ``Hs = rnd(rnd(H1, min(e - eH1, 16)) + rnd(H2, min(e - eH2, 16)), 1)`` for every I and Q, and ``eHs = e``. A single solve uses its element's H and eH.

Hermitian LDL core
------------------

The bundle covariance and the per-solve matrix A are factored by the same procedure. It takes a Hermitian 4x4 matrix as four real diagonal values and the six complex terms below the diagonal, all 16-bit, and a floor F in the core's wide units. It returns, for every pivot k, the reciprocal mantissa ``r[k]`` and exponent ``rho[k]`` and a clamp flag, and the inverse unit lower factor X = L^-1 (six complex values below the unit diagonal).

The working matrix S (lower triangle and diagonal) is 34-bit with 16 fraction bits, ``S = input * 2^16``, and X is 32-bit with 22 fraction bits, starting at zero. For k = 0, 1, 2, 3 in turn:

#. Pivot. With ``p = S[k][k]``, the clamp flag is ``p < F``, and ``pu = max(p, F)``. With ``b = bitlen(pu)``, ``r[k] = recip(top16(pu))`` and ``rho[k] = 2 - b``, so that the reciprocal of the pivot in input units is ``r[k] * 2^rho[k]``. For k = 3 the procedure ends here.
#. Operands. For every row i > k, ``S[i][k]`` is normalized by truncation as a 34-bit set of its own (I and Q), giving a 16-bit operand ``o[i]`` with exponent ``eo[i] = d - 16``.
#. Column. ``L[i] = sat(rnd(o[i] * r[k], 15), 16)`` for I and Q with exponent ``eL[i] = eo[i] + rho[k] + 15``.
#. Schur update. For ``k < j <= i``, the product ``P = L[i] conj(o[j])`` with ``s = eL[i] + eo[j] + 16`` becomes ``sat(rnd(P, -s), 34)`` for I and Q, and ``S[i][j]`` becomes ``sat(S[i][j] - that, 34)``. On the diagonal only the real part is used and the imaginary part stays zero.
#. Inverse factor. For every row i > k, ``X[i][k] = sat(-sat(rnd(L[i], -(eL[i] + 22)), 32), 32)``. For every ``j < k``, ``X[k][j]`` (final since the previous step) is normalized by truncation as a 32-bit set of its own, giving ``ox`` with exponent ``d - 22``, and ``X[i][j]`` becomes ``sat(X[i][j] - sat(rnd(L[i] ox, -(eL[i] + d)), 32), 32)`` for I and Q.

The steps of one k use the values of S and X from before that k.

Bundle factors
--------------

The covariance record holds R00, R11, R22 and R33, then R01, R02, R03, R12, R13 and R23 as I and Q, with ``R_ij`` for i < j the mean of ``n_i conj(n_j)``, a signed 6-bit exponent and an unsigned noise variance. The core takes ``conj(R_ij)`` as its lower term (j, i).

With IRC the diagonal values are ``max(field, 0)`` and the other terms are the record's. Without IRC the diagonal is the noise variance (unsigned) and the other terms are zero. When the four diagonal values are all zero, R is replaced by 2^14 times the identity with exponent -64. Otherwise the 17-bit set of the diagonal and terms is normalized with rounding, giving Rn with exponent ``eR = record exponent + d``. The true covariance is ``Rn * 2^eR``.

The pivot floor has two terms. The relative term is the mean diagonal of Rn times 2^-12. The absolute term is the power of half an LSB of the aligned page word, ``2^(2 ey - 2)`` with ``ey`` from the input alignment of the work item, because an estimated covariance cannot hold less noise than the quantization of the data it is applied to. Without it, a noiseless estimate whose residuals are zero except for an occasional LSB step gives an R with a single non-zero diagonal term, and a solve with that R misses the EVM floor by tens of dB.

In the core's units the absolute term is ``2^fe`` with ``fe = 2 ey + 14 - eR``. When ``fe > 30``, R lies under it and is brought to it: every value of Rn becomes ``rnd(v, min(fe - 30, 16))``, ``eR`` becomes ``2 ey - 16`` and ``fe`` becomes 30. Every diagonal value is then at most 2^14, so every pivot sits at the floor and only the correlation of R remains. A zero covariance becomes ``2^(2 ey - 2)`` times the identity in this way. The core runs on Rn with the floor ``F = max((trace of Rn) * 2^2, 2^fe)``, where the second term is 1 for negative ``fe``.

Every pivot reciprocal is split as ``rho[k] = 2 s[k] + c[k]`` with ``s[k] = floor(rho[k] / 2)`` and c[k] of 0 or 1. Row k of X with its unit diagonal (2^22) is shifted by ``min(smax - s[k], 32)`` with rounding, where ``smax = max s[k]``. The 32-bit set of the four diagonal values and six complex terms is then normalized with rounding into the 16-bit lower triangular T with exponent ``eT = -22 + smax + d``. The bundle factor is T, eT, r[0..3], c[0..3] and eR. In input units ``Rn^-1`` is ``T^H M T`` with T taken as ``T * 2^eT`` and ``M = diag(r[k] 2^c[k])``.

Solve
-----

Whitening. ``G[k][l] = sum over j <= k of T[k][j] Hs[j][l]``, exact, for all 16 entries. The 36-bit set is normalized with rounding, ``eG = eT + d``.

Scaling. ``P[k][l] = sat(rnd(G[k][l] * r[k], 16 - c[k]), 16)`` for I and Q.

Gram matrix. ``B[l][j] = sum over k of conj(G[k][l]) P[k][j]``, exact, for ``j <= l``. Its true value is ``B * 2^eB`` with ``eB = 2 eHs - eR + 2 eG + 16``.

Loading. Only the layers below the rank count. With ``bb`` the bitlength of the OR of ``m(v)`` over the active diagonal values and the I and Q of the active terms, ``top = bb`` for ZF and ``top = max(bb, 1 - eB)`` for MMSE, and ``sh = top - 14``. The loading is ``lam = 2^(-eB - sh)`` for MMSE when ``-eB - sh >= 0`` and zero otherwise. The active diagonal becomes ``sat(rnd(B[l][l], sh) + lam, 16)``, the active terms ``sat(rnd(B, sh), 16)``, the diagonal of an inactive layer 2^14 and every term that touches an inactive layer zero. This is A with exponent ``eA = eB + sh``. The core factors A with the floor ``F = max((sum of the active diagonal) * 2^4, 1)``, the sum times 2^-12, giving ``rA[k]``, ``rhoA[k]``, the clamp flags and N = X.

Weight numerator. ``Q[l][j] = sum over k >= j of conj(P[k][l]) T[k][j]``, exact. The 36-bit set is normalized with rounding, ``eQ = eHs - eR + eG + 16 + eT + d``.

Inverse factor. The 32-bit set of 2^22 (the unit diagonal) and the six terms of N is normalized with rounding. The first member becomes the unit ``u`` (a power of two) and the others the 16-bit N, with ``eN = -22 + d``.

First product. ``V[l][j] = u Q[l][j] + sum over i < l of N[l][i] Q[i][j]``. Each row l is normalized with rounding as a 36-bit set of its own, exponent ``dV[l]``.

Pivot scaling. ``U[l][j] = sat(rnd(V[l][j] * rA[l], 15), 16)`` for I and Q with row exponent ``eU[l] = dV[l] + rhoA[l] + 15``.

Weights. For each row i, let K be the active layers k >= i (i alone when none is active) and ``E = max eU[k]`` over K. ``W[i][j] = sum over k in K of rnd(t_k, min(E - eU[k], 40))`` with ``t_i = u U[i][j]`` and ``t_k = U[k][j] conj(N[k][i])`` for k > i. Each row is normalized with rounding as a 36-bit set of its own, exponent ``dW[i]``, and the row's weight exponent is ``eW[i] = 2 eN + E + dW[i] + eQ - eA``. The true weights are ``W * 2^eW``.

Mean square error. For each active layer i the terms are ``(rA[i] * 2^16, rhoA[i] - 16)`` and, for every active k > i with ``q = NI^2 + NQ^2`` of ``N[k][i]`` not zero, ``(top16(q) * rA[k], bitlen(q) - 16 + 2 eN + rhoA[k])``, each a mantissa and an exponent. With ``Ev`` the largest exponent, ``v[i] = sum of rnd(mantissa, min(Ev - exponent, 40))``. The true MSE is ``v[i] * 2^(Ev - eA)``.

Element output
--------------

Each element of a solve (both elements of a pair) uses the solve's weights with its own aligned y and H. For every layer i below the rank:

* ``x = sum over a of W[i][a] y[a]``, exact.
* ``g = sum over a of Re(W[i][a] H[a][i])``, exact.
* Gain floor. The gain is under the floor when g <= 0 or when, with ``k = lrs_36(g)``, ``gn = floor(g * 2^k / 2^19)`` and ``ge = 19 - k + eW[i] + eH``, ``ge <= -26``. That is a true gain under 2^-10. Under the floor ``gn = 2^15`` and ``ge = -25``.
* Unbiasing. With ``rg = recip(gn)`` and x normalized by truncation as a 36-bit set (I and Q) into ``xm`` with exponent dx, the output is ``I + jQ = sat(rnd(xm * rg, 15), 16)`` and the exponent is ``sat(dx + eW[i] + ey - ge - 15, 16)``. The output value is ``(I + jQ) * 2^exponent``.
* SINR. With ``vn = top16(v[i])``, ``bv = bitlen(v[i])`` and ``m = bv - 1 + Ev - eA``, the base-2 logarithm L of the SINR in Q.12 is ``-(m * 2^12 + lg(vn))`` for ZF and ``(ge + 15) * 2^12 + lg(gn) - (m * 2^12 + lg(vn))`` for MMSE. The field is ``sat(rnd(L * 49321, 18), 16)``, the SINR in dB as signed Q8.8 (49321 is round(10 log10(2) 2^14)).
* Ill-conditioning. For MMSE the layer is ill when its gain was under the floor. For ZF it is ill when pivot i of A was clamped or its gain was under the floor. An ill layer keeps its data and exponent and gets the minimum SINR, -32768 (0x8000).

``lg(m)`` for m in [2^15, 2^16) is ``log2(m / 2^15)`` in Q0.12 by linear interpolation in a 33-entry table: with ``i = m[14:10]`` and ``f = m[9:0]``, ``lg = LT[i] + rnd((LT[i+1] - LT[i]) f, 10)`` and ``LT[i] = round(4096 log2(1 + i/32))``. The table is written by ``scripts/gen_eq_log2.py`` into ``rtl/eq/fi_eq_log2_tbl.vh``.

Because the gain uses the same weights as x, the weight exponent cancels and the output exponent is ``dx + ey - eH + k - 34``, which depends only on the page and channel exponents. The exponent of R enters only the loading and the SINR. Under the gain floor the exponent is ``dx + eW[i] + ey + 10``. The gain is computed from the weights and the channel, never as one minus the MSE.

Output stream
-------------

One beat carries one layer of one element: tdata [15:0] I, [31:16] Q, [47:32] SINR, [63:48] exponent. tuser holds the symbol, subcarrier and layer, the job tag, the clip flag (the OR of the four antenna clip flags of the page header, zero for a dropped symbol), the ill and failed flags at the FI_EQU fields. The layers of one element leave in consecutive beats, layer 0 first. TLAST is set on the last beat of every work item, so each data symbol of a job is one packet. The LAST flag marks the job's last work item and triggers the EQ record.

done_valid pulses with the work item's tag, once for every work item that no flush cuts short, in work item order, and never in the cycle after a cycle of flush. For a work item other than the job's last it pulses in the cycle after the item's last beat is taken. For the job's last work item it pulses only once the job's EQ record has been taken on rep, in the cycle after that handshake, so fi_ctrl ends the job and frees its tag only after the merge has taken the record. The last beat of the next work item is offered on m_eq only after that pulse, which comes 11 cycles after the job's last beat is taken when rep_ready is high at once. A flush before the record is taken clears the record and the waiting pulse, and the job ends with the flush. fi_ctrl ignores a pulse that falls in the first cycle of a flush, so a job whose record was taken just before the flush ends with the flush too, its EQ record ahead of the FLUSHED job status record.

While flush is high, a beat already offered stays offered until it is taken. After that every open packet (a tag with beats sent since its last TLAST) is closed by one beat with tdata zero, TLAST set, the aborted flag set and the tag, and nothing else of the work in flight leaves. idle is high when no work item, element, read response or beat is pending.

Report record
-------------

After the last beat of a work item whose LAST flag is set, fi_eq sends an EQ record for the job with words: 0 the type 0x06, length 5 and the tag, 1 the number of beats sent for the job, 2 those flagged failed, 3 those flagged ill, 4 [15:0] the mean SINR (signed dB, Q8.8) over the other beats. Counts are of beats, one layer of one element each. With ``Sg`` the 40-bit sum of the SINR fields and C their number, ``k = lrs_40(Sg)``, ``sm = floor(Sg * 2^k / 2^24)``, ``b = bitlen(C)`` and ``rc = recip(top16(C))``, the mean is ``sat(rnd(sm * rc, k + b - 10), 16)``, and -32768 when C is zero.

The record waits for rep_ready in one record register, and no record is dropped in fi_eq. Because the last beat of the next work item waits for the done pulse of the job, at most one record is in flight. fi_ctrl takes the record within seven cycles unless a flush starts first, whether it keeps or drops it, so the wait does not depend on m_meas, and m_eq stalls for the record only where the work item after a job's last one is shorter than that wait. Flush clears the record and every count.

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constant
     - Value
     - Use
   * - Floor of R pivots
     - max(trace * 2^-14, 2^(2 ey - 2))
     - Mean diagonal of R times 2^-12, and the power of half an LSB of the aligned page word
   * - Floor of A pivots
     - trace * 2^-12
     - Sum of the active diagonal of A times 2^-12
   * - Gain floor
     - 2^-10
     - MMSE gain, and ZF gain, below which a layer is ill
   * - Zero covariance
     - 2^14 I, exponent -64
     - Replaces an R whose diagonal is zero
   * - Minimum SINR
     - -32768
     - SINR field of ill and failed layers
   * - dB scale
     - 49321
     - round(10 log10(2) 2^14)

Reads and flush
---------------

A work item is registered at the port, and the header of its page is read one or more cycles later, when the item moves on. Page ownership keeps that header unchanged while the job holds the page. A work item with PVALID clear owns no page, so it takes a zero header instead of the header of the page it names. Page words and fi_tinterp rows are requested for the data subcarriers in ascending order, the ti_set of a work item after the last row request of the previous one has been taken. Bundle starts are computed from the PRB field as fi_tinterp computes them (a bundle edge at every multiple of 2^b carrier PRBs, or one bundle for code 0), and the covariance on the row that carries ti_rsp_bstart is factored. The checker asserts that both agree.

When flush rises, an offered beat on m_eq stays until it is taken, and the request ports drop their requests. Work items, elements and factors in flight are discarded in one cycle. Read responses that are still due are counted and discarded as they arrive, for at most 32 cycles of flush. After that the count is cleared, and a response that arrives while no read is outstanding is discarded. idle stays low until the open packets are closed and the due responses have arrived or been given up.

Buffering and throughput
------------------------

The solver is folded over two cycles. Its Gram, factorization and weight units each carry the products of half a 4x4 solve, and so do the block normalizations of G, Q and the rows of V and W, the loading of A and the MSE stage. A 4x4 solve (ranks 3 and 4) takes layers 0 and 1 in its first cycle and layers 2 and 3 in its second, and a 2x2 solve (ranks 1 and 2) takes one cycle. A set normalized over two cycles takes its shift from the whole set. The LDL core takes the diagonal and the lower terms of rows 1 and 2 in the first cycle and the lower terms of row 3 in the second. The A of a 2x2 solve has the unit row 3, so the core fills in that row without a second cycle. The MSE stage forms rows 0 and 3 in the first cycle and rows 1 and 2 in the second, and rows 0 and 1 for a 2x2 solve. A new solve can start in the cycle after a 2x2 solve and in the second cycle after a 4x4 solve, so at ranks 3 and 4 an element is accepted at most every other cycle, or two elements every three cycles with per-pair weights. The bundle covariance is factored by a core of the same kind and is taken at most every other cycle.

The equalized elements wait in a queue of 256 elements, each up to four beats, so that at rank 4 the solver runs up to 1,024 beats ahead of m_eq. fi_eq keeps up to 128 fi_tinterp rows and 32 page words outstanding and limits its requests to that buffer space. The covariance of a bundle is factored as its first row arrives, at most 16 bundles ahead of the solver. The first beat of a work item leaves about 185 cycles after its first channel row arrives, about 60 of them for the factorization of its first bundle. When work is queued, the requests run up to 128 rows ahead, which hides that factorization, and m_eq stays busy across symbols. The unit testbench fails a throughput case that sends fewer than 0.99 beats a cycle over two full-carrier symbols with m_eq always ready.

.. list-table:: m_eq rate over two full-carrier symbols (``make test_eq``)
   :header-rows: 1
   :widths: 20 30 50

   * - Rank
     - Weights
     - Beats a cycle
   * - 1
     - per element
     - 0.9997
   * - 2
     - per element
     - 1.0
   * - 3
     - per element
     - 1.0
   * - 4
     - per element
     - 1.0
   * - 4
     - per pair
     - 1.0

Limits
------

The four antennas of a page are aligned to the largest exponent before the solve. A page whose mantissas lie far below full scale and whose antenna exponents differ loses the low bits of the antennas with smaller exponents. A page written by the block-floating-point FFT keeps its mantissas near full scale, where the loss is below the quantization of the page itself.

The 16-bit matrix A limits the pivots of a badly conditioned 4x4 channel to about 16 bits against its largest entry. At an input SNR of 30 dB the resulting loss of the slot-average SINR is below 0.01 dB for four layers (a few hundredths of a dB averaged in dB), and it grows above 40 dB SNR.
