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

11. numerics_chest, Mean delay (RS records with a loop on)
   Stimulus: random_1 (seed 201) with +max_jobs=1 +hold_pct=0 +plain +single +clip=0 +cfo=0
   +sco=0: N = 256, 11 PRBs, backoff 6, TDL fading, delay 2.27 samples, timing loop on, AFC
   off, one job per slot. Slot 2 holds a TRS job (tag 0, comb 4, offset 3, RS symbols 7, 9,
   10 and 13, one PRB). random_2 (seed 202) with the same plusargs has the AFC loop on alone.
   Expected: the model's RS record of tag 0 symbol 13 is 00143144 001248fe 0c68035a 0606ffb1,
   and in random_2 tag 1 symbol 9 starts 00163a38 001220ce 7fff4540.
   Seen: 00142d05 0012486d 0d12039a 0665ffac, and 00163a6b 001220eb 7fff454d. The earlier RS
   symbols agree. With +loop_en=0 both runs agree on every record and beat, so the difference
   follows a loop update (the page's timing reference and phase, or the slope carried between
   RS symbols). The loops take the pilot CFO and first-path timing of these RS symbols, so
   this is likely the case of entry 12 seen through the pages. random_2, random_3 and
   random_4 fail this way.

12. numerics_front, Symbol table and Errors and updates (loop fusion)
    Stimulus: loops_fusion (seed 105): a TRS job with RS in symbols 2, 6 and 10 in every slot,
    both loops on, CFO 1500 Hz and delay 1.3 samples with a step of 700 Hz and 1.5 samples at
    slot 4. loops_fading (seed 106): the same jobs at 0 dB SNR, 300 ns, 100 Hz Doppler.
    Expected: pilot CFO taken against Fp and first-path timing against Ts of the symbol that
    pil_sym and pil_slot name, a symbol table of two slots, dropped-input counts in word 7 of
    an eight-word LOOPS record.
    Seen: seven-word LOOPS records and loop state that differs from the first slot on (LOOPS
    record 0 word 2 0x000e2474, model 0x000b3800).
