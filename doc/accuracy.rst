Accuracy
========

The accuracy targets are set by a double-precision model of the receiver in ``dv/pymodel``, written in Python with NumPy and SciPy. It synthesizes NR waveforms, receives them with the algorithms and estimator settings of the block in double precision, and measures the figures that the requirements name. The bit-true C++ model and the RTL are judged against these figures through the comparison commands at the end of this document.

Double-precision model
----------------------

Waveform synthesis
~~~~~~~~~~~~~~~~~~

The synthesis is independent of the C++ waveform model. It reads a scenario (numerology, slots, job descriptors in the 24-word layout of the register map, SSB settings, channel and impairments) and produces four antenna streams of 16-bit I and Q together with the transmitted symbols.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Element
     - Model
   * - Numerology
     - 15 and 30 kHz, N = 256 to 4096, cyclic prefixes of TS 38.211 clause 5.3.1 (the long prefix on symbol 0 at 30 kHz and on symbols 0 and 7 at 15 kHz), carrier subcarrier a on FFT bin a - 6 n_prb
   * - OFDM
     - unitary inverse DFT and cyclic prefix. Symbol l is turned by exp(-j 2 pi step n_l / 2^32), where n_l is the first sample of its useful part counted from slot 0 and step is the carrier phase step, as TS 38.211 clause 5.4 leaves it to a receiver with a continuous oscillator
   * - SSB
     - PSS, SSS, PBCH DMRS and QPSK PBCH data on port 0 in the layout of TS 38.211 clause 7.4.3
   * - Reference signals
     - the pilots that the descriptor gives for every CDM group, with the QPSK sequence of its c_init, pilot index m0 + n, frequency and time cover codes, double symbols and the amplitude p / 64 relative to data. Every RS symbol, each symbol of a double-symbol pair included, has its own c_init per group, as the descriptor defines it
   * - Data
     - QAM of TS 38.211 clause 5.1 up to 256QAM, unit mean power, layer l on transmit port l with amplitude 1 / sqrt(rank), and in RS symbols only on the subcarriers of groups outside NODATA
   * - Channel
     - identity, static orthogonal (a 4 x 4 DFT matrix with unit gains) or tapped delay line. The delay line has one tap per sample with an exponential power profile cut at -30 dB, whose decay is solved so that the discrete profile has the requested rms delay spread. Every tap of every antenna pair is an independent Rayleigh process with Jakes Doppler, made of 32 sinusoids with random angles and phases. Tap gains are computed every 32 samples and interpolated linearly
   * - Impairments
     - sampling-clock offset and fractional timing by a 32-tap Kaiser-windowed sinc resampler, integer timing offset, frequency offset after the channel, complex AWGN, a common gain that sets the rms of the active samples to the requested level against 32768, a clipping burst with extra gain, and rounding and saturation to 16 bits

The input SNR is the ratio of the nominal received power of one element at one antenna (1 with the tapped delay line) to the noise power of one element.

Receiver
~~~~~~~~

