FFT numerics
============

fi_fft cuts the body of every announced symbol out of the sample vector stream, transforms it on four antenna pipelines that share one control path, scales the result by one exponent per antenna, rotates it by the announced phase ramp and common phase, and writes the carrier's subcarriers into one page of the 18-page ring. This section gives the arithmetic exactly, so that a model written from it agrees with the RTL bit for bit, and then the timing and page events that a verifier needs.

Integer division written as ``floor(x / 2^k)`` is an arithmetic shift right. "Round" means round half up, ``floor((x + 2^(k-1)) / 2^k)``. ``sat16`` clamps to -32768..32767. Widths are in bits and every value is two's complement unless it is called unsigned. N = 2^K is the FFT size with K = fft_log2 from 8 to 12.

Window
------

For an announced symbol with start s, cyclic prefix cp and backoff b, the window is the N vectors with sv_index ``w = s + cp - b`` to ``w + N - 1`` (modulo 2^32). The window of antenna a gives ``x_a(n) = I + jQ`` of ``sv_data[32a+31:32a]`` at index ``w + n``. A window whose first index has already passed when its event reaches the head of the event queue is dropped (see `Page events`_).

Pipeline
--------

Structure
~~~~~~~~~

The pipeline is a radix-2^2 single-path delay feedback FFT with twelve radix-2 stages h = 0..11. Stage h has a delay of ``D = 2^(11-h)`` samples and works on blocks of 2D. A transform of size N uses stages ``h0 = 12 - K`` to 11, and the stages before h0 are bypassed. Each stage is one of three kinds:

* stage h even: plain butterfly (BF1)
* stage h odd: butterfly with the trivial factor (BF2)
* stage h0 when K is odd (h0 = 1 or 3): single radix-2 stage, a plain butterfly followed by a radix-2 twiddle

A twiddle multiplier follows every odd stage up to h = 9. After stage 11 no multiplier is needed.

The arithmetic is that of an in-place decimation-in-frequency transform on an array v of N values in time order, position p = 0..N-1. The stages run in order h = h0..11, and the result at position p is bin ``bitrev_K(p)``, the K-bit reversal of p.

Butterfly of stage h. For each block of 2D positions and each n from 0 to D-1, with ``a = v(base + n)`` and ``b = v(base + D + n)``:

* when the stage is BF2 and the block is an odd block of size 2D (position bit 12-h set), ``b`` is replaced by ``-j b``, that is ``(b_re, b_im)`` becomes ``(b_im, -b_re)``
* ``v(base + n) = a + b`` and ``v(base + D + n) = a - b``, exact

Twiddle after stage h (odd h up to 9). Each position p is multiplied by ``W^m = cos(2 pi m / 4096) - j sin(2 pi m / 4096)`` with the table values of `Twiddle table`_ and the angle m:

* single stage: ``m = (p mod D) * u * 2^h``, with u = 1 when ``(p mod 2D) >= D`` and 0 otherwise
* after a BF2 stage: ``m = (p mod D) * e * 2^(h-1)``, with ``e = 0, 2, 1, 3`` for ``q = floor((p mod 4D) / D) = 0, 1, 2, 3``

and m taken modulo 4096. The product is formed exactly and rounded once to the next format:

* ``re = floor((v_re * C + v_im * S + 2^14) / 2^15)``
* ``im = floor((v_im * C - v_re * S + 2^14) / 2^15)``

where C and S are the table cosine and sine of m. Every position goes through the multiplier, including those with m = 0, so every multiplier scales by one half exactly once.

Formats
~~~~~~~

The value at the input of stage h is an integer with a fixed LSB weight. Weights are given in units of an input LSB at 4096 scale (see `Input injection`_). The widths are large enough for the magnitude bound ``|v| <= 2^(15.5 + s)`` after s stages, so no stage can overflow, and no stage saturates.

.. list-table::
   :header-rows: 1

   * - Stage h
     - Delay D
     - Input width
     - Input LSB weight
     - Butterfly output width
     - Multiplier after
   * - 0
     - 2048
     - 16
     - 2^0
     - 17
     - no
   * - 1
     - 1024
     - 17
     - 2^0
     - 18
     - yes, to 18 bits at 2^1
   * - 2
     - 512
     - 18
     - 2^1
     - 19
     - no
   * - 3
     - 256
     - 19
     - 2^1
     - 20
     - yes, to 19 bits at 2^2
   * - 4
     - 128
     - 19
     - 2^2
     - 20
     - no
   * - 5
     - 64
     - 20
     - 2^2
     - 21
     - yes, to 20 bits at 2^3
   * - 6
     - 32
     - 20
     - 2^3
     - 21
     - no
   * - 7
     - 16
     - 21
     - 2^3
     - 22
     - yes, to 21 bits at 2^4
   * - 8
     - 8
     - 21
     - 2^4
     - 22
     - no
   * - 9
     - 4
     - 22
     - 2^4
     - 23
     - yes, to 22 bits at 2^5
   * - 10
     - 2
     - 22
     - 2^5
     - 23
     - no
   * - 11
     - 1
     - 23
     - 2^5
     - 24
     - no

