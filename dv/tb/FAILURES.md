Disagreements found while writing the model and the tests. Each case names the
specification section that decides it, then the stimulus, what the specification or model
expects and what was seen. A case is removed when the section or the RTL is fixed.

2. numerics_chest, Mean delay
   Stimulus: any RS symbol whose layer-0 phase slope is negative.
   Expected: unstated whether the CORDIC angle (16-bit, unsigned turns) enters
   r = -rnd(angle * RD, 12) as a signed or unsigned value. The two differ by 2^20 / D modulo
   2^20.
   Seen: the model takes it as signed (-1/2 to 1/2 turn), and the RTL agrees on the RS
   records of trs_meas. The residual CFO of the Measurements section has the same question.

4. registers, Descriptor layout
   Expected: unstated whether reserved descriptor bits read back. The testbench writes them
   as zero and compares only named bits (reg_rw).

5. registers, Job life
   Stimulus: a PDSCH job of slot 1 with RS in symbols 2, 5, 8 and 11, hold time weights and
   data in symbols 9, 10, 12 and 13 only, so that no data symbol lists the estimates of
   symbols 2 and 5, and behind it a TRS job of four estimates in symbols 3, 4, 6 and 7 that
   waits for entries (the TRS round of epoch_wrap, seed 112, with these two jobs in place of
   its own).
   Expected: "An entry is freed when the last data symbol that lists it is done, and when its
   job ends" is unclear for an entry that no data symbol lists. The model keeps such an entry
   until its job ends, so the TRS job is reserved after the PDSCH job ends and fi_ls serves
   its estimates after those of symbols 8 and 11.
   Seen: the RS record of the PDSCH estimate of symbol 8 has no Doppler and residual CFO
   (word 5 00000000, model 00cffff9), so fi_ls served TRS estimates between those of symbols
   5 and 8, and the later RS records and m_eq beats differ from the model in the last bits
   through the mean-delay slope. With the model changed to free such an entry once it is
   complete, every output of that round agrees with the RTL. epoch_wrap uses Wiener weights,
   which list every estimate, so that its fi_ls order does not depend on this.
