#!/usr/bin/env bash
# stands in for verilator while the unit tests build: adds line and branch
# coverage, and wraps each built simulator so that every run writes its own
# coverage file into COVERAGE_DIR
set -u

real=${COVERAGE_VERILATOR:?}
args=("$@")
lint=0
exe=0
mdir=obj_dir
out=""
top=""
for ((i = 0; i < ${#args[@]}; i++)); do
  case "${args[i]}" in
    --lint-only) lint=1 ;;
    --binary | --exe) exe=1 ;;
    -Mdir) mdir=${args[i + 1]} ;;
    -o) out=${args[i + 1]} ;;
    --top-module | --top) top=${args[i + 1]} ;;
  esac
done

if [ "$lint" -eq 1 ] || [ "$exe" -eq 0 ]; then
  exec "$real" "$@"
fi

"$real" --coverage-line "$@"
status=$?
[ "$status" -eq 0 ] || exit "$status"

name=${out:-V$top}
case "$name" in
  /*) sim=$name ;;
  *) sim=$mdir/$name ;;
esac
if [ ! -x "$sim" ]; then
  echo "coverage: built simulator $sim not found" >&2
  exit 1
fi

# a rebuild leaves a fresh binary behind the old wrapper
if [ -f "$sim" ] && head -c 2 "$sim" | grep -q '#!'; then
  exit 0
fi
mv -f "$sim" "$sim.real"
real_sim=$(cd "$(dirname "$sim")" && pwd)/$(basename "$sim").real
cat >"$sim" <<WRAP
#!/usr/bin/env bash
mkdir -p "\${COVERAGE_DIR:?}"
exec "$real_sim" "\$@" "+verilator+coverage+file+\${COVERAGE_DIR}/$(basename "$sim")_\$\$.dat"
WRAP
chmod +x "$sim"
