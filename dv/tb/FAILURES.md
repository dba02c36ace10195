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

5. accuracy, Implementation loss
   Stimulus: loss_r3_4096 (seed 4), point sinr:3,30,10,1,linear,12, and loss_r4_4096 (seed 5),
   point sinr:4,30,10,1,linear,12: N = 4096, 273 PRBs, 30 dB SNR, 300 ns, 10 Hz, MMSE-IRC, cubic
   kernel, linear time interpolation, three slots with one warm-up slot.
   Expected: the slot SINR of every counted slot within 0.25 dB of the double model (requirements,
   implementation loss).
   Seen: the block agrees with the bit-true model on every output, and both lose 0.36 and 0.45 dB
   at rank 3 (double 18.78 and 18.97 dB) and 0.29 and 0.25 dB at rank 4. On the bit-true model
   (accuracy.py stages) the pages cost at most 0.01 dB, the RS estimate rows (-33.5 dB relative
   error at rank 4) 0.15 to 0.2 dB, and time interpolation, covariance and equalizer the rest. The
   rows carry about 5 bits rms: pages sit about K/2 bits below full scale (numerics_fft, Block
   exponent) and rows are stored at exponent sat6(E + 2) (numerics_chest, Exponent alignment).
   make impl_loss fails 9 of its 160 points at N = 4096, every one at 30 dB and up to 0.45 dB, at
   every rank; every point at N = 1024 passes.
