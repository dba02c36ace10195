Channel-estimation numerics
===========================

Channel estimation is done by four units. fi_pilot generates the pilot and cover-code stream of an RS symbol, fi_ls reads the symbol from its page and forms despread least-squares estimates, fi_finterp filters them along frequency into one row of 16 links per subcarrier, and fi_tinterp stores the rows of up to six RS estimates and interpolates them in time as fi_eq reads. fi_ls also measures the residual interference-plus-noise covariance of every bundle, the mean delay that its next RS symbol is derotated by, and the channel measurements it reports. This section gives the arithmetic exactly, so that a model written from it agrees with the RTL bit for bit.

``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s of at least 1 and x itself for s = 0 (round half up, done as an add and an arithmetic shift). ``sat16`` clamps to -32768..32767 and ``sat6`` to -32..31. ``bitlen(v)`` is the number of bits of a non-negative v (0 for 0). Every value is two's complement unless it is called unsigned. A complex value is a pair of 16-bit I and Q unless stated otherwise. Link i of a row is layer ``i / 4`` and antenna ``i mod 4``.

Reference-signal pattern
------------------------

The descriptor's pattern and port words, as the register map lays them out, define where each CDM group has pilots and which cover code each layer uses. Relative subcarrier ``i`` counts from the first subcarrier of the PRB range (page address ``12 * prb_start + i``). Because the pattern period S divides 12, its phase is ``i mod S``. Group g uses phase ``p_g = OFFSET + g * GSTEP``, and with the pair pattern also ``p_g + 1``.

Pilots are grouped into CDM units. A unit holds ``Lf`` pilots in frequency and ``Lt`` symbols in time, and ``L = Lf * Lt``.

.. list-table::
   :header-rows: 1

   * - Pattern
     - Lf
     - Unit span D (subcarriers)
     - Unit origin o_g (half subcarriers)
     - Pilot offset class
   * - comb, FCC clear
     - 1
     - S
     - 2 p_g
     - 0
   * - comb, FCC set
     - 2
     - 2 S
     - 2 p_g + S
     - 1 (a pilot is D/4 from its unit)
   * - pair
     - 2
     - S
     - 2 p_g + 1
     - 1, 2, 3 for S = 2, 4, 6 (half a subcarrier from the unit)

``Lt`` is 2 with DOUBLE and 1 otherwise. The unit span must divide 12, so comb with FCC needs S of 2 or 6, and fi_ctrl refuses S = 4 with FCC at commit. Unit j of group g lies at ``(2 D j + o_g) / 2`` subcarriers and there are ``U = 12 / D`` units of each group in every PRB. The pilots of one group per PRB are ``P = 12 / S`` (comb) or ``24 / S`` (pair).

Layer l below the rank uses group ``g_l``, frequency cover bit ``f_l`` and time cover bit ``t_l``. ``N_g`` is the number of layers in group g. A group with ``N_g = L`` uses the leave-one-out residual route and a group with ``0 < N_g < L`` the smoothed route (see Residuals).

fi_pilot
--------

The pilot index of a group counts its pilots from the sequence reference point. The first pilot of the PRB range has index ``m0 = ((prb_start - refoff) * P) mod 2^16``, where refoff is the signed 13-bit reference offset of the scale word, so SIB1 with CORESET 0 at carrier PRB 100 uses refoff = 100 and a carrier whose CRB 0 lies 10 PRBs below it uses refoff = -10. Every group has its own fi_gold, loaded with its c_init and jumped to m0. The n-th pilot of group g is QPSK bits ``(c(2m), c(2m+1))`` with ``m = m0 + n``.

The c_init of TS 38.211 clause 7.4.1.1.1 contains the symbol number, so the two symbols of a double-symbol pair have different sequences. The work item carries a second set of c_init (FI_LSWI_CINIT1) for the second symbol, and its pilots are taken from that sequence ``c'`` with the same m. fi_pilot uses its two setup banks for this: fi_ls sends two setups for a pair, the first with the c_init of the first symbol and the second with those of the second symbol, and the two banks then step together and give both symbols' bits in one element. A single-symbol work item takes one bank, and the next setup can load while it streams.

fi_pilot emits one element per relative subcarrier i = 0 .. nsc - 1 in order.