The receiver follows the numerics documents stage by stage and replaces every fixed-point format by double precision.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Model
   * - Pages
     - N samples from the symbol start plus cp - b, unitary DFT, then the ramp exp(j 2 pi b k / N) and the carrier phase exp(j 2 pi step n_l / 2^32). The window sits at the known timing, so the loops are not modeled.
   * - LS
     - page value divided by (p / 64) times the QPSK pilot
   * - Mean delay
     - LS products turned by exp(j 2 pi sigma i) before despreading. After each RS estimate the angle of the sum of h(j) conj(h(j-1)) over the units of layer 0's group gives the residual slope, and sigma moves by half of it. sigma runs from one RS estimate to the next, starting at zero.
   * - Despreading
     - signed sum over the pilots of a CDM unit divided by L
   * - Frequency filter
     - the tap selection and edge rules of fi_finterp with the exact coefficients of the linear, second-order, cubic and parabolic kernels. Set A is a raised cosine with roll-off 0.5, scaled to unit DC gain. Set B is a four-tap Wiener filter for an exponential profile of 300 ns after mean-delay de-rotation, designed for the noise of one despread estimate, using the real part of the correlation, scaled to unit sum.
   * - Residuals
     - the leave-one-out and smoothed routes of fi_ls with their scales. The bias factor of the smoothed route is computed from the kernel's own taps.
   * - Covariance
     - (p / 64)^2 times the mean outer product of the residuals of each bundle, with the rule for bundles without samples
   * - Time weights
     - the entry lists of the interface specification, hold and linear weights, and Jakes-Wiener weights from J0 at the centres of the symbols' useful parts with the noise of one despread estimate, scaled to unit sum. The bundle covariance is the mean over the entries with non-zero weight.
   * - Equalizer
     - LDL of R with every pivot held at least at 2^-12 of the mean diagonal, then MMSE-IRC, MMSE (R = noise variance times I) or ZF, per element or per pair from the mean channel of the pair. The output is divided by its gain g = Re(W h) taken with the element's own estimate, and the SINR is g / MSE (1 / MSE for ZF). A gain under 2^-10 or a clamped ZF pivot sets the ill-conditioning flag.

Time and frequency Wiener sets are scaled to unit sum because the equalizer removes its bias with the interpolated estimate itself, and an estimate shrunk by the filter would then scale every output. The model does not cover dropped pages, failed entries, flush, the SSB receiver or the delay-spread, Doppler and RSRP reports.

The CP estimator is that of "Time-Frequency Synchronization, Channel Estimation and Equalization of DL Channels in 3GPP Long Term Evolution", section 4.1. It sums gamma and Phi over the CP of every antenna, takes the candidate with the largest ``|gamma| - rho Phi`` and gives the fractional CFO ``-angle(gamma) / (2 pi)`` in subcarrier spacings.

Its bound is derived as "Carrier Frequency Offset Estimator for OFDMA Mode of WMAN" derives one in section 3.2. At the known timing each of the M = 4 cp products r(n) conj(r(n + N)) is A exp(-j 2 pi eps) plus noise with A = sigma_s^2, and the noise has variance sigma_s^2 sigma_w^2 + sigma_w^4 / 2 in each of its real and imaginary parts. The Fisher information of eps is (2 pi)^2 M A^2 divided by that variance, so

``CRB(eps) = (1 + 2 SNR) / (8 pi^2 M SNR^2)``

in squared subcarrier spacings, with SNR = sigma_s^2 / sigma_w^2. At N = 4096 (cp = 288) it is 3.30e-5 at 0 dB and 2.21e-7 at 20 dB, and at N = 256 (cp = 18) 5.28e-4 and 3.54e-6.

On the RTL, the cpml cases ``n256_crb0`` and ``n256_crb10`` of ``make test_front`` measure 0.22 dB and 0.44 dB above the bound at 0 and 10 dB (N = 256, 300 symbols each).

Measurements
------------

.. list-table::
   :header-rows: 1
   :widths: 18 30 34 18

   * - Target
     - Requirement
     - Measurement
     - Status
   * - Implementation loss
     - slot-average SINR of the bit-true model within 0.25 dB of the double model, input SNR -5 to 30 dB, ranks 1 to 4, 300 ns, Doppler up to 975 Hz
     - every sweep point on the bit-true model at N = 1024 and 4096 (``make impl_loss``), five points on the RTL (``make test_top``)
     - met, largest slot difference 0.07 dB
   * - EVM floor
     - 256QAM, no noise or fading, -12 dBFS, EVM at or below -40 dB
     - static orthogonal channel, 16-bit input (``make accuracy``), the bit-true model at every rank and equalizer mode (``make evm_floor``), and the double model's EVM waveform at N = 4096 and rank 4 on the RTL with ``compare-evm`` (``loss_evm_4096`` in ``make test_top``)
     - met, worst -52.0 dB on the bit-true model, -53.85 dB on the RTL
   * - CFO accuracy
     - variance of the fi_cpml fractional CFO within 3 dB of its bound, AWGN 0 to 20 dB
     - ungated estimates at the known timing on the double model (``make accuracy``) and on the bit-true model of fi_cpml (``make crb_front``), and on the RTL at N = 256, 0 and 10 dB (``n256_crb0`` and ``n256_crb10`` in ``make test_front``)
     - met, at most 0.34 dB above the bound on the bit-true model, 0.22 and 0.44 dB on the RTL. ``compare-crb`` on the double model's trials has not been run
   * - Pairing loss
     - measured and reported at ranks 3 and 4
     - per element against per pair on the sweep waveforms (``make accuracy``)
     - measured