The pipeline output y is 24 bits with LSB weight 2^5. The LSB weight grows by half a bit per stage, which keeps the rounding noise of each multiplier near the quantization noise of the input, referred to the input.

Input injection
~~~~~~~~~~~~~~~

The window samples enter stage h0 shifted left by ``h0 - lsb(h0)``, where lsb(h0) is the exponent of the input LSB weight of that stage in the format table. A sample x then enters with the value ``x * 2^h0`` at 4096 scale, as if each bypassed stage had doubled it. A transform of any size therefore sees the same formats as a 4096-point transform, and ``y * 2^(5 - h0)`` is the DFT ``X(k) = sum of x(n) exp(-j 2 pi k n / N)`` in input LSBs, up to rounding.

.. list-table::
   :header-rows: 1

   * - K
     - First stage h0
     - lsb(h0)
     - Input shift
   * - 12
     - 0
     - 0
     - 0
   * - 11
     - 1
     - 0
     - 1
   * - 10
     - 2
     - 1
     - 1
   * - 9
     - 3
     - 1
     - 2
   * - 8
     - 4
     - 2
     - 2

Twiddle table
~~~~~~~~~~~~~

The table holds ``C0(i) = round(16384 cos(2 pi i / 4096))`` and ``S0(i) = round(16384 sin(2 pi i / 4096))`` for i = 0..512 (Q2.14, so 1.0 is exact). ``scripts/gen_fft_twiddle.py`` generates it into ``rtl/fft/fi_fft_sincos_tbl.vh``. The cosine and sine of any angle m = 0..4095 come from the table by symmetry:

* quadrant ``q = floor(m / 1024)``, ``r = m mod 1024``
* ``(c, s) = (C0(r), S0(r))`` when r <= 512, else ``(S0(1024 - r), C0(1024 - r))``
* ``(C, S) = (c, s)``, ``(-s, c)``, ``(-c, -s)`` or ``(s, -c)`` for q = 0, 1, 2, 3

The same table and folding give the rotation of `Rotation`_.

Block exponent
--------------

One exponent per antenna and page is chosen from the energy of the window, so that the page word can never overflow whatever the input. The window energy of antenna a is ``E = sum over n of I^2 + Q^2``, exact (at most 44 bits). With L the bit length of E (0 for E = 0), Parseval and the Cauchy-Schwarz inequality give ``|X(k)| <= sqrt(N E) < 2^((L + K) / 2)``. The unit takes

* ``M = floor((L + K + 1) / 2)``, so that ``|X(k)| < 2^M``
* shift ``t = max(M - K - 8, -8)``
* exponent ``e = t + K - 7``

and the page word is ``sat16(round(y / 2^t))`` for t > 0 and ``sat16(y * 2^-t)`` for t <= 0. A page word times 2^e is X(k). The exact transform fits in 15 bits of magnitude, so the saturation can only remove the rounding error of a bin whose magnitude is within a few LSBs of full scale. The shift t lies between -8 and 8 and e between -7 and 13.

A tone at full scale uses the whole word. A random OFDM symbol of N samples has its largest bins about sqrt(N) below the bound, so its words use about 15 - K/2 bits for the rms value plus the crest of the spectrum. This is the price of an exponent that never overflows, and it is the same at every input level, because the exponent follows the input.

Rotation
--------

Each kept bin k (signed, -N/2..N/2-1) is multiplied by ``exp(j 2 pi (cpe * 2^-16 + ramp * k * 2^-20))`` after the scaling:

* ``phi = (ramp * k + cpe * 2^4) mod 2^20``, with ramp taken as its 20 bits (signed or unsigned gives the same result)
* ``m = floor((phi + 2^7) / 2^8) mod 4096``
* (C, S) from the twiddle table for m
* ``re = sat16(floor((w_re * C - w_im * S + 2^13) / 2^14))``
* ``im = sat16(floor((w_im * C + w_re * S + 2^13) / 2^14))``

where w is the scaled page word. The phase is quantized to 2^-12 of a turn, an rms phase error of 4.4e-4 rad (-67 dB). The product is the shared complex multiplier fi_cmul with SHIFT = 14.

Page mapping
------------

Bin k is written to page address ``a = k + 6 n_prb`` when ``0 <= a < 12 n_prb``, and every other bin is discarded. Word a holds antenna i in bits ``[32i+31:32i]``, I in the low half. The event must satisfy ``12 n_prb <= N``.

Accuracy
--------

The figures below are the SQNR of the page (words times 2^e) against a double-precision FFT of the same window with the exact rotation, over the carrier's subcarriers. They were measured on the RTL pages of the unit test, whose check enforces the lower bound in parentheses. A dash means the combination is not in the test.

