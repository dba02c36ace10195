Verification
============

The top-level testbench drives fi_irx through its ports only and compares every output with a bit-true transaction-level model of the block. The model and the tests are written from the interface specification, the register section and the numerics documents, never from the RTL. Where the RTL and the model disagree, the specification decides which one is changed.

Structure
---------

The testbench is SystemVerilog for Verilator 5.052 (``--binary --timing --assert``) with plain classes. The model is C++ and is called over DPI-C. One simulation binary holds every test, and the test is chosen with ``+test=NAME``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - ``fi_rx_drv``
     - Front-end model on s_rx0 to s_rx3. One sample per beat, at least two cycles apart, a mean pace of 2.9 cycles or slower, optional jitter, per-lane skew and a stall on one lane. The front end shares the block's reset and offers the same beat again after it.
   * - ``fi_axil``
     - AXI4-Lite master with random delays between the address, data and response channels, a timeout on every channel and a lock that keeps one access at a time.
   * - ``fi_stream_mon``
     - Monitor and tready driver of m_eq, m_pbch and m_meas, with a random ready percentage and hold-off windows. m_meas words are assembled into records and their length field is checked against TLAST.
   * - ``fi_fw``
     - Firmware sequences: staging and commit of descriptors, flush, arm, status clears.
   * - ``fi_desc``
     - Job descriptor in the staging-area layout. It builds PDSCH, PDCCH, TRS, SSB and HOLD descriptors and holds the commit rules of the register section as a reference check, including their order.
   * - ``fi_rand_desc``, ``fi_rand_bad``
     - Descriptor with rand fields whose constraints are the commit rules of the register section. ``fi_rand_bad`` breaks exactly one rule, chosen by its ``rule`` field, and keeps every other rule.
   * - ``fi_rand_job``, ``fi_rand_chan``
     - A job of a random slot plan (kind, slot, when firmware commits it, modulation, SSB burst) and the channel scenario of a random test (fading, SNR, delay spread, Doppler, CFO, SCO, timing offset, clipping burst, loop enables).
   * - ``fi_cover``
     - Passive monitor of the AXI4-Lite bus and the three output streams that samples the covergroups.
   * - ``fi_eq_sb``
     - Scoreboard of m_eq. The stream is cut into packets at TLAST, and each packet (one data symbol of one job) is compared beat by beat with the model. Packets closed by a flush are checked for their structure.
   * - ``compare_pbch``
     - Scoreboard of m_pbch and of the SSB records.
   * - ``tb_top``
     - DUT instance, AXI4-Stream stability assertions on the three masters and on the AXI4-Lite responses, reset assertions, reserved sideband bits, a cycle watchdog (``+max_cycles``). It also brings out a few internal unit ports for observation only: the page and work-item events of the latency breakdown, and sv_valid and sv_index of fi_ingress, which order the loop inputs and show the vectors that a flush covered.

The C++ side is in ``dv/model``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``wave_seq.cpp``
     - Gold sequence, PSS, SSS, PBCH DMRS, PDSCH DMRS c_init, QAM mapping of TS 38.211 (clauses 5.2.1, 7.4.2.2, 7.4.2.3, 7.4.1.4, 7.4.1.1 and 5.1)
   * - ``wave_build.cpp``
     - Resource grids of SSB bursts and RS occasions in the descriptor's generic pattern form, OFDM modulation with the normal and long cyclic prefixes, the per-symbol carrier phase of TS 38.211 clause 5.4, a tapped-delay-line channel with an exponential power-delay profile and Jakes Doppler, AWGN, CFO, SCO and fractional delay, clipping bursts and 16-bit quantization
   * - ``model_ingress.cpp``, ``model_front.cpp``, ``model_search.cpp``
     - fi_ingress, fi_cpml with its drift tracker, fi_loops (timeline, frequency and timing loops, CPE and ramp, the conversion at a numerology change) and fi_search
   * - ``model_fft.cpp``
     - The radix-2^2 pipeline, block exponent, rotation and page mapping of fi_fft
   * - ``model_chest.cpp``
     - fi_pilot, fi_ls, fi_finterp and fi_tinterp, including the covariance records and the mean-delay slope
   * - ``model_eq.cpp``
     - fi_eq: the LDL core, bundle factors, solves, element output, the EQ record mean and the done of a job's last work item after its record
   * - ``model_ssb.cpp``
     - fi_ssb: SSS and PBCH DMRS detection, channel, equalization and the SSB record
   * - ``model_top.cpp``, ``model_dpi.cpp``
     - The block as one transaction-level model and its DPI-C entry points

The model runs the same samples as the RTL. It follows the sample stream vector by vector, so that the loops, slips and NCO changes act on the same samples as in the block. Events that depend on cycle timing are taken from what the block reports at its ports: pages the ring dropped come from the PAGE_DROP error records and the job records, and jobs committed during traffic are modeled when the block accepted them. A flush is placed at the input vector where its discarded commands match SLIP_COUNT and NCO_PHASE read after it, within the three vectors before s_rx was held off. Vectors accepted before a flush can leave fi_ingress while it runs, and those are in no clip count, power window or search step. Which ones they were is not visible at the ports, so ``flush_clip`` reads the sample index of every vector on sv while s_rx tready is low and gives the model the first of them and the first index after the flush. Without these indices the model restarts the clip counts, the power window and the search with the first vector after the flush point. Where pilot inputs reach fi_loops, the order in which it takes CP estimates and pilot inputs is read from irq_event with only the EST and PILOT enables set. Each input is placed after the vectors that had left fi_ingress by the cycle of its pulse (sv_valid), because fi_loops serves an event ahead of an input whose pulse comes in the cycle of the trigger vector or later, and a vector leaves fi_ingress about ten cycles after s_rx took it. The model then computes pages and channel estimates as the samples arrive. A model run in which a loop is enabled and pilot inputs reach it with no recorded order fails, because the model would otherwise leave them out.

A GO of PLACE_CMD is taken at once when the epoch that it would reuse has not been placed since reset or flush, because nothing of that epoch can be in the block. Any other GO is pending in the model until the test gives it the take, which is the TL_POS read that first shows PLACE_PENDING clear after the GO. A later GO replaces the pending one, and a flush drops it. The epoch tests make every placement, take and flush with the samples paused in the middle of a symbol and the block settled for 2,000 cycles, so the model places each of them at an exact vector and lets fi_loops take every estimate made before it. The model fails a run in which a placement is taken while an event of the reused epoch still has vectors to come, or while more than 512 elements of the data symbols on its pages have not left m_eq, because fi_eq holds at most its queue of 256 elements and the work in flight. A take into the past at a TL_POS read while the samples ran, and a placement still pending at the end of the run, fail as well, because the model does not follow them. A take with the samples paused is placed at the paused vector like a GO taken at once, so the catch-up of a placement into the past is followed there. A placement ends no job, and the model gives no output to a job whose first RS page never came, because such a job is never reserved. fi_ls drops the symbol it keeps for the pilot CFO when a placement starts the epoch of that symbol again, and the model takes an fi_ls item as served when the page that lets it run is written.

