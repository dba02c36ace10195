# Flatiron-IRX

Flatiron-IRX is the inner receiver of one 5G NR downlink carrier: four receive antennas, up to four layers, FR1 carriers up to 100 MHz at 30 kHz (273 PRBs, 4096-point FFT, 122.88 Msps per antenna) or 50 MHz at 15 kHz. Antenna samples go in and equalized layer symbols with a per-element SINR come out. On the way the block searches for SSBs, synchronizes and tracks time and frequency, transforms every symbol, estimates the channel from the DMRS, estimates noise and interference and equalizes by MMSE-IRC. It is written in Verilog-2005 (prefix `fi_`, top `fi_irx`) for one clock of 360 MHz in ASAP7.

```
 s_rx0..3 ──► fi_ingress ──┬──► fi_search ───────────────► peak list
 (4 x AXIS)  NCO, slips,   │                                    │
             clip, power   ├──► fi_cpml ──► fi_loops ──► NCO, slips, timeline
                           │                    ▲   │
                           └──► fi_fft ◄────────┘───┘ ramp, CPE
                                  │ page ring (18 symbols)
                   ┌──────────────┼──────────────────┐
                   ▼              ▼                  ▼
                fi_ssb     fi_pilot ► fi_ls ► fi_finterp ► fi_tinterp
                   │                     │  covariance        │
                   ▼                     ▼                    ▼
                m_pbch          pilot CFO, timing          fi_eq ──► m_eq
                                                              
 s_axil ◄──► fi_ctrl: registers, job queue, page ownership, dispatch ──► m_meas, irq
```

## Features