The slot-average SINR of a slot is taken over every data element and layer of the slot. With x the transmitted symbols and y the equalized outputs of layer l, the gain ``a_l`` is the least-squares fit of y to x, and the SINR is the sum over layers of ``|a_l|^2 |x|^2`` divided by the sum of ``|y - a_l x|^2``. The gain makes the figure insensitive to a common bias of the outputs, and elements that are far off, ill-conditioned ones included, weigh with their full error. EVM is the inverse of the same ratio.

The sweep runs at 30 kHz with N = 1024 and 68 PRBs. Each point is three waveforms (seeds 1 to 3) of three slots, each slot carrying one PDSCH job: DMRS type 1 in symbols 2, 7 and 11 with groups 0 and 1 without data, data in the other symbols from 3 to 13, layers on ports 1000 to 1003, power scale 91 (sqrt 2), 64QAM, cubic kernel, bundles of 4 PRBs and MMSE-IRC. The first slot of every waveform warms the mean-delay slope and is not counted. The figure of a point is the mean of the counted slot SINRs in dB.

Results
-------

Every figure below was measured by ``make accuracy`` on the double model. The run takes three to seven minutes on eight shared cores and writes ``build/pymodel/accuracy/summary_all.txt`` and the per-slot rows in JSON.

Slot-average SINR in dB, linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - -3.04
     - -7.35
     - -9.96
     - -12.05
     - -3.72
     - -7.65
     - -10.37
     - -12.44
   * - 0
     - 2.78
     - -1.44
     - -3.94
     - -5.93
     - 2.26
     - -1.74
     - -4.29
     - -6.22
   * - 5
     - 8.09
     - 3.70
     - 0.80
     - -1.47
     - 7.47
     - 3.23
     - 0.40
     - -1.74
   * - 10
     - 13.19
     - 8.62
     - 5.04
     - 2.01
     - 12.13
     - 7.71
     - 4.34
     - 1.62
   * - 15
     - 18.22
     - 13.36
     - 9.22
     - 5.05
     - 16.05
     - 11.54
     - 7.77
     - 4.20
   * - 20
     - 23.20
     - 17.64
     - 13.30
     - 7.79
     - 18.90
     - 14.19
     - 10.35
     - 5.98
   * - 25
     - 28.14
     - 21.08
     - 16.79
     - 10.04
     - 20.93
     - 15.45
     - 11.79
     - 6.92
   * - 30
     - 32.90
     - 23.43
     - 19.13
     - 11.45
     - 22.55
     - 15.84
     - 12.39
     - 7.28

