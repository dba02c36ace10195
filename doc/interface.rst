Interface specification
=======================

fi_irx is the inner receiver of one NR downlink carrier with four receive antennas and up to four layers. Antenna samples enter on four AXI4-Stream slaves, and equalized layer symbols with a per-element SINR leave on m_eq. Equalized PBCH symbols leave on m_pbch, and measurements and job status leave as records on m_meas. Firmware configures the block, starts the cell search, places the receiver timeline and queues one descriptor per reference-signal occasion through a 32-bit AXI4-Lite slave. This document specifies everything that is visible at those ports. The register map and descriptor layouts are in the register section at the end, and the bit-true arithmetic of every unit is in the numerics documents.

Clock and reset
---------------

The block has one clock, aclk, with a target frequency of 360 MHz, and one synchronous active-low reset, aresetn. While aresetn is low every port is idle: s_rx0_tready to s_rx3_tready, s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, m_eq_tvalid, m_pbch_tvalid, m_meas_tvalid, irq_event and irq_error are all low. Reset clears every register, queue, page, estimate entry and the timeline. The first cycle after aresetn rises behaves exactly as the first cycle after power-up and reset. There is one clock domain, so a reset always covers the whole block.

A datapath flush is started through the control register. It clears work state but keeps the register contents, as described under `Flush`_.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - aclk
     - in
     - 1
     - Clock
   * - aresetn
     - in
     - 1
     - Synchronous reset, active low
   * - s_rx0_tvalid .. s_rx3_tvalid
     - in
     - 1
     - Antenna sample valid
   * - s_rx0_tready .. s_rx3_tready
     - out
     - 1
     - High whenever the block is out of reset and not flushing
   * - s_rx0_tdata .. s_rx3_tdata
     - in
     - 32
     - I in bits 15:0, Q in bits 31:16, signed
   * - s_axil_*
     - 
     - 
     - AXI4-Lite slave with 16-bit byte addresses and 32-bit data (awaddr, awprot, wdata, wstrb, bresp, araddr, arprot, rdata, rresp and the handshakes). Protection bits are ignored.
   * - irq_event
     - out
     - 1
     - Level, OR of the enabled event status bits
   * - irq_error
     - out
     - 1
     - Level, OR of the enabled error status bits
   * - m_eq_tvalid, m_eq_tready
     - 
     - 1
     - Equalized data stream handshake
   * - m_eq_tdata
     - out
     - 64
     - One layer of one resource element
   * - m_eq_tuser
     - out
     - 32
     - Position and flags of the element
   * - m_eq_tlast
     - out
     - 1
     - Last beat of a data symbol of a job
   * - m_pbch_tvalid, m_pbch_tready
     - 
     - 1
     - Equalized PBCH stream handshake
   * - m_pbch_tdata
     - out
     - 64
     - One PBCH element
   * - m_pbch_tuser
     - out
     - 32
     - Element index, SSB index, half-frame, cell identity and flags
   * - m_pbch_tlast
     - out
     - 1
     - Last (432nd) element of an SSB
   * - m_meas_tvalid, m_meas_tready
     - 
     - 1
     - Measurement record stream handshake
   * - m_meas_tdata
     - out
     - 32
     - One record word
   * - m_meas_tlast
     - out
     - 1
     - Last word of a record

All AXI4-Stream masters follow the AXI4-Stream rules: once TVALID is high, TVALID, TDATA, TUSER and TLAST stay stable until the handshake. The block never depends on TREADY to raise TVALID.

Sample input
------------

Each of s_rx0 to s_rx3 carries one antenna at the carrier's sample rate, 2^fft_log2 times the subcarrier spacing, after decimation, DC removal and gain control in the digital front end. The block accepts one beat per lane at most every two cycles and at most one per 2.9 cycles on average, which is 122.88 Msps at 360 MHz. Lanes may be skewed against each other by up to the depth of the lane alignment FIFO (eight beats). A lane that drifts further sets the lane-alignment error status bit, and the lanes are aligned again on the next beat of every lane.

