#!/usr/bin/env bash
# proves row M06 of the mutant table equivalent in context: busy of the loops
# multiplier reset to one instead of zero, unbounded (abc pdr)
set -u
cd "$(dirname "$0")/../../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work=build/mutants/m06_sby
row=$(awk -F'\t' '$1 == "M06"' "$table")
[ -n "$row" ] || { echo "m06: row missing from $table"; exit 1; }
file=$(echo "$row" | cut -f4)
line=$(echo "$row" | cut -f5)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)
current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
[ "$current" = "$old" ] || { echo "m06: $file:$line no longer holds the row's line"; exit 1; }
rm -rf "$work"
mkdir -p "$work"

# the original module and a renamed copy with the mutated line
cp "$file" "$work/fi_loops_mul.v"
MUT_LINE=$line MUT_NEW=$new python3 - "$file" "$work/fi_loops_mul_m06.v" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
number = int(os.environ["MUT_LINE"]) - 1
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUT_NEW"]
text = "\n".join(lines).replace("module fi_loops_mul ", "module fi_loops_mul_m06 ", 1)
open(sys.argv[2], "w").write(text)
PY
cp dv/mutants/sby/m06_miter.sv dv/mutants/sby/m06.sby "$work/"

(cd "$work" && timeout "${M06_TIMEOUT:-1800}" sby -f m06.sby >sby.log 2>&1)
rc=$?
tail -n 3 "$work/sby.log"
if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "m06: equivalent"
  exit 0
fi
echo "m06: not proved (exit $rc), see $work/sby.log"
exit 1
