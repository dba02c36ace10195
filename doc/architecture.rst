Architecture
============

fi_irx receives one NR downlink carrier on four antennas. fi_ingress aligns the four sample streams into vectors, derotates them and applies sample slips. The vectors feed three consumers at once: fi_search for the PSS, fi_cpml for cyclic-prefix timing and frequency, and fi_fft, which transforms every symbol of every antenna into a page of an 18-page ring. Jobs written by firmware then read those pages. fi_ssb detects the SSS and equalizes the PBCH, fi_ls with fi_pilot, fi_finterp and fi_tinterp estimate the channel and the interference-plus-noise covariance, and fi_eq equalizes the data onto m_eq. fi_ctrl holds the registers and the job queue, owns the pages and the estimate entries, dispatches the work items and merges the reports onto m_meas. Every unit runs on aclk.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Unit
     - Function
     - Storage
   * - fi_ingress
     - lane alignment, NCO derotation, slip and insert, clip count per symbol, power
     - lane FIFOs in flops
   * - fi_search
     - mixing to the SSB centre, half-band decimation to 256 times the spacing, factored PSS correlation for 3 N_ID2 and 9 frequency hypotheses, ranked list of 8 peaks
     - history and pair sums in RAM macros
   * - fi_cpml
     - CP maximum-likelihood timing and fractional CFO on every symbol, gate flag, drift tracker, acquisition accumulator
     - CP region and window buffer
   * - fi_loops
     - timeline, second-order frequency and timing loops, NCO and slip commands, per-symbol ramp and CPE
     - registers
   * - fi_fft
     - CP removal, four single-path delay feedback FFT pipelines in block floating point, ramp and CPE rotation, the page ring and its three read ports
     - input buffers, delay lines, 18 pages of 3,276 x 128 bits
   * - fi_ssb
     - PSS channel estimate, SSS over 336 N_ID1, PBCH DMRS over 8 hypotheses, PBCH MMSE equalization, SSB RSRP and SINR
     - SSB working buffer
   * - fi_pilot
     - one Gold generator per CDM group with jump-ahead, QPSK pilots and cover codes
     - registers
   * - fi_ls
     - LS estimates, mean-delay de-rotation, CDM despreading, residual covariance per bundle, noise variance, pilot CFO, first-path timing, delay spread, Doppler
     - delay line for residuals
   * - fi_finterp
     - polyphase complex FIR along frequency over 16 links, built-in and loaded kernels, exact segment edges
     - two loadable coefficient sets
   * - fi_tinterp
     - six estimate entries, time interpolation as fi_eq reads
     - 6 x 3,276 x 512 bits and covariance
   * - fi_eq
     - LDL of the covariance, per-element or per-pair MMSE-IRC, MMSE or ZF solves, weight application, SINR, output FIFO
     - output FIFO
   * - fi_ctrl
     - AXI4-Lite registers, shadow set, job queue, page and entry ownership, dispatch, m_meas merge, interrupts
     - descriptor RAM, record FIFO

Every memory larger than 4,096 bits sits behind fi_ram_sp or fi_ram_1r1w, which map it onto the ASAP7 fakeram and fakeregfile macros. Shared leaf modules (FIFO, register slice, complex multiplier, CORDIC, reciprocal, normalizer, Gold generator) are in rtl/lib. Field layouts and constants are in rtl/include/fi_defs.vh.

Internal interfaces
-------------------

Sample vectors carry four antennas of one sample each with a free-running 32-bit sample index. A slip drops the input sample that would have become a given output index, and an insert repeats the previous sample there, so the timeline stays on its nominal grid of indices and only the content moves.