.. list-table:: Pilot element (pil_data)
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 0
     - pilot
     - i is a pilot of a group below NGROUP
   * - 2:1
     - group
     - that group
   * - 4:3
     - qpsk
     - bit 3 is c(2m), bit 4 is c(2m+1)
   * - 5
     - kprime
     - ``m mod 2`` when Lf = 2, else 0
   * - 9:6
     - neg0
     - bit l: ``f_l and kprime``, the sign of layer l's cover code in the first symbol
   * - 13:10
     - neg1
     - bit l: ``(f_l and kprime) xor t_l``, the sign in the second symbol of a pair
   * - 14
     - last
     - i = nsc - 1
   * - 16:15
     - qpsk1
     - bit 15 is c'(2m), bit 16 is c'(2m+1) of the pair's second symbol, equal to qpsk for a single symbol

A set bit in neg means the code value is -1. The signs are given for all four layers, and fi_ls uses those of the layers of the element's group.

fi_ls
-----

Exponent alignment
~~~~~~~~~~~~~~~~~~

The page header gives a signed exponent ``e_s,a`` per antenna a and symbol s of the unit (s = 1 only for a double-symbol pair). The common exponent is ``E = max e_s,a`` over the antennas of every page read, and each page value is aligned by ``d_s,a = min(E - e_s,a, 17)``: ``u = rnd(y, d)`` for I and Q.

The estimates are then raised by a gain of ``2^G`` with ``G = max(0, floor(fft_log2 / 2) - 3)``, where fft_log2 is the header field of the first page read:

==========  ===  ===  ====  ====  ====
fft_log2    8    9    10    11    12
G           1    1    2     2     3
==========  ===  ===  ====  ====  ====

The estimate exponent is ``Eh = sat6(E - G)``, and rows of the estimate carry the exponent ``sat6(Eh + 2)`` for every layer.

The gain is needed because the page words of an occupied carrier sit about fft_log2 / 2 bits below full scale (see the block exponent of the FFT numerics), which would leave the estimates of a 4096-point carrier with about 5 bits rms. With G the rms estimate of a carrier with most of its subcarriers occupied is near 2^8 at every FFT size, and Rayleigh peaks and the noise at -5 dB SNR stay more than 20 dB below full scale. Estimates saturate only when nearly all of a symbol's energy lies in about one PRB.

Least squares and scale
~~~~~~~~~~~~~~~~~~~~~~~

With the pilot's QPSK bits of symbol s, ``sr = 1 - 2 c(2m)`` and ``si = 1 - 2 c(2m+1)`` (c' in the second symbol of a pair), the LS product is ``z = (ur sr + ui si, ui sr - ur si)``, 18 bits. It is scaled by ``K = min(65535, round(2^20 / (sqrt(2) p)))`` for the power scale p (Q2.6, the pilot amplitude relative to data): ``v = sat16(rnd(z * K, 16 - G))`` for I and Q. K comes from a 256-entry table generated by ``scripts/gen_chest_tables.py``. A true LS estimate is ``v * 2^(Eh+2)``.

Mean-delay rotation
~~~~~~~~~~~~~~~~~~~

The running slope sigma is a signed 20-bit value in units of 2^-20 turn per subcarrier. Subcarrier i of the RS symbol uses the phase ``phi_i = (sigma * i) mod 2^20`` and the table index ``t = floor(phi_i / 2^10)``. The phasor table is ``S[k] = round(16384 sin(2 pi k / 1024))`` for k = 0..256, and with ``q = floor(t / 256)`` and ``k = t mod 256``

==  ===============  ===============
q   cos              sin
==  ===============  ===============
0   S[256 - k]       S[k]
1   -S[k]            S[256 - k]
2   -S[256 - k]      -S[k]
3   S[k]             -S[256 - k]
==  ===============  ===============

The LS product is derotated before despreading, ``v' = (sat16(rnd(vr cos - vi sin, 14)), sat16(rnd(vr sin + vi cos, 14)))``.

The rotation lowers the leakage between the ports of one CDM group, because the linear phase of the mean delay no longer differs between the pilots of a unit. The leakage below was measured on the bit-true model by ``make test_chest`` (tests chest_derotate_leakage and chest_derotate_leakage_type2): port 0 of a two-port group alone, no noise, 30 kHz subcarriers, an exponential power-delay profile of 300 ns rms over 24 drops of 51 PRBs, as the power left in port 1's estimates relative to port 0's. The derotated figure comes from the third pass over each drop, every pass using the slope measured by the one before, so the slope has settled as it would over a run of RS symbols.