.. list-table::
   :header-rows: 1

   * - Input
     - N = 256
     - N = 512
     - N = 1024
     - N = 2048
     - N = 4096
   * - OFDM, -12 dBFS rms
     - 63.2 dB (60)
     - 61.4 dB (58)
     - 59.2 dB (56)
     - 55.1 dB (52)
     - 53.5 dB (50)
   * - OFDM, -24 dBFS rms
     - 64.2 dB (60)
     - 63.4 dB (60)
     - \-
     - 59.8 dB (55)
     - 57.1 dB (53)
   * - uniform full-scale samples
     - 66.2 dB (62)
     - 63.5 dB (60)
     - 61.6 dB (58)
     - \-
     - \-
   * - full-scale tone
     - 63.4 dB (60)
     - 76.0 dB (60)
     - 68.0 dB (60)
     - 66.1 dB (60)
     - 67.5 dB (60)

Nearly all of the error at N = 4096 is the rounding of the page word. The pipeline alone, before that rounding, gives 77 dB at -12 dBFS and 65 dB at -24 dBFS (model figures). A full-scale tone reaches at least 28,000 in its largest word component.

Implementation
--------------

The four antenna datapaths share one control path: stage counters, twiddle tables, the rotation table and all valid and frame flags. Every stage advances only when a sample reaches it, so the pipeline follows the input buffer without a global enable. Delay lines of more than 4096 bits (stages 0 to 6) are one-port RAMs behind fi_ram_sp with two samples of all four antennas in a word, written on even and read on odd samples. The others are registers. A twiddle multiplier splits its data word into a signed upper 16 bits and an unsigned remainder of 2 to 7 bits, so that no product is wider than 16x16. It takes four cycles (products, partial sums, recombination, rounding), and the twiddle itself two more (angle and fold, table). The output path takes eight cycles from the pipeline to the page write: bin and first scaling step, address and word rounding, rotation angle, table fold, table, two cycles of fi_cmul, write. Its transform parameters are kept in two alternating sets, because the first bins of a transform enter while the last bins of the one before are still in it.

Timing
------

Buffer and bursts
~~~~~~~~~~~~~~~~~

The window vectors are written into a circular input buffer of 4096 vectors, two vectors a word. Up to 16 windows can wait for the pipeline. A transform starts when half of its window is in the buffer and the pipeline has finished its previous transform, or has emptied when the size changes. It then reads one vector a cycle while vectors are there, so it follows the window at the sample rate and reads its last vector a few cycles after that vector arrives. The pipeline then runs N cycles on zero input to push the bins out, one a cycle in bit-reversed order. When the next transform of the same size is already half in the buffer as a transform ends, it follows at once and its own vectors push the bins out instead of the zeros.

The last page word is written within N + 80 cycles of the last window vector (N + 58 was measured at N = 4096 with a vector every two cycles). After a change of size the first windows of the new size wait for the zero run of the last transform of the old size, up to 4096 + 100 cycles, and the transforms that queued meanwhile then run back to back until the delay is gone.

Page events
~~~~~~~~~~~

The unit queues up to four announced events in the order announced and shows events_room to fi_loops (front-end numerics, Event queues). In the cycle after the first vector of the window at the head arrives, the lowest-numbered page that page_free shows free and that the unit is not still writing is claimed, and page_start_valid pulses in the cycle after that with the page, slot and symbol. If no page is free, page_drop_valid pulses instead and the symbol is not transformed. A window whose first index has passed before its event reaches the head of the queue also gives page_drop_valid, with no page. A page is complete once its last word is written and its clip flags are final. The last vector of its symbol has sv_index ``s + cp + N - 1``. fi_ingress reports a clip two cycles after its vector leaves sv and the header shows the report one cycle later, so with t the cycle in which that last vector, or any later one by the sign of the 32-bit difference, is on sv, the clip flags are final from cycle t + 3. With W the cycle in which the last word is written, page_written_valid pulses in cycle max(W + 2, t + 3), the first cycle in which the header shows the exponents and the valid bit. The valid bit is set for one page a cycle, so where several pages are complete and not yet valid, the lowest-numbered one goes first and the others follow in later cycles. At N = 256 and the real sample rate a backoff of 8 or more puts the last vector of the symbol after the last word, so the page waits for the backoff samples, and a page whose last vector has not arrived waits for it however long the sample input pauses. A clip report never changes the header of a complete page.

.. list-table:: Page header
   :header-rows: 1

   * - Field
     - Written at
     - Value
   * - slot, symbol, scs, fft_log2
     - claim
     - from the event
   * - timing reference
     - claim
     - ramp[19:10] of the event
   * - clip flags
     - claim and until complete
     - OR of the clip reports of fi_ingress with the page's slot and symbol. Reports that come before the claim are kept for the last two symbols that had any.
   * - exponents
     - last word
     - e of each antenna
   * - valid
     - cleared at claim, set when complete
     - 1 when the page holds a complete symbol

Flush discards every event, window and transform in progress and clears every valid bit. A page being written when flush rises gets no page_written_valid, and neither does a written page that is not yet complete, whose wait the flush ends.

Read ports
~~~~~~~~~~

A request is accepted in the cycle rd_valid and rd_ready are both high, and its word appears on rd_rdata with rd_rvalid two cycles later. No request is accepted in reset or flush. Readers of different pages are always accepted. When two or three readers ask for one page in a cycle, one of them is accepted, the first after the last reader that won such a contest, in the order ssb, ls, eq. A reader that asks for a page the unit is writing is never accepted, and the checker flags it as an error.