A placement announces its first event at its lead point, or at once when that point has passed. A GO is compared with sv_index in the cycle before it would be pulsed, which for a GO taken at once is the paused vector of its write and for a pending one the vector of its take, and a GO whose index lies 16 N or more samples behind is refused and counted for ``ERR_STATUS.PLACE_PAST``. N is the active FFT size, or the smaller of the active and the armed size from an arm that the test gives the model until the boundary that applies it. Which estimates are late follows from the interface specification (Requests that meet). The model bounds in vectors when fi_loops announces each event and when fi_fft and fi_cpml take it, once with no cycles for an event and once with 64 cycles for an event and 100 cycles for an estimate on its way, counted as vectors at the fastest mean pace of the test (2.9 cycles a vector in the top-level tests, two cycles where none is given). Both bounds count the queues of four, the capture of fi_fft, the reader of fi_cpml and its ticket FIFO, and the samples paused at a firmware step let every step settle at that vector. A region that begins with the vector after the last old region is late in the later bound and not in the earlier one, because the four cycles that the writer of fi_cpml needs can fall either way at two or more cycles a vector. An estimate is late when its region begins before the writer of fi_cpml can sample it under both bounds. It then has time, CFO, metric and gate 0, leaves rho and the SCO unchanged, and is counted in word 7 of the LOOPS record instead of reaching the loops. A run fails when the two bounds disagree, or when no order of inputs is recorded and a late estimate may reach fi_loops on either side of a placement or of a LOOPS record, because the outcome then depends on cycles that the model does not follow.

A TL_STOP is given to the model at a paused vector as well. It ends the announcements and drops a placement that still waits for its lead point, the events already announced keep their pages and estimates, and TL_POS then reads the latest event with tl_running clear. A spacing or FFT size armed for a slot applies from the event of its symbol 0, where the loop state is converted as the front-end numerics give it (Numerology change) and the new NCO word takes effect at the start of that symbol.

Running
-------

``make test_top`` builds ``build/top`` (about four minutes for the whole design) and runs every test of ``dv/tb/TESTS`` in parallel, each from random initial state (``+verilator+rand+reset+2``) on its own fixed seed. A test passes when its log ends with ``TEST name PASS`` and the simulation exits cleanly. A crash, a timeout, a missing result line or an assertion counts as a failure. Logs are written to ``build/top/logs``. The closing line is ``top: N passed, M failed``. Tests listed in ``dv/tb/KNOWN_FAILING`` are run and printed separately as known failures, and they do not count in the closing line or the exit status. ``python3 dv/tb/run_tests.py --only NAME`` or ``make test_top TESTS="NAME ..."`` runs single tests. A test can also be run directly as ``build/top/obj/Vtb_top +test=NAME +seed=N``. ``pdsch_custom`` takes one job from plusargs (``+log2``, ``+nprb``, ``+type``, ``+rank``, ``+start``, ``+count``, ``+rs``, ``+eqmode``, ``+kernel``, ``+bundle``, ``+tmode``, ``+perre``, ``+snr``, ``+fading``) to narrow a disagreement down, ``+debug_front`` and ``+debug_rs`` log the CP estimates and RS records next to the model's, and ``+dry`` answers every register access without the bus, so that a test's model and waveform run alone.

Tests of kind ``loss`` in ``dv/tb/TESTS`` name a sweep point (``point=sinr:...``). The runner writes its case folder into ``build/top/cases/NAME`` with the double model's export before the simulation and passes it as ``+case``. After the simulation it runs ``compare-eq`` on the m_eq beats that the test dumped (``+beats``), and the test fails when either the simulation or the comparison fails. The log closes with the comparison, and the result line gives the loss of every counted slot.

Two tests check the model itself. ``seq_py3gpp`` compares the Gold sequence, PSS, SSS, PBCH DMRS, PDSCH DMRS, the QAM mapper and the OFDM modulator with the carrier phase against py3gpp. ``model_self`` runs the model on synthesized waveforms and requires the EVM floor without noise, the detection of the cell and SSB index with error-free PBCH decisions, correct search peaks at 0 and plus or minus 30 kHz, and the loops settling on a frequency offset. It also checks the lead point at N = 256 and 4096, a placement replaced or stopped while it waits for its lead point, a GO 16 N - 1 samples in the past taken and one 16 N samples in the past refused, and the four late estimates of the placement into the past of design review CR10 with their count in word 7 of the LOOPS record.

Random stimulus
---------------

Every descriptor rule is a constraint of ``fi_rand_desc``, guarded so that ``fi_rand_bad`` can negate one of them. Each job and each channel scenario is randomized once. The tests pass the dimensions that the cover points count (kind, rank, equalizer mode, kernel, time mode, extrapolation, double symbol, bundle and the position of the PRB range) as inline constraints drawn from the test's own seeded generator (kernel, PRB count and equalizer mode are taken in turn, so that their crosses fill evenly), and the solver completes the pattern, the layer map and the rest. This is done because the solver of Verilator 5.052 draws unevenly and treats ``dist`` as a hard choice of one range, which would fight the inline constraints. The c_init words are filled in ``post_randomize`` from TS 38.211 clause 7.4.1.1.1.

A random test plans every slot before the first sample. A slot holds one to five jobs of random kinds (PDSCH, PDCCH, TRS, SSB where the carrier is wide enough, HOLD). Jobs of slots 0 and 1 are committed before the samples start, later ones one or two slots ahead while samples flow. A slot under a HOLD gets its RS jobs committed late, inside the slot and in the order of their first RS symbol, so that the block triggers them in page order as the model does. HOLD jobs are released inside their slot. The RS estimates of two neighbouring slots are kept within the six entries. A job that waits for entries is reserved when fi_eq has finished older data symbols, which depends on m_eq backpressure, and the model cannot predict the fi_ls order that follows, so waits are left to ``deadlock_two``. A commit refused for a full queue is repeated, and a LATE refusal is accepted only when the slot has started. The samples run at 2.9 cycles per beat at N = 256 or 512, which compresses a slot to 11,000 or 22,000 cycles. The ready level of m_eq and m_pbch changes between 30 and 100 percent every few thousand cycles with hold-off windows of up to 3,000 cycles. m_meas stays between 60 and 100 percent with windows of at most 120 cycles, so that its record FIFO cannot overflow, and ``CNT_MEAS_DROP`` must equal the PAGE_DROP error records that were lost. Every m_eq beat, every RS, EQ, SSB, LOOPS and job record, the m_pbch stream and the front-end registers (AFC word, NCO phase, slip count, timing error, the latest CP estimate and the SCO estimate) are compared with the model. The directed loop tests also require the model's AFC word to settle within 2% of the spacing of the waveform's offset. A random channel does not promise that, so the random tests compare the front end exactly without the settling check.

