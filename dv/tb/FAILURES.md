Disagreements found while writing the model and the top-level tests. Each case names the
specification section that decides it, then the stimulus, what the specification or model
expects and what was seen. A case is removed when the section or the RTL is fixed.

1. numerics_fft, Input injection
   Stimulus: any window at N = 512 or 2048 (K odd).
   Expected: the text gives lsb(h0) = 0, 1, 1, 2, 2 for K = 12, 11, 10, 9, 8, so the input
   shift is 0 at K = 11 and 1 at K = 9.
   Seen: the format table gives the input lsb of stages 1 and 3 as 2^0 and 2^1, and only a
   shift of 1 (K = 11) and 2 (K = 9) makes y * 2^(5 - (12 - K)) the DFT as the same section
   states. With the listed values the odd sizes come out a factor 2 small against their
   exponent. The model follows the table (0, 0, 1, 1, 2).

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

9. interface, latency of the last element at N = 4096
   Stimulus: throughput_4096 (seed 97): 273 PRBs, rank 4, DMRS type 1 in symbol 2, samples
   at 2.9 cycles, m_eq always ready.
   Expected: the last m_eq beat within 120 us (43,200 cycles) of the slot's last sample.
   Seen: every beat agrees with the model, s_rx is never held off, and the last beat leaves
   43,335 cycles (120.4 us) after the slot's last sample.

12. numerics_front, Symbol table and Errors and updates (loop fusion)
    Stimulus: loops_fusion (seed 105): a TRS job with RS in symbols 2, 6 and 10 in every slot,
    both loops on, CFO 1500 Hz and delay 1.3 samples with a step of 700 Hz and 1.5 samples at
    slot 4. loops_fading (seed 106): the same jobs at 0 dB SNR, 300 ns, 100 Hz Doppler.
    Expected: pilot CFO taken against Fp and first-path timing against Ts of the symbol that
    pil_sym and pil_slot name, a symbol table of two slots, dropped-input counts in word 7 of
    an eight-word LOOPS record.
    Seen: seven-word LOOPS records and loop state that differs from the first slot on (LOOPS
    record 0 word 2 0x000e2474, model 0x000b3800).
