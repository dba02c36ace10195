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

5. registers, Job life and Page ownership (page starts and drops of an earlier placement epoch)
   Stimulus: replace_jobs, seed 111. A PDSCH job of slot 3 with its RS in symbol 7 and data in
   symbols 8 to 13, and the timeline placed again in the middle of (3, 6) with that symbol one
   slot later, so that the page of the old (3, 7) starts after the placement.
   Expected: a page start of an earlier epoch is matched to no job, so the job takes the pages
   of the new placement (the model skips the old page).
   Seen: the RS record of symbol 7 and every m_eq beat of symbols 8 to 13 differ from the model
   (RS word 2 000b47ee, model 000b4b0c), because fi_ctrl gave the job the old page. The test
   passes with the fi_ctrl change that keeps such pages out of job matching.
