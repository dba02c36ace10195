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

7. interface, Flush (records that left before it)
   Stimulus: PDSCH jobs in slots 0 to 3 at N = 256, m_eq held off, CTRL.FLUSH written at
   slot 1 symbol 8, then a new placement on slot 3 and one job (flush_holdoff, seed 83).
   Expected: the flush retires the queued jobs, while RS records of symbols measured before
   it stand. The model sees only what follows the flush.
   Seen: three RS records, the model expects one. The test pairs records with the model by
   word 0 (type, tag, symbol), so the record of tag 0 symbol 2 of slot 0, which left before
   the flush, is compared with the model's record of the new job on slot 3 (word 1, slot 0
   against 3, and the measurements of another symbol).

9. architecture, Budgets (latency of the last m_eq beat)
   Stimulus: throughput_4096 (seed 97) and latency_dmrs3 (seed 98).
   Expected: the last m_eq beat leaves within 43,200 cycles (120 us) of the slot's last
   sample. Design review DR2 expects latency_dmrs3 to miss.
   Seen: every value agrees with the model. throughput_4096 measures 43,335 cycles. The DMRS
   page is written 4,164 cycles after the DMRS window ends, its entry completes at 12,654 and
   the first m_eq beat leaves at 12,843, after which m_eq runs at full duty. fi_ls, fi_finterp
   and fi_tinterp take 8,472 cycles for the DMRS symbol, where the plan allows about 3,300
   plus pipeline, because the rows leave fi_finterp at about 0.4 a cycle. latency_dmrs3
   measures 56,049 cycles with the same breakdown.