.. list-table:: Cross-port leakage at 300 ns rms delay spread
   :header-rows: 1

   * - Pattern
     - Derotated
     - Without rotation
   * - type 1 (comb, S = 2, FCC)
     - -24.8 dB
     - -21.7 dB
   * - type 2 (pair, S = 6, FCC)
     - -31.1 dB
     - -28.1 dB

Despreading
~~~~~~~~~~~

A unit's pilots are taken in read order: symbol 0 then symbol 1 of the first pilot, then the same of the second pilot. For each layer l of the pilot's group the accumulator takes ``+v'`` or ``-v'`` by the layer's sign for that symbol, and the first pilot of the unit (kprime = 0, symbol 0) loads it. After the unit's last pilot (kprime = Lf - 1, symbol Lt - 1) the estimate is ``h = sat16(rnd(A, log2 L))`` for I and Q of each antenna. The estimates of one unit form one comb beat for fi_finterp.

Bundles
~~~~~~~

Bundle code 0 makes the whole PRB range one segment. Code b of 1 to 4 cuts the range at every multiple of 2^b PRBs counted from carrier PRB 0. Segments are numbered from 0 in the order of the range, and a segment of n PRBs holds ``U n`` units of every group.

Mean delay
~~~~~~~~~~

The layer-0 units of the symbol are numbered j = 0, 1, ... in order. For each unit with j below 1024 that is not the first of its segment, ``C1 += sum over antennas of h(j) conj(h(j-1))`` for layer 0. When the unit is at least the third of its segment, the same lag-1 term is also added to ``C1s``, and ``C2 += sum of h(j) conj(h(j-2))``. The sums are exact, 48 bits each. C1s and C2 are summed over the same units j, so that their ratio is one on a channel without delay spread. C1 also takes the second unit of every segment and serves the slope and the Doppler. A 48-bit complex sum is vectored by shifting it right by ``n = max(0, bitlen(max(|Re|, |Im|)) - 16)`` and passing it through the shared vectoring CORDIC (W = 18, 16 iterations, 16-bit angle in turns, as numerics_lib specifies), which gives its angle and a magnitude m, so the sum's magnitude is about ``m 2^n``. A zero sum has angle, magnitude and n of zero.

The residual slope is ``r = -rnd(angle(C1) * RD, 12)`` with ``RD = round(2^16 / D)``, and the slope for the next RS symbol is ``sigma + rnd(r, 1)``, wrapped to 20 bits.

The slope is kept with the timing reference ``T`` of the page it was measured on (header bits 63:54, the FFT ramp bits 19:10). The next RS symbol uses ``sigma - (T_new - T) * 2^10``, wrapped to 20 bits. After reset or flush the slope is 0 and the first RS symbol applies no correction.

Residuals
~~~~~~~~~

Every residual sample x is a four-antenna vector and carries a scale a (unsigned Q2.14). It is scaled to ``x' = sat16(rnd(x * a, 14))`` and its outer product is accumulated exactly into the bundle sums: ``S_ii += xr_i^2 + xi_i^2`` and, for i < j, ``S_ij += (xr_i xr_j + xi_i xi_j) + j (xi_i xr_j - xr_i xi_j)``. The sample count n of the bundle grows by one per sample. The same sums are also accumulated over the whole symbol.

Smoothed route. For a pilot of a group with ``N_g < L`` in symbol s, the residual is taken against fi_finterp's row at the same subcarrier. With v the scaled LS product before derotation and the row's links of the group's layers, ``x_a = sat16(v_a - sum over layers l of g of (+/-) row_l,a)`` with the layer's sign for that pilot and symbol. The scale is the bias scale of the group (below).

Leave-one-out route. A group with ``N_g = L`` has no free code, and with every built-in kernel the smoothed estimate at a pilot equals its input, so the residual is taken against the neighbouring units only. For unit j of a segment of n units and each layer of the group:

* ``0 < j < n - 1``: ``x = sat16(h(j) - rnd(h(j-1) + h(j+1), 1))`` with ``a = round(2^14 sqrt(2 L / 3))`` (13377, 18919, 26755 for L = 1, 2, 4)
* j = 0 or j = n - 1 with n > 1: ``x = sat16(h(j) - h(j +/- 1))`` with ``a = round(2^14 sqrt(L / 2))`` (11585, 16384, 23170)
* n = 1: no sample

Each layer's sample counts once, so a unit gives as many samples as it has pilots. The scales make the expected sums equal to the noise covariance of one pilot: the prediction from two neighbours adds half of an estimate's noise, and an estimate has 1/L of a pilot's noise.

Bias scale of the smoothed route. With ``rho = N_g / L`` the noise left in a residual is ``f = 1 - 2 rho c_own + rho sum c_t^2``, where c_t are the kernel's Q2.14 taps (divided by 2^14) at the pilot's position and c_own is the tap on the pilot's own unit, averaged over the two pilot positions of a unit in the interior of a segment. The scale is ``a = min(65535, round(2^14 / sqrt(f)))``. For the offset class 0 (the pilot lies on its unit) ``f = 1 - rho`` for every kernel. fi_finterp holds the table (generated by ``scripts/gen_chest_tables.py``) and the loaded sets' own values, and passes the scale of each group with every row. Near segment edges the kernel's edge variants change f a little, which the scale does not follow.

Covariance record
~~~~~~~~~~~~~~~~~

At the end of each bundle the sums S (16 fields in the record order R00 R11 R22 R33, then R01 R02 R03 R12 R13 R23 as real and imaginary parts) and count n become a record. A bundle without samples uses the sums of the symbol so far, and if those are empty too the record is zero. With p the power scale:

#. ``q1 = max(0, bitlen(max S_ii) - 15)`` and ``S'' = sat16(rnd(S, q1))``
#. ``k = bitlen(n) - 1`` and ``j = floor(n * 2^(8-k)) - 256`` (the eight bits below the leading one)
#. ``F = rnd(p^2 * RT[j], 15)`` with ``RT[j] = round(2^23 / (256 + j))``
#. ``Y = S'' * F``, ``q2 = max(0, bitlen(max Y_ii) - 15)``, ``field = sat16(rnd(Y, q2))``
#. exponent ``sat6(2 Eh - 8 - k + q1 + q2)`` and noise variance ``rnd(R00 + R11 + R22 + R33, 2)`` (unsigned)

The record value is ``field * 2^exponent`` and approximates ``(p/64)^2 S 2^(2Eh+4) / n``, the covariance of the noise at a data element in page units.

Measurements
~~~~~~~~~~~~

Besides C1, C1s and C2, the front end sums the power ``P`` of every layer-0 unit (sum over antennas of I^2 + Q^2) and counts the layer-0 units K. Each layer-0 unit is also rotated back into the page's own phase with the conjugate phasor of its last pilot's subcarrier, ``o = (sat16(rnd(hr cos + hi sin, 14)), sat16(rnd(hi cos - hr sin, 14)))``, and the first 1024 of these are kept for the next RS symbol together with the estimate exponent Eh of the symbol, called Eh_prev when the next symbol uses them. The kept units are dropped by a place_valid that starts their placement epoch again, four placements after theirs. When the previous kept symbol has the same job tag, slot and placement epoch (page header bits 65:64), the same number of kept units and an earlier symbol number (distance d = l - l_prev), the unit is correlated with the kept ones: ``X0 += sum of o(j) conj(o_prev(j))`` for every kept j, and ``X1 += sum of o(j) conj(o_prev(j-1))`` for every kept j that is not the first of its segment. Divisions below are floor divisions saturated at 2^32 - 1, done by a sequential divider, and square roots are floors, done by a sequential square root.

