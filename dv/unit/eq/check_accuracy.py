#!/usr/bin/env python3
"""Accuracy of the fi_eq output of one case against the double-precision equalizer."""

import math
import pathlib
import sys

LOSS_LIMIT_DB = 0.1
SINR_AVG_LIMIT_DB = 0.25
SINR_MIN = -32768


def s16(v):
    return v - 65536 if v >= 32768 else v


def read_beats(path):
    beats = []
    for line in open(path):
        tdata, tuser, _ = line.split()
        d = int(tdata, 16)
        u = int(tuser, 16)
        x = complex(s16(d & 0xffff), s16((d >> 16) & 0xffff)) * 2.0 ** s16((d >> 48) & 0xffff)
        beats.append({"x": x, "sinr": s16((d >> 32) & 0xffff), "ill": (u >> 23) & 1, "fail": (u >> 24) & 1,
                      "tag": (u >> 18) & 0xf})
    return beats


def read_ref(path):
    refs = []
    for line in open(path):
        f = line.split()
        if f[0] == "-":
            refs.append(None)
        else:
            refs.append({"x": complex(float(f[0]), float(f[1])), "sinr": float(f[2]), "mode": int(f[3]),
                         "tag": int(f[4]), "tx": complex(float(f[5]), float(f[6])), "rank": int(f[7])})
    return refs


def main():
    case = pathlib.Path(sys.argv[1])
    cfg = dict(kv.lstrip("+").split("=") for kv in open(case / "cfg.txt").read().split())
    got = read_beats(case / "got.txt")
    after = cfg.get("flush_at", "0") != "0" or cfg.get("reset_at", "0") != "0"
    ref = read_ref(case / ("post_ref.txt" if after else "pre_ref.txt"))
    errors = []
    if len(got) != len(ref):
        print(f"FAIL {case.name} accuracy: {len(got)} beats against {len(ref)} references")
        return 1

    # every ill or failed layer carries the minimum SINR, no other does
    for g in got:
        if (g["ill"] or g["fail"]) != (g["sinr"] == SINR_MIN):
            errors.append("SINR minimum and flags disagree")
            break

    if cfg.get("check_acc", "1") == "1":
        s_ref = s_eff = s_rep = s_dbl = 0.0
        sinr_err = []
        for g, r in zip(got, ref):
            if r is None or g["ill"]:
                continue
            lin = 10 ** (r["sinr"] / 10)
            e2 = abs(g["x"] - r["x"]) ** 2
            s_ref += lin
            s_eff += 1 / (1 / lin + e2)
            s_rep += 10 ** (g["sinr"] / 2560)
            s_dbl += lin
            sinr_err.append(abs(g["sinr"] / 256 - r["sinr"]))
        if s_ref > 0:
            loss = 10 * math.log10(s_ref / s_eff)
            rep = 10 * math.log10(s_rep / s_dbl)
            print(f"ACCURACY {case.name}: implementation loss {loss:.4f} dB, reported SINR average "
                  f"{rep:+.4f} dB, largest element SINR error {max(sinr_err):.3f} dB")
            if loss > LOSS_LIMIT_DB:
                errors.append(f"implementation loss {loss:.3f} dB")
            if abs(rep) > SINR_AVG_LIMIT_DB:
                errors.append(f"average SINR off by {rep:.3f} dB")

    if cfg.get("irc_gain", "0") == "1":
        evm = {}
        for g, r in zip(got, ref):
            if r is None:
                continue
            num, den = evm.get(r["mode"], (0.0, 0.0))
            evm[r["mode"]] = (num + abs(g["x"] - r["tx"]) ** 2, den + abs(r["tx"]) ** 2)
        irc = 10 * math.log10(evm[0][0] / evm[0][1])
        plain = 10 * math.log10(evm[1][0] / evm[1][1])
        print(f"IRC {case.name}: EVM with IRC {irc:.2f} dB, without {plain:.2f} dB")
        if plain - irc < 3.0:
            errors.append("IRC gain under 3 dB")

    if float(cfg.get("evm_max", "0")) < 0:
        # every job against the transmitted symbols
        evm = {}
        for g, r in zip(got, ref):
            if r is None:
                continue
            key = (r["tag"], r["mode"], r["rank"])
            num, den = evm.get(key, (0.0, 0.0))
            evm[key] = (num + abs(g["x"] - r["tx"]) ** 2, den + abs(r["tx"]) ** 2)
        limit = float(cfg["evm_max"])
        for (tag, mode, rank), (num, den) in sorted(evm.items()):
            value = 10 * math.log10(max(num, 1e-300) / den)
            print(f"EVM {case.name}: tag {tag} mode {mode} rank {rank} {value:.1f} dB")
            if value > limit:
                errors.append(f"EVM of tag {tag} {value:.1f} dB above {limit:.0f} dB")
        if not evm:
            errors.append("no EVM measured")

    if case.name == "ill":
        # ZF with a repeated column flags a layer, MMSE does not, a vanishing column is flagged in both
        by_tag = {}
        for g, r in zip(got, ref):
            by_tag.setdefault(g["tag"], []).append((g, r))
        if not any(g["ill"] for g, _ in by_tag[7]):
            errors.append("ZF with a repeated column raised no flag")
        if any(g["ill"] for g, _ in by_tag[8]):
            errors.append("MMSE with a repeated column raised a flag")
        for tag in (9, 10):
            if not any(g["ill"] for g, _ in by_tag[tag]):
                errors.append(f"vanishing column of tag {tag} raised no flag")
        for tag in (8, 10):
            for g, r in by_tag[tag]:
                if g["ill"] or r is None:
                    continue
                if g["sinr"] < -40 * 256:
                    errors.append(f"tag {tag} reports {g['sinr'] / 256:.1f} dB without a flag")
                    break
                if (g["x"] * r["x"].conjugate()).real <= 0 and abs(r["x"]) > 0.1:
                    errors.append(f"tag {tag} output flips sign against the reference")
                    break

    if errors:
        print(f"FAIL {case.name} accuracy: " + "; ".join(sorted(set(errors))))
        return 1
    print(f"PASS {case.name} accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