The seed's variant is named by the test: ``random_numerology`` arms a narrower carrier and a new backoff for a later slot, ``random_flush`` flushes in slot 1 or 2 and places the timeline again two slots on, and ``random_reset`` resets the block at a random point of slot 1 or 2 and then runs the whole plan again. Packets before a flush are compared with a second model run of the jobs committed before it. A failing seed can be narrowed down with ``+max_jobs=N``, ``+hold_pct=P``, ``+plain`` (NR DMRS types only), ``+single`` (no double symbol), ``+clip=0``, ``+loop_en=N``, ``+fading=N``, ``+sco=0`` and ``+cfo=0``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Covers
     - Review case
   * - ``port_idle``
     - Ports idle in reset, s_rx tready high out of reset, no output without work
     -
   * - ``rx_pace``
     - Samples at 2.9 cycles with skewed lanes are taken without backpressure
     -
   * - ``reset_traffic``
     - Resets of random length during sample traffic, tready in the first cycle after reset
     -
   * - ``reg_reset``
     - Reset value of every register, twice, the second time after register traffic
     -
   * - ``reg_rw``
     - Read and write registers, read-only registers ignore writes, partial writes refused, NCO load, renumbering pending bit
     -
   * - ``reg_status``
     - Unmapped addresses, SLVERR and BUS error records, W1C, interrupt enables and levels
     -
   * - ``reg_first_access``
     - A read and a write in the first cycle after reset, a write cut by reset
     -
   * - ``reg_arm``
     - 60 shadow sets against the arm rules, the active set and the ARM error records
     - DR7
   * - ``reg_commit``
     - Every refusal cause, a full queue, the COMMIT error records, a flush that retires sixteen jobs
     -
   * - ``commit_fuzz``
     - 220 random descriptors with one or two broken rules against the rule check
     -
   * - ``reg_hold``
     - HOLD commit, release of wrong tags, release of the HOLD
     - DR4
   * - ``commit_dataroom``
     - Data in RS symbols whose pattern leaves no room, the order of the refusal causes
     -
   * - ``ingress_nco``
     - NCO phase, sample index, power windows and clip counts after NCO loads
     -
   * - ``front_cfo``, ``front_timing``, ``front_carrier``
     - Timeline, CP estimates, drift tracker, frequency and timing loops and slips on four slots of signal without jobs: NCO phase, AFC word, slip counts, timing error, the latest estimate, the SCO estimate and every LOOPS record
     -
   * - ``lane_skew``, ``lane_error``
     - Lanes skewed within the alignment buffer, a lane that falls behind it, the LANE status, record and counter, pairing afterwards
     -
   * - ``meas_drop``
     - m_meas held off: every record arrives whole or is counted in CNT_MEAS_DROP
     -
   * - ``meas_hold``, ``meas_trickle``
     - m_meas held off, or ready for one cycle in 3,000, through two slots of twelve PDSCH jobs each: every commit accepted as job records are dropped at MEAS_LIMIT, m_eq and every received record against the model, CNT_MEAS_DROP equal to the records lost
     -
   * - ``trs_meas``
     - Two TRS jobs in a delay-spread channel with CFO: every RS record word (noise variance, RSRP, mean delay, delay spread, residual CFO, Doppler) against the model
     -
   * - ``flush_front``
     - Flush under sample traffic with the timeline and both loops running, s_rx held off, a new placement afterwards
     - DR6
   * - ``flush_page``, ``flush_boundary``, ``flush_slip``
     - Eight flushes swept across the cycle of a page start, of the slot-boundary event or of a slip (its command and the slipped sample), each followed by a placement on the waveform's own symbol 0: the sample index, slips and NCO phase across every flush, the front-end registers and LOOPS records against the model
     - DR6
   * - ``replace_jobs``
     - A PDSCH job of slot 3 with its RS in symbol 7, and the timeline placed again in the middle of (3, 6) with that symbol one slot later. The page of the old (3, 7) starts after the placement and must belong to no job, so the job is served from the pages of the new placement: m_eq, the RS and job records against the model, which must have skipped such a page
     - CR5
   * - ``epoch_wrap``
     - A PDSCH job of slot 1 keeps its data pages while m_eq is held off, and the timeline is placed again four times with the samples paused, so that the fourth placement would reuse the epoch of those pages. PLACE_PENDING must read 1 while the timeline runs on under the third placement, the fourth placement must be taken only after m_eq is released, and a job on its timeline must be served. A second round holds a TRS job of slot 1 behind a PDSCH job whose Wiener weights keep all four entries until m_eq has taken its data, so fi_ls still reads the TRS pages after the last m_eq beat of the PDSCH job and PLACE_PENDING must still read 1 then. In both rounds m_eq, every record, the front-end registers and every TL_POS read equal the model
     -
   * - ``epoch_pending_flush``
     - The start of ``epoch_wrap`` with a second GO while the fourth placement is pending, after which only the second is taken and serves the job numbered by it. A second round flushes while the placement is pending, after which TL_POS reads neither running nor pending, the held job ends FLUSHED with an aborted packet and a new placement is taken at once
     -
   * - ``place_cp_cr9``
     - At 12 cycles a sample, with a rank 2 PDSCH in every slot, the samples are stopped 7 samples into the CP of symbol 7 of slot 3, where fi_fft and fi_cpml still hold the events of symbols 7 and 8, and the timeline is placed again with symbol 9 first. A PDSCH job with data in symbol 9 and its DMRS in symbol 10, and a PDCCH job with its DMRS in symbol 9, are committed on the new timeline. m_eq, every record, the front-end registers, the LOOPS records and the TL_POS reads equal the model, and the first symbol of the placement must have its CP estimate (``EST_POS`` in the middle of the next window), its m_eq data without the failed flag and its RS record
     - CR9
   * - ``place_random``
     - Four rounds from reset, at 30 and 15 kHz in turn, each with six placements one slot apart. Each GO falls in the CP or the body of a symbol with even chance, uniform within it, and places the symbol two or three later, with the samples stopped at the GO and a random sample pace of 2.9 to 8 cycles between GOs. A PDSCH job reads the placed symbol and the rest of its slot, with its DMRS in the placed symbol or one or two later. The fifth and sixth placement of a round reuse an epoch. The checks are those of ``place_cp_cr9`` for every placement
     - CR9
   * - ``place_past``
     - N = 256 at 30 kHz and 3 cycles a sample, with the frequency loop on (``+loop_en=1``). The samples are stopped at index 2022, the start of symbol 7 of slot 0, and the timeline is placed at index 1422, 600 samples in the past, so that the first four placed symbols get late estimates while the estimate of the old symbol 7 is on its way. The job of slot 0 reads only the symbols whose pages start before that GO, because a placement ends no job. The first LOOPS record of the placement must equal the model with word 7 at 0x04000002, four late estimates and the dropped estimates of old symbols 6 and 7. Four more placements follow in slots 1 to 4, each two symbols ahead of its GO, and the last of them reuses the epoch of the placement into the past. Nothing of that epoch is left two slots after its last region, so PLACE_PENDING must read 0 at the first TL_POS read, 150 cycles after that GO. The checks of ``place_cp_cr9`` apply to the four later placements, with EST_METRIC not 0 so that the estimate of each placed symbol is not late
     - CR10
   * - ``place_correct``
     - N = 256 at 30 kHz and 3 cycles a sample. The samples are stopped at index 2000 and the timeline is placed at index 102000, then stopped at index 2300 and placed at index 2500, symbol 8 of slot 0, with the jobs of ``place_cp_cr9`` on it. The symbol at index 2500 must get its page, RS record, m_eq data and an estimate that is not late (EST_METRIC not 0), CNT_PAGE_DROP must read 0, and m_eq, every record, the front-end registers and the TL_POS reads equal the model
     - CR11
   * - ``place_seq_1`` .. ``place_seq_3``
     - Twelve segments on one waveform at N = 256, 30 kHz, with the loops off and a random sample pace of 2.9 to 5 cycles, each segment one waveform slot or more after the last. A near placement puts the symbol two or three after the one its GO falls in (up to twelve one time in four) on the waveform's grid, with a PDSCH job on the placed slot. One or two placements up to 2^20 samples ahead are corrected by a near one within two symbols. A segment into the past places symbol 0 on the start of the slot whose symbol 1 to 7 the GO falls in, so that the catch-up ends before the event of symbol 13 and the late estimates stay clear of the LOOPS records, and some symbols later writes a GO 16 N or more behind sv_index, up to 50,000 samples (``+far_past``) and exactly 16 N one time in four. The refused GO must set ``ERR_STATUS.PLACE_PAST`` and irq_error with only that enable set, leave PLACE_PENDING 0 and TL_POS as it was before the GO, and the old timeline runs on, while the taken one sets neither. Another segment writes the GO 1 to 4 samples into the CP of a symbol of the grid after the next symbol is announced, with PLACE_INDEX at most 6 samples after the start of that CP and no jobs, at 8 cycles a vector, so that both old events and the first two placed ones fill the four entries of the event queues of fi_fft and fi_cpml (design review PR5). Every sequence has one of each. TL_STOP stops the timeline for the rest of a slot, and N = 512 or 1024 is armed for the next slot and N = 256 for the slot after it, with a near placement in the last long window or within two symbols after the boundary. Before that placement, while N = 256 is armed, a GO between 16 x 256 samples and 16 N of the long slot behind must be refused like the others, because the smaller of the active and the armed size counts (design review PR4). m_eq, every record, the front-end registers, the LOOPS records, the TL_POS reads and the count of refused GOs equal the model, and the checks of ``place_random`` apply to the first symbol of every near placement and correction. Every GO must be taken within ``FI_PLACE_SETTLE_CYC`` (76,090 cycles, Sv at N = 4096 and 8 cycles a vector) with the samples stopped, and every job must end within ``FI_PLACE_HEAD_CYC`` (71,200 cycles, Hv at N = 4096 and 8 cycles a vector) of the cycle in which the lanes delivered its last window, both from the front-end numerics (Lead and queue bounds). ``+progress_cycles`` sets both bounds
     - CR10, CR11
   * - ``flush_clip``
     - A clipping burst from slot 0 into slot 1 and a flush under traffic inside it. CLIP0 to CLIP3, PWR0 to PWR3 (a 256-vector window), SV_INDEX and NCO_PHASE are compared with the model before the flush, after it and after a search over the SSB of slot 1, and the peak list, the SEARCH record, m_eq of the slot 0 job and its records as well. At least one vector must leave fi_ingress while the flush is high
     - CR6
   * - ``pdsch_r1`` .. ``pdsch_r4_perre``
     - Ranks 1 to 4 in MMSE-IRC, MMSE and ZF, DMRS types 1 and 2, per-pair and per-element weights, all built-in kernels, bundles
     -
   * - ``pdsch_double``
     - Double-symbol DMRS with time cover codes, each symbol with its own c_init
     -
   * - ``pdsch_time``
     - Two RS symbols, linear interpolation and causal extrapolation, a second job, a delay-spread channel
     -
   * - ``pdsch_carrier``, ``loops_carrier``
     - The carrier phase reset of TS 38.211 clause 5.4 undone through the carrier step
     -
   * - ``pdsch_15k``
     - 15 kHz numerology at N = 512
     -
   * - ``pdcch``, ``pdcch_noise``
     - Single-port PDCCH, its noise estimate at low SNR in a delay-spread channel
     -
   * - ``ssb_lmax4``, ``ssb_lmax8_hf1``, ``ssb_known``
     - SSB jobs to m_pbch and the SSB record, L_max 8 in the second half-frame, known N_ID1
     - DR13
   * - ``acq_ssb``
     - Search, coarse NCO from the best peak, placement on the peak, SSB job
     -
   * - ``acq_pdsch``
     - The acquisition of ``acq_ssb``, then a PDSCH job two slots later whose DMRS c_init uses the cell identity of the SSB record, m_eq and its records against the model
     -
   * - ``gate_smoke``
     - The run of ``acq_pdsch`` with both loops closed, a search window that ends 1,000 samples after the first PSS and a rank-1 MMSE job of 12 PRBs, so that every unit takes part in about 170,000 cycles. The front-end registers and LOOPS records are compared as well, and the model must have seen CP estimates and LOOPS records. ``make gate_top`` runs it on unit netlists
     -
   * - ``loops_cfo``, ``loops_timing``
     - Frequency and timing loops with CFO, SCO and delay, slips, and the front-end registers after the run
     -
   * - ``loops_fusion``
     - Both loops on CP estimates, pilot CFO and first-path timing of a TRS job in every slot, through a step of 700 Hz and 1.5 samples at slot 4: the front-end registers, LOOPS, RS and JOB records against the model
     -
   * - ``loops_fading``
     - The same inputs at 0 dB SNR in a 300 ns exponential profile with 100 Hz Doppler and a 2 kHz offset: the residual CFO of the second half of the run, printed in its log, at most 2% of the spacing
     -
   * - ``loops_step_trs``
     - TRS in symbols 4 and 8 and an offset of 0.2 subcarrier, with the other symbols filled by a PDSCH that is never committed and the timeline placed on symbol 3, so that the acquisition from the estimate of symbol 3 falls between the events of symbols 5 and 6. The model's error of the first pilot CFO must be within 0.02 subcarrier against the span mean and over 0.05 against the frequency of symbol 8 alone, and the front-end registers, LOOPS, RS and JOB records equal the model
     - CR4
   * - ``loops_replace``
     - Both loops on CP estimates and TRS, on a grid filled by a PDSCH that is never committed, with the timeline placed again in the middle of slot 3, symbol 6, so that this symbol starts a quarter of an FFT length after the old (3, 7). The placement is less than one symbol ahead, so its first event leaves at once, and the estimates of the old (3, 6) and (3, 7) arrive after the new records of (3, 6) and (3, 7). They must be dropped and counted in word 7 of the next LOOPS record. The model must see at least one gated estimate of this kind, which would have moved the loops without the epoch, and the front-end registers and LOOPS records equal the model
     - CR5
   * - ``slip_dmrs``
     - A drift chosen on the model so that a slip or insert falls at a DMRS symbol's CP
     -
   * - ``cfo_half``
     - CFO just over half a subcarrier with the search hypothesis loaded
     -
   * - ``hold_late``
     - PDSCH committed in its own slot under a HOLD, late commits refused without one
     - DR4
   * - ``commit_race``
     - Commits from six samples before to four after the page start they need
     - DR3
   * - ``flush_holdoff``
     - Flush with m_eq held off, the aborted closing beat, a new placement and job after it
     - DR6
   * - ``page_overflow``
     - Ring overflow across an RS symbol, failed elements that still leave once
     - DR8
   * - ``numerology_change``
     - A smaller carrier armed under traffic, unfit jobs retired
     - DR5
   * - ``arm_boundary``
     - Arms ahead of and around the boundary decision, an inconsistent arm under traffic
     - DR7
   * - ``reset_jobs``
     - Reset in the middle of job traffic, then the whole scenario again
     -
   * - ``rank_deficient_mmse``, ``rank_deficient_zf``
     - A nearly zero channel column, the ill flag and minimum SINR
     - DR9
   * - ``deadlock_wiener``, ``deadlock_two``
     - The estimate-store traces of the review with Wiener weights loaded through the coefficient window
     - DR1
   * - ``pdsch_r4_pair``, ``pdsch_r4_perre``
     - Rank 4 with a different c_init for every CDM group
     - DR14
   * - ``clip_burst``
     - A clipping burst above the threshold and the clip flag of m_eq
     -
   * - ``clip_late``
     - A clip in the window backoff of a data symbol at N = 256 and the real sample rate, reported after the page is written, must reach the m_eq clip flag of that symbol
     -
   * - ``clip_stall_a`` .. ``clip_stall_c``
     - N = 256 at the real sample rate of 30 kHz with BACKOFF 14, CLIP_THR 2 or 3 and bursts of 2 to 4 samples with I at full scale on all antennas, ending 0 to 2 samples before the last sample of most data symbols. m_eq is held off from its first beat for 6, 8 or 10 symbols. The clip flag of every element is compared with the model and with the clipped samples of its symbol counted from the waveform, and at least one symbol must get its flag only from samples after its FFT window
     -
   * - ``clip_ready_a``, ``clip_ready_b``
     - The same bursts with m_eq always ready, so the first data symbol after the RS symbol enters fi_eq as soon as its page is complete. ``clip_ready_b`` uses BACKOFF 10 and places the other bursts anywhere in the backoff samples
     -
   * - ``sib1_coreset0``
     - A DMRS sequence counted from a reference PRB other than carrier PRB 0
     -
   * - ``pdsch_2048``
     - DMRS type 2 rank 2 at N = 2048, an odd FFT size with its own input shift
     -
   * - ``pdsch_4096``
     - A short rank-1 PDSCH job at N = 4096 and 273 PRBs, the main configuration, in about a minute
     -
   * - ``throughput_4096``
     - 273 PRBs, rank 4, N = 4096 at 2.9 cycles a sample, DMRS in symbol 2: no s_rx backpressure and the last beat within 120 us of the slot's last sample
     - DR2
   * - ``latency_dmrs3``
     - The same with DMRS in symbol 3, latency recorded only
     - DR2
   * - ``commit_random``
     - Every descriptor rule broken once by ``fi_rand_bad`` in random order between accepted random descriptors: SLVERR, the cause, the COMMIT error record and ``CNT_REFUSED`` against the rule check
     -
   * - ``random_1`` .. ``random_5``
     - Random slot plans at N = 256 and 512 with mixed jobs, HOLD jobs, commits during traffic and random backpressure, against the model
     -
   * - ``status_cover``
     - Two jobs of four estimates waiting for entries and eight HOLD jobs that fill the queue and keep the ring's pages, with the status registers read throughout, an error record held on m_meas, then flushes and resets in the quiet states, against the model
     -
   * - ``flush_streaming``
     - A flush 40 beats into the second m_eq packet of a job while m_eq takes every beat, then a new placement and job two slots on. The whole packets before the flush, the cut packet up to its aborted closing beat and the RS record equal a model run of the flushed jobs, and the job after the flush equals the model
     - DR6
   * - ``reset_queued``
     - Reset with two jobs queued and the timeline running, before the first RS symbol is complete: every register at its reset value and no job record, then the whole scenario again against the model
     -
   * - ``pbch_holdoff``
     - m_pbch held off from before the first beat of an SSB job until 1,000 cycles after it, and for 100 cycles inside the packet: m_pbch and the SSB record against the model
     -
   * - ``kernel_one_prb``
     - The cubic kernel on one-PRB allocations at PRB 0, inside the carrier and at the last PRB, at ranks 1 and 2
     -
   * - ``bundle_carrier``
     - Rank 4 with per-pair weights over the whole 17-PRB carrier in 16-PRB bundles, so that the second bundle holds a single PRB
     -
   * - ``reset_edge_ports``
     - Six resets on a carrier of 8 to 17 PRBs while m_eq streams into a ready sink, a write response waits with bready low and irq_event is high, each falling between two edges and held for one to eight edges (one and eight among them, ``+min_hold=N`` raises the shorter ones). Every port is idle at each edge in reset, the waiting response is gone afterwards, a read or a write is taken in the first cycle after the release, no output follows and every register reads its reset value. Then the two jobs run again against the model
     -
   * - ``reset_edge_one``
     - The same checks for six resets of exactly one edge with three jobs queued and m_eq streaming, falling at an edge and between edges in turn, then the three jobs against the model
     -
   * - ``eq_holdoff_drop_1`` .. ``eq_holdoff_drop_3``
     - m_eq held off from its first beat for 40 symbols (10,960 vectors) with three one-slot PDSCH jobs committed before the timeline is placed, N = 256, 4 PRBs, backoff 0, samples every 2.9 cycles. The ring overflows and one job loses every data symbol. m_eq, the job and drop records and ``CNT_PAGE_DROP`` equal the model, on three seeds
     -
   * - ``spread_flat_a`` to ``spread_flat_d``
     - A flat channel without noise at the true timing: type 2 over 15 PRBs in one bundle, type 1 over three PRBs and over one PRB, and TRS jobs of 8, 13 and 17 PRBs in three slots. Every output against the model, and from the rule itself a delay spread within 32 (Q8.8) of zero in every RS record and FPT_TIMING equal to the mean delay less the spread after each TRS job. The page rounding leaves the unit estimates slightly unequal, so R can fall a few LSBs short of one.
     -
   * - ``doppler_exp_a`` to ``doppler_exp_d``
     - A static flat channel without noise at N = 256, RS symbols 2 and 9: type 1 and type 2, ranks 1 and 2 on 2 to 4 PRBs of 14 to 17 PRB carriers with QPSK on the other PRBs of symbol 2 (a to c), and type 1 on one PRB with bundle code 1 and data in the free CDM group (d), so the two RS pages get different exponents with the earlier one higher. Every output against the model, and from the rule itself a Doppler of at most 30 Hz in the record of symbol 9 and at least one correlated pair whose earlier page has the higher exponent.
     -
   * - ``record_order_r1`` to ``record_order_r4``
     - A PDSCH job of rank 1 to 4 and fifteen HOLD jobs far ahead fill the queue. Once m_eq has started, a HOLD commit is written again after every FULL refusal, so it takes the PDSCH job's tag in the cycle the tag is freed. Every output against the model, and no RS or EQ record of the PDSCH job leaves after its JOB record.
     -
   * - ``random_numerology``, ``random_flush``, ``random_reset``
     - The same with a narrower carrier armed under traffic, a flush under traffic, a reset under traffic
     - DR5, DR6
   * - ``loss_r4_975``, ``loss_r1_low``, ``loss_r3_wiener``
     - A point of the implementation-loss sweep exported by the double model (rank 4 at 975 Hz and 20 dB, rank 1 at -5 dB, rank 3 per element with Jakes-Wiener time weights at 975 Hz and 25 dB): every output against the model, then the slot SINR of the block's m_eq beats within 0.25 dB of the double model
     -
   * - ``loss_r3_4096``, ``loss_r4_4096``
     - The same at N = 4096 and 273 PRBs, rank 3 and rank 4 at 30 dB and 10 Hz
     -
   * - ``loss_evm_4096``
     - The EVM point of the double model (N = 4096, 273 PRBs, rank 4, 256QAM, no noise or fading, -12 dBFS): every output against the model, then the EVM of the block's m_eq beats at or below -40 dB with ``compare-evm``
     -