- Four AXI4-Stream sample inputs with lane alignment, 32-bit NCO derotation, sample slip and insert, clip detection and power measurement. A flush keeps the samples already accepted and discards held commands.
- PSS search over three N_ID2 and nine frequency hypotheses (+/-40 kHz): 16-sample partial sums against a quantized replica in mirrored pairs, rotations shared between the plus and minus hypotheses over a 44-cycle window, history and pair sums in RAM, one replica energy per N_ID2, four coherent segments combined noncoherently and across antennas, a ranked list of eight peaks.
- CP maximum-likelihood timing and fractional-CFO estimation on every symbol with the normalized-correlation gate, a drift tracker and a multi-symbol acquisition accumulator.
- Second-order frequency and timing loops that fuse CP, pilot and TRS inputs, each against the loop state of its own symbol, one timing and phase reference per slot, NR per-symbol carrier phase compensation.
- Four streaming FFT pipelines (256 to 4096 points) in block floating point, written into an 18-page symbol ring in SRAM macros.
- SSS detection over 336 N_ID1, PBCH DMRS over eight hypotheses, PBCH MMSE equalization on m_pbch.
- Descriptor-driven PDSCH, PDCCH and TRS reference signals: Gold sequences with jump-ahead and a sequence reference offset, CDM despreading, 4x4 interference-plus-noise covariance per bundle, delay spread and Doppler, with work items of one RS symbol streamed back to back.
- Frequency interpolation with built-in linear, second-order, cubic and piecewise-parabolic kernels and two loadable sets, time interpolation by hold, linear or Jakes-Wiener weights.
- MMSE-IRC, MMSE and ZF equalization with LDL solves, one 4x4 solve every two cycles or one 2x2 every cycle, per-element or per-pair weights, SINR and an ill-conditioning flag.
- AXI4-Lite registers, a 16-entry job queue with shadow configuration applied at slot boundaries, page ownership, HOLD jobs, m_meas records that never stall the queue (`MEAS_LIMIT`) and two interrupts. The register header is `sw/fi_irx_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, file lists `rtl/fi_irx.f` and `rtl/<unit>/<unit>.f` |
| dv/ | testbenches, assertion checkers (`dv/sva`), bit-true model (`dv/model`), double-precision model (`dv/pymodel`), proofs (`dv/formal`, `dv/mutants`), test inputs (`dv/tests/cases`; no outside test data is used, so there is no `dv/tests/fixtures`) |
| doc/ | interface specification, registers, numerics, design review, verification plan, formal proofs, implementation |
| syn/ | Yosys elaboration and synthesis scripts, OpenROAD flow config and SDC |
| sw/ | C register header |

## Use

The test command is `make lint elab test mutants`, which is also what `.ci/run` calls after installing its tools and Python packages.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys (read_slang) reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test and the top-level tests |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test |
| `make formal` | SymbiYosys proofs of `dv/formal` (outside CI, see below) |
| `make coverage` | line and branch coverage of the unit tests (outside CI) |
| `make cover_top` | cover points of the top-level testbench from Verilator's `--coverage-user` data (outside CI) |
| `make accuracy` | accuracy sweeps of the double-precision model (outside CI) |
| `make synth` | synthesis of every unit at the slow corner, then the whole design linked from the unit netlists; `make synth UNIT=<unit>` runs one unit |
| `make gate_check` | gate-level reset check of the fi_ingress netlist from X in Icarus (outside CI) |
| `make pnr` | OpenROAD flow in ASAP7, unit by unit from one config (`syn/config.mk`) and one SDC (`syn/constraint.sdc`), because the whole block is far above 40,000 cells |

## Measured results

Each figure names the make target that measured it.

| figure | result | specification | measured by |
| --- | --- | --- | --- |
| last m_eq beat after the slot's last sample, 4096 points, rank 4, 273 PRBs, DMRS in symbol 2 | 38,719 cycles (107.6 us), every m_eq beat equal to the model | 120 us | `make test_top` (`throughput_4096`) |
| the same with the first DMRS in symbol 3 | 51,433 cycles (142.9 us) | 120 us | `make test_top` (`latency_dmrs3` records it, known issue, design review DR2) |
| fi_eq output rate, m_eq always ready | rank 1 0.9997, rank 2 1.0, ranks 3 and 4 per element 1.0, rank 4 per pair 1.0 beats a cycle | one beat a cycle | `make test_eq` |
| fi_eq loss against a double-precision solver on the same quantized inputs | at most 0.006 dB | | `make test_eq` |
| fi_ls idle cycles between work items, PDSCH, PDCCH and TRS on one RS symbol at 273 PRBs | at most 53 at a boundary | | `make test_chest` |
| fi_cpml fractional-CFO variance against its Cramer-Rao bound, AWGN 0 to 20 dB, N = 256 and 4096, ungated at the known timing | at most 0.34 dB above the bound | within 3 dB | `make crb_front` on the bit-true model that `make test_front` matches |
| fi_search loss of the quantized factored correlation against the exact one, 0 dB SNR | 0.20 to 0.31 dB at 30 kHz, 0.21 to 0.34 dB at 15 kHz (0 to +/-40 kHz) | | `make test_ssb` |
| fi_fft SQNR, random OFDM at -12 dBFS | 63.2 dB (N = 256), 53.5 dB (N = 4096) | | `make test_fft` |
| fi_fft latency from the last window sample to the page written, N = 4096 | 4,154 cycles | about 4,100 plus pipeline | `make test_fft` |
| cross-port leakage in a CDM group at 300 ns, type 1, with and without mean-delay de-rotation | -24.8 dB and -21.7 dB | | `make test_chest` |
| double-precision model: pairing loss at ranks 3 and 4 | at most 0.2 dB up to 20 dB SNR | measured and reported | `make accuracy` |
| double-precision model: EVM floor, 256QAM, -12 dBFS, no noise or fading | -83 to -88 dB | at most -40 dB | `make accuracy` |
| bit-true model: EVM floor, 256QAM, -12 dBFS, no noise or fading, ranks 1 to 4, every equalizer mode, N up to 4096 | worst -43.3 dB (N = 4096, rank 4, MMSE-IRC) | at most -40 dB | `make evm_floor` |
| fi_loops residual CFO after convergence, 0 dB SNR, 300 ns exponential profile, 100 Hz Doppler | at most 133 Hz (0.44% of the spacing), rms 77 Hz | under 2% of the spacing | `make test_top` (`loops_fading`) |

`make test` runs the unit tests (`test_lib`, `test_front`, `test_fft`, `test_ssb`, `test_chest`, `test_eq`, `test_ctrl`), the double-model self-check (`test_pymodel`) and the top-level tests (`test_top`). The top-level tests compare every m_eq, m_pbch and m_meas output and register read with the bit-true C++ model in `dv/model`. A top-level test that fails and is listed in `dv/tb/KNOWN_FAILING` is reported as a known failure and does not fail the run. On the last run of `make test` all 78 top-level tests and every unit test passed (`test: 4861 passed, 0 failed`), and `dv/tb/KNOWN_FAILING` is empty. `.ci/run` took 25 minutes on eight cores, of which `make mutants` took about 13.

### Synthesis

Each unit was synthesized on its own with `make synth UNIT=<unit>` (`syn/synth.sh`) from `syn/constraint.sdc` at 2,778 ps and timed at the slow corner (SS, 0.63 V, 100 C) after buffering, without wire load. Cells are mapped standard cells and macros, the area includes the macros, and flops are flop cells. doc/implementation.rst gives the method.

| unit | cells | area (um2) | flops | macros | worst setup slack (ps) |
| --- | --- | --- | --- | --- | --- |
| fi_ingress | 62,094 | 8,245 | 4,919 | 0 | +1,292.2 |
| fi_search | 154,251 | 29,807 | 14,496 | 29 | +827.6 |
| fi_cpml | 91,029 | 17,336 | 8,146 | 40 | +1,225.4 |
| fi_loops | 28,734 | 3,892 | 4,251 | 0 | +1,178.2 |
| fi_fft | 408,565 | 421,741 | 31,801 | 1,045 | +1,098.4 |
| fi_ssb | 118,397 | 16,160 | 11,249 | 0 | +1,255.2 |
| fi_pilot | 17,650 | 2,304 | 1,017 | 0 | +1,321.8 |
| fi_ls | 416,139 | 64,879 | 32,603 | 76 | +907.8 |
| fi_finterp | 398,090 | 52,955 | 20,220 | 12 | +951.8 |
| fi_tinterp | 410,374 | 496,585 | 16,311 | 396 | +994.0 |
| fi_eq | not measured | | | | synthesis stopped at its 8 GB memory cap |
| fi_ctrl | 122,189 | 16,261 | 12,565 | 12 | +307.5 |

The whole design was not linked and timed, because fi_eq has no netlist. fi_search had 501,338 cells before its redesign. The fi_ls figure is from the revision before its last change to the residual stage, whose new paths had +927 ps in that revision's run.

## Known issues

Features, targets and tests that are not finished, each with its reason.

- With the first DMRS in symbol 3, the last m_eq beat leaves 51,433 cycles (142.9 us) after the slot's last sample, against 120 us (`latency_dmrs3`). m_eq carries one layer a beat, so this case cannot meet the bound at the specified port width and clock (design review DR2).
- The implementation loss of the bit-true chain against the double-precision model (0.25 dB) has not been measured. The double model and its sweeps exist (`make accuracy`), but the comparison on the same waveforms and job sets has not been built.
- fi_eq does not finish synthesis within the 8 GB memory cap of `syn/synth.sh`. Two runs, before and after the solver was folded, stopped in the fine mapping step after about an hour, so its area and timing at 2,778 ps are unmeasured and the whole design has not been linked and timed. Its elaborated counts are in doc/implementation.rst. fi_eq still holds about 168,000 flop bits, and its block-normalization shifters, A loading and MSE stage work once per solve, so they idle every other cycle at ranks 3 and 4.
- `make pnr` has not been run on this revision. Only fi_loops was laid out, on an earlier revision, and the gate-level check from X (`make gate_check`) has been run on an earlier fi_ingress netlist only. The synthesized netlists have not run a top-level test.
- Line and branch coverage of the unit tests is not in CI and was last measured at 83.6% of lines and 98.1% of branches, under the 90% target, by `make coverage` on an earlier revision. Formal proofs (`make formal`, 20 checks passing) stay out of CI until coverage joins it. `make cover_top` hits 164 of 170 cover points, and the bins never hit are listed with their reasons in doc/verification.rst.
- `make mutants` does not meet its target. Its last run gave 23 killed, 2 waived and 5 known survivors of the 30 rows of `dv/mutants/mutants.tsv`. The five survive their tests and are listed in `dv/mutants/KNOWN_SURVIVING` (M20, M26, M29, M34, M35), each believed equivalent for the reason given there, but none proved with eqy or mcy. Listed survivors are reported and do not fail the run. M06 and M19 are the two waivers (`dv/mutants/waivers.txt`), each proved equivalent by a script that `make mutants` runs before it counts the waiver. M19 is proved at 257 x 16, the smallest delay line kept in RAM, and the proof at the largest instance (542 x 50) did not finish within an hour. Five rows whose lines were rewritten left the table and five new rows were drawn.
- fi_ls items shorter than the measurements of the item before them leave its front end idle up to 480 cycles at a boundary (design review CR3), because the next item's slope needs the sequencer that the measurements hold. Items of about 40 PRBs and more stream with at most 64 idle cycles. A held report port stalls the next item's measurements.
- fi_loops compares a pilot CFO with the frequency of the later pilot symbol rather than the mean frequency over the symbols between the two pilots, which can push the loop by about 1.25% of the spacing after a frequency step (design review CR4). After the timeline is placed again while it runs, an estimate of the old timeline can be matched to the new record of the same slot and symbol (CR5).
- The bit-true model keeps CLIP0 to CLIP3 through a flush and restarts the power window at the flush point, while the interface section (design review CR6) clears the clip counts and starts the window at the first vector after the flush. No top-level test reads them after a flush, so the difference is not checked.
- The bit-true model takes cycle-dependent outcomes from the block where it cannot predict them: where a flush falls, the order in which fi_loops takes CP estimates and pilot inputs (from irq_event), dropped pages, and the fi_ls order when a job waits for estimate entries. The random plans therefore keep the estimates of two neighbouring slots within the six entries, and waits are covered by `deadlock_two` only.
- fi_search uses register-file macros with padded depth for its half-band taps (7,168 declared bits each, 3,584 used in all), so that the RAM wrapper does not build them from flops. The overrun rule (no drop while at most n + 3 decimated samples arrive in any n x 44 cycles) is covered by one burst test, not by a proof.
- The random tests do not compare the front-end registers and LOOPS records, because that check includes a loop-settling accuracy test that does not hold for random channels, so front-end faults show there only through m_eq and the RS records. Jobs that wait for estimate entries are not randomized (see the model limits above).
- fi_ingress does not reset its `pwr` output register. PWR0 to PWR3 read zero after reset because fi_ctrl captures the value with `pwr_valid`.
- The page-release check of fi_ctrl (`dv/sva/fi_ctrl_reader_sva.sv`) runs in simulation only, not in a formal task. The fi_ctrl proofs are bounded except the invariants, on two jobs (doc/formal.rst).
- fi_ssb averages the PBCH channel over the DMRS of symbols 1 and 3 only and assumes the residual CFO was removed before the job.
- fi_fft needs up to 3,813 cycles to drain after a change from 4096 to 256 points. At 4096 points OFDM words use about 9 bits rms.
- The unit models in `dv/unit` are written by the unit's designer from its numerics document, so the independent check is the top-level C++ model.
- Comb spacing 4 with frequency cover codes is refused at commit, and double-symbol DMRS is limited to two estimates, because the descriptor holds four RS symbols of c_init.
