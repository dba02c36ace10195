#!/usr/bin/env bash
# proves row M26 of the mutant table equivalent: one more turn of the antenna
# loop of fi_ls_front, whose reads and writes fall outside both vectors
set -u
cd "$(dirname "$0")/../../.."
work=build/mutants/m26_eqy
row=$(awk -F'\t' '$1 == "M26"' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "m26: row missing from dv/mutants/mutants.tsv"; exit 1; }
file=$(echo "$row" | cut -f4)
line=$(echo "$row" | cut -f5)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)
current=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
[ "$current" = "$old" ] || { echo "m26: $file:$line no longer holds the row's line"; exit 1; }
rm -rf "$work"
mkdir -p "$work/src/gold" "$work/src/gate"

cp "$file" "$work/src/gold/fi_ls_front.v"
MUT_LINE=$line MUT_NEW=$new python3 - "$file" "$work/src/gate/fi_ls_front.v" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
number = int(os.environ["MUT_LINE"]) - 1
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUT_NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
sed -e "s|SRC|$PWD/$work/src|g" -e "s|ROOT|$PWD|g" dv/mutants/eqy/m26.eqy >"$work/m26.eqy"

(cd "$work" && timeout "${M26_TIMEOUT:-1800}" eqy -f -j 2 m26.eqy >eqy.log 2>&1)
rc=$?
tail -n 3 "$work/eqy.log"
if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "m26: equivalent"
  exit 0
fi
echo "m26: not proved (exit $rc), see $work/eqy.log"
exit 1