Invariants
----------

Every test checks these properties with the model or with assertions:

- Every data element of a job leaves m_eq exactly once, data symbols of one job in ascending order, each with its TLAST.
- Every accepted job ends with exactly one job status record with the expected outcome, and a refused commit leaves none.
- Every RS, EQ and SSB record of a job that leaves m_meas leaves before the job's status record, and the merge never takes a job status record while a record with the same tag waits at the fi_ls, fi_eq or fi_ssb port (checker of the merge). fi_eq pulses the done of a job's last work item only after the job's EQ record has been taken on its report port (checker of fi_eq).
- The NCO phase, the slip and insert counts and the AFC word after a run equal those of the model, which applies exactly the commands it computed.
- No page is overwritten before its last reader: a page reused under a reader changes the data of an element, which the bit-true comparison finds, and ``commit_race`` requires every page free and six entries free after the traffic.
- Every RS estimate leaves one RS record that equals the model's, except the entry number, which is the block's choice.
- AXI4-Stream outputs hold TVALID and their payload until the handshake, the AXI4-Lite responses likewise. Every ready, valid and interrupt output is low at each edge in reset, the first one included, and the stream monitors and the AXI4-Lite agent report a handshake at an edge in reset as an error.
- No event, page or fi_ls output is in flight with the epoch that a placement reuses when fi_loops takes it, every estimate, pilot CFO and first-path timing that fi_loops holds, queued or served, has the bit of its epoch set in the fi_loops report, neither fi_ctrl nor fi_loops takes a placement whose epoch that report or the fi_loops ports carry, no page start, page drop or estimate reaches its consumer four or more placements after its event, and the epoch copy of fi_ctrl equals that of fi_loops whenever fi_loops holds no placement (bound checker of fi_irx).
- An event at the head of the fi_fft event queue leaves with a page start or a page drop within Hv = 2 N + 2 cpx + 4 vectors of the cycle in which it was pushed, with N and cpx as given in the front-end numerics (Lead and queue bounds) and raised to the Hv of any event ahead of it or in capture at its push. This holds for every event announced under the lead rule, and an event announced further ahead is reported in the log and not checked, nor are the events queued behind it (bound checker of fi_fft_capture).
- A page header of fi_fft becomes valid with page_written_valid, at most one a cycle, and only from the third cycle after a vector at or after the last index of its symbol has left sv. From then on no field of the header changes until the page is claimed again, and a clip report reaches a page only while it waits for that vector. The header compares the last index in 14 bits, and the checker holds every sv_index within 2^13 of the last index of each waiting page in 32 bits (bound checkers of fi_fft and fi_fft_hdr).
- fi_ctrl never pulses a placement whose index lies 16 N or more behind the sv_index of the cycle in which it decides, and refuses no other. A refused placement is no longer pending, sets ERR_STATUS.PLACE_PAST and leaves the epoch copy and the started-symbol record unchanged (placement checker of fi_ctrl).

