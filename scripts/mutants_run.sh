#!/usr/bin/env bash
# applies each row of dv/mutants/mutants.tsv to a copy of the tree and runs its test,
# every row when no unit is named
set -u
cd "$(dirname "$0")/.."
root=$PWD
table=dv/mutants/mutants.tsv
proofs=dv/mutants/proofs.txt
waivers=dv/mutants/waivers.txt
known_list=dv/mutants/KNOWN_SURVIVING
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
export TMPDIR=/tmp
[ -s "$table" ] || { echo "mutants: $table missing"; exit 1; }
[ -s "$proofs" ] || { echo "mutants: $proofs missing"; exit 1; }

listed() {
  grep -q "^$1	" "$2" 2>/dev/null
}

field() {
  grep "^$1	" "$2" | head -n 1 | cut -f"$3"
}

line_holds() {
  local file=$1 line=$2 old=$3
  [ -f "$file" ] && [ "$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')" = "$old" ]
}

# rows of the enabled units
enabled=" $* "
rows=()
while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ]; then
    case "$enabled" in *" $unit "*) ;; *) continue ;; esac
  fi
  if [ -n "${MUTANT_IDS:-}" ]; then
    case " $MUTANT_IDS " in *" $id "*) ;; *) continue ;; esac
  fi
  rows+=("$id	$unit	$file	$line	$old	$new	$test")