The cell search decimates the vectors to 256 times the subcarrier spacing and starts at most one decimated sample every 44 cycles at 30 kHz and every 88 cycles at 15 kHz, with up to four more waiting. The real sample rate of every FFT size stays below this (46.4 cycles a decimated sample at N = 4096, 30 kHz and one beat every 2.9 cycles). A decimated sample that comes faster is dropped, the search history restarts, and the SEARCH record of a search in progress flags the overrun in word 0 bit 20.

The block numbers the aligned sample vectors with a free-running 32-bit sample index that wraps. The first vector after reset has index 0. Every position in time that firmware reads or writes (search peaks, timeline placement, NCO and slip commands) is such an index.

Equalized data, m_eq
--------------------

Every data resource element of a job leaves m_eq exactly once. Data symbols of one job leave in ascending symbol order, subcarriers of one symbol in ascending order, and the layers of one element in consecutive beats starting with layer 0. Elements of different jobs can interleave only at data-symbol boundaries, and each data symbol of a job ends with TLAST. The resource elements of DMRS are never output. In a symbol that carries DMRS, data occupies only the resource elements of the CDM groups that the descriptor does not list as without data.

.. list-table:: m_eq_tdata
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - I
     - signed mantissa
   * - 31:16
     - Q
     - signed mantissa
   * - 47:32
     - SINR
     - post-equalization SINR of this layer in dB, signed Q8.8
   * - 63:48
     - Exponent
     - signed block exponent: the symbol value is (I + jQ) times 2 to the exponent

.. list-table:: m_eq_tuser
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - symbol
     - OFDM symbol in the slot, 0 to 13
   * - 15:4
     - subcarrier
     - carrier subcarrier, 0 is the lowest subcarrier of carrier PRB 0
   * - 17:16
     - layer
     - layer 0 to 3
   * - 21:18
     - tag
     - job tag assigned at commit
   * - 22
     - clip
     - the page of this symbol saw ADC clipping above the threshold
   * - 23
     - ill
     - ill-conditioned: a ZF pivot or MMSE gain was under its floor, the SINR field holds the minimum SINR
   * - 24
     - failed
     - the element is zeroed because its symbol or one of its estimates was dropped
   * - 25
     - aborted
     - the beat closes a packet cut by a flush, data is zero
   * - 31:26
     - reserved
     - zero

PBCH, m_pbch
------------

An SSB job delivers its 432 PBCH elements in the order of TS 38.211 clause 7.3.3 (by symbol, then by subcarrier, skipping PBCH DMRS), with TLAST on the last. tdata has the same layout as m_eq_tdata.

.. list-table:: m_pbch_tuser
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - index
     - PBCH element index 0 to 431
   * - 11:9
     - ssb_index
     - SSB index bits carried by the PBCH DMRS (three bits for L_max 8, two for L_max 4)
   * - 12
     - half_frame
     - half-frame bit, valid only when bit 13 is set
   * - 13
     - hf_known
     - set for L_max 4, clear for L_max 8, where the DMRS carries no half-frame
   * - 23:14
     - n_id
     - physical cell identity 3 N_ID1 + N_ID2
   * - 27:24
     - tag
     - job tag
   * - 28
     - aborted
     - closes a packet cut by a flush
   * - 31:29
     - reserved
     - zero

Measurements, m_meas
--------------------

m_meas carries records of one to eight 32-bit words. TLAST marks the last word of every record. Word 0 of every record holds the record type in bits 7:0, the number of words in bits 11:8, the job tag in bits 15:12 where the record belongs to a job, and type-specific bits in 31:16. Records are never split or interleaved. Every job ends with exactly one job status record, which is sent or dropped. Every other record of a job (RS, EQ, SSB) is taken into the FIFO, or dropped, before the job status record. When both are sent it leaves first. A commit can take the tag once the merge has taken the job status record, before these records leave m_meas, so a record that leaves before the job status record of its tag belongs to that job. A job status record that is dropped frees the tag at once, so a record of that job still in the FIFO can leave after its tag has passed to a new job. m_meas is a report channel and never stalls the datapath or the job queue. Records wait in a FIFO of eight records. While that FIFO is full, a new report or error record is dropped whole. Job status records wait for room only while they have been waiting for fewer than MEAS_LIMIT consecutive cycles. Once that many cycles have passed with job status records waiting, they are dropped whole too when the FIFO is full, so their jobs still free their tags whether m_meas is held off or drains slowly. Every dropped record increments the dropped-record counter CNT_MEAS_DROP by one. The register section gives the exact count, the limit, its reset value and the record types and their words.