The bound checkers of dv/sva hold through a reset of any length, including a reset of one clock edge, which the specification allows. ``disable iff (!aresetn)`` covers only the cycles in which aresetn is sampled low, and Verilator abandons an attempt of ``|=>`` or ``##N`` that meets such a cycle. ``$past``, ``$rose``, ``$fell`` and ``$stable`` still reach into the reset cycle from the first cycle after it, so a property that the clearing of a signal by reset would fail there leaves that cycle out with a flag registered from aresetn (``live``). The fi_ctrl unit test (``t_reset_one_edge``) resets fi_ctrl for one edge with jobs in use and a record on m_meas. Verilator 5.052 never fails a consequent joined with ``||`` behind an antecedent of more than one cycle, so such consequents are written with ``|``.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Tests
   * - Every refusal cause 1 to 11
     - ``reg_commit``, ``commit_fuzz``, ``hold_late``
   * - Commit before, in and after a page start
     - ``commit_race``
   * - Every job outcome: DONE, LATE, UNFIT, FLUSHED, FAILED
     - ``reg_commit``, ``numerology_change``, ``flush_holdoff``, ``page_overflow``
   * - Ranks 1 to 4, each equalizer mode, pair and per-element weights
     - ``pdsch_*``
   * - Each frequency kernel, each time mode, extrapolation
     - ``pdsch_*``, ``deadlock_*``
   * - Slip or insert at a DMRS symbol
     - ``slip_dmrs``
   * - Arm in the boundary cycle
     - ``arm_boundary``
   * - Dropped RS symbol
     - ``page_overflow``
   * - m_eq, m_pbch and m_meas backpressure, hold-off through a flush
     - every model test, ``flush_holdoff``, ``pbch_holdoff``

