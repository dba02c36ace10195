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
- Second-order frequency and timing loops that fuse CP, pilot and TRS inputs, each against the loop state of its own symbol (a pilot CFO against the mean frequency over its span), one timing and phase reference per slot, NR per-symbol carrier phase compensation, and a placement epoch that keeps estimates of an earlier placement out of the loops. A placement waits while anything of the epoch it would reuse is still in the block (`TL_POS.PLACE_PENDING`), announces its first symbol one symbol ahead of it, and is refused with `ERR_STATUS.PLACE_PAST` when it lies 16 FFT lengths or more in the past. Late CP estimates are discarded at the fi_loops input and counted.
- Four streaming FFT pipelines (256 to 4096 points) in block floating point, written into an 18-page symbol ring in SRAM macros.
- SSS detection over 336 N_ID1, PBCH DMRS over eight hypotheses, PBCH MMSE equalization on m_pbch.
- Descriptor-driven PDSCH, PDCCH and TRS reference signals: Gold sequences with jump-ahead and a sequence reference offset, CDM despreading, 4x4 interference-plus-noise covariance per bundle, delay spread and Doppler, with work items of one RS symbol streamed back to back.
- Frequency interpolation with built-in linear, second-order, cubic and piecewise-parabolic kernels and two loadable sets, time interpolation by hold, linear or Jakes-Wiener weights.
- MMSE-IRC, MMSE and ZF equalization with LDL solves, one 4x4 solve every two cycles or one 2x2 every cycle, per-element or per-pair weights, SINR and an ill-conditioning flag. The stages that work once per solve (normalizations, A loading, MSE) are folded over the two cycles of a 4x4 solve.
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

