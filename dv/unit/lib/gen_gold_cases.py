#!/usr/bin/env python3
"""Write dv/tests/cases/lib/gold_py3gpp.txt, Gold sequence cases taken from py3gpp.

Each line holds c_init (hex), the pilot offset m0, the number of pilots, and
the bits c(2*m0) c(2*m0 + 1) ... as a string of 0 and 1.
"""

import os
import random

from py3gpp import nrPRBS

NPILOT = 48
SEED = 20231


def main():
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
    out = os.path.join(root, "dv", "cases", "lib", "gold_py3gpp.txt")
    rng = random.Random(SEED)
    cases = [(0, 0), (1, 1), ((1 << 31) - 1, 65535), (0x12345678 & 0x7FFFFFFF, 32768)]
    while len(cases) < 12:
        offset = rng.choice([rng.randrange(0, 64), rng.randrange(0, 4096), rng.randrange(0, 65536)])
        cases.append((rng.randrange(0, 1 << 31), offset))
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "w", encoding="ascii") as handle:
        for cinit, offset in cases:
            bits = nrPRBS(cinit, 2 * (offset + NPILOT))[2 * offset :]
            text = "".join(str(int(b)) for b in bits)
            handle.write(f"{cinit:08x} {offset} {NPILOT} {text}\n")


if __name__ == "__main__":
    main()