The points above are reached by construction of the tests. The covergroups of ``fi_cover`` count the points below from coverage data. Every test samples them, because the monitor is part of the environment and only watches the ports. Descriptors are decoded from the staging-area writes and sampled when their commit is answered OKAY, and block state is sampled whenever a test reads ``STATE``, ``QUEUE``, ``COMMIT`` or ``TL_POS``. The random tests read these registers every 300 to 1,500 cycles for that purpose.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``cg_kind``
     - Job kind of every accepted commit
   * - ``cg_job``
     - PDSCH rank 1 to 4 and PDCCH crossed with the equalizer mode, and per-pair or per-element weights at ranks 3 and 4
   * - ``cg_estimate``
     - Kernel crossed with the PRB count (1, 2, 3 to 7, 8 or more), bundle code crossed with the carrier edges the range touches (none, lower, upper, both), time mode crossed with extrapolation, and double-symbol DMRS with one or two pairs, with and without time cover codes
   * - ``cg_pages``
     - Pages in use, 18 minus ``STATE.PAGES``: 0, 1 to 4, 5 to 9, 10 to 14, 15 to 17, 18
   * - ``cg_queue``
     - Tags in use from ``QUEUE``: 0, 1 to 8, 9 to 15, 16 (queue full)
   * - ``cg_refusal``
     - Refusal cause read from ``COMMIT`` after an SLVERR commit, 1 to 11
   * - ``cg_reserve``
     - Entry reservation waiting: an ACTIVE job in ``JOB_STATE`` with RS estimates holds no entries in ``RESOURCES`` while fewer entries are free than it needs, two symbols after its first RS symbol by ``TL_POS``
   * - ``cg_stall``
     - Stall length on m_eq, m_pbch and m_meas: 1 cycle, 2 to 15, 16 to 255, 256 or more
   * - ``cg_event``
     - Reset and flush crossed with the main state seen at the ports: idle, search running, timeline placed, jobs queued, output in the last 2,000 cycles
   * - ``cg_place``
     - A GO of ``PLACE_CMD`` in the CP or in the body of a symbol of the previous placement's grid, counted from the latest vector index that left fi_ingress without the slips, and a GO between two ``TL_POS`` reads that both show PLACE_PENDING

``make cover_top`` builds ``build/top_cover`` with ``--coverage-user``, runs the random seeds and the directed tests that reach the other bins (each writes its own data file), merges them with ``verilator_coverage`` and reports the bins hit with ``dv/tb/cover_report.py``. The target fails when the merged file is missing, cannot be parsed or holds no covergroup bins. A test that fails still counts, and one stopped by an assertion writes no data. ``.ci/run`` runs it last and prints the bins hit and missed.

On the fixed seeds of ``dv/tb/TESTS``, ``make cover_top`` hits all 173 bins. Six bins are reached only by directed tests, because random traffic seldom meets them: a flush while m_eq takes beats (``flush_streaming``), a reset with jobs queued and no output (``reset_queued``), m_pbch held off for 256 cycles or more and for 16 to 255 cycles (``pbch_holdoff``), the cubic kernel on one PRB (``kernel_one_prb``) and 16-PRB bundles over the whole carrier (``bundle_carrier``). The run took 483 s with two jobs on a built binary.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Measured by
     - Make target
   * - Throughput without backpressure at 100 MHz, rank 4
     - ``throughput_4096``
     - ``make test_top``
   * - Latency 120 us with DMRS in symbol 2
     - ``throughput_4096``
     - ``make test_top``
   * - Latency with DMRS in symbol 3 (known issue)
     - ``latency_dmrs3``, figure in its log
     - ``make test_top``
   * - EVM floor -40 dB, 256QAM without noise
     - ``model_self`` on the model, ``pdsch_r1`` on the RTL against it, ``loss_evm_4096`` on the RTL with the figure in its log
     - ``make test_top``
   * - EVM floor on the bit-true model at every rank, equalizer mode and FFT size up to 4096 points
     - ``model_check floor``, worst case printed
     - ``make evm_floor``
   * - Residual CFO of the loops at most 2% of the spacing after convergence, 0 dB in fading
     - ``loops_fading``, figure in its log
     - ``make test_top``
   * - CFO variance within 3 dB of its bound on the RTL, N = 256 at 0 and 10 dB
     - cpml ``n256_crb0``, ``n256_crb10``, figures in their logs
     - ``make test_front``
   * - Implementation loss 0.25 dB against the double model
     - ``accuracy.py loss`` on the bit-true model at every sweep point
     - ``make impl_loss``
   * - Implementation loss on the RTL
     - ``loss_r4_975``, ``loss_r1_low``, ``loss_r3_wiener``, ``loss_r3_4096``, ``loss_r4_4096``, figures in their logs
     - ``make test_top``