fi_loops announces each symbol one symbol ahead with its start index, CP length, FFT size, numerology, symbol and slot number, the window backoff and the rotation that fi_fft applies to bin k, exp(j 2 pi (cpe 2^-16 + ramp k 2^-20)). The rotation folds together the window backoff, the fractional timing, slips inside the slot, the common phase that grows with the frequency refined since the slot boundary, and the NR per-symbol carrier phase. NR restarts the upconversion phase at the useful part of every symbol (TS 38.211 clause 5.4), so a receiver with a continuous oscillator sees symbol l turned by -2 pi f0 t_l, where t_l is the start of its useful part. The carrier phase step register gives f0 in turns per sample, and fi_loops adds the matching phase to each symbol.

The announcement of the last symbol of a slot is the slot-boundary decision. fi_ctrl applies an armed shadow set in that cycle, so symbol 0 of the next slot already uses it.

A page word holds one subcarrier of the four antennas. Page address a is carrier subcarrier a, and FFT bin a - 6 n_prb. Each page header holds the slot, symbol, numerology, FFT size, clip flags, four block exponents, the timing reference and the placement epoch. Readers request words with a valid and ready handshake and receive them in order without backpressure. Two readers of one page are served round robin. The writer and the readers never share a page, because fi_ctrl frees a page only when its reader count is zero.

Work items carry one RS symbol (or double-symbol pair) to fi_ls, one data symbol to fi_eq and one SSB to fi_ssb, with the descriptor fields each unit needs. The units return a done pulse with the job tag, and fi_ctrl releases the pages and entries the item used. No other unit releases anything.

An estimate row holds 16 links (layer times four plus antenna) of 16-bit I and Q with one exponent per layer. A covariance record holds the four real diagonal and six complex upper terms of the 4x4 matrix, an exponent and the noise variance.

Jobs and dispatch
-----------------

When fi_fft starts a page, fi_ctrl adds one reader for every active job and reader unit that needs that symbol. A job committed after one of its pages has started is refused unless a HOLD job of its slot holds the page. A job reserves all its estimate entries at once when its first RS page is written, in the order in which pages are written. A data symbol lists the entries that carry weight for it, and it is dispatched when its page is written and every listed entry is complete.

The entry list of data symbol l follows the time mode:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Mode
     - Entries used
   * - hold
     - the latest RS symbol not after l, else the first RS symbol
   * - linear
     - the nearest RS symbols on each side of l, or the nearest one alone at the ends
   * - linear, causal
     - the two latest RS symbols not after l, else the one latest, else the first
   * - Wiener
     - every RS symbol of the job, up to four
   * - Wiener, causal
     - every RS symbol not after l, else the first

Reserved jobs never wait for unreserved ones, a job never holds more than four of the six entries, and entries are taken in the order in which the RS symbols arrive. So the oldest waiting job gets its entries as soon as the reserved jobs ahead of it finish, and a job for a later slot cannot take entries before the symbols of an earlier slot arrive.

Budgets
-------

At 30 kHz, 273 PRBs and rank 4, m_eq carries one layer of one element per beat. A symbol full of data needs 13,104 beats in a 12,844-cycle symbol, so fi_eq runs ahead of the port from its output FIFO. A slot with one DMRS symbol carries 170,352 beats in 180,000 cycles.

With the DMRS in symbol 2, its last sample arrives about 38,700 cycles into the slot, and all beats must leave by cycle 223,200, 120 us after the slot's last sample. That leaves about 14,100 cycles for the FFT of the DMRS symbol, the LS estimate and the frequency filter. With the first DMRS in symbol 3 and data in symbols 0 to 2, or with a time filter that waits for a later DMRS symbol, the bound cannot be met at one layer per beat, as the design review records.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Size
   * - page ring, 18 x 3,276 x 128 bits
     - 7.5 Mbit
   * - estimate store, 6 x 3,276 x 512 bits, and bundle covariance
     - 10.1 Mbit and 0.7 Mbit
   * - FFT input buffers and delay lines
     - about 1.3 Mbit
   * - CP buffer, search delay lines, coefficient sets, job queue
     - under 0.2 Mbit
