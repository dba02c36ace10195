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

7. interface, Flush (records that left before it)
   Stimulus: PDSCH jobs in slots 0 to 3 at N = 256, m_eq held off, CTRL.FLUSH written at
   slot 1 symbol 8, then a new placement on slot 3 and one job (flush_holdoff, seed 83).
   Expected: the flush retires the queued jobs, while RS records of symbols measured before
   it stand. The model sees only what follows the flush.
   Seen: three RS records, the model expects one. The test pairs records with the model by
   word 0 (type, tag, symbol), so the record of tag 0 symbol 2 of slot 0, which left before
   the flush, is compared with the model's record of the new job on slot 3 (word 1, slot 0
   against 3, and the measurements of another symbol).

9. numerics_fft, N = 4096
   Stimulus: pdsch_custom +log2=12 +nprb=50 +count=50 +rank=1 +eqmode=1 +lead=2000 (seed 5),
   or throughput_4096.
   Expected: the model's RS record of the DMRS symbol, 0x00020605 0x00000000 0x0010715d
   0x0019e54c 0x0b020004 0, with a mean delay of 4/256 sample on the flat channel, and an EVM
   of -35 dB at 30 dB SNR in the model.
   Seen: 0x00020605 0x00000000 0x001c3556 0x00184481 0x0b027fff 0: the mean delay saturates,
   the noise variance is higher, and every data element differs. The same job at N = 512,
   1024 and 2048 agrees word for word, so the page of fi_fft at N = 4096 (window, rotation
   or scaling) is the first suspect. throughput_4096 measures 43,323 cycles (120.4 us) from
   the slot's last sample to the last beat, against 43,200.

