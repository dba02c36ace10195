#!/usr/bin/env bash
# proves row M19 of the mutant table equivalent: the write pointer of a RAM
# delay line reset to all ones instead of zero, at WIDTH x DEPTH (default
# 257 x 16, the smallest line kept in RAM)
set -u
cd "$(dirname "$0")/../../.."
width=${1:-257}
depth=${2:-16}
work=build/mutants/m19_eqy_${width}x${depth}
row=$(awk -F'\t' '$1 == "M19"' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "m19: row missing from dv/mutants/mutants.tsv"; exit 1; }
file=$(echo "$row" | cut -f4)
line=$(echo "$row" | cut -f5)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)
rm -rf "$work"
mkdir -p "$work/src/gold" "$work/src/gate"
current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
[ "$current" = "$old" ] || { echo "m19: $file:$line no longer holds the row's line"; exit 1; }

# gold and mutated line, and the RAM with its macro models made visible to the solver
cp "$file" "$work/src/gold/fi_eq_dline.v"
MUT_LINE=$line MUT_NEW=$new python3 - "$file" "$work/src/gate/fi_eq_dline.v" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
number = int(os.environ["MUT_LINE"]) - 1
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUT_NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
cat rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v rtl/lib/macros/fakeregfile_*.v |
  grep -v '^(\* blackbox \*)$' >"$work/src/gold/lib.v"
cp dv/mutants/eqy/m19_top.sv "$work/src/"
sed -e "s|SRC|$PWD/$work/src|g" -e "s|WIDTH|$width|g" -e "s|DEPTH|$depth|g" \
  -e "s|STEPS|$((depth + 2))|" dv/mutants/eqy/m19.eqy >"$work/m19.eqy"

# k-induction must reach past the line, so the depth is the line length plus two
(cd "$work" && timeout "${M19_TIMEOUT:-3600}" eqy -f -j 2 m19.eqy >eqy.log 2>&1)
rc=$?
tail -n 5 "$work/eqy.log"
if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "m19: equivalent at ${width} x ${depth}"
  exit 0
fi
echo "m19: not proved (exit $rc), see $work/eqy.log"
exit 1