* Mean delay (samples, Q8.8): ``sat16((sigma + r) / 2^(12 - fft_log2))`` with an arithmetic shift.
* RSRP: ``q = P / (4 K)``, ``e = max(0, bitlen(q) - 16)``, mantissa ``q >> e`` and exponent ``sat6(2 Eh + 4 + e)``. The mean power of a layer-0 link is mantissa times 2^exponent in page units. It is zero when K is zero.
* Delay spread (samples, Q8.8), for an exponential power-delay profile, where the lag correlations fall as ``1 / sqrt(1 + (2 pi tau D f_scs)^2)`` and are free of noise: ``R = min(65535, (m2 2^(n2+16)) / (m1s 2^n1s))`` with m2, n2 of C2 and m1s, n1s of C1s, then ``A = (2^32 - R^2) 2^16 / (4 R^2 - 2^32)`` (2^32 - 1 when the divisor is not positive), ``a = isqrt(A 2^16)`` and the spread is ``sat16(rnd(a * KD, 24 - fft_log2))`` with ``KD = round(2^16 / (2 pi D))`` (5215, 2608, 1738, 869 for D = 2, 4, 6, 12). It is zero when C1s or C2 is zero, which is always the case when no segment holds three or more layer-0 units. Equal unit estimates give C1s = C2, so R = 65535, A = 0 and the spread is zero.
* First-path timing (samples, Q8.8): ``sat16(mean delay - delay spread)``.
* Residual CFO (SCS x 2^-16, signed): ``sat16(rnd(angle(X0) * CS[d], 16))`` with ``CS[d] = round(2^16 128 / (137 d))``, the symbol spacing with the normal cyclic prefix. A positive value means the received carrier is above the receiver's.
* Doppler (Hz): with ``k = nX1 + 16 + Eh_prev - n1 - Eh``, the time correlation over d symbols is ``rho = min(65535, floor(mX1 2^k / m1))`` when k is at least 0 and ``rho = min(65535, floor(mX1 / (m1 2^-k)))`` otherwise. X1 pairs units of two estimates, each in the scale ``2^(Eh+2)`` of its own estimate, while C1 pairs units of this estimate only. Then ``u = 65536 - rho``, ``v = u + rnd(u^2, 18)``, ``x = 2 isqrt(v 2^16)`` (the inverse of J0 to second order) and the Doppler is ``min(65535, rnd(x * KF[d], 32))`` with ``KF[d] = round(2^16 f_scs 128 / (2 pi 137 d))``. It is zero when C1 or X1 is zero.

The scale tables are generated by ``scripts/gen_chest_tables.py``. After a symbol with a valid CFO, pil_cfo_valid pulses with the CFO, and after every TRS symbol fpt_valid pulses with the first-path timing. Units beyond the first 1024 of layer 0 (possible with a unit span of 2 and more than 170 PRBs) take part in P but not in C1, C1s, C2, X0 and X1.

RS record
~~~~~~~~~

Every work item ends with one FI_REC_RS record of six words on the report port, offered in the cycle of the item's done pulse. When flush rises, fi_ls drops every work item it holds in that cycle, and no done pulse and no RS record of those items follows. done_valid and rep_valid are low while flush is high.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0], [11:8], [15:12], [19:16]
     - type 0x05, 6 words, job tag, symbol
   * - 1
     - [15:0], [18:16]
     - slot of the page, entry
   * - 2
     - [15:0], [21:16]
     - noise variance and exponent of the covariance record of the whole symbol
   * - 3
     - [15:0], [21:16]
     - RSRP mantissa and exponent
   * - 4
     - [15:0], [31:16]
     - mean delay, rms delay spread
   * - 5
     - [15:0], [31:16]
     - residual CFO (zero when there is no earlier RS symbol to compare), Doppler

fi_finterp
----------

For every relative subcarrier i of the PRB range and every layer l below the rank, with its group g, the unit coordinate is ``2 i - o_g = 2 D m + t`` with ``0 <= t < 2 D``, and ``mu24 = t * 12 / D`` is the position between units m and m + 1 in 24ths. Let ``mloc = m - u0`` be m relative to the first unit u0 of i's segment, and n the segment's unit count. The taps are chosen as follows, with a first tap f (segment relative), an effective kernel and a position x24:

#. n = 1: hold, f = 0, coefficient 1.0.
#. mloc < 0 or mloc >= n - 1 (outside the first and last unit): linear, ``f = min(max(mloc, 0), n - 2)``, ``x24 = 24 (mloc - f) + mu24``.
#. linear kernel, or n = 2: linear, f = mloc, x24 = mu24.
#. second-order kernel: ``f = min(mloc, n - 3)``, ``x24 = 24 (mloc - f) + mu24``.
#. four-tap kernels (cubic, piecewise parabolic, loaded sets) with n = 3, mloc = 0 or mloc = n - 2: second order with f and x24 as in 4.
#. otherwise the four-tap kernel, f = mloc - 1, x24 = mu24.