Slot-average SINR in dB, Jakes-Wiener time weights (set designed for the point's Doppler and SNR):

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - -1.94
     - -5.92
     - -8.27
     - -10.20
     - -3.22
     - -7.08
     - -9.69
     - -11.67
   * - 0
     - 3.56
     - -0.46
     - -2.84
     - -4.73
     - 2.54
     - -1.40
     - -3.93
     - -5.78
   * - 5
     - 8.76
     - 4.48
     - 1.61
     - -0.66
     - 7.58
     - 3.41
     - 0.58
     - -1.51
   * - 10
     - 13.81
     - 9.29
     - 5.75
     - 2.67
     - 12.38
     - 7.87
     - 4.48
     - 1.75
   * - 15
     - 18.81
     - 13.96
     - 9.89
     - 5.61
     - 17.27
     - 12.22
     - 8.26
     - 4.55
   * - 20
     - 23.78
     - 18.12
     - 13.90
     - 8.25
     - 22.01
     - 16.25
     - 11.82
     - 7.06
   * - 25
     - 28.65
     - 21.41
     - 17.23
     - 10.34
     - 26.11
     - 19.32
     - 14.65
     - 9.00
   * - 30
     - 33.32
     - 23.60
     - 19.36
     - 11.57
     - 29.19
     - 21.09
     - 16.22
     - 10.12

At rank 2 and above the figures level off at high SNR. The frequency cover code of a CDM unit spans two pilots two subcarriers apart, and at 300 ns the channel changes enough between them to leave about -25 dB of the other port in each despread estimate. At rank 4 the mean error is also dominated by the few elements whose 4 x 4 channel is nearly singular. At 975 Hz the channel moves within a symbol, and the intercarrier interference (about -25 dB at 30 kHz) and the ageing of the estimates between DMRS symbols add to that floor.

Pairing loss in dB (per-element SINR minus per-pair SINR), linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5 to 10
     - -0.03 to 0.00
     - -0.02 to 0.01
     - -0.02 to 0.02
     - -0.02 to 0.00
   * - 15
     - 0.05
     - 0.03
     - 0.05
     - 0.02
   * - 20
     - 0.19
     - 0.12
     - 0.12
     - 0.06
   * - 25
     - 0.48
     - 0.27
     - 0.18
     - 0.11
   * - 30
     - 0.92
     - 0.43
     - 0.20
     - 0.14

Weights from the mean of the pair lose at most 0.2 dB up to 20 dB SNR. The loss grows above that because the pair's channel differs from each element's by the change over one subcarrier, which then limits the SINR.

EVM of 256QAM on the static orthogonal channel at -12 dBFS, no noise:

.. list-table::
   :header-rows: 1

   * - Carrier
     - rank 1
     - rank 2
     - rank 3
     - rank 4
   * - N = 1024, 68 PRBs
     - -86.6 dB
     - -88.5 dB
     - -87.4 dB
     - -85.8 dB
   * - N = 4096, 273 PRBs
     - -86.6 dB
     - -88.4 dB
     - -87.3 dB
     - -83.4 dB

The floor of the double model is the 16-bit quantization of the input. One sample of the 4096-point rank-4 slot clips at -12 dBFS, which costs 2 dB against the other ranks.

Fractional CFO variance against the bound, four antennas, ungated estimator at the known timing, CFO 0.1 subcarrier spacing:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - N = 256, bound
     - N = 256, variance / bound
     - N = 4096, bound
     - N = 4096, variance / bound
   * - 0
     - 5.28e-4
     - 0.27 dB
     - 3.30e-5
     - 0.16 dB
   * - 4
     - 1.68e-4
     - 0.19 dB
     - 1.05e-5
     - -0.05 dB
   * - 8
     - 6.02e-5
     - 0.17 dB
     - 3.76e-6
     - -0.19 dB
   * - 12
     - 2.29e-5
     - 0.16 dB
     - 1.43e-6
     - 0.37 dB
   * - 16
     - 8.95e-6
     - -0.02 dB
     - 5.59e-7
     - 0.04 dB
   * - 20
     - 3.54e-6
     - 0.05 dB
     - 2.21e-7
     - -0.12 dB

The symbols are complex Gaussian samples, 4,000 trials a point at N = 256 and 1,000 at N = 4096, so the ratios carry about 0.1 and 0.2 dB of statistical spread. With OFDM symbols filling 3,276 of 4,096 subcarriers (300 trials) the ratio is 0.86, -0.05 and 0.03 dB at 0, 10 and 20 dB. The double estimator meets its bound, so the 3 dB margin of the target is left to the fixed-point estimator.

Comparison with the bit-true model
----------------------------------

The bit-true C++ model and the RTL receive the same 16-bit samples as the double model through a case folder. The implementation loss is measured on the bit-true model at every sweep point by ``make impl_loss``, and on the RTL at five points by ``make test_top``. ``compare-evm`` and ``compare-crb`` are run by hand, outside CI.

Case folders
~~~~~~~~~~~~

``python3 dv/pymodel/accuracy.py export --case DIR --point POINT`` writes one case. POINT is ``sinr:rank,snr,doppler,seed,variant`` for a sweep point or ``evm:rank,fft_log2`` for the EVM case. The variant is ``linear``, ``wiener`` or ``perre``, and variants can be combined with ``+`` (``perre+wiener`` is per-element weights with Jakes-Wiener time weights). A sixth field of 12 (``sinr:3,30,10,1,linear,12``) selects the full carrier of N = 4096 and 273 PRBs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - case.txt
     - one ``key value`` line each for fft_log2, scs, n_prb, slots, placement and samples, for the C++ loader
   * - scenario.json
     - numerology, slots, lead, job descriptors, channel and impairments
   * - rx0.hex .. rx3.hex
     - one 32-bit s_rx beat a line, Q in bits 31:16 and I in bits 15:0, sample 0 first
   * - descriptors.txt
     - one job a line as 24 hexadecimal words, slot 0 first, to be committed in that order
   * - coef.txt
     - coefficient window writes, local address and 16-bit data in hexadecimal: sets A and B with their bias scales, and the time Wiener sets
   * - double.json
     - placement index (the first CP sample of slot 0), warm-up slots and the double model's figures per slot
   * - samples.npy, sent.npz
     - the samples and the transmitted symbols for the comparison

``build/top/replay CASE BEATS [STAGES]`` runs a case on the bit-true model (``fim::Top``) with the receiver settings of the double model. The samples are read by ``fiw::Wave::load``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Setting
     - Value
   * - Numerology
     - fft_log2, scs and n_prb of case.txt
   * - Timeline
     - placed at the placement index with symbol 0 of slot 0, both loops disabled
   * - Window backoff, carrier step, NCO word
     - 0
   * - Coefficients
     - the writes of coef.txt, before the first sample
   * - Jobs
     - the lines of descriptors.txt in order, with tags 0, 1, 2 and so on

Every m_eq beat is dumped as one line ``tdata tuser tlast``, with tdata in 16 and tuser in 8 hexadecimal digits. A line ``job INDEX TAG`` before a job's beats maps its tag to the line of descriptors.txt. Without such lines tags are taken in the order in which they first appear. With STAGES the replay also writes every page and every RS estimate row with its exponent.

``python3 dv/pymodel/accuracy.py compare-eq --case DIR --beats FILE`` prints the double and bit-true slot SINR of every slot. It fails when a counted slot differs from the double model by more than 0.25 dB in either direction or an element is missing or flagged failed. ``compare-evm`` fails when the EVM of a job is above -40 dB. ``python3 dv/pymodel/accuracy.py compare-crb --estimates FILE`` reads lines ``n_fft cp snr_db error``, the error being the estimate minus the true CFO in subcarrier spacings, and fails when the variance of a group of at least 100 trials is more than 3 dB above the bound.

``python3 dv/pymodel/accuracy.py stages --case DIR --stages FILE`` locates a loss. It runs the double receiver on the bit-true pages, then also with the bit-true RS estimate rows, each page and estimate scaled onto the double one by a single least-squares factor. It prints the relative error of both stages and the slot SINR of each run, so that the loss splits into the FFT, the channel estimate and the rest of the chain (time interpolation, covariance and equalizer).

Implementation-loss sweep
~~~~~~~~~~~~~~~~~~~~~~~~~

``make impl_loss`` builds the replay program and runs ``accuracy.py loss`` with ``JOBS`` workers. Every waveform of the double sweep is synthesized once, and each receiver variant of it is written as a case, replayed and measured with the rule of ``compare-eq``. The same ranks, SNRs, Dopplers and variants are also run on the full carrier (N = 4096, 273 PRBs) with seed 1, because the number formats of the pages and estimates lose precision as the FFT grows. A point is one carrier, rank, SNR, Doppler and variant, with six counted slots at N = 1024 (seeds 1 to 3) and two at N = 4096. It passes when every counted slot is within 0.25 dB of the double model and no element is missing or failed. A variant that cannot be exported, replayed or measured fails its point with the error, and so does a point with fewer counted slots than expected.

The target prints one line per point with the double and bit-true figures (the mean of the counted slot SINRs in dB), their difference, the largest difference of a single slot and the result. The lines are written to ``build/pymodel/impl_loss/summary_loss.txt`` and the slot rows to ``loss.json``. The case folders of failing variants are kept under ``cases/`` for ``compare-eq`` and ``stages``. The run closes with ``loss: N passed, M failed`` and exits with a non-zero status when a point fails.

Loss on the RTL
~~~~~~~~~~~~~~~

Five top-level tests run a sweep point on the block, and ``loss_evm_4096`` runs the EVM point the same way. ``dv/tb/run_tests.py`` exports the case into ``build/top/cases/NAME`` before the simulation. The test loads the samples with ``fi_wave_load``, programs the numerology, placement, coefficients and jobs through the register sequences of the other PDSCH tests, keeps m_eq ready, and compares every m_eq beat and every RS, EQ and job record with the bit-true model. It then dumps the block's m_eq beats, and the runner measures them with ``compare-eq`` (``compare-evm`` for the EVM point, limit -40 dB). The test fails when either step fails. ``loss_evm_4096`` (``evm:4,12``) gave -53.85 dB.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Test
     - Point
     - Loss of the counted slots
   * - ``loss_r4_975``
     - ``sinr:4,20,975,1,linear``
     - 0.00 and 0.00 dB
   * - ``loss_r1_low``
     - ``sinr:1,-5,10,2,linear``
     - 0.00 and 0.00 dB
   * - ``loss_r3_wiener``
     - ``sinr:3,25,975,3,perre+wiener``
     - 0.01 and 0.00 dB
   * - ``loss_r3_4096``
     - ``sinr:3,30,10,1,linear,12``
     - 0.01 and 0.01 dB
   * - ``loss_r4_4096``
     - ``sinr:4,30,10,1,linear,12``
     - 0.00 and 0.00 dB

The tests at N = 1024 run in about 70 s each, and those at N = 4096 take about two minutes of CPU time each (five to six minutes on a loaded machine). In every one the block agrees with the bit-true model on every output.

Loss results
~~~~~~~~~~~~

Every figure below was measured by ``make impl_loss``, and all 320 points pass. The run takes about 2,000 CPU seconds, which is about four and a half minutes on eight free cores. On a loaded machine with two workers it took 1,512 s. The tables give the loss of each point (double minus bit-true, in dB) with the settings of the SINR tables above.

N = 1024, 68 PRBs, seeds 1 to 3, linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.01
     - 0.01
     - 0.01
     - 0.01
     - 0.01
     - 0.00
     - 0.00
     - 0.00
   * - 30
     - 0.04
     - 0.01
     - 0.01
     - 0.01
     - 0.01
     - 0.00
     - 0.00
     - 0.00

N = 1024, Jakes-Wiener time weights:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.01
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.01
     - 0.00
     - 0.01
     - 0.01
     - 0.01
     - 0.01
     - 0.00
     - 0.00
   * - 30
     - 0.02
     - 0.00
     - 0.01
     - 0.01
     - 0.02
     - 0.01
     - 0.00
     - 0.01

N = 1024, per-element weights, linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.01
     - 0.00
     - 0.00
     - 0.00
   * - 30
     - 0.01
     - 0.01
     - 0.00
     - 0.00

N = 4096, 273 PRBs, seed 1, linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.01
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.02
     - 0.01
     - 0.01
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 30
     - 0.05
     - 0.00
     - 0.01
     - 0.00
     - -0.01
     - 0.00
     - 0.00
     - 0.00

N = 4096, Jakes-Wiener time weights:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 1, 10 Hz
     - rank 2, 10 Hz
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 1, 975 Hz
     - rank 2, 975 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.01
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.01
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.02
     - 0.01
     - 0.01
     - 0.00
     - 0.01
     - 0.01
     - 0.00
     - 0.00
   * - 30
     - 0.03
     - 0.01
     - 0.01
     - 0.00
     - 0.02
     - 0.01
     - 0.01
     - 0.00

N = 4096, per-element weights, linear time interpolation:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - rank 3, 10 Hz
     - rank 4, 10 Hz
     - rank 3, 975 Hz
     - rank 4, 975 Hz
   * - -5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 0
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 5
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 10
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 15
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 20
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - 25
     - 0.01
     - 0.01
     - 0.00
     - 0.00
   * - 30
     - 0.01
     - 0.01
     - 0.00
     - 0.00

The loss of a point stays between -0.01 and 0.05 dB, and the largest difference of a single slot is 0.07 dB (rank 1, 975 Hz, 30 dB, linear, N = 1024). The loss is largest at 30 dB SNR, where the double model's SINR is highest. The stage comparison at rank 1, 10 Hz and 30 dB on the full carrier gives a relative error of -56 dB for the pages, which costs 0.01 dB, and -53 dB for the RS estimate rows, which costs about 0.03 dB. At rank 3, 10 Hz and 30 dB at N = 1024 the estimate rows reach -50 dB and cost 0.01 dB.

At low SNR and at rank 3 and 4 the error of a slot can be dominated by a few nearly singular elements whose unbiased outputs are far off, and small changes of the estimates then move the slot figure in either direction. This is why single slots show a small negative loss (at most -0.06 dB, rank 3, 975 Hz, 30 dB, Wiener).

Sequence and table checks
-------------------------

``make test_pymodel`` runs in under a minute and ends with the line ``pymodel: N passed, M failed``. It checks the model's Gold sequence, PSS, SSS (all 1,008 cells), PBCH DMRS and their positions against py3gpp, and its QAM mapper and OFDM modulator (with the carrier phase of clause 5.4) against nrSymbolModulate and nrOFDMModulate. It checks the committed constant tables against py3gpp:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Table
     - Check
   * - GOLD_X1_JUMP_k, GOLD_X2_JUMP_k (rtl/lib)
     - every matrix equals the power of the m-sequence step that advances by 1600 or 2^k, and the generator stepped from the matrices gives nrPRBS for 12 c_init and pilot offsets up to 65535
   * - ssb_pss_bits (rtl/ssb)
     - the sign bits of nrPSS for the three N_ID2
   * - ssb_x0_start, ssb_x1_start (rtl/ssb)
     - the start words, with the lane offset of each N_ID1, give nrSSS for all 1,008 cells
   * - srch_replica_row (rtl/search)
     - each quantized replica correlates at least 0.95 with the PSS waveform of its N_ID2 built from nrPSS, and at most 0.3 with the other two and with its mirror
   * - SRCH_EQ_REF0 to SRCH_EQ_REF2 (rtl/search)
     - the largest segment energy of the replica of each N_ID2

A table is read either as one wide localparam or as a function with one case per entry. A sequence table that appears under rtl/search or rtl/ssb without a check fails the test. The remaining checks exercise every receiver stage on cases with a known answer: the resampler, frequency offset, timing, clipping and SCO of the synthesis, the CP estimator against the bound, a delayed static channel reproduced by every pattern and kernel, the covariance against the true noise on both residual routes, the time-weight lists, the equalizer on random channels, the EVM floor and the estimation loss on a flat channel, and the comparison commands on the model's own output and on corrupted, incomplete and degraded inputs.
