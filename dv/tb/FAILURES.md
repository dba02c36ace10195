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

9. numerics_front, Per event (ramp at N = 4096)
   Stimulus: pdsch_4096 (seed 96, PDSCH rank 1, PRBs 100 to 147 of 273, DMRS type 1 in
   symbol 2), pdsch_custom +log2=12 +nprb=50 +count=50 +rank=1 +eqmode=1 +lead=2000 (seed 5),
   or throughput_4096.
   Expected: the model's RS record of the DMRS symbol, 0x00020605 0x00000000 0x0010715d
   0x0019e54c 0x0b020004 0, with a mean delay of 4/256 sample on the flat channel, and an EVM
   of -35 dB at 30 dB SNR in the model.
   Seen: 0x00020605 0x00000000 0x001c3556 0x00184481 0x0b027fff 0: the mean delay saturates,
   the noise variance is higher, and every data element differs. The same job at N = 512,
   1024 and 2048 agrees word for word. The ramp that fi_loops announces at N = 4096 is not
   divided by 2^(h+4) as numerics_front (Per event, step 8) gives it, so with backoff 3 every
   page carries a ramp of 0x30080 instead of 0x00300. throughput_4096 measures 43,323
   cycles (120.4 us) from the slot's last sample to the last beat, against 43,200.

10. registers, CP estimator and loop readback (PWR0 to PWR3)
    Stimulus: reset from random initial state, then reads of every register before any
    sample (reg_reset, seed 11).
    Expected: the readback registers "hold the latest value received from each unit and
    reset to zero", so PWR0 to PWR3 read 0.
    Seen: PWR0 to PWR3 read their power-up values (0x6c18b98e, 0xbb6defc1, 0x3313c0d8,
    0x700dce37) until the first power window ends. Every other register reads its reset
    value.

11. interface, Measurements (m_meas hold-off and MEAS_LIMIT)
    Stimulus: meas_hold (seed 100): m_meas held off from the start of slot 0 to the start of
    slot 2, twelve PDSCH jobs in slot 0 and twelve in slot 1, the slot 1 jobs committed as
    tags free up.
    Expected: MEAS_LIMIT reads 4096 after reset. Once m_meas has been held off for MEAS_LIMIT
    cycles a job status record is dropped whole, so the tags of slot 0 free up, every commit
    is accepted, and CNT_MEAS_DROP plus the records received equals the records the model
    predicts.
    Seen: MEAS_LIMIT (0x0060) answers SLVERR, and job status records wait for m_meas without
    a limit.

12. numerics_front, Symbol table and Errors and updates (loop fusion)
    Stimulus: loops_fusion (seed 105): a TRS job with RS in symbols 2, 6 and 10 in every slot,
    both loops on, CFO 1500 Hz and delay 1.3 samples with a step of 700 Hz and 1.5 samples at
    slot 4. loops_fading (seed 106): the same jobs at 0 dB SNR, 300 ns, 100 Hz Doppler.
    Expected: pilot CFO taken against Fp and first-path timing against Ts of the symbol that
    pil_sym and pil_slot name, a symbol table of two slots, dropped-input counts in word 7 of
    an eight-word LOOPS record.
    Seen: seven-word LOOPS records and loop state that differs from the first slot on (LOOPS
    record 0 word 2 0x000e2474, model 0x000b3800).
