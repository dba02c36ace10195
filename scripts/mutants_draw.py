"""Draws mutant lines with shuf and picks a fault for each from a fixed operator list.

Rows are appended to dv/mutants/mutants.tsv. With --relocate, rows whose line
moved are given its new file and line, and rows whose line is gone leave the
table; nothing else in a row is ever changed. A line whose text occurs more
than once in the unit's folder is placed by the lines around it in the revision
given after --relocate (by default the last commit of the table).
"""
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

UNIT_TEST = {
    "ingress": "test_front", "cpml": "test_front", "loops": "test_front",
    "fft": "test_fft", "search": "test_ssb", "ssb": "test_ssb",
    "pilot": "test_chest", "ls": "test_chest", "finterp": "test_chest",
    "tinterp": "test_chest", "eq": "test_eq", "ctrl": "test_ctrl",
    "lib": "test_lib",
}

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|busy|idle|full|empty|last|first|done|start|"
    r"free|grant|req|flush|enable|_en\b|ptr|tag|page|entry|hold|commit|arm")

# fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "),
    (" > ", " >= "), ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "),
    ("~", ""), (">>>", ">>"), ("<<", ">>"),
]


def candidate_lines(path):
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0]
            if "<=" not in code and "assign" not in code and "=" not in code:
                continue
            if re.match(r"\s*(input|output|wire|reg|localparam|parameter|`)", code):
                continue
            for old, new in OPERATORS:
                if old == "<=" and re.search(r"^\s*\w+(\[.*\])?\s*<=", code):
                    if code.count("<=") < 2:
                        continue
                if old in code:
                    out.append((number, text.rstrip("\n"), old, new))
                    break
    return out


CONTEXT = 4


def old_context(revision, path, number):
    """Lines around a row's line in the revision where the row was placed."""
    shown = subprocess.run(["git", "show", "%s:%s" % (revision, path)],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        return {}
    lines = shown.stdout.split("\n")
    around = {}
    for offset in range(-CONTEXT, CONTEXT + 1):
        index = number - 1 + offset
        if offset != 0 and 0 <= index < len(lines) and lines[index].strip():
            around[offset] = lines[index].strip()
    return around


def context_score(path, number, around):
    with open(path) as handle:
        lines = handle.read().split("\n")
    score = 0
    for offset, text in around.items():
        index = number - 1 + offset
        if 0 <= index < len(lines) and lines[index].strip() == text:
            score += 1
    return score


def relocate(revision):
    if revision is None:
        revision = subprocess.run(
            ["git", "log", "-1", "--format=%H", "--", TABLE],
            capture_output=True, text=True, check=True).stdout.strip() or "HEAD"
    with open(TABLE) as handle:
        rows = handle.readlines()[1:]
    kept = []
    for row in rows:
        fields = row.rstrip("\n").split("\t")
        unit, path, number, old = fields[1], fields[3], int(fields[4]), fields[5]
        current = ""
        if os.path.exists(path):
            with open(path) as handle:
                lines = handle.read().split("\n")
            if number <= len(lines):
                current = lines[number - 1].strip()
        if current == old:
            kept.append(row)
            continue
        hits = []
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith((".v", ".vh")):
                continue
            candidate = os.path.join(folder, name)
            with open(candidate) as handle:
                for index, text in enumerate(handle, 1):
                    if text.strip() == old:
                        hits.append((candidate, index))
        if len(hits) > 1:
            around = old_context(revision, path, number)
            scored = sorted(((context_score(p, n, around), p, n) for p, n in hits),
                            reverse=True)
            if around and scored[0][0] > 0 and scored[0][0] > scored[1][0]:
                print("%s placed by %d of %d lines around it" % (
                    fields[0], scored[0][0], len(around)))
                hits = [(scored[0][1], scored[0][2])]
        if len(hits) == 1:
            fields[3], fields[4] = hits[0][0], str(hits[0][1])
            print("%s moved to %s:%d" % (fields[0], hits[0][0], hits[0][1]))
            kept.append("\t".join(fields) + "\n")
        elif not hits:
            print("%s gone, leaves the table" % fields[0])
        else:
            print("%s ambiguous, %d lines match: kept at %s:%d" % (
                fields[0], len(hits), path, number))
            kept.append(row)
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.writelines(kept)


def used_ids(rows):
    """Numbers of the rows in the table now and in every committed version."""
    numbers = {int(r.split("\t")[0][1:]) for r in rows}
    revisions = subprocess.run(
        ["git", "log", "--format=%H", "--", TABLE],
        capture_output=True, text=True).stdout.split()
    for revision in revisions:
        shown = subprocess.run(["git", "show", "%s:%s" % (revision, TABLE)],
                               capture_output=True, text=True).stdout
        numbers.update(int(m) for m in re.findall(r"^M(\d+)\t", shown, re.M))
    return numbers


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--relocate":
        relocate(sys.argv[2] if len(sys.argv) > 2 else None)
        return
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    control = int(sys.argv[2]) if len(sys.argv) > 2 else count // 2
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = handle.readlines()[1:]
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in rows}
    pool = {"control": [], "data": []}
    for unit in UNIT_TEST:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(folder, name)
            for number, text, old, new in candidate_lines(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                entry = "%s\t%s\t%s\t%d\t%s\t%s\t%s" % (
                    unit, kind, path, number, text.strip(), old, new)
                pool[kind].append(entry)
    picked = []
    for kind, share in (("control", control), ("data", count - control)):
        shuffled = subprocess.run(
            ["shuf", "-n", str(share)],
            input="\n".join(pool[kind]) + "\n", capture_output=True, text=True,
            check=True).stdout.splitlines()
        picked.extend(shuffled)
    next_id = 1 + max(used_ids(rows) or [0])
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.writelines(rows)
        for entry in picked:
            unit, kind, path, number, text, old, new = entry.split("\t")
            mutated = text.replace(old, new, 1)
            handle.write("M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" % (
                next_id, unit, kind, path, number, text, mutated, UNIT_TEST[unit]))
            next_id += 1


if __name__ == "__main__":
    main()
