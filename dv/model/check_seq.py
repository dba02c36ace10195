#!/usr/bin/env python3

import subprocess
import sys

import numpy as np
from py3gpp.configs.nrCarrierConfig import nrCarrierConfig
from py3gpp.configs.nrPDSCHConfig import nrPDSCHConfig
from py3gpp.nrOFDMModulate import nrOFDMModulate
from py3gpp.nrPBCHDMRS import nrPBCHDMRS
from py3gpp.nrPDSCHDMRS import nrPDSCHDMRS
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrPSS import nrPSS
from py3gpp.nrSSS import nrSSS
from py3gpp.nrSymbolModulate import nrSymbolModulate

DUMP = sys.argv[1]
failures = 0
checks = 0


def run(*args):
    out = subprocess.run([DUMP] + [str(a) for a in args], check=True, capture_output=True, text=True)
    return out.stdout.split()


def ints(*args):
    return np.array([int(v) for v in run(*args)])


def cplx(*args):
    v = np.array([float(x) for x in run(*args)])
    return v[0::2] + 1j * v[1::2]


def check(name, ok):
    global failures, checks
    checks += 1
    if not ok:
        failures += 1
        print(f"FAIL {name}")


rng = np.random.default_rng(7)

# gold sequence
for c_init in [0, 1, 0x1234567, 0x7FFFFFFF, int(rng.integers(0, 2**31))]:
    ours = ints("gold", c_init, 500)
    check(f"gold {c_init:#x}", np.array_equal(ours, nrPRBS(c_init, 500).astype(int)))
ours = ints("gold", 0x55AA55, 64, 1000)
check("gold offset", np.array_equal(ours, nrPRBS(0x55AA55, 1064).astype(int)[1000:]))

# pss and sss
for n_id2 in range(3):
    check(f"pss {n_id2}", np.array_equal(ints("pss", n_id2), np.real(nrPSS(n_id2)).astype(int)))
for n_id1 in [0, 1, 111, 112, 200, 335]:
    for n_id2 in range(3):
        ours = ints("sss", n_id1, n_id2)
        theirs = np.real(nrSSS(3 * n_id1 + n_id2)).astype(int)
        check(f"sss {n_id1} {n_id2}", np.array_equal(ours, theirs))

# pbch dmrs, l_max 8 so that the index is used as is
for n_id in [0, 1, 2, 3, 500, 1007]:
    for ibar in range(8):
        ours = cplx("pbchdmrs", n_id, ibar, 0, 8)
        check(f"pbch dmrs {n_id} {ibar}", np.allclose(ours, nrPBCHDMRS(n_id, ibar)))
# l_max 4 folds the half frame into the index
ours = cplx("pbchdmrs", 77, 2, 1, 4)
check("pbch dmrs half frame", np.allclose(ours, nrPBCHDMRS(77, 6)))

# modulation mapper
for qm, name in [(2, "qpsk"), (4, "16qam"), (6, "64qam"), (8, "256qam")]:
    words = rng.integers(0, 2**qm, 64)
    bits = np.array([(w >> i) & 1 for w in words for i in range(qm)])
    check(f"qam {name}", np.allclose(cplx("qam", qm, *words), nrSymbolModulate(bits, name)))

# pdsch dmrs type 1, one symbol, against the release 15 c_init
for n_prb, start, count, l0, extra, n_id, slot in [
        (24, 0, 24, 2, 0, 0, 0), (52, 5, 17, 3, 0, 301, 7), (106, 10, 40, 2, 1, 1000, 19)]:
    carrier = nrCarrierConfig()
    carrier.NSizeGrid = n_prb
    carrier.NSlot = slot
    pdsch = nrPDSCHConfig()
    pdsch.NSizeBWP = n_prb
    pdsch.NStartBWP = 0
    pdsch.PRBSet = list(range(start, start + count))
    pdsch.DMRS.NIDNSCID = n_id
    pdsch.DMRS.DMRSTypeAPosition = l0
    pdsch.DMRS.DMRSAdditionalPosition = extra
    pdsch.SymbolAllocation = [0, 14]
    theirs = nrPDSCHDMRS(pdsch, carrier)
    ours = []
    for l in [l0, 11][:1 + extra]:
        grid = cplx("grid", 10, 1, n_prb, 0, "dmrs", 1, l, start, count, n_id, slot, 0, 2, 0)
        ours.append(grid.reshape(14, 12 * n_prb)[l, 12 * start:12 * (start + count):2])
        cinit = int(run("cinit", 14 * slot, l, n_id, 0, 0)[0])
        check(f"pdsch cinit {n_id} {l}", cinit == (2**17 * (14 * slot + l + 1) * (2 * n_id + 1) + 2 * n_id) % 2**31)
    check(f"pdsch dmrs {n_prb} {start} {l0} {extra}", np.allclose(np.concatenate(ours), theirs))

# ssb resource mapping
n_prb, sc0, n_id1, n_id2 = 52, 120, 77, 1
grid = cplx("grid", 10, 1, n_prb, 0, "ssb", 2, sc0, n_id1, n_id2, 3, 0, 8).reshape(14, 12 * n_prb)
ssb = grid[2:6, sc0:sc0 + 240]
n_id = 3 * n_id1 + n_id2
check("ssb pss", np.array_equal(np.real(ssb[0, 56:183]), np.real(nrPSS(n_id))))
check("ssb sss", np.array_equal(np.real(ssb[2, 56:183]), np.real(nrSSS(n_id))))
v = n_id % 4
dmrs = np.concatenate([ssb[1, v::4], ssb[2, v:48:4], ssb[2, 192 + v::4], ssb[3, v::4]])
check("ssb pbch dmrs", np.allclose(dmrs, nrPBCHDMRS(n_id, 3)))
check("ssb empty", np.all(ssb[0, :56] == 0) and np.all(ssb[0, 183:] == 0) and np.all(ssb[2, 48:56] == 0))

# ofdm modulation with and without the carrier phase of clause 5.4
for log2, scs, n_prb, step in [(8, 1, 20, 0), (9, 0, 24, 0), (10, 1, 52, 0x12345678), (12, 1, 273, 0x9ABCDEF0)]:
    args = (log2, scs, n_prb, step, "dmrs", 1, 2, 0, n_prb, 5, 0, 0, 6, 0x3FFB)
    grid = cplx("grid", *args).reshape(14, 12 * n_prb).T
    wave = cplx("wave", *args)
    fs = (1 << log2) * (30000 if scs else 15000)
    carrier = nrCarrierConfig()
    carrier.NSizeGrid = n_prb
    carrier.SubcarrierSpacing = 30 if scs else 15
    ref, info = nrOFDMModulate(carrier, grid, Nfft=1 << log2, SampleRate=fs, CarrierFrequency=step / 2**32 * fs)
    n = len(ref)
    check(f"ofdm {1 << log2} {step:#x}", np.allclose(wave[:n], ref * np.sqrt(1 << log2), atol=1e-9))

print(f"sequences: {checks - failures} passed, {failures} failed")
sys.exit(1 if failures else 0)
