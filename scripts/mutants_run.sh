#!/usr/bin/env bash
# applies each enabled mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
[ -s "$table" ] || { echo "mutants: $table missing"; exit 1; }
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p build/mutants
rm -f build/mutants/*.result build/mutants/*.proof.rc

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=build/mutants/$id
  local result=build/mutants/$id.result
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "$id gone line $file:$line no longer matches the table" >"$result"
    return
  fi
  MUT_LINE=$line MUT_NEW=$new python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["MUT_LINE"]) - 1
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUT_NEW"]
open(path, "w").write("\n".join(lines))
PY
  local log=$copy/run.log
  timeout 1200 make -C "$copy" --no-print-directory "$test" JOBS=1 >"$log" 2>&1
  local rc=$?
  local unit_name=${test#test_}
  local closing
  closing=$(grep -E "^$unit_name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    echo "$id survived wall-clock time-out of $test, not a kill" >"$result"
  elif [ -z "$closing" ] && grep -qE "^%Error(-[A-Z]+)?: [^ ]+\.(v|vh):" "$log"; then
    echo "$id nobuild does not build" >"$result"
  elif [ $rc -ne 0 ] || echo "$closing" | grep -qE ", [1-9][0-9]* failed"; then
    echo "$id killed by $test" >"$result"
  else
    echo "$id survived $test" >"$result"
  fi
  rm -rf "$copy"
}
export -f run_one

enabled=" $* "
start=$(date +%s)

# rows of the enabled units, waived rows apart
rows=()
waived_ids=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  case "$enabled" in *" $unit "*) ;; *) continue ;; esac
  if [ -n "${MUTANT_IDS:-}" ]; then
    case " $MUTANT_IDS " in *" $id "*) ;; *) continue ;; esac
  fi
  if grep -q "^$id	" dv/mutants/waivers.txt 2>/dev/null; then
    waived_ids+=("$id")
  else
    rows+=("$id" "$unit" "$file" "$line" "$old" "$new" "$test")
  fi
done <"$table"

# a waived row stands only while its equivalence proof passes, and the proofs
# run beside the build pool
proof_pids=()
for id in "${waived_ids[@]}"; do
  lower=$(echo "$id" | tr 'A-Z' 'a-z')
  proof=$(ls dv/mutants/*/"${lower}"_*.sh 2>/dev/null | head -n 1)
  if [ -z "$proof" ]; then
    echo "$id proof-failed no proof script" >"build/mutants/$id.result"
    proof_pids+=("")
    continue
  fi
  (
    timeout --kill-after=60 "${MUTANT_PROOF_TIMEOUT:-3600}" bash "$proof" </dev/null \
      >"build/mutants/$id.proof.log" 2>&1
    echo $? >"build/mutants/$id.proof.rc"
  ) &
  proof_pids+=("$!")
done

if [ ${#rows[@]} -gt 0 ]; then
  printf '%s\0' "${rows[@]}" | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _
fi

for index in "${!waived_ids[@]}"; do
  id=${waived_ids[$index]}
  pid=${proof_pids[$index]}
  [ -n "$pid" ] || continue
  wait "$pid"
  rc=$(cat "build/mutants/$id.proof.rc" 2>/dev/null)
  if [ "$rc" = 0 ]; then
    echo "$id waived $(grep "^$id	" dv/mutants/waivers.txt | cut -f2-)" >"build/mutants/$id.result"
  else
    echo "$id proof-failed (exit ${rc:-none}), see build/mutants/$id.proof.log" >"build/mutants/$id.result"
  fi
done

killed=0
survived=0
known=0
waived=0
other=0
for result in build/mutants/*.result; do
  [ -e "$result" ] || continue
  id=$(awk '{print $1}' "$result")
  state=$(awk '{print $2}' "$result")
  # a listed survivor is reported as a known issue and does not fail the run
  if [ "$state" = survived ] && grep -q "^$id	" dv/mutants/KNOWN_SURVIVING 2>/dev/null; then
    echo "$(cat "$result"), known: $(grep "^$id	" dv/mutants/KNOWN_SURVIVING | cut -f2-)"
    known=$((known + 1))
    continue
  fi
  cat "$result"
  case "$state" in
    killed) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: run took $(($(date +%s) - start)) s"
echo "mutants: $killed killed, $survived survived, $known known survivors, $waived waived, $other not run, not building or unproved"
[ $((killed + waived + survived + known + other)) -gt 0 ] || { echo "mutants: nothing ran"; exit 1; }
[ $survived -eq 0 ] && [ $other -eq 0 ]
