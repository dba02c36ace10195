Disagreements found while writing the model and the top-level tests. Each case names the
specification section that decides it, then the stimulus, what the specification or model
expects and what was seen. A case is removed when the section or the RTL is fixed.

2. numerics_chest, Mean delay
   Stimulus: any RS symbol whose layer-0 phase slope is negative.
   Expected: unstated whether the CORDIC angle (16-bit, unsigned turns) enters
   r = -rnd(angle * RD, 12) as a signed or unsigned value. The two differ by 2^20 / D modulo
   2^20.
   Seen: the model takes it as signed (-1/2 to 1/2 turn), and the RTL agrees on the RS
   records of trs_meas. The residual CFO of the Measurements section has the same question.

3. registers, Shadow configuration
   Expected: reset values of the ACT_* registers are not listed. The testbench expects the
   reset values of the shadow registers (reg_reset).

4. registers, Descriptor layout
   Expected: unstated whether reserved descriptor bits read back. The testbench writes them
   as zero and compares only named bits (reg_rw).

5. registers, Refusal causes
   Stimulus: PDSCH, DMRS type 2, NODATA 0b111, RS symbols 2 and 8 also in the data mask
   (commit_dataroom).
   Expected: the data-room rule is stated under the mask rules (cause 3, SYMBOLS) and again
   under the pattern rules (cause 4, PATTERN). The checks are made in table order, so the
   first failing one is SYMBOLS.
   Seen: SLVERR with cause 4. commit_fuzz accepts either cause for this case until the
   section names one.

6. interface, Flush (fi_ingress)
   Stimulus: timeline placed, both loops on, samples at 2.9 cycles, CTRL.FLUSH written in
   slot 1 (flush_front, seeds 25 to 27).
   Expected: the flush holds s_rx off and clears the datapath without losing the sample
   order.
   Seen: fi_ingress_sva a_sequence ("sample index out of sequence") fails within a few
   cycles of the flush.

7. interface, Flush (fi_cpml)
   Stimulus: PDSCH jobs in slots 0 to 3 at N = 256, m_eq held off, CTRL.FLUSH written at
   slot 1 symbol 8 (flush_holdoff, seed 83).
   Expected: the flush completes once m_eq drains.
   Seen: fi_cpml_sva a_side_match ("cordic result without its side data") fails during the
   flush.

8. registers, Job life (reservation order of jobs triggered by one page)
   Stimulus: pdsch_time (seed 37): job 0 (tag 0) DMRS type 1 rank 2 with RS in symbols 2
   and 11, job 1 (tag 1) DMRS type 2 rank 1 with RS in symbols 2 and 9, committed in that
   order. deadlock_two (seed 90): two jobs of four estimates each, first RS in symbol 2.
   Expected: both jobs are triggered by the page of symbol 2 and are reserved "in commit
   order", so fi_ls serves job 0 first and job 1 takes the mean-delay slope measured on job 0.
   Seen: the RS record of job 0 symbol 2 differs (noise variance 0x1238e2 against 0x123972,
   RSRP, mean delay and spread in the last digits), and so does every beat of job 1. With
   the model changed to serve the later commit first, both tests agree on every beat and
   every record, so the block reserves or serves jobs of one page in reverse commit order.

9. numerics_front, Per event (ramp at N = 4096), and the 120 us bound
   Stimulus: throughput_4096 (seed 97), latency_dmrs3 (seed 98), or pdsch_custom +log2=12
   +nprb=50 +count=50 +rank=1 +eqmode=1 +lead=2000 (seed 5).
   Expected: step 8 gives ramp 0x00300 for backoff 3 at N = 4096, as the model announces, and
   the last m_eq beat leaves within 43,200 cycles of the slot's last sample.
   Seen: fi_loops announces ramp 0x30080, because its shift by h + 4 wraps to 0 at h = 4. Every
   page then carries a wrong phase ramp and timing reference, fi_ls reports a saturated mean
   delay and every m_eq beat differs. fi_fft matches its numerics bit for bit on the events and
   vectors it receives. With the ramp fixed every value agrees, and throughput_4096 measures
   43,335 cycles. The DMRS page is written 4,164 cycles after the DMRS window ends, its entry
   completes at 12,654 and the first m_eq beat leaves at 12,843, after which m_eq runs at full
   duty. fi_ls, fi_finterp and fi_tinterp take 8,472 cycles for the DMRS symbol, where the plan
   allows about 3,300 plus pipeline. latency_dmrs3 measures 56,049 cycles, a miss that design
   review DR2 expects.

10. registers, CP estimator and loop readback (PWR0 to PWR3)
    Stimulus: reset from random initial state, then reads of every register before any
    sample (reg_reset, seed 11).
    Expected: the readback registers "hold the latest value received from each unit and
    reset to zero", so PWR0 to PWR3 read 0.
    Seen: PWR0 to PWR3 read their power-up values (0x6c18b98e, 0xbb6defc1, 0x3313c0d8,
    0x700dce37) until the first power window ends. Every other register reads its reset
    value.