With x = x24 / 24 the coefficients are, for the taps f, f + 1, ...:

* linear: 1 - x, x
* second order: (x-1)(x-2)/2, -x(x-2), x(x-1)/2
* cubic: -x^3/6 + x^2/2 - x/3, x^3/2 - x^2 - x/2 + 1, -x^3/2 + x^2/2 + x, x^3/6 - x/6
* piecewise parabolic with alpha = 1/2: alpha x^2 - alpha x, -alpha x^2 + (alpha - 1) x + 1, -alpha x^2 + (alpha + 1) x, alpha x^2 - alpha x

These are the interpolators of "Time-Frequency Synchronization, Channel Estimation and Equalization of DL Channels in 3GPP Long Term Evolution", section 6.1. Each coefficient is ``sat16(round(c * 2^14))`` of the exact value (Q2.14), in a table generated by ``scripts/gen_chest_tables.py``. Loaded sets A and B give their four Q2.14 taps per mu24 directly.

For each antenna ``y = sat16(rnd(sum over taps of c_t h_t, 14))`` for I and Q, where h_t are the layer's unit estimates. The row is re-rotated by the conjugate of the LS phasor of subcarrier i: ``row = (sat16(rnd(yr cos + yi sin, 14)), sat16(rnd(yi cos - yr sin, 14)))``. Links of layers at or above the rank are zero, and every layer's exponent is ``sat6(Eh + 2)``.

Coefficient map
~~~~~~~~~~~~~~~

coef_addr[11] = 0 selects fi_finterp, and coef_data[15:0] is written at the local address coef_addr[10:0]. Reset clears the loaded values.

=================================  ==================================================
local address                      contents
=================================  ==================================================
256 s + 4 mu24 + t (mu24 < 24)     set s (0 A, 1 B), tap t at position mu24, Q2.14
256 s + 128 + 3 c + r              set s bias scale for offset class c + 1 and rho = (r + 1) / 4, Q2.14
=================================  ==================================================

Raised-cosine and frequency Wiener sets are computed by firmware for the unit span in use, with the window shift of the raised cosine left to the mean-delay rotation.

fi_tinterp
----------

For data symbol l, the entries of the list are weighted (Q5.10, 1024 is 1.0):

* hold: the first listed entry 1024, the others 0
* linear with one entry: 1024
* linear with two entries at symbols a < b (in either list order): ``w_b = rnd((l - a) * R[b - a], 6)`` and ``w_a = 1024 - w_b``, with ``R[d] = round(2^16 / d)`` and R[0] = 0. The same rule covers interpolation (a < l < b) and causal extrapolation (a < b <= l).
* Wiener: the loaded weight of (set, l, position in the list) for each listed entry

For each layer the output exponent is the largest exponent among the entries with a non-zero weight, and with ``s_e`` the difference to entry e's exponent (at most 31) each link is ``sat16(rnd(sum over weighted entries of floor(w_e h_e / 2^s_e), 10))`` for I and Q.

The bundle covariance is the mean over the entries with non-zero weight. With X the largest record exponent among them, every field is ``sat16(rnd(sum of floor(field_e / 2^(X - x_e)) * Rn, 14))`` with ``Rn`` = 16384, 8192, 5461, 4096 for one to four entries, and the noise variance likewise but unsigned. The record exponent is X.

Wiener weights are written with coef_addr[11] = 1 at the local address ``64 set + 4 l + position``, coef_data[15:0] in Q5.10. Reset clears them.

Reads
~~~~~

A read accepted in cycle t (ti_rd_valid and ti_rd_ready high) is answered with ti_rsp_valid in cycle t + 6, with no backpressure. ti_rd_ready is high once the setup of the last ti_set is complete, four cycles after its acceptance, and stays high until the next ti_set is accepted. A ti_set is accepted only when no read is in flight and ti_rd_valid is low, so a reader that holds both valids finishes its reads first. Reads of one setup must come with ascending subcarriers and must touch every bundle of the PRB range, because the bundle covariance moves on by one bundle when a read reaches the next bundle edge (a multiple of 2^b PRBs from carrier PRB 0, none for bundle code 0). ti_rsp_bstart is set on the first read of a setup and on every read that moves to the next bundle, and ti_rsp_cov holds the mean covariance of the read's bundle.