done <"$table"
[ ${#rows[@]} -gt 0 ] || { echo "mutants: no row selected"; exit 1; }

# lines only, for re-locating rows after an RTL change
if [ -n "${MUTANT_CHECK_ONLY:-}" ]; then
  gone=0
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id unit file line old new test <<<"$row"
    if ! line_holds "$file" "$line" "$old"; then
      echo "$id gone $file:$line holds: $(sed -n "${line}p" "$file" 2>/dev/null | sed 's/^[[:space:]]*//')"
      gone=$((gone + 1))
    fi
  done
  echo "mutants: $((${#rows[@]} - gone)) of ${#rows[@]} rows match their line, $gone gone"
  [ $gone -eq 0 ] || echo "mutants: python3 scripts/mutants_draw.py --relocate moves the rows to their new lines"
  [ $gone -eq 0 ]
  exit
fi

waiver_count=$(grep -c . "$waivers" 2>/dev/null)
if [ "${waiver_count:-0}" -gt 2 ]; then
  echo "mutants: $waivers holds $waiver_count waivers, two at most"
  exit 1
fi

mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.proof.rc "$out"/*.seconds "$out"/*.failure
start=$(date +%s)

# a waived or proved row runs its proof instead of its test
proof_ids=()
test_rows=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line old new test <<<"$row"
  if ! listed "$id" "$proofs"; then
    if listed "$id" "$waivers"; then
      echo "$id waived, unproved: $(field "$id" "$waivers" 2-)" >"$out/$id.result"
    else
      test_rows+=("$row")
    fi
    continue
  fi
  if [ "$(field "$id" "$proofs" 4)" != yes ] && ! listed "$id" "$waivers"; then
    echo "$id unproved, its proof is at reduced size and the row is not waived" >"$out/$id.result"
    continue
  fi
  script=$(field "$id" "$proofs" 2)
  if [ ! -f "$script" ]; then
    echo "$id proof-failed, $script missing" >"$out/$id.result"
    continue
  fi
  proof_ids+=("$id")
  (
    timeout --kill-after=60 "${MUTANT_PROOF_TIMEOUT:-3600}" bash "$script" </dev/null \
      >"$out/$id.proof.log" 2>&1
    echo $? >"$out/$id.proof.rc"
  ) &
done

# compiler cache shared by the copies, so only the mutated model's objects rebuild
if command -v ccache >/dev/null; then
  export OBJCACHE=${OBJCACHE:-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
else
  echo "mutants: ccache not found, every copy builds from scratch"
fi

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}

closing_line() {
  grep -E "^${2#test_}: [0-9]+ passed, [0-9]+ failed" "$1" | tail -n 1
}

# first failure reported by a testbench in the test's output or its simulation logs
first_failure() {
  local pattern='^(TEST .* FAIL|FAIL|ERROR)|: FAIL(ED)?( |$)|Assertion failed|^%Error'
  {
    grep -sHEm1 "$pattern" "$2"
    grep -rsEm1 --include='*.log' --exclude='*build*' "$pattern" "$1"
  } | head -n 1
}

verilator_error() {
  grep -rsqE --include='*build*' '^%Error(-[A-Z]+)?: [^ ]+\.(v|vh):' "$1" ||
    grep -sqE '^%Error(-[A-Z]+)?: [^ ]+\.(v|vh):' "$2"
}

run_baseline() {
  local test=$1
  local copy=build/mutants/base_$test
  local began=$SECONDS
  copy_tree "$copy"
  timeout 1200 make -C "$copy" --no-print-directory "$test" JOBS=1 >"build/mutants/base_$test.log" 2>&1
  local rc=$?
  local closing
  closing=$(closing_line "build/mutants/base_$test.log" "$test")
  if [ $rc -eq 0 ] && echo "$closing" | grep -q ", 0 failed"; then
    echo pass >"build/mutants/base_$test.result"
  else
    echo "fail (exit $rc, ${closing:-no closing line})" >"build/mutants/base_$test.result"
  fi
  echo $((SECONDS - began)) >"build/mutants/base_$test.seconds"
  first_failure "$copy/build" "build/mutants/base_$test.log" >"build/mutants/base_$test.failure"
  rm -rf "$copy"
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=build/mutants/$id
  local result=build/mutants/$id.result
  local began=$SECONDS
  copy_tree "$copy"
  if ! line_holds "$copy/$file" "$line" "$old"; then
    echo "$id gone line $file:$line no longer matches the table" >"$result"
    rm -rf "$copy"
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
  setsid timeout 1200 make -C "$copy" --no-print-directory "$test" JOBS=1 >"$log" 2>&1 &
  local pid=$!

  # a failure that the testbench reports decides the row, so the rest of the test is
  # stopped, unless the same test reports one on the unmodified tree as well
  local failure=""
  while kill -0 $pid 2>/dev/null; do
    sleep 5
    [ -s "build/mutants/base_$test.failure" ] && continue
    failure=$(first_failure "$copy/build" "$log")
    if [ -n "$failure" ]; then
      kill -TERM -- -$pid 2>/dev/null
      break
    fi
  done
  wait $pid
  local rc=$?
  local closing
  closing=$(closing_line "$log" "$test")
  local took="($((SECONDS - began)) s)"
  if verilator_error "$copy/build" "$log"; then
    echo "$id nobuild does not build $took" >"$result"
  elif [ -n "$failure" ]; then
    echo "$id killed by $test, stopped at ${failure#"$copy"/} $took" >"$result"
  elif [ $rc -eq 124 ]; then
    echo "$id survived wall-clock time-out of $test, not a kill $took" >"$result"
  elif [ $rc -ne 0 ] || echo "$closing" | grep -qE ", [1-9][0-9]* failed"; then
    echo "$id killed by $test $took" >"$result"
  else
    echo "$id survived $test $took" >"$result"
  fi
  rm -rf "$copy"
}
export -f copy_tree closing_line first_failure verilator_error line_holds run_baseline run_one

# every test first passes on the unmodified tree, which also fills the cache
tests=()
for row in "${test_rows[@]}"; do
  tests+=("$(echo "$row" | cut -f7)")
done
if [ ${#tests[@]} -gt 0 ]; then
  printf '%s\n' "${tests[@]}" | sort -u | xargs -P "$jobs" -I{} bash -c 'run_baseline {}'
fi

# longest tests first, so that the pool ends together
queue=()
while IFS=$'\t' read -r seconds row; do
  queue+=("$row")
done < <(
  for row in "${test_rows[@]}"; do
    test=$(echo "$row" | cut -f7)
    id=$(echo "$row" | cut -f1)
    baseline=$(cat "$out/base_$test.result" 2>/dev/null)
    if [ "$baseline" != pass ]; then
      echo "$id not-run, $test fails on the unmodified tree: ${baseline:-no result}" >"$out/$id.result"
      continue
    fi
    printf '%s\t%s\n' "$(cat "$out/base_$test.seconds")" "$row"
  done | sort -t$'\t' -k1,1nr -s
)
if [ ${#queue[@]} -gt 0 ]; then
  printf '%s\n' "${queue[@]}" | tr '\t\n' '\0\0' | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _
fi

wait
for id in "${proof_ids[@]}"; do
  rc=$(cat "$out/$id.proof.rc" 2>/dev/null)
  script=$(field "$id" "$proofs" 2)
  if [ "$rc" != 0 ]; then
    echo "$id proof-failed (exit ${rc:-none}), see $out/$id.proof.log" >"$out/$id.result"
  elif [ "$(field "$id" "$proofs" 4)" != yes ]; then
    echo "$id waived, proved at $(field "$id" "$proofs" 3) only by $script: $(field "$id" "$waivers" 2-)" \
      >"$out/$id.result"
  else
    echo "$id proved equivalent at $(field "$id" "$proofs" 3) by $script" >"$out/$id.result"
  fi
done

killed=0
proved=0
waived=0
survived=0
known=0
other=0
for row in "${rows[@]}"; do
  id=${row%%	*}
  result=$out/$id.result
  if [ ! -s "$result" ]; then
    echo "$id no result"
    other=$((other + 1))
    continue
  fi
  state=$(awk '{print $2}' "$result" | tr -d ,)
  # a listed survivor is reported as a known issue and does not fail the run
  if [ "$state" = survived ] && listed "$id" "$known_list"; then
    echo "$(cat "$result"), known: $(field "$id" "$known_list" 2-)"
    known=$((known + 1))
    continue
  fi
  cat "$result"
  case "$state" in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "mutants: run took $(($(date +%s) - start)) s"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived," \
  "$known known survivors, $other not run, not building or unproved, of ${#rows[@]}"
[ $survived -eq 0 ] && [ $other -eq 0 ]