The CFO estimator's bound is measured by ``make crb_front`` on the bit-true model of fi_cpml. Two of its points are repeated on the RTL by the cpml cases ``n256_crb0`` and ``n256_crb10`` of ``make test_front``. Each runs 300 symbols at 30 kHz with the level (-12 dBFS) and CFO range of the sweep, and compares every estimate exactly with the model. The case fails when the variance of the RTL estimates of the fractional CFO, taken against the true CFO of the stimulus, is more than 3 dB above the bound. Because the long cyclic prefix of symbol 0 gives more products, the bound of a case is the mean of the bounds of its symbols. The implementation loss, its settings and its results are described in the accuracy document.

Line coverage
-------------

``make coverage`` rebuilds every unit test of dv/unit with Verilator line coverage (line and branch points) in a copy of the repository under build/coverage, in which the files are links to the repository. Each simulation run writes its own coverage file, the files are merged with verilator_coverage, and the RTL figures are computed per unit and for the whole RTL, with testbench files left out. A point counts once per source position, whichever instance reached it. The target prints the closing line and run time of every unit test, and closes with ``coverage: line X%, branch Y%``. It fails when either figure is under 90%, listing the worst files, and when a unit test writes no coverage data. ``COVERAGE_JOBS`` sets how many unit tests run at once (2 by default).

Exclusions are listed in dv/coverage/exclusions.txt, each with its reason. A target is a file, a line range or the body of a named function. Two kinds of code are excluded. The first is code that cannot run in hardware: constant functions evaluated while parameters are elaborated, the table read only by them, and the top level, which contains only instances. The second is code that only an input refused at commit can reach, and default arms whose index stays in range. Its reason names the commit check of the register section that refuses the input (cause PATTERN, SCALE or SSB), the order in which fi_ctrl lists estimate entries, or the range of the index. This covers power scale 0, unit spans and comb spacings of 1 and 3, symbol distances of 14 and 15, linear time weights for entries in descending symbol order, the search rotations of pairs 2 and 3 at 30 kHz, and the residual scales of a comb without cover codes at ratio codes other than 1. The kernel tap positions that no pattern selects were found by running ``tap_plan`` of the channel-estimation model over every pattern and offset that the pattern rules accept, PRB counts 1 to 8 and bundle codes 0 to 2. Every other table entry read by the hardware is counted like any other code, so an entry that no test looks up is reported as missed.

The channel-estimation unit test looks up every table entry that a descriptor accepted by fi_ctrl can select. A stream of 255 one-PRB jobs carries every power scale from 1 to 255. Short jobs give each pattern family (comb with and without cover codes, pair at spacings 2, 4 and 6) one and three layers in a CDM group under every kernel, and cover both subcarrier spacings and every symbol distance from 1 to 13. The remaining misses are saturation and zero-operand arms and a few control branches that no unit test reaches.

The last run of ``make coverage`` (in ``.ci/run``, four jobs) reached 98.9% of the lines and 98.9% of the branches of the RTL, with every unit test passing. Without the exclusions of the second kind a run on an earlier revision gave 96.5% of the lines and 98.9% of the branches.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - cpml
     - 95.8% (46 of 48)
     - 99.1% (113 of 114)
   * - ctrl
     - 99.4% (328 of 330)
     - 97.9% (421 of 430)
   * - eq
     - 97.6% (369 of 378)
     - 98.2% (375 of 382)
   * - fft
     - 100.0% (617 of 617)
     - 100.0% (204 of 204)
   * - finterp
     - 100.0% (243 of 243)
     - 98.4% (63 of 64)
   * - ingress
     - 98.8% (317 of 321)
     - 99.0% (97 of 98)
   * - lib
     - 100.0% (347 of 347)
     - 100.0% (132 of 132)
   * - loops
     - 85.3% (93 of 109)
     - 98.8% (164 of 166)
   * - ls
     - 99.3% (810 of 816)
     - 97.9% (370 of 378)
   * - pilot
     - 100.0% (12 of 12)
     - 100.0% (36 of 36)
   * - search
     - 99.7% (385 of 386)
     - 100.0% (286 of 286)
   * - ssb
     - 98.5% (198 of 201)
     - 99.6% (279 of 280)
   * - tinterp
     - 100.0% (74 of 74)
     - 100.0% (58 of 58)
   * - Total
     - 98.9% (3,839 of 3,882)
     - 98.9% (2,598 of 2,628)

Most lines that fi_loops misses are entries of the span reciprocal of the pilot CFO, for symbol distances and long cyclic prefixes that the loop unit tests do not pair.

In ``.ci/run`` the unit tests under coverage took 201 s with four at a time, the slowest (test_chest) 135 s.

Mutants
-------

``make mutants`` runs the fault table ``dv/mutants/mutants.tsv``. Each row names one RTL line (file, line number and text), the same line with one fault, and the unit test that must catch it. The lines were drawn with shuf across the units by ``scripts/mutants_draw.py``, half of them in control logic, and each fault was taken from the fixed list of operators in that script. Later draws only add rows, and a row leaves the table only when it does not build or its line is gone.

Every unit test that the table uses first runs on an unmodified copy of the tree, and the rows of a test that fails there are not run. Each row is then applied to its own copy under build/mutants and its test runs there, longest tests first and ``JOBS`` rows at a time. The copies compile through one ccache (build/ccache, or the cache named by ``CCACHE_DIR``), so only the objects that a fault changes are compiled again. A row is killed when its test reports a failure, exits with an error or stops on its cycle watchdog. A wall-clock time-out of 20 minutes is not a kill, and a row whose copy gets a Verilator error on an RTL file does not build, even where its test script counts that as a failed check.

The first failure that a testbench reports decides its row, so the rest of the test is stopped there. The runner looks every five seconds for a line that starts with ``FAIL``, ``ERROR`` or ``TEST name FAIL``, a ``FAIL`` or ``FAILED`` after a colon, ``Assertion failed`` or a Verilator ``%Error``, in the output of the test and in its simulation logs (build logs apart). A test whose run on the unmodified tree prints such a line always runs to its end.

