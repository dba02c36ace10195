#!/usr/bin/env bash
# rebuilds every unit test with line and branch coverage in a mirror of the
# repository under build/coverage, runs it, merges the data and reports the RTL
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
build=$root/build/coverage
jobs=${COVERAGE_JOBS:-2}
export TMPDIR=/tmp

fail() {
  echo "coverage: $1"
  echo "coverage: line 0.0%, branch 0.0%"
  exit 1
}

real=$(command -v verilator) || fail "verilator not found"
command -v verilator_coverage >/dev/null || fail "verilator_coverage not found"

rm -rf "$build"
mkdir -p "$build/tree" "$build/bin" "$build/data" "$build/logs"

# mirror: real folders, linked files, no build outputs
for item in Makefile rtl dv scripts syn; do
  [ -e "$item" ] && cp -rs "$root/$item" "$build/tree/"
done
find "$build/tree" -depth -type d -name build -exec rm -rf {} +
find "$build/tree" -depth -type d -name __pycache__ -exec rm -rf {} +

printf '#!/usr/bin/env bash\nexec %q "$@"\n' "$root/dv/coverage/verilator_cov.sh" >"$build/bin/verilator"
chmod +x "$build/bin/verilator"

mapfile -t units < <(ls dv/unit/*/unit.mk | sed -E 's#dv/unit/([^/]+)/unit.mk#\1#')
[ "${#units[@]}" -gt 0 ] || fail "no unit tests found"

run_unit() {
  local unit=$1
  local start=$SECONDS
  COVERAGE_DIR=$COV_BUILD/data/$unit PATH=$COV_BUILD/bin:$PATH \
    make --no-print-directory -C "$COV_BUILD/tree" "test_$unit" >"$COV_BUILD/logs/$unit.log" 2>&1
  echo $? >"$COV_BUILD/logs/$unit.rc"
  echo $((SECONDS - start)) >"$COV_BUILD/logs/$unit.time"
}
export -f run_unit
export COV_BUILD=$build COVERAGE_VERILATOR=$real

start=$SECONDS
printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit {}'
echo "coverage: unit tests took $((SECONDS - start)) s with $jobs jobs"

status=0
files=()
for unit in "${units[@]}"; do
  line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$build/logs/$unit.log" | tail -n 1)
  count=$(find "$build/data/$unit" -name '*.dat' 2>/dev/null | wc -l)
  echo "test_$unit: exit $(cat "$build/logs/$unit.rc"), ${line:-no closing line}, $count coverage files," \
    "$(cat "$build/logs/$unit.time") s"
  if [ "$count" -eq 0 ]; then
    echo "coverage: test_$unit wrote no coverage data, see $build/logs/$unit.log"
    status=1
    continue
  fi
  files+=("$build/data/$unit"/*.dat)
done
[ "${#files[@]}" -gt 0 ] || fail "no coverage data"

verilator_coverage -write "$build/merged.dat" "${files[@]}" >"$build/logs/merge.log" 2>&1 ||
  fail "merge failed, see $build/logs/merge.log"

# every rtl file of the design, for the files that no unit test builds
(cd "$build/tree" && grep -h '^rtl/.*\.v$' rtl/*/*.f rtl/fi_irx.f | sort -u) >"$build/rtl_files.txt"

python3 dv/coverage/coverage_report.py "$build/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --rtl-files "$build/rtl_files.txt" || status=1
exit $status