Receiver operation
------------------

Acquisition is led by firmware. Firmware programs the configuration set (numerology, FFT size, PRB count, SSB mixer word) and arms it, starts the search over a window, and reads the ranked list of up to eight peaks, each with its sample index, N_ID2, frequency hypothesis and normalized metric. It then loads the NCO with the coarse frequency of the best peak, reads the multi-symbol CP-correlation accumulator to refine the fractional frequency, places the timeline so that the peak starts a symbol, and queues an SSB job. The SSB result (cell identity, SSB index, half-frame where known) arrives as an SSB record and on m_pbch. Firmware renumbers slots through the renumbering register.

Once the timeline is placed, the block announces every symbol internally, estimates timing and fractional frequency on every cyclic prefix, transforms each symbol of each antenna into a page of the 18-page ring and tracks frequency and timing with its loops. The NCO frequency changes only at slot boundaries. A sample slip or insert happens only at the first sample of a cyclic prefix and at most once per symbol. Inside a slot the block compensates the refined frequency, slips, window backoff and the NR per-symbol carrier phase (set by the carrier phase step register) by rotating the FFT output, so every symbol of a slot shares one timing and phase reference. A symbol's page is handed to the jobs that read it once its FFT output is stored and the last of its cp + N samples has been received, because the clip flag of a symbol counts the samples after its FFT window as well. Every output of a symbol therefore waits for its last sample.

Jobs
----

Firmware writes a descriptor into the staging area and commits it into the 16-entry job queue. A descriptor is one of PDSCH, PDCCH, TRS, SSB or HOLD and names its slot. PDSCH, PDCCH and TRS descriptors give the RS and data symbol masks, the pilot pattern (comb spacing and offset, CDM group step and count, double symbol, cover code use), the port map with its cover codes, the PRB range and bundle size, the DMRS power scale, the sequence reference offset, one c_init for each RS symbol and CDM group, the equalizer mode, the weight granularity at ranks 3 and 4, the frequency kernel and the time-interpolation mode and set. The RTL holds no DMRS table.

A commit is refused, with SLVERR on the write response, an error status bit and a counter increment, when the descriptor is malformed, the queue is full, or a page the job needs has already started and is not held by a HOLD job of its slot. A HOLD job claims the symbols of its slot so that a job decided late (a PDSCH scheduled by a PDCCH of the same slot) can still be committed. The late job adds its readers to the pages already written, and firmware then releases the HOLD through its register.