A row whose fault is proved equivalent to the original at the shipped parameters is resolved. Its proof is listed in ``dv/mutants/proofs.txt`` and runs instead of the test on every run, beside the rows, with a limit of ``MUTANT_PROOF_TIMEOUT`` seconds (3,600 by default). A row that is unproved, or proved only at a reduced size, can only be waived in ``dv/mutants/waivers.txt`` with its reason, and at most two rows may be waived. A waived row with a proof still runs it. A survivor listed in ``dv/mutants/KNOWN_SURVIVING`` is reported as a known issue and does not fail the run. That list is empty.

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 24 12

   * - Row
     - Fault
     - Proof
     - Parameters
     - State
   * - M06
     - busy of fi_loops_mul reset to one
     - SymbiYosys miter of the original and the mutated module, unbounded (ABC PDR). Busy and the product must agree from the first start after reset, which ``a_mul_order`` of fi_loops_sva checks in simulation.
     - A_W 32, K_W 12, as in fi_loops
     - proved
   * - M19
     - write pointer of fi_eq_dline reset to all ones
     - eqy, k-induction to depth 18. The output is compared where the valid chain beside the line takes it.
     - W 257, N 16, the smallest line kept in RAM. The proof at the largest line (542 x 50) did not finish within an hour.
     - waived
   * - M26
     - one more turn of the antenna loop of fi_ls_front
     - eqy, sat strategy on matched registers
     - REC_W 538, COMB_W 515, SPACE_W 8, as in fi_ls
     - proved

The run prints one line per row and closes with ``mutants: K killed, P proved equivalent, W waived, S survived, N known survivors, F not run, not building or unproved, of R``.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - State
     - Meaning
     - Fails the run
   * - killed
     - The test caught the fault.
     - no
   * - proved
     - The proof of proofs.txt holds at the shipped parameters.
     - no
   * - waived
     - The row is in waivers.txt, and its proof, where it has one, holds.
     - no
   * - survived
     - The test passed or ran into its wall-clock limit.
     - unless listed in KNOWN_SURVIVING
   * - nobuild, gone
     - The mutated copy does not build, or the row's line no longer holds its text.
     - yes
   * - proof-failed, unproved, not-run
     - The proof failed, timed out or ended undecided, a reduced-size proof has no waiver, or the test fails on the unmodified tree.
     - yes

An RTL change that moves lines leaves rows pointing at other text. ``MUTANT_CHECK_ONLY=1 make mutants`` compares every row with its line without building anything and lists the rows that no longer match. ``python3 scripts/mutants_draw.py --relocate`` then moves each of them to the line that now holds its text.

The last run of ``make mutants`` (two jobs, alone, with an empty compiler cache) gave 27 killed, 2 proved equivalent (M06 and M26) and 1 waived (M19) of the 30 rows, with no survivor. Every killed row was stopped at its first reported failure, 20 to 166 s after its copy was made, and the whole run took 31 minutes on a loaded machine.

Results
-------

On the last run of every test in ``dv/tb/TESTS`` other than the two epoch tests, all pass. They include the register tests with MEAS_LIMIT and the data-room refusal as cause 3, the front end and both loops bit for bit on their registers and eight-word LOOPS records, the loop fusion of CP estimates, pilot CFO and first-path timing through a frequency and a timing step, the pilot CFO across a frequency step inside its span and a placement that replaces a running timeline, flushes in the cycle of a page start, a slot boundary and a slip, clip counts, power windows and the search across a flush, every RS record, m_eq for ranks 1 to 4 in all three equalizer modes and both DMRS types at every FFT size up to 4,096 points, m_meas held off or trickling through two slots of jobs, the SSB jobs and the acquisition flow up to a PDSCH job on the acquired timeline, the constrained-random seeds with their loops running and their front end compared exactly, and the design-review cases. ``loops_fading`` measures a residual CFO of at most 130 Hz (0.43% of the spacing) over the second half of its run. ``throughput_4096`` meets the 120 us bound at 38,720 cycles. ``latency_dmrs3`` records 51,434 cycles against the same bound, which it cannot meet (design review DR2). ``make evm_floor`` gives a worst EVM of -52.0 dB on the bit-true model (N = 4096, rank 4, MMSE-IRC).

``epoch_wrap`` and ``epoch_pending_flush`` are not in that run. Against the RTL before the placement hold both fail as expected. That RTL takes the fourth placement at once, PLACE_PENDING reads 0, and in the TRS round the pilot CFO and first-path timing of the first placement reach fi_loops after the fourth placement and are counted in word 7 of its LOOPS records. m_eq, the RS, EQ and JOB records and the TL_POS reads after each take still agree with the model. Against the RTL with the placement hold both tests pass, and so do ``replace_jobs``, ``loops_replace``, ``flush_front``, ``flush_holdoff``, ``acq_ssb``, ``random_flush`` and ``reset_traffic``.

Under the lead rule the TL_POS read after the GO that follows the flush in ``epoch_pending_flush`` comes while the placement waits for its lead point. A flush keeps every register, so the symbol and slot fields still show the last event from before the flush (register section, Placement), and the model agrees.

``place_past`` (525 checks, with the frequency loop on) and ``place_correct`` (165 checks) pass. The first LOOPS record of the placement into the past reads 0x04000002 in word 7 in the block and in the model, and the placement far ahead leaves nothing in fi_fft, so CNT_PAGE_DROP reads 0 after the correction.

``place_seq_1`` to ``place_seq_3`` pass (837, 935 and 955 checks, 60 to 75 s each). Between them they write nine refused GOs, three of them exactly 16 N behind and four refused only against the armed N = 256, five placements into the past with their catch-up and four GOs in a CP. ``+far_ahead``, ``+far_past`` (the largest distance of a refused GO, 0 for no GO into the past), ``+fft_change``, ``+tl_stop``, ``+segments``, ``+loop_en`` and ``+progress_cycles`` narrow a failing seed down.

``place_cp_cr9`` and ``place_random`` pass (243 and 2,048 checks), every placed symbol with its page and CP estimate as in the model. Against the RTL with two-entry event queues in fi_fft and fi_cpml both fail, because fi_fft drops the event of the placed symbol when the GO falls in a CP before the FFT window (design review CR9), so its page never starts and the jobs of the placed slot are retired LATE with no output. ``place_random`` takes about 120 s of CPU, 14 of its 24 GOs in a CP. Both tests place the symbol two or three after the GO on the waveform's own grid, so under the lead rule at most one old event is queued when the first placed event is announced (design review PR5).

Disagreements
-------------

``dv/tb/FAILURES.md`` lists every case where the RTL and the model, or two sections of the specification, disagree, with its stimulus, the expected and the seen values. ``dv/tb/KNOWN_FAILING`` names the tests that fail for those reasons.

Limits
------

The model cannot predict which of two readers of one page wins arbitration or in which order records of different units reach m_meas. It predicts the RS, EQ and SSB records and the job status record of every job, and for every tag that all records of a job come before its job status record and before any record of the next job with that tag. The interleaving across tags and units, which records were dropped (``CNT_MEAS_DROP``) and, for a job that a flush meets at its end, whether it ended DONE or FLUSHED and whether its EQ record was sent, are taken from the block. A job status record is matched by tag, type and slot, in commit order among equal ones. Every other record belongs to the job of its tag whose job status record is the next one of that tag on m_meas. Where no such record follows, or a job of that tag in between has no job status record on m_meas because it was dropped, the record must equal the model's record of one of those candidate jobs, each job matched at most once and in commit order. Cycle-timed outcomes (a commit against a page start, an arm against a boundary) are checked for consistency and then modeled as the block decided them. When a triggered job waits for estimate entries, the order in which fi_ls serves its estimates and those of the jobs behind it depends on how fast fi_eq frees entries, and so on m_eq backpressure. The model cannot predict that order, so directed and random traffic keeps the estimates of two neighbouring slots within the six entries. ``epoch_wrap`` lets its TRS job wait only where every entry of the job in front is freed by its last data symbol, which follows its last RS symbol, so the order is the same in the block and in the model. Without a recorded order the model leaves pilot inputs out, so in the epoch tests those of the held TRS job arrive after the last event of the third placement and before the take, which clears their drop count.
