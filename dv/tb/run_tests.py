#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(ROOT, "build", "top")
SIM = os.path.join(BUILD, "obj", "Vtb_top")
LOGS = os.path.join(BUILD, "logs")


def read_list(path, fields):
    entries = []
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line.split(None, fields - 1))
    return entries


def run_test(entry, timeout, cover=None):
    name, kind, args = entry["name"], entry["kind"], entry["args"]
    sim, logs = SIM, LOGS
    if cover:
        sim = os.path.join(cover, "obj", "Vtb_top")
        logs = os.path.join(cover, "logs")
        args = args + [f"+verilator+coverage+file+{os.path.join(cover, 'data', name + '.dat')}"]
    log = os.path.join(logs, name + ".log")
    case = os.path.join(BUILD, "cases", name)
    accuracy = [sys.executable, os.path.join(ROOT, "dv", "pymodel", "accuracy.py")]
    if kind == "loss":
        # the case folder is written by the double model before the run and measured after it
        beats = os.path.join(case, "beats.txt")
        prepare = accuracy + ["export", "--case", case, "--point", entry["point"]]
        compare = "compare-evm" if entry["point"].startswith("evm:") else "compare-eq"
        measure = accuracy + [compare, "--case", case, "--beats", beats]
        cmd = [sim, f"+test={name}", "+verilator+rand+reset+2", f"+verilator+seed+{entry['seed']}",
               f"+seed={entry['seed']}", f"+case={case}", f"+beats={beats}"] + args
    elif kind == "sim":
        cmd = [sim, f"+test={name}", "+verilator+rand+reset+2", f"+verilator+seed+{entry['seed']}",
               f"+seed={entry['seed']}"] + args
    elif kind == "model":
        cmd = [os.path.join(BUILD, "model_check")]
    elif kind == "py3gpp":
        cmd = [sys.executable, os.path.join(ROOT, "dv", "model", "check_seq.py"), os.path.join(BUILD, "seqdump")]
    else:
        return name, False, f"unknown kind {kind}", 0.0
    start = time.time()
    try:
        with open(log, "w") as out:
            if kind == "loss":
                if not entry["point"]:
                    return name, False, "no point= in TESTS", 0.0
                shutil.rmtree(case, ignore_errors=True)
                out.write("$ " + " ".join(prepare) + "\n")
                out.flush()
                proc = subprocess.run(prepare, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                      env=dict(os.environ, OMP_NUM_THREADS="1"))
                if proc.returncode != 0:
                    return name, False, f"case export failed, exit {proc.returncode}", time.time() - start
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        return name, False, f"timeout after {timeout} s", time.time() - start
    except OSError as err:
        return name, False, f"cannot run: {err}", time.time() - start
    elapsed = time.time() - start
    with open(log, errors="replace") as f:
        text = f.read()
    if kind == "loss":
        with open(log, "a") as out:
            out.write("$ " + " ".join(measure) + "\n")
            out.flush()
            try:
                loss = subprocess.run(measure, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                      timeout=300)
                report, loss_code = loss.stdout, loss.returncode
            except (subprocess.TimeoutExpired, OSError) as err:
                report, loss_code = f"{compare} did not run: {err}\n", 1
            out.write(report)
        elapsed = time.time() - start
        if compare == "compare-evm":
            counted = re.findall(r"^job \d+ .*$", report, re.M)
            figure, pattern = "EVM", r"EVM (-?[\d.]+) dB"
        else:
            counted = [l for l in re.findall(r"^slot \d+ .*$", report, re.M) if "warm-up" not in l]
            figure, pattern = "loss", r"loss (-?[\d.]+) dB"
        failing = [l for l in counted if l.endswith("FAIL")]
        if loss_code != 0 or not counted:
            text += f"\nERROR {compare}: " + (failing or counted or [report.strip()[-160:] or "no output"])[0] + "\n"
            code = code or 1
        found = [re.search(pattern, l) for l in counted]
        loss_note = f" {figure} " + "/".join(m.group(1) if m else "?" for m in found) + " dB"
    if kind in ("sim", "loss"):
        m = re.search(rf"^TEST {re.escape(name)} (PASS|FAIL)(.*)$", text, re.M)
        if code != 0 and not m:
            first = re.search(r"^(ERROR.*|.*%Error.*)$", text, re.M)
            last = [l for l in text.splitlines() if l.strip()][-1:] or ["no output"]
            detail = first.group(1) if first else last[0]
            return name, False, f"exit {code}: {detail[:200]}", elapsed
        if not m:
            return name, False, "no result line", elapsed
        if m.group(1) != "PASS" or code != 0:
            first = re.search(r"^(ERROR.*|.*%Error.*)$", text, re.M)
            detail = first.group(1)[:160] if first else m.group(2).strip()
            return name, False, detail, elapsed
        return name, True, m.group(2).strip() + (loss_note if kind == "loss" else ""), elapsed
    m = re.search(r"^\w+: (\d+) passed, (\d+) failed", text, re.M)
    if code != 0 or not m or int(m.group(2)) != 0 or int(m.group(1)) == 0:
        return name, False, (m.group(0) if m else f"exit {code}, no closing line"), elapsed
    return name, True, m.group(0), elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--cover", help="run the coverage build in this folder, without building")
    opts = parser.parse_args()

    tests = []
    for fields in read_list(os.path.join(ROOT, "dv", "tb", "TESTS"), 4):
        name, kind = fields[0], fields[1]
        seed = int(fields[2]) if len(fields) > 2 else 1
        rest = shlex.split(fields[3]) if len(fields) > 3 else []
        timeout = 600
        point = ""
        args = []
        for a in rest:
            if a.startswith("timeout="):
                timeout = int(a.split("=", 1)[1])
            elif a.startswith("point="):
                point = a.split("=", 1)[1]
            else:
                args.append(a)
        tests.append({"name": name, "kind": kind, "seed": seed, "args": args, "timeout": timeout, "point": point})
    if opts.only:
        wanted = [n for item in opts.only for n in item.split(",") if n]
        unknown = sorted(set(wanted) - {t["name"] for t in tests})
        if unknown or not wanted:
            print(f"top: no test named {', '.join(unknown) if unknown else '(empty list)'}")
            print("top: 0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t["name"] in wanted]
    known = {f[0]: (f[1] if len(f) > 1 else "") for f in read_list(os.path.join(ROOT, "dv", "tb", "KNOWN_FAILING"), 2)}

    cover = os.path.abspath(opts.cover) if opts.cover else None
    os.makedirs(os.path.join(cover, "logs") if cover else LOGS, exist_ok=True)
    build_ok = True
    if not opts.no_build and not cover:
        jobs = str(opts.jobs)
        proc = subprocess.run(["make", "--no-print-directory", f"JOBS={jobs}", "build_top"], cwd=ROOT,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        with open(os.path.join(LOGS, "build.log"), "w") as f:
            f.write(proc.stdout)
        if proc.returncode != 0:
            build_ok = False
            print("top: testbench build failed")
            print("\n".join(proc.stdout.splitlines()[-30:]))

    results = {}
    runnable = [t for t in tests if build_ok]
    for t in tests:
        if not build_ok:
            results[t["name"]] = (False, "testbench build failed", 0.0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        futures = [pool.submit(run_test, t, t["timeout"], cover) for t in runnable]
        for fut in concurrent.futures.as_completed(futures):
            name, ok, detail, elapsed = fut.result()
            results[name] = (ok, detail, elapsed)

    passed = failed = 0
    known_lines = []
    for t in tests:
        name = t["name"]
        ok, detail, elapsed = results[name]
        if name in known:
            state = "now passes" if ok else "fails"
            known_lines.append(f"top: known failing {name} ({state}): {known[name]}")
            continue
        if ok:
            passed += 1
            print(f"PASS {name} ({elapsed:.1f} s) {detail}")
        else:
            failed += 1
            print(f"FAIL {name} ({elapsed:.1f} s) {detail}")
    for line in known_lines:
        print(line)
    print(f"top: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