When its slot starts, every queued job is checked again against the configuration in force. A job that no longer fits, or whose slot has passed, is retired with a status record and outputs nothing. A job reserves all its estimate entries (one per RS symbol or double-symbol pair, at most four of the six) when its first RS page is written, in the order in which those pages are written. A job that cannot get its entries waits and keeps its pages. A data symbol is equalized when its page is written and every estimate it uses is complete, and the oldest such job goes first.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Lanes drift apart beyond the alignment FIFO
     - Error status, lanes aligned again on the next beat of every lane
   * - No free page when a symbol starts
     - Symbol dropped, error status and page-drop counter. A dropped RS symbol completes its estimate marked failed. Every element that needed the symbol or that estimate leaves zeroed with the failed flag.
   * - Commit of a job whose page has started, without a HOLD
     - Commit refused, SLVERR, error status, nothing output
   * - Job whose slot has passed or whose configuration no longer fits
     - Retired with a status record, nothing output
   * - Malformed descriptor or full queue at commit
     - Commit refused, SLVERR, error status
   * - Not enough free estimate entries
     - The job waits for its reservation and holds its pages, reserved jobs continue
   * - m_eq or m_pbch held off
     - The source stalls. A long stall ends in page overflow.
   * - m_meas held off
     - Whole records are dropped and counted as described under `Measurements, m_meas`_. The datapath and the job queue keep running.
   * - Clipping above the threshold in a symbol
     - The clip flag in m_eq_tuser is set on that symbol's elements
   * - ZF pivot or MMSE gain under the floor
     - Clamped, ill-conditioning flag, minimum SINR
   * - Inconsistent configuration set at arm
     - Arm refused with SLVERR and error status, the active set is unchanged
   * - Timeline placement while items of the epoch it would reuse are still in the block
     - The placement waits, as given under `Requests that meet`_. The write itself is answered with OKAY.
   * - Timeline placement whose index lies 16 N or more samples behind the sample index when it would be taken
     - Refused: no place_valid, error status PLACE_PAST, the timeline and the epoch unchanged. The write itself is answered with OKAY. A placement less far in the past is taken and catches up. Every placed symbol whose window has begun when its event is announced gets a page drop and a late estimate, which can include symbols that start after the sample index of the GO.
   * - Late CP estimate (metric and gate 0)
     - Discarded at the fi_loops input and counted in the LOOPS record, word 7 bits 31:24. It changes no loop state.

.. _flush:

Flush
-----

