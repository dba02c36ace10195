#!/usr/bin/env python3
"""Write the fi_ingress unit-test case: four lane streams with clipping bursts,
NCO and slip commands, timeline events, and the output vectors, clip pulses,
power windows and counters expected from the bit-true model."""

import argparse
import os
import random

import front_model as model

NSAMP = 1400
RESET_SAMP = 120
POWER_LOG2 = 4
CLIP_THR = 3
LOG2N = 8


def signed_diff(a, b):
    return model.wrap((a - b) & 0xFFFFFFFF, 32)


def build(seed):
    rng = random.Random(seed)
    lanes = [[(rng.randint(-20000, 20000), rng.randint(-20000, 20000)) for _ in range(NSAMP)] for _ in range(4)]

    # clipping bursts
    for _ in range(10):
        lane = rng.randrange(4)
        start = rng.randrange(NSAMP - 10)
        for n in range(start, start + rng.randint(1, 6)):
            re, im = lanes[lane][n]
            if rng.random() < 0.5:
                re = rng.choice([32767, -32768])
            else:
                im = rng.choice([32767, -32768])
            lanes[lane][n] = (re, im)

    # commands by index, each kind far from its previous one
    first_word = rng.getrandbits(32)
    commands = []
    index = 80
    while index < NSAMP - 120:
        kind = rng.choice(["nco", "slip", "insert"])
        if kind == "nco":
            commands.append(("nco", rng.getrandbits(32), index))
        else:
            commands.append(("slip", 1 if kind == "insert" else 0, index))
        index += rng.randint(70, 140)

    # timeline events every 274 vectors
    events = []
    start = 40
    sym = 3
    slot = rng.randint(0, 65535)
    cp = 18
    while start + 274 < NSAMP - 40:
        events.append((start, cp, LOG2N, 1, sym, slot))
        start += (1 << LOG2N) + cp
        sym += 1
    return lanes, first_word, commands, events


def run_model(lanes, first_word, commands, nsamp=NSAMP):
    phase = 0
    word = first_word
    target = 0
    slips = 0
    inserts = 0
    outputs = []
    nco_cmds = [c for c in commands if c[0] == "nco"]
    slip_cmds = [c for c in commands if c[0] == "slip"]
    prev = ([(0, 0)] * 4, 0)
    n = 0
    while n < nsamp:
        vector = [lanes[a][n] for a in range(4)]
        clip = 0
        for a, (re, im) in enumerate(vector):
            if re in (32767, -32768) or im in (32767, -32768):
                clip |= 1 << a
        slip_due = slip_cmds and signed_diff(target, slip_cmds[0][2]) >= 0
        nco_due = nco_cmds and signed_diff(target, nco_cmds[0][2]) >= 0
        if slip_due and slip_cmds[0][1] == 1:
            outputs.append((target, prev[0], prev[1]))
            target = (target + 1) & 0xFFFFFFFF
            inserts += 1
            slip_cmds.pop(0)
            continue
        used = word
        if nco_due:
            used = nco_cmds[0][1]
            word = used
            nco_cmds.pop(0)
        if slip_due:
            slips += 1
            slip_cmds.pop(0)
        else:
            data = [model.derotate(re, im, phase) for re, im in vector]
            prev = (data, clip)
            outputs.append((target, data, clip))
            target = (target + 1) & 0xFFFFFFFF
        phase = (phase + used) & 0xFFFFFFFF
        n += 1
    return outputs, slips, inserts, phase


def clip_pulses(outputs, events):
    pulses = []
    queue = list(events)
    active = False
    end = 0
    counts = [0] * 4
    flags = 0
    sym = slot = 0
    for index, _, clip in outputs:
        if queue and signed_diff(index, queue[0][0]) >= 0:
            start, cp, log2n, _, sym, slot = queue.pop(0)
            end = start + cp + (1 << log2n)
            active = True
            counts = [0] * 4
            flags = 0
        elif active and signed_diff(index, end) >= 0:
            active = False
            continue
        if not active:
            continue
        new = 0
        for a in range(4):
            if clip >> a & 1 and counts[a] < 4095:
                counts[a] += 1
                if counts[a] == CLIP_THR:
                    new |= 1 << a
        if new:
            flags |= new
            pulses.append((flags, sym, slot))
    return pulses


def power(outputs):
    windows = []
    size = 1 << POWER_LOG2
    for w in range(len(outputs) // size):
        row = []
        for a in range(4):
            total = sum(re * re + im * im for re, im in (outputs[k][1][a] for k in range(w * size, (w + 1) * size)))
            row.append(total >> POWER_LOG2)
        windows.append(row)
    return windows


def pack(vector):
    return "".join(f"{((im & 0xFFFF) << 16) | (re & 0xFFFF):08x}" for re, im in reversed(vector))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    lanes, first_word, commands, events = build(args.seed)
    outputs, slips, inserts, phase = run_model(lanes, first_word, commands)

    # after a reset the word is zero and an insert at index 0 comes before any sample
    reset_outputs, _, reset_inserts, _ = run_model(lanes, 0, [("slip", 1, 0)], RESET_SAMP)
    assert reset_inserts == 1 and reset_outputs[0][1] == [(0, 0)] * 4
    pulses = clip_pulses(outputs, events)
    windows = power(outputs)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "case.txt"), "w", encoding="ascii") as handle:
        handle.write(
            f"{NSAMP} {first_word} {len(commands)} {len(events)} {len(outputs)} {len(pulses)} "
            f"{len(windows)} {slips} {inserts} {phase} {CLIP_THR} {POWER_LOG2} {len(reset_outputs)}\n"
        )
    with open(os.path.join(args.out, "lanes.hex"), "w", encoding="ascii") as handle:
        for n in range(NSAMP):
            handle.write(pack([lanes[a][n] for a in range(4)]) + "\n")
    with open(os.path.join(args.out, "commands.txt"), "w", encoding="ascii") as handle:
        for kind, value, index in commands:
            handle.write(f"{1 if kind == 'slip' else 0} {value} {index}\n")
    with open(os.path.join(args.out, "events.txt"), "w", encoding="ascii") as handle:
        for event in events:
            handle.write(" ".join(str(v) for v in event) + "\n")
    with open(os.path.join(args.out, "outputs.hex"), "w", encoding="ascii") as handle:
        for index, data, clip in outputs:
            handle.write(f"{index:08x} {clip:x} {pack(data)}\n")
    with open(os.path.join(args.out, "reset_outputs.hex"), "w", encoding="ascii") as handle:
        for index, data, clip in reset_outputs:
            handle.write(f"{index:08x} {clip:x} {pack(data)}\n")
    with open(os.path.join(args.out, "clips.txt"), "w", encoding="ascii") as handle:
        for flags, sym, slot in pulses:
            handle.write(f"{flags} {sym} {slot}\n")
    with open(os.path.join(args.out, "power.txt"), "w", encoding="ascii") as handle:
        for row in windows:
            handle.write(" ".join(str(v) for v in row) + "\n")
    print(
        f"ingress: {len(outputs)} outputs, {slips} slips, {inserts} inserts, "
        f"{sum(1 for c in commands if c[0] == 'nco')} nco words, {len(pulses)} clip pulses"
    )


if __name__ == "__main__":
    main()