The test command is `make lint elab test mutants coverage formal cover_top`. `.ci/run` installs its tools and Python packages and then runs the same targets, formal beside the mutants and coverage beside the cover points, each with its own log, and with one compiler cache (ccache) for every Verilator build.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys (read_slang) reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test and the top-level tests |
| `make mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree against its test, and the equivalence proofs of `dv/mutants/proofs.txt` |
| `make coverage` | line and branch coverage of the unit tests, at least 90% of each |
| `make formal` | SymbiYosys proofs of `dv/formal` and Verilator builds of the same properties |
| `make cover_top` | cover points of the top-level testbench from Verilator's `--coverage-user` data |
| `make accuracy` | accuracy sweeps of the double-precision model (outside CI) |
| `make impl_loss` | implementation loss of the bit-true model against the double-precision model on the same waveforms (outside CI, about 2,000 CPU seconds) |
| `make evm_floor` | EVM floor of the bit-true model (outside CI) |
| `make synth` | synthesis of every unit at the slow corner, then the whole design linked from the unit timing models, failing on any negative setup or reset slack; `make synth UNIT=<unit>` runs one unit, `UNIT=link` only the link |
| `make gate_check` | gate-level reset check of the unit netlists from X in Icarus, each cut to the cone of its watched outputs; `GATE_NETLISTS=<folder>` takes netlists from another synthesis run (outside CI) |
| `make gate_top GATE_UNIT=<unit>` | the top-level test `gate_smoke` in Verilator with the netlist of one unit in place of its RTL, every output against the model (outside CI, `GATE_NETLISTS` names the synthesis folder, `GATE_PARTS` the fi_eq parts that come as netlists, `GATE_TEST` with `GATE_REUSE=1` runs another test on the same build) |
| `make pnr` | OpenROAD flow in ASAP7, unit by unit from one config (`syn/config.mk`) and one SDC (`syn/constraint.sdc`), because the whole block is far above 40,000 cells |

## Measured results

Each figure names the make target that measured it.

| figure | result | specification | measured by |
| --- | --- | --- | --- |
| implementation loss: slot-average post-equalization SINR of the bit-true model against the double-precision model on the same waveforms and settings, SNR -5 to 30 dB, ranks 1 to 4, 300 ns exponential profile, 10 and 975 Hz, N = 1024 (three seeds) and N = 4096 with 273 PRBs (one seed), 320 points | every point passes, loss -0.01 to 0.05 dB per point, at most 0.07 dB in one slot | within 0.25 dB | `make impl_loss` |
| the same on the RTL under the scoreboard, five points (ranks 1, 3 and 4, -5 to 30 dB, N = 1024 and 4096) | at most 0.01 dB per slot, every output equal to the bit-true model | within 0.25 dB | `make test_top` (`loss_*`) |
| last m_eq beat after the slot's last sample, 4096 points, rank 4, 273 PRBs, DMRS in symbol 2 | 38,747 cycles (107.6 us), every m_eq beat equal to the model | 120 us | `make test_top` (`throughput_4096`) |
| the same with the first DMRS in symbol 3 | 51,461 cycles (143.0 us) | 120 us | `make test_top` (`latency_dmrs3` records it, known issue, design review DR2) |
| fi_eq output rate, m_eq always ready | rank 1 0.9997, rank 2 1.0, ranks 3 and 4 per element 1.0, rank 4 per pair 1.0 beats a cycle | one beat a cycle | `make test_eq` |
| fi_eq loss against a double-precision solver on the same quantized inputs | at most 0.006 dB | | `make test_eq` |
| fi_ls idle cycles between work items, PDSCH, PDCCH and TRS on one RS symbol at 273 PRBs | at most 53 at a boundary | | `make test_chest` |
| fi_cpml fractional-CFO variance against its Cramer-Rao bound, AWGN 0 to 20 dB, N = 256 and 4096, ungated at the known timing | at most 0.34 dB above the bound | within 3 dB | `make crb_front` on the bit-true model that `make test_front` matches |
| the same on the fi_cpml RTL, N = 256, 0 and 10 dB, 300 symbols each | 0.22 and 0.44 dB above the bound, every estimate equal to the model | within 3 dB | `make test_front` (`n256_crb0`, `n256_crb10`) |
| fi_search loss of the quantized factored correlation against the exact one, 0 dB SNR | 0.20 to 0.31 dB at 30 kHz, 0.21 to 0.34 dB at 15 kHz (0 to +/-40 kHz) | | `make test_ssb` |
| fi_fft SQNR, random OFDM at -12 dBFS | 63.2 dB (N = 256), 53.5 dB (N = 4096) | | `make test_fft` |
| fi_fft latency from the last window sample to the page written, N = 4096 | 4,154 cycles | about 4,100 plus pipeline | `make test_fft` |
| cross-port leakage in a CDM group at 300 ns, type 1, with and without mean-delay de-rotation | -24.8 dB and -21.7 dB | | `make test_chest` |
| double-precision model: pairing loss at ranks 3 and 4 | at most 0.2 dB up to 20 dB SNR | measured and reported | `make accuracy` |
| double-precision model: EVM floor, 256QAM, -12 dBFS, no noise or fading | -83 to -88 dB | at most -40 dB | `make accuracy` |
| bit-true model: EVM floor, 256QAM, -12 dBFS, no noise or fading, ranks 1 to 4, every equalizer mode, N up to 4096 | worst -52.0 dB (N = 4096, rank 4, MMSE-IRC) | at most -40 dB | `make evm_floor` |
| the same on the RTL under the scoreboard, N = 4096, 273 PRBs, rank 4, MMSE-IRC, the double model's EVM waveform | -53.85 dB, every output equal to the bit-true model | at most -40 dB | `make test_top` (`loss_evm_4096`) |
| fi_loops residual CFO after convergence, 0 dB SNR, 300 ns exponential profile, 100 Hz Doppler | at most 130 Hz (0.43% of the spacing), rms 62 Hz | under 2% of the spacing | `make test_top` (`loops_fading`) |

`make test` runs the unit tests (`test_lib`, `test_front`, `test_fft`, `test_ssb`, `test_chest`, `test_eq`, `test_ctrl`), the double-model self-check (`test_pymodel`) and the top-level tests (`test_top`). The top-level tests compare every m_eq, m_pbch and m_meas output and register read with the bit-true C++ model in `dv/model`. A top-level test that fails and is listed in `dv/tb/KNOWN_FAILING` is reported as a known failure and does not fail the run. The list holds `random_reset`.

| check | last result | requirement | measured by |
| --- | --- | --- | --- |
| tests | 5,584 checks passed, 0 failed; 125 top-level tests pass, and the one of `dv/tb/KNOWN_FAILING` (`random_reset`) fails as listed | every test passes | `make test` |
| RTL line and branch coverage of the unit tests | 98.9% of lines, 99.0% of branches (exclusions with their reasons in `dv/coverage/exclusions.txt`) | 90% | `make coverage` |
| formal proofs and their SVA builds | 29 passed, 0 failed | | `make formal` |
| mutants | 27 killed, 2 proved equivalent (M06, M26), 1 waived (M19, proved at a reduced size) of 30 | every survivor killed or proved, at most two waived | `make mutants` |
| cover points of the test plan | 173 of 173 bins hit | every bin | `make cover_top` |

Every row is from one `.ci/run` on a clean clone of revision d350fbe with an empty home folder and an empty compiler cache, run with `JOBS=2` beside two layouts, which passed in 62 minutes with the same results as the run on revision 6d204fa. Later revisions change only documentation.

### Synthesis

Each unit was synthesized on its own with `make synth UNIT=<unit>` (`syn/synth.sh`) from `syn/constraint.sdc` at 2,778 ps and timed at the slow corner (SS, 0.63 V, 100 C) after buffering, without wire load. fi_eq is synthesized in parts (each instance under it alone, then linked). The whole design is linked from boundary timing models of the units with `make synth UNIT=link`. Cells are mapped standard cells and macros, the area includes the macros, and flops are flop cells. No run has a timing exception, so the reset aresetn is timed like every other input to every flop behind its reset gate, and the last column gives its worst path. doc/implementation.rst gives the method.

| unit | cells | area (um2) | flops | macros | worst setup slack (ps) | worst reset slack (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| fi_ingress | 62,094 | 8,245 | 4,919 | 0 | +1,292.2 | +1,478.8 |
| fi_search | 154,943 | 29,903 | 14,496 | 29 | +837.3 | +1,659.0 |
| fi_cpml | 90,778 | 17,384 | 8,315 | 40 | +1,263.3 | +1,856.9 |
| fi_loops | 38,804 | 5,273 | 5,521 | 0 | +1,116.8 | +1,780.7 |
| fi_fft | 409,606 | 421,854 | 32,212 | 1,045 | +1,098.0 | +1,226.8 |
| fi_ssb | 119,084 | 16,231 | 11,249 | 0 | +1,269.2 | +1,641.8 |
| fi_pilot | 17,650 | 2,304 | 1,017 | 0 | +1,321.8 | +1,477.9 |
| fi_ls | 420,024 | 65,387 | 32,967 | 76 | +785.5 | +1,325.1 |
| fi_finterp | 398,090 | 52,955 | 20,220 | 12 | +951.8 | +1,389.4 |
| fi_tinterp | 417,943 | 497,558 | 17,248 | 396 | +1,052.5 | +1,458.0 |
| fi_eq | 1,492,436 | 222,931 | 134,786 | 217 | +711.1 | +809.7 |
| fi_ctrl | 125,405 | 16,609 | 12,702 | 12 | +367.3 | +1,141.7 |
| fi_irx, linked | 3,746,858 | 1,356,635 | 295,652 | 1,827 | +367.3 (+765.2 between units) | +809.7 |

`make synth` was run whole on a clean clone of revision 66154be, beside two layouts, and passed in 63 minutes with the figures of the table. The gate in syn/synth.sh fails a run with a negative setup or reset slack (-0.0 counts as negative). The -0.0 rule came after that run and was applied to its 23 timing files, which all pass. Every line is from one synthesis of the current RTL on this flow, each unit alone with `make synth UNIT=<unit>` and `SYNTH_JOBS=1` (fi_eq with its ten parts one at a time), then `make synth UNIT=link`. The ten units whose RTL did not change gave the same figures as their earlier runs. The least setup margin is inside fi_ctrl (+367.3 ps, from the input page_start_slot[1] to the trigger register of u_jobs, within the input delay of the constraint file), and the worst path between units feeds the same input from fi_fft (+765.2 ps). The worst reset path of the linked design runs from the aresetn port into fi_eq, whose own top level drives the reset of its ten parts and of its own flops without a buffer tree because a linked run does not repair. Synthesis has no wire load, so these reset figures do not include the wire of a net that spans the die, and no layout of the whole block exists to show it (see Known issues).

### Layout

`make pnr` lays out the blocks of `syn/pnr_blocks.txt` one or two at a time (`PNR_PARALLEL`), every block from `syn/config.mk` and `syn/constraint.sdc`. It runs unit by unit at reduced sizes because the whole block has about 3.7 million cells in `make synth`, far above the 40,000 cells that the flow lays out in hours on these machines. The list holds fi_pilot and fi_loops whole, one sub-module of every other unit (the one with its worst setup paths in `make synth` where that report existed, at a reduced size where its parameters allow) and two RAM banks with their macros at 512 words. doc/implementation.rst gives the list, the paths that leave each block, the attempts behind each result and the parts of each unit that are not laid out. A block passes with every net routed, no detailed-router violation and no negative setup or hold slack at WC and BC from extracted parasitics.

The figures below are from `make pnr` (`PNR_BLOCKS=<block>`), two blocks at a time at most. fi_loops, fi_ingress_meas, fi_search_peak, fi_cpml_final, fi_fft_twmul, fi_fft_bank, fi_ssb_sss, fi_ls_cordic, fi_tinterp_bank, fi_eq_qnorm and fi_ctrl_commit were laid out again on revision d350fbe, the revision of the current layout scripts, with `NUM_CORES=3`, and pass the sign-off check of that revision, which also checks the clock period, port delays, unconstrained endpoints and timing exceptions. Every one of them gave the same figures as its earlier run, apart from run time and memory. fi_pilot and fi_finterp_plan were not laid out again, for lack of time. Their figures are from revisions 00a0838 and 751138a with `NUM_CORES=2`, and they stand for the current RTL because no file of these two blocks has changed since. They were checked with the earlier sign-off script, which had the same pass rule without the constraint checks, and check_setup finds nothing to report on their netlists from the flow's synthesis step of the current files. Slack is given at WC and BC.

| block | unit | cells | area (um2) | util. (%) | setup WC / BC (ps) | hold WC / BC (ps) | unrouted | router violations | run time | peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| fi_pilot | fi_pilot | 17,730 | 2,352 | 41.0 | +1,156.6 / +1,468.6 | +67.9 / +27.7 | 0 | 0 | 1 h 16 min | 11.1 GB |
| fi_loops | fi_loops | 44,244 | 5,901.0 | 34.0 | +258.7 / +1,317.2 | +54.7 / +21.3 | 0 | 0 | 1 h 39 min | 13.3 GB |
| fi_ingress_meas | fi_ingress | 23,180 | 2,943 | 41.7 | +636.9 / +1,511.2 | +56.7 / +20.3 | 0 | 0 | 44 min | 6.8 GB |
| fi_search_peak | fi_search | 4,664 | 702 | 43.1 | +1,519.6 / +1,894.0 | +10.3 / +11.3 | 0 | 0 | 15 min | 2.5 GB |
| fi_cpml_final | fi_cpml | 7,157 | 916.5 | 45.9 | +1,540.9 / +1,616.1 | +30.1 / +13.6 | 0 | 0 | 18 min | 2.8 GB |
| fi_fft_twmul | fi_fft | 8,373 | 1,096 | 41.1 | +703.7 / +1,533.9 | +41.2 / +16.5 | 0 | 0 | 16 min | 3.3 GB |
| fi_fft_bank | fi_fft | 2,651 | 3,068 | 16.2 | +1,525.3 / +1,778.1 | +67.5 / +25.5 | 0 | 0 | 14 min | 3.0 GB |
| fi_ssb_sss | fi_ssb | 21,025 | 2,786 | 41.0 | +519.6 / +1,456.7 | +67.6 / +32.9 | 0 | 0 | 53 min | 6.7 GB |
| fi_ls_cordic | fi_ls | 13,110 | 1,858 | 41.6 | +1,182.7 / +1,875.1 | +63.0 / +31.5 | 0 | 0 | 26 min | 4.5 GB |
| fi_finterp_plan | fi_finterp | 6,103 | 754 | 41.2 | +1,049.6 / +1,518.3 | +20.4 / +13.2 | 0 | 0 | 36 min | 3.2 GB |
| fi_tinterp_bank | fi_tinterp | 6,393 | 11,856 | 75.5 | +1,195.7 / +1,664.8 | +27.2 / +11.4 | 0 | 0 | 22 min | 3.6 GB |
| fi_eq_qnorm | fi_eq | 12,707 | 1,452 | 53.3 | +1,408.8 / +1,885.8 | +41.9 / +7.3 | 0 | 0 | 1 h 7 min | 5.1 GB |
| fi_ctrl_commit | fi_ctrl | 10,372 | 1,022 | 30.0 | +158.6 / +976.5 | +105.3 / +72.0 | 0 | 0 | 22 min | 2.4 GB |

All thirteen blocks pass on the current RTL, so every unit has a passing block. fi_loops is laid out at 30% utilization because global routing had congested at 40% in an earlier attempt.

fi_tinterp_bank is one store bank of fi_tinterp (rtl/tinterp/fi_tinterp_bank.v), an fi_ram_sp of 512 words of 512 bits in four fakeram7_256x256 behind the 526 flops of en, we, addr and wdata. Its input ports reach these flops directly, so their hold padding grows with the insertion delay of the register clock tree. With the flow's floorplan the flops spread over the die between the pins and the macros, the clock reached them about 425 ps after the clock port, and the hold repair stopped at its buffer limit (-197.6 ps at best). The block has a floorplan of its own (syn/pnr_bank_macros.tcl and syn/pnr_bank_io.tcl). Its macros stand in two facing pairs around one channel, which holds the flops, and its pins face the macros that they reach. The clock tree uses BUFx12f with clusters of up to 30 sinks. The hold repair aims at 15 ps of slack, and the block passes with +27.2 ps (WC) and +11.4 ps (BC). No constraint, corner or limit changed. doc/implementation.rst gives the trials.

## Release status

Release 1.0 is not declared, because one top-level test is listed as known failing. The design has every feature of the specification. Every port valid and both interrupts fall with aresetn, so no handshake completes at an edge in reset, and the top-level checker holds from the first edge in reset. The delay spread is formed from two lag sums over the same units, so a flat channel reports none and first-path timing equals the mean delay. fi_eq pulses the done of a job's last work item only once its EQ record has been taken, so every record of a job that is sent leaves m_meas ahead of its job status record. fi_eq looks up a page header only for a work item that owns its page, and fi_fft hands a page to its readers only once the last sample of its symbol has been received, so its clip flags are final and no header field changes under a reader. The Doppler takes the exponents of both RS estimates, so a static channel reads near zero whatever the exponents of the two pages. The bound checkers no longer compare across a reset of one edge. The reset input is timed in every synthesis run and across the linked design.

`make synth` passes with no negative setup or reset slack in any run, and `make pnr` passes on all thirteen layout blocks (Layout above). `random_reset` remains listed as known failing before the release (Known issues).

`make gate_check` passes from X in Icarus on the netlists of all twelve units of the current RTL, and fails without reset on fi_fft and fi_ls, whose netlists changed. `make gate_top` passes `gate_smoke` on the new netlists of fi_fft and fi_ls. With `GATE_REUSE=1` the fi_fft build also passes `clip_ready_a` and `clip_stall_a` and the fi_ls build `doppler_exp_a`, `doppler_exp_d`, `spread_flat_a` and `spread_flat_d`. The other units passed `gate_smoke` on netlists of the same RTL from earlier synthesis runs, fi_eq in four builds of its parts (see Known issues).

## Known issues

Features, targets and tests that are not finished, each with its reason.

- `make pnr` lays out fi_pilot and fi_loops whole and one sub-module of each other unit, about 178,000 cells in the thirteen final layouts against 3.7 million in `make synth`. The other units have no size parameters that would reduce them to a whole-unit layout. The smallest of them, fi_ingress, has 67,387 cells in the flow's synthesis, about 20 GB by the 13.6 GB peak of fi_loops at 44,244 cells, and the next, fi_ctrl, 125,405 cells in `make synth`, more than the machine's 23 GB. No whole-unit layout of these was tried. The routed timing of the parts that are not laid out is therefore not known (doc/implementation.rst lists them).
- The reset aresetn reaches every reset flop of the block in one cycle. `make synth` times that path in every unit and across the linked design with +809.7 ps at worst, but without wire load, and `make pnr` lays out only blocks of at most about 44,000 cells. Whether the buffered net across the whole die still closes in one cycle is therefore not shown by any run. A reset registered at the edge of every unit would bound the net to one unit, at the cost of one more cycle of reset behind the ports.
- A timeline event can wait in fi_loops until fi_fft and fi_cpml have room for it. It then leaves more than 64 cycles after its trigger, usually with its window passed, so its symbol gets a page drop and a late estimate. This happens after a placement into the past, where late estimates also wait behind the estimate of the last old region for room among the four tickets of fi_cpml, a second placement before the events of the first have left, a placement within two symbols of a boundary at which the FFT size shrank, or a stop followed by a smaller FFT size and a placement while old windows are still captured (design review CR12). No event and no estimate ticket is dropped (the event-queue tasks of `make formal`, run alone with `FORMAL_ONLY`, and `n256_place_past` in `make test_front`), and a placement whose GO falls in the cyclic prefix of a symbol while the next one is announced does not wait (`n256_place` in `make test_front`, the placement segment of `make test_fft`). `place_cp_cr9` and `place_random` in `make test_top` check the first placed symbol of such placements against the model.
- A stop, a change to a smaller FFT size and a placement while the old windows are still captured make fi_loops wait for room for thousands of cycles (design review CR12). After the wait fi_loops catches up at up to one event a vector, so symbols whose windows start during the catch-up are announced after their windows and get page drops and late estimates, as do those whose windows passed during the wait. The behaviour is specified in the interface and front-end numerics documents and remains a limitation of the design, and no test of the suite covers it.
- With the first DMRS in symbol 3, the last m_eq beat leaves 51,461 cycles (143.0 us) after the slot's last sample, against 120 us (`latency_dmrs3`). m_eq carries one layer a beat, so this case cannot meet the bound at the specified port width and clock (design review DR2).
- `make gate_top` (the top-level test `gate_smoke` with one unit netlist in place of its RTL) uses cell models that Yosys writes from the Liberty functions, not the platform's ASAP7 Verilog models. With the platform's models it failed on the fi_ingress netlist with 120 of 206 checks wrong and on the fi_cpml netlist with 102 wrong. The fi_ingress netlist is proved equal to its RTL on the sample index and its valid (syn/equiv.tcl), and beside its RTL in Verilator it differs in 19,986 of 20,000 cycles with the platform's models and in none with the Liberty ones. The sample data of fi_ingress and the whole of fi_cpml were not proved (the proofs did not finish).
- `make gate_top` runs fi_eq in four builds, each with the netlist of fi_eq's own logic and some of its ten parts (`GATE_PARTS`) and the other parts as RTL, so no build holds the whole fi_eq netlist of 1,500,030 cells. The Verilator front end needed about 7 GB for each 400,000 flattened cells in these builds, so the whole unit would need an estimated 25 GB, more than the machine's 23 GB. It was not tried. Each part was a netlist in one of the four builds, and all four pass gate_smoke and the further tests (doc/implementation.rst, Gate-level top-level test).
- `make gate_check` passes on the netlists of all twelve units of the current RTL, fi_eq part by part because its linked netlists do not build in Icarus within 4 GB. Run without reset it fails on every unit and part but fi_eq.u_apply, whose watched outputs come from a valid pipeline that the low input valid fills within the reset cycles, so that one check does not show that reset is needed.
- The netlists of fi_cpml, fi_ctrl and fi_tinterp of the current RTL passed `gate_smoke` in `make gate_top` with the other units as the RTL of revision 9430fd8, before the lead rule of fi_loops, and that of fi_loops with the RTL of revision 3b6c401. The further tests run with `GATE_REUSE=1` used the earlier netlists of these four units.
- The random placement tests keep a taken placement into the past one to seven symbols back with its symbol 0 on a slot start, run with the loops off, and keep one placement in flight at a time. With random distances up to 16 N, late estimates landed around a LOOPS record or within a few vectors of their region, so word 7 depended on cycles that the model does not follow. A non-late estimate that a burst of placements discards for a full queue is allowed by the front-end numerics but not modelled.
- The head-bound checker of fi_fft_capture (`a_head_leaves`) skips an event announced more than one symbol ahead of the sample index and those queued behind it, because the fi_fft unit testbench still announces events without the lead rule. At the top level the fi_loops checker asserts the lead of every event, and the bound is proved by the `head` task of `make formal` at small sizes.
- fi_fifo closes its input for the first cycle after a reset or flush, so an fi_loops input in that cycle would be counted as dropped for a full queue. No unit produces a loop input in that cycle.
- The fi_ram_sp checker starts at the second clock edge, because the registered macro inputs of fi_tinterp_bank hold their initial values at the first edge, before reset can act.
- The placement hold is checked in simulation only, by the epoch checkers of fi_ctrl, fi_loops_fuse and fi_irx. The fi_ctrl_jobs harness proves the stale-page rule with a free epoch and a free fi_loops report of the loop inputs. A placement on a timeline far in the past waits until fi_loops has served the inputs that it holds of the reused epoch.
- The specification does not say when an estimate entry that no data symbol lists is freed ("when the last data symbol that lists it is done, and when its job ends"). The RTL frees it once the estimate is complete and the model at the end of its job, so the fi_ls order differs when a waiting job could take the entry (dv/tb/FAILURES.md, entry 5). No test of the suite depends on it.
- fi_eq is still the largest unit (1,500,030 cells). Its covariance path in fi_eq_fac (normalization, 16 shifters, trace) takes a covariance at most every other cycle and could be folded like the A loading. It is synthesized in parts, so constants are not propagated across part boundaries.
- The loop-fusion changes (placement epoch and the span mean of the pilot CFO) grew fi_loops from 28,734 to 38,128 cells, most of it in the weighted-sum pipeline, the reciprocal table and the partial products of the mean.
- M19, the one waived mutant, is proved equivalent at 257 x 16 only, the smallest delay line kept in RAM, because the proof at the largest instance (542 x 50) did not finish within an hour. M06 is proved with a SymbiYosys miter of the original and the mutated module rather than with eqy or mcy.
- The line coverage of 98.9% counts as excluded the code that only an input refused at commit can reach, each exclusion with the refusing check (96.5% without those, on an earlier revision). Reachable lines still missed include 13 of the 39 entries of the fi_loops span reciprocal table and a few saturation arms (doc/verification.rst).
- The span mean of the pilot CFO leaves out the FFT-window offsets at the two ends of the span and the longer cyclic prefix inside it, each about 2% of the residual at most.
- The RS estimates get a fixed gain per FFT size (doc/numerics_chest.rst), so a symbol with nearly all its energy in less than about one PRB could saturate them.
- The implementation loss at N = 4096 is measured on one seed (two counted slots a point). At ranks 3 and 4 a few nearly singular elements can move one slot's figure by up to 0.07 dB, so the per-slot check depends on the seed.
- fi_ls items shorter than the measurements of the item before them leave its front end idle up to 480 cycles at a boundary (design review CR3), because the next item's slope needs the sequencer that the measurements hold. Items of about 40 PRBs and more stream with at most 64 idle cycles. A held report port stalls the next item's measurements.
- `random_reset` (seed 208) passed until the delay-spread measurement of fi_ls took 27 more cycles per work item. Since then two gated CP estimates of that seed reach fi_loops 0 to 3 cycles from a pilot input. The model takes the order of these inputs from irq_event and EVT_STATUS, whose earliest read after irq_event comes four cycles after the first pulse, so the test cannot order them and fails rather than guess. Every output it compares before that point equals the model. It is listed in dv/tb/KNOWN_FAILING, and no port or register of the specification gives a finer order.
- The bit-true model takes cycle-dependent outcomes from the block where it cannot predict them: where a flush falls and which vectors left fi_ingress during it, the order in which fi_loops takes CP estimates and pilot inputs (from irq_event), dropped pages, and the fi_ls order when a job waits for estimate entries. The random plans therefore keep the estimates of two neighbouring slots within the six entries, and waits are covered by `deadlock_two` only.
- fi_search uses register-file macros with padded depth for its half-band taps (7,168 declared bits each, 3,584 used in all), so that the RAM wrapper does not build them from flops. The overrun rule (no drop while at most n + 3 decimated samples arrive in any n x 44 cycles) is covered by one burst test, not by a proof.
- fi_ingress does not reset its `pwr` output register. PWR0 to PWR3 read zero after reset because fi_ctrl captures the value with `pwr_valid`.
- The page-release check of fi_ctrl (`dv/sva/fi_ctrl_reader_sva.sv`) runs in simulation only, not in a formal task. The fi_ctrl proofs are bounded except for the invariants and the dispatch progress, on two jobs (doc/formal.rst).
- A job status record that is dropped under `MEAS_LIMIT` frees its tag at once, so a record of that job still in the m_meas FIFO can leave after the tag has passed to a new job. The register section states this. The scoreboard matches such records to the candidate jobs of their tag as the verification plan describes, except SSB records, which it still matches per tag in commit order.
- The delay spread is zero on a flat channel only where the unit estimates of a segment are exactly equal. Where page rounding leaves them a few LSBs apart, R falls short of one and a small spread remains (up to 14 in Q8.8 in `spread_flat_b`, and 23 in an exponent-step case of `make test_chest` whose antennas have different page exponents, where the alignment rounds negative values differently). The spread tests allow 32.
- Two questions on the specification are open in dv/tb/FAILURES.md besides entry 5: the sign of the CORDIC angle in the mean-delay rule (entry 2, model and RTL agree on signed) and whether reserved descriptor bits read back (entry 4). The tests compare only what the specification states.
- The formal harnesses leave out slot renumbering that repeats a slot number while its jobs are active, placement with jobs queued and the fi_ctrl register path. The remaining fi_fft paths, the arithmetic units and the queues of fi_eq and fi_tinterp are covered by simulation only (doc/formal.rst).
- No unit was synthesized with `EFFORT=full`.
- fi_ssb averages the PBCH channel over the DMRS of symbols 1 and 3 only and assumes the residual CFO was removed before the job.
- fi_fft needs up to 3,813 cycles to drain after a change from 4096 to 256 points.
- The unit models in `dv/unit` follow the numerics document of their unit and are not independent of its design, so the independent check is the top-level C++ model.
- The bit-true model gives a clipped vector only to the latest announced symbol whose start is at or before it while that symbol is one of the last two announced, as the front-end numerics state, but no test clips across a placement, so that part of the rule is not exercised. The model also still counts vectors that leave after a flush for symbols announced before it, which affects only pages of flushed jobs, which are never compared.
- Comb spacing 4 with frequency cover codes is refused at commit, and double-symbol DMRS is limited to two estimates, because the descriptor holds four RS symbols of c_init.
