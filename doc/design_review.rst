Design review
=============

The architecture was reviewed twice before and during design by engineers who had no part in it. They worked concrete cases through the plan and reported only faults they could show. Each row gives the failing case, its severity, the fix taken (or the reason for none) and the test or run that covers it. The status column says whether that test exists and passes in the current tree; a row whose test is not yet written says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Estimate entries allocated in symbol order deadlock: a rank-2 PDSCH with DMRS in symbols 2, 5, 8 and 11 and Wiener time weights, followed by a PDCCH, fills the six entries so that the PDSCH waits for an entry held by the PDCCH, which fi_eq never reaches. Two four-DMRS PDSCH jobs deadlock the same way.
     - hang
     - A job reserves all its entries (at most four) at once before its first RS symbol is estimated. fi_ls keeps work per job, and fi_eq serves the oldest reserved job whose next symbol is ready.
     - ``ctrl_dr1_deadlock`` in ``test_ctrl``, dispatcher progress assertion in the fi_ctrl checker
   * - DR2
     - First DMRS in symbol 3 with data in symbols 0 to 2 at rank 4 and 273 PRBs: the last m_eq beat leaves about 17 us after the 120 us bound even with no processing time, because m_eq carries one layer a beat.
     - target missed
     - None at the specified port width and clock. The bound is met and tested with the DMRS in symbol 2. The symbol-3 case and time filters that wait for a later DMRS are measured and listed as known issues.
     - ``top_latency_dmrs2`` and ``top_latency_dmrs3`` in ``test_top``
   * - DR3
     - A job committed after its first page has started but before it is written is accepted, the page's reader count misses it, the page is reused under it and a later release underflows the count.
     - corruption, hang
     - The cut-off is the page start, decided in the same step as the commit. A page start wins a same-cycle commit. Counts saturate under an assertion.
     - ``ctrl_commit_vs_page_start`` in ``test_ctrl``, count assertions in the fi_ctrl checker
   * - DR4
     - A PDSCH scheduled by a PDCCH of its own slot cannot be committed before its first page starts and is refused.
     - target missed
     - HOLD jobs claim a slot's symbols for firmware. A job committed while its pages are held adds its readers to written pages. Firmware then releases the HOLD.
     - ``ctrl_hold_late_commit`` in ``test_ctrl``
   * - DR5
     - Jobs queued before a numerology change or a slot renumbering run on the wrong configuration or never start.
     - corruption, hang
     - Every job is checked again when its slot starts and is retired with a status record if it no longer fits or its slot has passed.
     - ``ctrl_retire_on_numerology`` in ``test_ctrl``
   * - DR6
     - A flush while m_eq is held off drops TVALID without a handshake, leaves the packet without TLAST and loses queued jobs without status.
     - corruption
     - Offered beats complete, open packets end with one aborted TLAST beat, every job is retired with a flushed record, registers keep their values.
     - ``eq_flush_midpacket`` in ``test_eq``, ``ctrl_flush`` in ``test_ctrl``, AXI4-Stream stability assertions
   * - DR7
     - Shadow registers written in two accesses that straddle a slot boundary apply an inconsistent set.
     - corruption
     - An arm write checks the set and applies it whole at the next boundary. An arm in the boundary cycle applies at the following one.
     - ``ctrl_arm_boundary`` in ``test_ctrl``
   * - DR8
     - A dropped RS symbol never completes its entry, so the data symbols that use it wait for ever.
     - hang
     - A dropped RS symbol completes its entry marked failed, and the dependent elements leave flagged and zeroed.
     - ``ctrl_drop_rs`` in ``test_ctrl``, ``eq_failed_entry`` in ``test_eq``
   * - DR9
     - MMSE with a near-zero channel column: 1/(1 - MSE) overflows or changes sign and the SINR goes negative without a flag.
     - corruption
     - The gain g = 1 - MSE is computed directly and floored. Under the floor the layer is flagged with the minimum SINR.
     - ``eq_rank_deficient`` in ``test_eq``
   * - DR10
     - PSS correlation on raw samples needs about 590 complex multiplies a cycle.
     - cannot be built
     - Partial sums of 16 samples against a coarsely quantized replica, then constant rotations per frequency hypothesis: about 37 complex multiplies a cycle.
     - ``search_offsets`` in ``test_ssb``, synthesized cell count of fi_search from ``make synth``
   * - DR11
     - The 0.9 gate removes every CP estimate below about 9.5 dB SNR, so the CRB target and low-SNR tracking have no input.
     - target missed
     - Every symbol yields an estimate with a gate flag. The CRB target is measured on ungated estimates at the known timing. Low-SNR tracking rests on pilots.
     - ``cpml_crb_sweep`` in ``test_front``
   * - DR12
     - Pair weights taken from the even subcarrier at 300 ns delay spread lose about 2 dB against per-element weights at 20 dB SNR.
     - target missed
     - Pair weights come from the mean of the pair's estimates. Per-element weights can be chosen at ranks 3 and 4. The loss of pairing is measured.
     - ``eq_pairing`` in ``test_eq``
   * - DR13
     - With L_max 8 the PBCH DMRS carries no half-frame bit, so a reported half-frame is wrong and slots are renumbered ten slots off.
     - corruption
     - The half-frame is reported for L_max 4 only and flagged unknown for L_max 8.
     - ``ssb_lmax8_second_half`` in ``test_ssb``
   * - DR14
     - One c_init per RS symbol cannot descramble DMRS whose CDM groups use different c_init, so layers 3 and 4 are wrong.
     - corruption
     - c_init is given per RS symbol and CDM group, and fi_pilot runs one generator per group.
     - ``chest_cinit_per_group`` in ``test_chest``
   * - DR15
     - Despreading before the mean-delay de-rotation leaves cross-port leakage near -22 dB instead of -25 dB at 300 ns delay spread.
     - minor
     - fi_ls de-rotates the LS products before despreading.
     - ``chest_derotate_leakage`` in ``test_chest``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - NR restarts the upconversion phase at the useful part of every symbol. With a continuous receive oscillator at 3500.01 MHz and 30 kHz spacing, successive symbols differ by about 53 degrees, so a data symbol three symbols from its DMRS is equalized 160 degrees off, and the pilots report a false frequency error. A waveform model without the phase reset hides it.
     - corruption
     - fi_loops adds the per-symbol phase derived from the carrier phase step register and each symbol's useful-part start to the rotation that fi_fft applies. The waveform model applies the phase reset of TS 38.211 clause 5.4.
     - ``loops_carrier_phase`` in ``test_front``, ``top_phase_reset`` in ``test_top``
   * - SR2
     - Descriptors could not state where the DMRS sequence starts. SIB1 counts it from the first PRB of CORESET 0 and other PDSCHs from common resource block 0, so jumping to the first pilot of the PRB range from carrier PRB 0 gives wrong pilots.
     - corruption
     - Every descriptor carries a signed offset from carrier PRB 0 to the sequence reference point, and fi_pilot includes it in the jump.
     - ``chest_ref_offset`` in ``test_chest``
   * - SR3
     - Reserving entries in commit order lets a job for a later slot, committed first, take four entries and block jobs of the current slots until their symbols are dropped.
     - corruption
     - Entries are reserved when a job's first RS page is written, in page-written order, all at once. A job for a later slot reserves only when its own RS symbol arrives.
     - ``ctrl_cross_slot_reserve`` in ``test_ctrl``
   * - SR4
     - With a single port and no cover code, every built-in kernel passes through its input points, so the residual at a pilot is zero, the covariance is rounding noise and R has zero pivots.
     - corruption
     - Single-port residuals are taken against a leave-one-out estimate from the neighbouring pilots with its own scale factor, and fi_eq puts a floor under every pivot of R.
     - ``chest_single_port_noise`` in ``test_chest``, ``eq_pivot_floor`` in ``test_eq``
   * - SR5
     - At 0 dB SNR the gate passes no CP estimate, so nothing removes the up to 5 kHz left by the 10 kHz search grid before the SSB job, and fi_ssb averages its channel over symbols that have turned by tens of degrees.
     - corruption
     - fi_cpml accumulates the ungated complex CP correlation over a register-set number of symbols for acquisition, and firmware loads the NCO from it before the SSB job. The gate stays for single-symbol tracking estimates.
     - ``cpml_acq_accumulate`` in ``test_front``
