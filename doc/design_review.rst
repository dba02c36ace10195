Design review
=============

The architecture was reviewed twice before and during design, its later changes once more, and the placement rules that answer CR10 and CR11 again before their RTL, each time independently of its design. Concrete cases were worked through the architecture, and only faults that could be shown were reported. Each row gives the failing case, its severity, the fix taken (or the reason for none) and the test or run that covers it. The last column names the tests and says whether they pass. A known failure is listed in the README with its reason.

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
     - ``t_dr1_wiener`` and ``t_dr1_two_jobs`` in ``make test_ctrl`` (pass); ``deadlock_wiener`` and ``deadlock_two`` in ``make test_top`` (pass)
   * - DR2
     - First DMRS in symbol 3 with data in symbols 0 to 2 at rank 4 and 273 PRBs: the last m_eq beat leaves about 17 us after the 120 us bound even with no processing time, because m_eq carries one layer a beat.
     - target missed
     - None at the specified port width and clock. The bound is met and tested with the DMRS in symbol 2. The symbol-3 case and time filters that wait for a later DMRS are measured and listed as known issues.
     - ``throughput_4096`` in ``make test_top`` (passes: 38,747 cycles from the slot's last sample to the last beat, every beat equal to the model); ``latency_dmrs3`` in ``make test_top`` (passes on every value and records 51,461 cycles, listed in the README)
   * - DR3
     - A job committed after its first page has started but before it is written is accepted, the page's reader count misses it, the page is reused under it and a later release underflows the count.
     - corruption, hang
     - The cut-off is the page start, decided in the same step as the commit. A page start wins a same-cycle commit. Counts saturate under an assertion.
     - ``t_commit_vs_start`` in ``make test_ctrl`` and ``commit_race`` in ``make test_top`` (pass), count assertions in the fi_ctrl checker
   * - DR4
     - A PDSCH scheduled by a PDCCH of its own slot cannot be committed before its first page starts and is refused.
     - target missed
     - HOLD jobs claim a slot's symbols for firmware. A job committed while its pages are held adds its readers to written pages. Firmware then releases the HOLD.
     - ``t_hold_late`` in ``make test_ctrl`` and ``hold_late`` in ``make test_top`` (pass)
   * - DR5
     - Jobs queued before a numerology change or a slot renumbering run on the wrong configuration or never start.
     - corruption, hang
     - Every job is checked again when its slot starts and is retired with a status record if it no longer fits or its slot has passed.
     - ``t_retire`` in ``make test_ctrl`` and ``numerology_change`` in ``make test_top`` (pass)
   * - DR6
     - A flush while m_eq is held off drops TVALID without a handshake, leaves the packet without TLAST and loses queued jobs without status.
     - corruption
     - Offered beats complete, open packets end with one aborted TLAST beat, every job is retired with a flushed record, registers keep their values.
     - ``flush`` in ``make test_eq`` and ``t_flush`` in ``make test_ctrl`` (pass), AXI4-Stream stability assertions; ``flush_front`` and ``flush_holdoff`` in ``make test_top`` (pass)
   * - DR7
     - Shadow registers written in two accesses that straddle a slot boundary apply an inconsistent set.
     - corruption
     - An arm write checks the set and applies it whole at the next boundary. An arm in the boundary cycle applies at the following one.
     - ``t_arm`` in ``make test_ctrl`` and ``arm_boundary`` in ``make test_top`` (pass)
   * - DR8
     - A dropped RS symbol never completes its entry, so the data symbols that use it wait for ever.
     - hang
     - A dropped RS symbol completes its entry marked failed, and the dependent elements leave flagged and zeroed.
     - ``t_dropped_symbols`` in ``make test_ctrl``, ``fail`` in ``make test_eq`` and ``page_overflow`` in ``make test_top`` (pass)
   * - DR9
     - MMSE with a near-zero channel column: 1/(1 - MSE) overflows or changes sign and the SINR goes negative without a flag.
     - corruption
     - The gain g = 1 - MSE is computed directly and floored. Under the floor the layer is flagged with the minimum SINR.
     - ``ill`` in ``make test_eq``, ``rank_deficient_mmse`` and ``rank_deficient_zf`` in ``make test_top`` (pass)
   * - DR10
     - PSS correlation on raw samples needs about 590 complex multiplies a cycle.
     - cannot be built
     - Partial sums of 16 samples against a coarsely quantized replica, then constant rotations per frequency hypothesis: about 37 complex multiplies a cycle.
     - search cases at 0, +/-20 and +/-40 kHz and the loss against the exact correlation at 0 dB SNR in ``make test_ssb`` (pass); the cell count of fi_search is listed in the README
   * - DR11
     - The 0.9 gate removes every CP estimate below about 9.5 dB SNR, so the CRB target and low-SNR tracking have no input.
     - target missed
     - Every symbol yields an estimate with a gate flag. The CRB target is measured on ungated estimates at the known timing. Low-SNR tracking rests on pilots.
     - ``make crb_front`` (worst 0.34 dB above the bound, limit 3 dB) on the bit-true model of fi_cpml, which ``make test_front`` matches bit for bit
   * - DR12
     - Pair weights taken from the even subcarrier at 300 ns delay spread lose about 2 dB against per-element weights at 20 dB SNR.
     - target missed
     - Pair weights come from the mean of the pair's estimates. Per-element weights can be chosen at ranks 3 and 4. The loss of pairing is measured.
     - ``pair_r3`` and ``pair_r4`` in ``make test_eq`` (bit-exact); the pairing loss is measured on the double model by ``make accuracy``
   * - DR13
     - With L_max 8 the PBCH DMRS carries no half-frame bit, so a reported half-frame is wrong and slots are renumbered ten slots off.
     - corruption
     - The half-frame is reported for L_max 4 only and flagged unknown for L_max 8.
     - ``ssb_l8_*`` cases in ``make test_ssb`` (pass); ``ssb_lmax8_hf1`` in ``make test_top`` (passes)
   * - DR14
     - One c_init per RS symbol cannot descramble DMRS whose CDM groups use different c_init, so layers 3 and 4 are wrong.
     - corruption
     - c_init is given per RS symbol and CDM group, and fi_pilot runs one generator per group.
     - ``type1_rank4_parabolic_cinit`` in ``make test_chest`` (passes)
   * - DR15
     - Despreading before the mean-delay de-rotation leaves cross-port leakage near -22 dB instead of -25 dB at 300 ns delay spread.
     - minor
     - fi_ls de-rotates the LS products before despreading.
     - ``chest_derotate_leakage`` in ``make test_chest``: -24.8 dB with de-rotation against -21.7 dB without for type 1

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
     - carrier phase checks in ``make test_front``, ``front_carrier``, ``loops_carrier`` and ``pdsch_carrier`` in ``make test_top`` (pass)
   * - SR2
     - Descriptors could not state where the DMRS sequence starts. SIB1 counts it from the first PRB of CORESET 0 and other PDSCHs from common resource block 0, so jumping to the first pilot of the PRB range from carrier PRB 0 gives wrong pilots.
     - corruption
     - Every descriptor carries a signed offset from carrier PRB 0 to the sequence reference point, and fi_pilot includes it in the jump.
     - ``pdcch_coreset0_prb100`` in ``make test_chest`` and ``sib1_coreset0`` in ``make test_top`` (pass)
   * - SR3
     - Reserving entries in commit order lets a job for a later slot, committed first, take four entries and block jobs of the current slots until their symbols are dropped.
     - corruption
     - Entries are reserved when a job's first RS page is written, in page-written order, all at once. A job for a later slot reserves only when its own RS symbol arrives.
     - ``t_cross_slot`` in ``make test_ctrl`` (passes)
   * - SR4
     - With a single port and no cover code, every built-in kernel passes through its input points, so the residual at a pilot is zero, the covariance is rounding noise and R has zero pivots.
     - corruption
     - Single-port residuals are taken against a leave-one-out estimate from the neighbouring pilots with its own scale factor, and fi_eq puts a floor under every pivot of R.
     - ``single_port_10db_noise`` and ``trs_single_port`` in ``make test_chest``, ``pdcch_noise`` in ``make test_top`` (pass); the pivot floor of fi_eq includes the quantization of the page
   * - SR5
     - At 0 dB SNR the gate passes no CP estimate, so nothing removes the up to 5 kHz left by the 10 kHz search grid before the SSB job, and fi_ssb averages its channel over symbols that have turned by tens of degrees.
     - corruption
     - fi_cpml accumulates the ungated complex CP correlation over a register-set number of symbols for acquisition, and firmware loads the NCO from it before the SSB job. The gate stays for single-symbol tracking estimates.
     - acquisition-sum cases in ``make test_front`` (pass); ``acq_ssb`` and ``acq_pdsch`` in ``make test_top`` (pass)

Review of the changes
---------------------

The redesigned search, the folded equalizer, the overlapping fi_ls work items, the exact loop fusion with the front-end flush, the m_meas drop rule and the placement hold were reviewed against the requirements in the same way. So were the four-entry event queues of fi_fft and fi_cpml with their room signal to fi_loops, and the fi_loops report of the loop inputs it holds, which replaces the quiet timer of the placement hold (CR10 to CR12).

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR1
     - N = 4096 at 30 kHz, lanes at two cycles a beat for 80 beats after a 72-cycle gap (2.9 cycles on average), or the catch-up after a flush held 100 cycles: decimated samples arrive 32 cycles apart while the correlator takes one every 44, so a sample is dropped and the history restarts.
     - target missed
     - A four-sample queue sits in front of the correlator. No sample is dropped while at most n + 3 decimated samples arrive in any n x 44 cycles (n x 88 at 15 kHz), and the SEARCH record flags an overrun beyond that.
     - ``search_burst`` in ``make test_ssb`` (passes)
   * - CR2
     - m_meas ready one cycle in 4,000: the consecutive hold-off never reaches MEAS_LIMIT, so job status records wait for room, and after a flush of 16 jobs every commit is refused for about 24,000 cycles and tags free one per 12,000 cycles.
     - target missed
     - MEAS_LIMIT bounds the consecutive cycles in which a job status record is offered. Past it, job records that find the record FIFO full are dropped whole and counted.
     - ``t_meas_holdoff`` in ``make test_ctrl`` (passes), ``meas_hold`` and ``meas_trickle`` in ``make test_top`` (pass)
   * - CR3
     - Three 6-PRB PDCCH items in a row: the measurements of an item take about 480 cycles whatever its size, so the front end of the third item waits about 355 cycles against a stated bound of 64.
     - minor
     - None in the RTL, because the next item's slope needs the CORDIC sequencer that the measurements hold. The bound is stated as 64 cycles, or 480 where the item before the boundary is shorter than the measurements of the one before it.
     - ``stream_pdsch_pdcch_trs_273`` (53 cycles at most) and ``stream_pdcch_6prb`` (246 at most) in ``make test_chest`` (pass); listed in the README
   * - CR4
     - TRS in symbols 4 and 8 with an acquisition step of 0.2 SCS between symbols 5 and 6: the pilot CFO is measured against the mean frequency over symbols 4 to 7 but compared with the frequency of symbol 8, so the loop is pushed 1.25% of the spacing off at a shift of 3.
     - minor
     - The pilot CFO is compared with the length-weighted mean of the loop frequency over the symbols from the earlier pilot symbol to the one before the later, from a running weighted sum in each symbol record and a reciprocal table of the span lengths.
     - ``step_trs_30k`` and ``step_trs_15k`` in ``make test_front``, ``loops_step_trs`` in ``make test_top`` (pass)
   * - CR5
     - The timeline is placed again while it runs: an estimate of the old timeline for slot 3 symbol 6 arrives after the new record of that symbol and is matched to it by slot and symbol, so the timing loop jumps by four samples at a shift of 1.
     - minor
     - A 2-bit placement epoch, advanced by every placement and cleared by reset and flush, travels with every timeline event, CP estimate, page header and pilot input. fi_loops drops and counts inputs of another epoch, and fi_ls compares two RS symbols for the CFO only within one epoch.
     - ``replace_late`` in ``make test_front``, ``loops_replace`` in ``make test_top`` (pass)
   * - CR6
     - A flush with six beats buffered in each lane: vectors still leave fi_ingress during the flush, and the specification did not say whether the search mixer, the half-band stages and the power windows count them.
     - minor
     - The interface section states the RTL's behaviour: vectors that leave fi_ingress while flush is high keep their sample index but reach no clip count, power window or search step, the first vector after the flush starts the power window, the search mixer phase and the half-band stages, and a flush clears the clip counts.
     - ``flush_clip`` in ``make test_top`` reads CLIP0 to CLIP3 and PWR0 to PWR3 after a flush in traffic and compares them with the bit-true model, which follows the text (passes)
   * - CR7
     - The timeline is placed four times while m_eq holds a page of the first placement: the two-bit epoch of that page equals the current one again, so its page start, page drop and the pilot CFO of fi_ls are taken as current.
     - corruption
     - fi_ctrl holds a placement while anything of the epoch it would reuse is in the block (events in fi_fft and fi_cpml, busy pages, loop inputs on the fi_loops ports and in the fi_loops report of the inputs it holds), and fi_ls drops its kept RS symbol when a placement starts its epoch again. TL_POS.PLACE_PENDING shows the hold.
     - ``epoch_wrap`` and ``epoch_pending_flush`` in ``make test_top`` (pass), the placement tests of ``make test_ctrl`` (``t_place_hold`` and ``t_place_loops_held``, pass), the held-input case of the loops test in ``make test_front`` (passes), the epoch checkers of fi_ctrl, fi_loops_fuse and fi_irx, and the fi_ctrl_jobs proof with a free epoch and a free fi_loops report in ``make formal`` (passes)
   * - CR8
     - A GO written 7 samples into the cyclic prefix of a symbol at 12 cycles a sample: fi_fft's two-deep event queue is full, the first event of the new placement is dropped without a page start or drop, its count in fi_ctrl never returns to zero and the third later placement waits for ever.
     - hang
     - No event is dropped any more (CR9), so fi_ctrl counts every event until its page start, page drop or estimate, and the lost-event report of fi_fft and fi_cpml was removed.
     - ``t_event_held`` in ``make test_ctrl`` (a placement held until the page drop of the event that fi_fft still holds, passes), the event counts of the fi_irx epoch checker, and the event-queue tasks of ``make formal`` (pass, run alone with ``FORMAL_ONLY``)
   * - CR9
     - The same GO: the dropped event is the first symbol of the new placement, which gets no page and no CP estimate.
     - corruption
     - fi_fft and fi_cpml queue four events and show events_room, and fi_loops starts an event only while both have room. Four entries cover a placement whose GO and first symbol fall in the cyclic prefix of a symbol after the next symbol is announced, so such a placement never waits (front-end numerics, Event queues). The first placed symbol gets its page and estimate whenever its window and region come after those of the old events still queued, its event is announced before the cycle of its window start, and its region begins three or more cycles after the announcement (interface specification, Requests that meet).
     - ``n256_place`` in ``make test_front`` and the placement segment of ``make test_fft`` (pass, and fail on the two-entry queues), ``a_events_fit`` of the fi_fft and fi_cpml checkers in every simulation, the fi_fft_capture and fi_cpml tasks of ``make formal`` (pass, run alone with ``FORMAL_ONLY``), ``place_cp_cr9`` and ``place_random`` in ``make test_top`` (pass). Under the lead rule of CR11 the two top-level tests no longer fill four entries (PR5), so the four-entry case is covered by the unit tests and proofs named here and by the GOs in a cyclic prefix of ``place_seq``
   * - CR10
     - A placement 600 samples in the past at N = 256, 30 kHz, one vector every 3 cycles: GO at index 2022, the start of symbol 7, with PLACE_INDEX 1422. fi_loops announces placed symbols 0 to 3 at indexes 2034 to 2084 while the reader of fi_cpml works on old symbol 7, so the writer holds placed symbol 0 and three more are queued, all late. At index 2303 the ticket of symbol 7 enters the four-entry ticket FIFO of fi_cpml_final and waits about 80 cycles for its estimate. The late tickets of placed symbols 0, 1 and 2 follow 6 cycles apart, and the ticket of symbol 3 finds the FIFO full and is discarded. Symbol 3 never gets an estimate, the fi_cpml event count of its epoch in fi_ctrl stays at 1, and the fourth placement after it, which would reuse that epoch, waits for ever (PLACE_PENDING reads 1 until a flush or reset). The statement that fi_cpml turns every queued event into exactly one estimate (register section, Placement hold) no longer holds. The same happens after one placement at or before its first symbol while the last window before a slot boundary at which the FFT size shrank from 4096 to 256 is captured (GO at index 12752 with PLACE_INDEX 12802, old symbol 13 at 13252), and after placements 100 samples apart.
     - hang
     - The reader of fi_cpml takes an event from the writer only while the ticket FIFO, counted with the ticket on its way, has room, so a late ticket behind an estimate on its way waits in the writer, the event queue and fi_loops instead of being discarded. The FIFO keeps four entries, and a comparator is the only added logic (front-end numerics, Event queues). The late estimates then leave fi_cpml back to back behind the estimate of old symbol 7, and the fi_loops estimate queue of two, stalled behind the events of the catch-up, was offered them while full (``a_s_stable``). Which of them it dropped depended on a cycle that the model does not follow. Second fix, in the RTL: a late estimate (metric and gate 0) is discarded at the fi_loops input in the cycle of its pulse, before the queue, and counted in word 7 bits 31:24 of the LOOPS record. Any other input that finds two of its kind queued is discarded there too and counted in its own field, so a queue is offered an input only with room. fi_ctrl sees a discarded input on the ports in the cycle of its pulse only. A non-late estimate finds the queue full only in a burst of placements whose lead points have passed (front-end numerics, Errors and updates). A placement 16 N or more samples in the past is refused with ``ERR_STATUS.PLACE_PAST``, which bounds the catch-up to 20 events at one FFT size (design review PR3, register section, Placement hold).
     - ``n256_place_past`` in ``make test_front`` (the case above at the unit, fails with ``a_ticket_room`` on the earlier RTL, passes), ``a_ticket_room`` of the fi_cpml checker in every simulation and of the fi_cpml task of ``make formal`` (passes, run alone with ``FORMAL_ONLY``, and fails on the earlier RTL), and ``place_past`` in ``make test_top`` with the frequency loop on (passes)
   * - CR11
     - A placement far ahead corrected by a second one, at N = 256 and one vector every 3 cycles: GO at index 2000 with PLACE_INDEX 102000, then GO at index 2300 with PLACE_INDEX 2500. The first event of the first placement stays at the head of the fi_fft queue and in the writer of fi_cpml until its window and region arrive at index 102000, because both units serve events in the order announced. The second timeline fills both queues behind it, fi_loops waits for room from index 3053, and every symbol of the current placement gets a page drop and a late estimate until index 109213, after about 390 events of catch-up. The offset can be up to 2^31 samples. The interface section on requests that meet says that the old timeline keeps at most the symbol whose start the sample index last reached and the next one, which does not hold here.
     - hang
     - Lead rule, in the RTL: the first event of a placement at index p is announced at its lead point p - (N + cp), with N and cp those of the configuration active in the cycle of the comparison and cp that of the placed symbol itself (the longer first CP where it is symbol 0, or symbol 7 at 15 kHz). The point is compared with sv_index by the sign of the 32-bit difference in every cycle, so a point that has passed means at once. The placement still takes effect at place_valid: the epoch advances, the table and counters clear and the old timeline announces no more events. A placement waiting for its lead point has announced nothing, so the second GO of the case replaces it without leaving an event in fi_fft or fi_cpml, and a stop or flush drops it. PLACE_PENDING reads 0 and tl_running 1 during the wait, and no slip or NCO word leaves, because both leave only with events. Every announced event then starts at most N + cp_max samples after the sample index at its announcement, and an event at the head of the fi_fft queue leaves within 2N + 2 cp_max + 4 vectors (front-end numerics, Lead and queue bounds). Retiring queued events, the alternative, would have changed the outcomes of ``loops_replace`` and ``replace_jobs``. The lead rule changes only when first events are announced. In the case above, placement 1 waits for index 101,722. Placement 2 (lead point 2226, GO at 2300) is announced at once, while fi_fft captures the window of old symbol 7 and fi_cpml reads its region (symbol 6 has left both), and its symbol 8 at 2500 gets a page, a CP estimate and its m_eq output.
     - ``place_correct`` in ``make test_top`` (passes). The loss of four estimates after index 102000 was shown in the simulation outside the suite only.
   * - CR12
     - A stop, a smaller FFT size and a placement while the old windows run: N = 4096 with backoff 0 at one vector every 2 cycles, TL_STOP at index 4555 (71 samples into symbol 2, after symbol 3 was announced), N = 256 with backoff 4 made active at once because the timeline is stopped, then GO at index 4571 with PLACE_INDEX 4670. The two old windows keep fi_fft capturing until index 13251, the queue fills, and fi_loops waits for room from index 5219 to 13254 apart from two short breaks. It then catches up at one event per 27 vectors. Slot 11 symbols 5, 6 and 7, whose windows start at 13460, 13734 and 14008, after every earlier window, are announced at 14017, 14044 and 14071 and dropped, although the interface section on requests that meet gives each such symbol a page. The list of waiting cases in the front-end numerics (Event queues) lacks a placement after a stop with a smaller FFT size, and after any wait the symbols whose windows start during the catch-up are lost, not only those whose windows have passed.
     - documentation
     - None in the RTL. The front-end numerics (Event queues) list a stop followed by a smaller FFT size and a placement among the cases in which an event waits, with this case as the example, and state that after any wait fi_loops catches up at up to one event a vector. Every symbol whose window has begun by the cycle in which its event is announced gets a page drop and a late estimate, during the catch-up as well as during the wait. The interface section on requests that meet gives a page only to a symbol whose event is announced before its window and a CP estimate only to one whose region comes three or more cycles after its announcement. The README lists the loss as a known limitation. The lead rule of CR11 does not change this example: the lead point of PLACE_INDEX 4670 at N = 256 is at most 4670 - 274 = 4396, before the GO at 4571, so the first event is announced at once as before. The GO is ahead of its index, so the refusal of placements 16 N in the past does not apply. The wait and the loss stay as described.
     - None. The case was shown in a simulation outside the suite, and no test of the suite covers it.

Review of the placement rules
-----------------------------

The lead rule for the first event of a placement, the refusal of placements 16 N or more samples in the past and the discard of late estimates at the fi_loops input were reviewed against the requirements before the RTL and the model follow them, and the bounds of the front-end numerics (Lead and queue bounds) were computed again. The CR9, CR10, CR11 and CR12 cases, a far placement corrected after its lead point but before its first window, a stop and a flush while a placement waits for its lead point, a GO refused while another placement is held pending, four placements in a row that each replace a waiting one (the epoch copy of fi_ctrl and the live bits still hold the fourth while the first timeline has items in the block, and no epoch is reused with items in it), the new error bit with its interrupt cause, and the placements of ``place_past`` follow the rules without a fault (its fourth placed symbol, at 2248, gets a page drop and a late estimate because its region begins before the reader of fi_cpml takes the late symbol 0 at 2303, and word 7 of the first LOOPS record of the placement reads 0x04000002, for four late estimates and the dropped estimates of old symbols 6 and 7). Plain wording errors found in the same pass were corrected in place.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR1
     - Sv leaves out the writing of the last page of the reused epoch. N = 4096 at 30 kHz, backoff 0, one vector every 8 cycles: timeline E announces symbol 1 at the vector of symbol 0 (s0) and is replaced 64 cycles later (i_E = s0 + 8) by a placement far ahead. Two more far placements follow 16 cycles apart, and placement P, which reuses the epoch of E, is written 48 cycles after i_E. The window of symbol 1 runs from s0 + 4,736 to s0 + 8,831, and its page, which has no reader, is written within N + 80 cycles of that last vector (FFT numerics, Buffer and bursts). P is pulsed about 74,766 cycles after i_E, later than Sv at 8.0 cycles a vector (71,944 cycles, the value of ``FI_PLACE_SETTLE_CYC``), although every rule is kept. The estimates of E are done by about 71,376 cycles.
     - documentation
     - Sv adds N + 86 cycles for the page (the write, page_written_valid, page_free and the three cycles of the hold), together with the service time of PR2, so that ``Sv(N) = (2 N + 2 cpx + W + 4) vectors + (N + 290) cycles``. ``FI_PLACE_SETTLE_CYC`` becomes 76,090 cycles, and Sv at 3.0 cycles a vector 2,415 cycles at N = 256 and 31,275 at N = 4096.
     - ``place_seq_1`` to ``place_seq_3`` in ``make test_top``, whose progress check takes Sv as ``FI_PLACE_SETTLE_CYC`` (pass)
   * - PR2
     - The sequencer can be busy with three events, not two, before it takes a queued estimate. N = 256: the vector of s_n starts event n + 1 in cycle t, an estimate of an earlier region arrives in t + 1, and place_valid arrives in t + 63, one cycle before the tl_valid of n + 1, so that event is not dropped. The placement, its first event (lead point passed) and its second (the vectors reach p during the first) go ahead of the estimate, which starts in about t + 193, and a second queued estimate in about t + 202, against the 137 cycles stated in the front-end numerics (Lead and queue bounds, Errors and updates). The 240 cycles of Sv, 80 + 137 + 3 with 20 to spare, then do not cover the estimate term (80 + 201 + 3 cycles and one a late ticket).
     - documentation
     - a queued estimate is taken within 3 x 64 + 9 = 201 cycles, and Sv takes the larger of the page term of PR1 and the estimate term, both within N + 290 cycles. Two non-late estimates still fit the queue, because the regions of the last old symbol and of the first placed one are the only two that can end within 201 cycles of each other.
     - ``place_seq_1`` to ``place_seq_3`` in ``make test_top`` (pass)
   * - PR3
     - The catch-up of a placement into the past takes more than 17 events, because the sample index advances while fi_loops waits for room and while each event is computed. N = 256 at 30 kHz, one vector every 3 cycles, events of 64 cycles, GO at the start of old symbol n as in CR10 with PLACE_INDEX p = i - 4,095: fi_loops announces placed symbols 0 to 3, then waits for room until the capture of n ends (about i + 272) and the reader of fi_cpml has finished n (about i + 282). It then announces an event every 21.3 vectors, and placed symbol 17 (start p + 4,662) is announced at about p + 4,678, so symbol 18 is due at once. The catch-up is 19 events, symbols 0 to 18.
     - documentation
     - the catch-up count includes the waiting of Ev vectors and 64 / 2.9 = 22.1 vectors an event at the fastest pace, so it is at most ``2 + (16 N + Ev + 22.1 K) / (N + 9 N / 128)`` events K, which is 20 at N = 256 and 19 at N = 4096. The catch-up then ends within Ev + 20 vectors and 1,280 cycles of the placement. Across a change of FFT size, Ev is that of the larger size and the symbol that of the smaller, which gives 54 events from 4096 to 256. No job hangs, because every event of the catch-up still leaves with a page drop and a late estimate.
     - ``place_past`` (the case of CR10 with 600 samples) and ``place_seq_1`` to ``place_seq_3``, each with a placement up to seven symbols into the past, in ``make test_top`` (pass)
   * - PR4
     - fi_ctrl measures the distance into the past with the FFT size that is active at the pulse, but the catch-up can run with the next one. N = 4096 to 256 armed at 30 kHz: the event of symbol 13 leaves with tl_boundary in cycle t and the set becomes active in t + 1. place_valid arrives in t - 1 with PLACE_INDEX 60,000 samples behind sv_index, below 16 x 4096 = 65,536, so it is taken and does not drop that event. Its first event is computed with N = 256 (front-end numerics, Timeline), and the catch-up covers about 220 symbols of 274 samples, and more while the long old windows are captured, against the 17 of the register section (Placement hold).
     - documentation
     - while a set is armed, fi_ctrl compares with 16 times the smaller of the active and the armed FFT size. The catch-up then stays within the 54 events of PR3. Otherwise the register section states the catch-up for this case, up to about 300 events and 19,200 cycles.
     - ``place_seq_1`` to ``place_seq_3`` in ``make test_top``, with a GO between 16 x 256 samples and 16 N of the long slot behind while N = 256 is armed, which must be refused (pass)
   * - PR5
     - The lead rule removes the four-entry case from the top-level tests of CR9. In ``place_cp_cr9`` (N = 256, backoff 3, GO at 14,049, 7 samples into the CP of slot 3 symbol 7, placed symbol 9 at 14,590) the lead point is 14,316. The capture of old symbol 7 has ended at 14,312, so fi_fft holds only old symbol 8 when the first placed event arrives, and two entries suffice. ``place_random`` places two or three symbols after the GO symbol. Both tests place symbols on the grid of the old timeline, and such a first symbol gets a page only where the old timeline has not announced it, so at most one old event is queued when it is announced and two entries suffice. Both tests now pass on the two-entry queues, and the CR9 row claims the opposite.
     - documentation
     - the CR9 row names ``n256_place``, the placement segment of ``make test_fft`` and the formal tasks as the cover of the four entries once the RTL follows, and ``place_seq`` adds GOs in the CP of a symbol after the next is announced, with PLACE_INDEX inside that CP and no jobs, which fill four entries.
     - the GOs in a cyclic prefix of ``place_seq_1`` to ``place_seq_3`` in ``make test_top`` (pass)
   * - PR6
     - The interface section (Requests that meet) gives a CP estimate to a placed symbol whose region begins three or more cycles after the last vector of the last old region, and states that the RTL needs four. At one vector every 3 cycles, a placed region that begins with the vector after the old region ends is three cycles later, and the model and the RTL differ on whether the symbol gets a late estimate, which decides the loop update and every later output.
     - documentation
     - the rule states four cycles, as the writer of fi_cpml spends one cycle each on the hand-over to the reader, the next event and its bounds, and the model follows. The text cited a testbench file for this and now cites this row.
     - None. No test of the suite places a region one vector after an old one.

Review of the delay-spread and record-order rules
-------------------------------------------------

The delay spread formed from C2 over the lag-1 sum C1s of the same units, and the order of the records of a job on m_meas, were reviewed before the RTL followed them. The spread rule was worked through a flat noiseless channel for type 2 over 15 PRBs, type 1 over three PRBs and over one PRB, TRS over 8 to 17 PRBs, segments of two units and mixed segment sizes, bit for bit through the vectoring, R, A and the square root, and gave a spread of zero and first-path timing equal to the mean delay in every case without a fault. The record-order rule was worked through a PDSCH job whose tag is taken by a waiting HOLD commit in the cycle it is freed, m_meas held off, a dropped EQ record, a flush or reset between the last beat and the record, short work items back to back, records of three units in the same cycles and a job whose last item failed. The faults below were found and the text was mended before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RO1
     - A job status record dropped under ``MEAS_LIMIT`` frees the tag while an EQ record of the job still waits in the m_meas FIFO. A new job takes the tag, and the record leaves after it, so "the tag it carries still belongs to that job" is false.
     - documentation
     - the interface and register sections say that a record leaves first only when the job status record is sent, and that after a dropped one a record of the job can leave after its tag has passed to a new job. The known issues list it.
     - the candidate matching of the scoreboard in ``make test_top``. Whether a test of the suite drops a job status record while a record of its job waits was not measured
   * - RO2
     - The argument that an RS record is taken before the job status record rests on how the merge picks ports, which the text did not state. A merge that takes a record every other cycle, or a job status record that keeps the turn while the FIFO is full, takes the job status record first and stalls fi_eq for up to ``MEAS_LIMIT`` cycles.
     - documentation
     - the register section states the merge: one record a cycle, none in a flush, the first offering port in a fixed order after the last one taken, and a job status record that is not taken does not hold the turn, so a report record is taken within seven cycles
     - ``a_job_records_first`` of the fi_ctrl_meas checker in every top-level test, ``record_order_r1`` to ``record_order_r4`` in ``make test_top`` (pass)
   * - RO3
     - The EQ record is taken in cycle c and flush rises in c + 1. The text allowed the done pulse of the last item after the flush, a done for a tag that the flush had already ended.
     - documentation
     - the done is never in the cycle after a cycle of flush, and fi_ctrl ignores a done in the first cycle of a flush, so the job ends FLUSHED with its EQ record ahead of the job status record
     - ``random_flush`` and ``flush_streaming`` in ``make test_top`` (pass)
   * - RO4
     - A TRS item measures for up to about 480 cycles. A flush of four cycles in between ends its job FLUSHED and frees the tag, and a late RS record of the item would repeat the fault.
     - documentation
     - the RS record section states that fi_ls drops every item it holds when flush rises and no done or RS record of those items follows
     - ``random_flush`` in ``make test_top`` (pass)
   * - RO5
     - The verification plan compared records per type and tag in commit order. After a dropped job status record, a record of the next job with the same tag is compared with the record of the earlier job.
     - documentation
     - the verification plan states what the model predicts of the order and how a record is matched to a job when a job status record of its tag was dropped
     - the scoreboard of ``make test_top``, except SSB records, which are still matched per tag in commit order (Known issues of the README)

Review of the page hand-over and the Doppler exponents
------------------------------------------------------

Two rules were reviewed before the RTL followed them: a page of the ring is handed to its readers only once its clip flags are final, after the last vector of its symbol, and the Doppler ratio takes the estimate exponents of both RS symbols. The hand-over was worked through clip bursts in the backoff samples at N = 256 and the real sample rate with m_eq held off and always ready, a burst on the last sample, clips in the cyclic prefix before the claim, paused and stopped samples, reset, placements into the past and repeated slot and symbol numbers, HOLD and late jobs, SSB jobs, dropped pages, the order of estimate-entry reservation and the 120 us latency at N = 4096. The Doppler rule was worked through a static channel with exponent differences of one, two and more, X1 or C1 zero, double-symbol pairs and kept units dropped by a placement. The faults below were found and the text was mended before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PH1
     - N = 256 at the real rate, backoff 14. Flush rises after the last word of a page and before the last vector of its symbol. The text cleared valid bits and dropped pages being written, but said nothing of a written page still waiting, which could later pulse page_written_valid for a flushed page or stay busy and hold its epoch.
     - hang or stray event
     - a flush ends the wait of a written page that is not yet complete, which gets no page_written_valid, and page ownership counts a page as busy until its page_written_valid
     - the flush case of ``make test_fft``, a one-cycle flush while a written page at N = 256 and the real rate waits for its last vector, whose tail and later vectors still arrive
   * - PH2
     - The cycle of page_written_valid was not given when the clip flags complete a page, and "the last word was written two cycles earlier" was false for a page whose valid bit waits behind another.
     - unclear text
     - page_written_valid pulses in cycle max(W + 2, t + 3), one page a cycle, the lowest-numbered complete page first
     - the real-rate segment of ``make test_fft``, which checks each page_written_valid against the last vector of its symbol, and the bound checkers of fi_fft and fi_fft_hdr in every test
   * - PH3
     - "At N = 256 and the real sample rate the last vector comes after the last word" is false for a backoff of 0 to 6, because the last word can come 336 cycles after the window.
     - wrong figure
     - the text says a backoff of 8 or more
     - documentation
   * - PH4
     - The placement settle bound freed the last page of an epoch by its last word, which no longer holds at backoff 14 and the real rate.
     - wrong figure
     - the derivation takes the later of the last word and the last vector of the symbol, which lies inside the bound, so Sv is unchanged
     - the placement tests of ``make test_top``
   * - DE1
     - With ``k = -1`` the first wording of the ratio multiplied the denominator by 2^-1 instead of 2.
     - unclear text
     - rho is given as two integer floor divisions, one for k of at least 0 and one for negative k
     - the exponent-gap cases of ``make test_chest`` (k from -44 to 76) and ``doppler_exp_a`` to ``doppler_exp_d`` in ``make test_top``
   * - DE2
     - The text called the scale of a unit that of its page, while Eh is the exponent of the estimate, shared by both pages of a double-symbol pair and lowered by the gain G.
     - unclear text
     - the text names the estimate exponent and its scale 2^(Eh+2)
     - ``doppler_exp_a`` to ``doppler_exp_d`` in ``make test_top``