Writing the flush bit starts a datapath flush, and the bit reads 1 until it completes. During the flush no port accepts a transfer: s_rx tready and the AXI4-Lite ready signals are low. A beat already offered on m_eq or m_pbch completes its handshake. Each open m_eq and m_pbch packet is then closed with one TLAST beat flagged aborted, and the open m_meas record is finished. Every queued job is retired with a flushed status record, and pages, estimate entries, the timeline and a pending placement are cleared. Registers keep their values. Input samples that were accepted before the flush are not lost, so the sample index and the NCO phase keep counting input samples across it, while held NCO and slip commands are discarded. Every sample accepted after the flush is rotated with the base NCO word alone, because the loop state that refined it is cleared. A sample accepted before the flush whose vector leaves the derotator while the flush runs is neither measured nor searched. After the flush, the first access behaves as after reset except for the register contents and the sample index.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in the same cycle
     - Outcome
   * - Hardware sets a status bit that firmware clears
     - The bit stays set
   * - Arm write in the cycle of a slot-boundary decision
     - The set applies at the following boundary
   * - Commit in the cycle of the start of a page it needs
     - The page start wins. The commit is refused unless the page is held by a HOLD job of its slot.
   * - Commit to a full queue
     - Refused with SLVERR and error status
   * - Two readers on one page
     - Both are served, round robin word by word. Each releases the page on its own.
   * - A release that frees a page and a claim of that page
     - The claim does not see the page. It is free from the second cycle after the release.
   * - HOLD release in the cycle of a page start of its slot
     - The page start counts the HOLD reader, and the release then removes it
   * - Two units report a record
     - Records are merged round robin, whole
   * - Timeline placement while estimates of the previous placement are still on their way
     - Every event, estimate, page header, page start and page drop carries the placement epoch, which counts placements modulo 4. An estimate, pilot CFO or first-path timing of an earlier placement is dropped even where the new timeline has a symbol of the same slot and number, and is counted in word 7 of the next LOOPS record. A page start or page drop of an earlier placement is matched to no job and retires none, even where a queued job has the same slot and symbol. Its page gets no reader and is free again once written (see Job life).
   * - Placement taken while events of the old timeline are still queued in fi_fft or fi_cpml
     - No event is dropped. The first event of a placement at index p is announced at its lead point p - (N + cp), one length of the placed symbol before its start, or at once when that point has passed. N and cp are those of the active configuration, cp is that of the placed symbol itself (the longer first cyclic prefix of a half-subframe where it is symbol 0, or symbol 7 at 15 kHz), and the point is compared with the sample index by the sign of the 32-bit difference in every cycle (front-end numerics, Timeline). A placement takes effect at place_valid (epoch, loop state and symbol table as before), and the old timeline announces no further event from then on. A placement still waiting for its lead point has announced nothing, so a later placement, a stop or a flush removes it without trace. Every announced event therefore starts at most N + cp_max samples after the sample index at which it was announced. fi_fft and fi_cpml serve events in the order announced, so what an earlier timeline leaves queued is the events it announced before it was replaced: at most two, the symbol whose start the sample index last reached and the next one once it is announced (or one in capture and the next), or, for a placement replaced before its second event, its first event only. Each of these leaves fi_fft within 2N + 2 cp_max + 4 vectors of the placement, and fi_cpml within 2N + 2 cp_max + cfg_cpml_win + 4 vectors and about 80 cycles (front-end numerics, Lead and queue bounds), so no abandoned event holds the queues for longer than about two symbols. The first symbol of the placement, at index p with cyclic prefix cp, gets a page when its window start p + cp - backoff comes after the last vector of the last old window, its event is announced in an earlier cycle than the vector of that window start, and a page is free. Otherwise it gets a page drop. It gets a CP estimate when the first vector of its region, p - cfg_cpml_win, arrives four or more cycles after the last vector of the last old region (that symbol's start plus its cyclic prefix plus cfg_cpml_win, minus one) and three or more cycles after its event is announced, and, when the event before it in fi_cpml was late, after the reader has taken that late event. Otherwise it gets a late estimate with time, CFO and metric 0. A late event also passes through the reader of fi_cpml, which takes it only after finishing the last region it reads, N vectors after the last vector of that region, and only while its ticket finds room among four. So a symbol queued behind late events is late as well when its region begins before that cycle. The same holds for each later symbol of the placement against the windows and regions before it. Events that wait in fi_loops, and those announced during the catch-up after a wait, can come after their windows. Every symbol whose window has begun by the cycle in which its event is announced therefore gets a page drop and a late estimate, even where its window comes after every earlier window (front-end numerics, Event queues). fi_cpml starts reading a region only while its ticket, the entry that waits for the estimate, finds room among four, so a late estimate can wait behind one on its way. An event that finds no room waits in fi_loops, as given in the front-end numerics (Event queues), which also shows that no event waits when one placement is taken at or before the start of its first symbol and the FFT size did not shrink at the slot boundary before it or during a stop while old windows were still queued or captured.
   * - Placement written while something of the epoch it would reuse is still in the block
     - A placement written through PLACE_CMD.GO is held pending while anything of the epoch that it would reuse (the epoch of three placements back, the current epoch plus 1 modulo 4) is still in the block. This covers a timeline event that fi_fft or fi_cpml has not finished, an estimate, pilot CFO or first-path timing from its arrival at fi_loops until fi_loops has applied it to its loops or dropped it, however long fi_loops keeps it queued, a page of the ring that started under that epoch and is still being written or still has a reader, and an fi_ls RS item built on such a page whose outputs have not reached fi_loops. While the placement is pending the timeline runs on under the old placement and TL_POS bit 5 (PLACE_PENDING) reads 1. A further GO replaces the pending index, symbol and slot, so the latest write wins and one placement is taken. A flush or a reset clears a pending placement. No estimate, page start, page drop or page of an earlier placement is therefore ever taken as current. When the hold ends, fi_ctrl refuses the placement instead of pulsing it if its index lies 16 N or more samples behind the sample index (sv_index - PLACE_INDEX, as a signed 32-bit value, at least 16 N, with N the smaller of the active and an armed FFT size, register section, Placement hold). It then sets ERR_STATUS.PLACE_PAST, clears PLACE_PENDING and leaves the timeline, the epoch and its copy as they were, so the old placement, if any, runs on. A placement that fi_loops has taken and that waits for its lead point is not pending: PLACE_PENDING reads 0, tl_running reads 1, and TL_POS keeps the symbol and slot of the latest announced event until the first event of the placement.

.. include:: registers.rst
