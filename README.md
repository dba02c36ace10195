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

- Four AXI4-Stream sample inputs with lane alignment, 32-bit NCO derotation, sample slip and insert, clip detection and power measurement.
- PSS search over three N_ID2 and nine frequency hypotheses (+/-40 kHz), four coherent segments combined noncoherently and across antennas, ranked list of eight peaks.
- CP maximum-likelihood timing and fractional-CFO estimation on every symbol with the normalized-correlation gate, a drift tracker and a multi-symbol acquisition accumulator.
- Second-order frequency and timing loops, one timing and phase reference per slot, NR per-symbol carrier phase compensation.
- Four streaming FFT pipelines (256 to 4096 points) in block floating point, written into an 18-page symbol ring in SRAM macros.
- SSS detection over 336 N_ID1, PBCH DMRS over eight hypotheses, PBCH MMSE equalization on m_pbch.
- Descriptor-driven PDSCH, PDCCH and TRS reference signals: Gold sequences with jump-ahead and a sequence reference offset, CDM despreading, 4x4 interference-plus-noise covariance per bundle, delay spread and Doppler.
- Frequency interpolation with built-in linear, second-order, cubic and piecewise-parabolic kernels and two loadable sets, time interpolation by hold, linear or Jakes-Wiener weights.
- MMSE-IRC, MMSE and ZF equalization with LDL solves, per-element or per-pair weights, SINR and an ill-conditioning flag.
- AXI4-Lite registers, a 16-entry job queue with shadow configuration applied at slot boundaries, page ownership, HOLD jobs and two interrupts. The register header is `sw/fi_irx_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, file lists `rtl/fi_irx.f` and `rtl/<unit>/<unit>.f` |
| dv/ | testbenches, assertion checkers (`dv/sva`), bit-true model (`dv/model`), test inputs (`dv/cases`, `dv/fixtures`) |
| doc/ | interface specification, registers, numerics, design review, verification plan |
| syn/ | Yosys elaboration and synthesis scripts, OpenROAD flow config and SDC |
| sw/ | C register header |

## Use

The test command is `make lint elab test`, which is also what `.ci/run` calls after installing its tools and Python packages.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys (read_slang) reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every unit test and the top-level tests |
| `make synth` | synthesis of the full design |
| `make pnr` | OpenROAD flow in ASAP7, unit by unit from one config (`syn/config.mk`) and one SDC (`syn/constraint.sdc`), because the whole block is far above 40,000 cells |

## Measured results

## Known issues