Unit interfaces
---------------

fi_ls is the only unit that talks to fi_ctrl, fi_fft and fi_loops. The other ports run between the four units.

.. list-table:: fi_pilot setup (from fi_ls)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - setup_valid, setup_ready
     - 1
     - One RS symbol, or one symbol of a double-symbol pair (two setups, first symbol first)
   * - setup_cinit
     - 93
     - c_init of group g in [31g+30:31g] for the symbol of the setup
   * - setup_start
     - 16
     - pilot index m0 of the first pilot of every group
   * - setup_pattern
     - 16
     - descriptor pattern word
   * - setup_ports
     - 24
     - descriptor port word
   * - setup_nsc
     - 12
     - subcarriers in the PRB range
   * - pil_valid, pil_ready, pil_data
     - 1, 1, 17
     - One pilot element per subcarrier, layout as in fi_pilot above

.. list-table:: Comb stream (fi_ls to fi_finterp)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - comb_valid, comb_ready
     - 1
     - Handshake
   * - comb_first
     - 1
     - Header beat. It starts every RS symbol that is interpolated (not TRS), and fi_finterp takes it only after the last row of the previous symbol has been taken.
   * - comb_data
     - 512
     - Header: pattern word [15:0], port word [39:16], PRB word [60:40], kernel [63:61], entry [66:64], row exponent [72:67], slope [92:73]. Unit beat: the unit estimates of the layers of its group, link i at [32i+31:32i], zero for other layers.
   * - comb_ctrl
     - 32
     - Group of a unit beat in [1:0]

.. list-table:: Rows (fi_finterp to fi_ls and fi_tinterp)
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - row_valid, row_ready
     - 1
     - A row is taken when both are high. row_ready comes from fi_ls, and fi_tinterp registers the row in the same cycle and writes it into its store in the next.
   * - row_entry, row_sc
     - 3, 12
     - Entry and page address of the row
   * - row_h
     - 512
     - 16 links
   * - row_last
     - 1
     - Last row of the RS symbol
   * - row_exp
     - 24
     - Exponent of each layer
   * - row_rscale
     - 48
     - Smoothed-route residual scale of group g in [16g+15:16g], to fi_ls only

The covariance port (cov_valid, cov_entry, cov_bundle, cov_rec) carries one record per bundle, with bundles numbered from 0 in the PRB range, and fi_tinterp writes it without backpressure. fi_ls pulses done_valid after the last covariance record of the symbol and, for interpolated symbols, after the last row.

fi_ls throughput
~~~~~~~~~~~~~~~~

fi_ls reads the PRB range one subcarrier per cycle (both symbols of a double-symbol pair, so two reads per subcarrier), with up to 16 reads outstanding. Work items overlap. The next item is accepted while the current one is in the front end, and its page headers, exponent shifts and pilot setups are prepared and its first page reads are issued before the current item's front end has finished. The frequency filter, the residuals and the measurements of an item (up to about 480 cycles on the shared CORDIC, divider and square root) run while the next item is in the front end.

Within an item the residual unit issues one sample a cycle and drops the rows that no later record can use while it works, so fi_finterp is never held by rows that are not needed. A leave-one-out unit of one CDM group is taken in the cycle the last sample of a unit of the other group issues, and after a unit of its own group one cycle later.

The front end of an item starts only when the item before it has produced its mean-delay slope, because every subcarrier is derotated with that slope. Between two items the front end therefore waits for its own pipeline to drain, for the lag-1 sum to settle and for one vectoring, about 53 cycles whatever the size of the items. The measurements of an item start only when those of the item before it are done, so an item whose front end is shorter than the measurements of the item before it (about 40 PRBs of a single-symbol pattern) holds up the slope of the next one, and short items follow each other at the pace of the measurements. When pages, pilots and the report port do not stall fi_ls, the front end must not be idle for more than 64 cycles at a boundary between two items, or for more than 480 cycles where the item before the boundary is shorter than the measurements of the item before it. Done pulses and RS records leave in item order, and a held report port stalls the next item's measurements and, one item later, its front end.
