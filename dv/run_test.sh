#!/usr/bin/env bash
# Run top-level tests by name from dv/tests/cases/top_tests.list
#
#   dv/run_test.sh [-b] [name[:seed] ...]    -b rebuilds first; no name runs the whole list
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${MNF_TB_BUILD:-$root/build/tb}
mkdir -p "$build" && build=$(cd "$build" && pwd)
binary=$build/tb_top/Vtb_top
if [ "${1:-}" = "-b" ]; then
  rm -f "$binary"
  shift
fi

# Testbench build, when a source changed
# The Makefile's build is used without coverage, which would slow every run
# by about 30 %. It also compiles the huge test coroutine at -O0.
if ! make -C "$root" --no-print-directory BUILD="$build" COVERAGE_FLAGS= JOBS="${JOBS:-2}" \
  "$binary" >"$build/make.log" 2>&1 || [ ! -x "$binary" ]; then
  tail -20 "$build/make.log"
  echo "BUILD FAIL (log in $build/tb_top/build.log)"
  exit 1
fi
grep "^tb_top:" "$build/make.log"

list=$root/dv/tests/cases/top_tests.list
tests=("$@")
if [ ${#tests[@]} = 0 ]; then
  mapfile -t tests < <(sed -e 's/#.*//' -e '/^\s*$/d' "$list")
fi

failed=0
for entry in "${tests[@]}"; do
  name=${entry%%:*}
  seed=${entry#*:}
  if [ "$seed" = "$entry" ]; then
    seed=$(sed -n "s/^$name:\([0-9]*\).*/\1/p" "$list" | head -1)
  fi
  log=$build/$name.${seed:-1}.log
  "$binary" +test="$name" +seed="${seed:-1}" +verilator+seed+"${seed:-1}" +verilator+rand+reset+2 \
    >"$log" 2>&1
  status=$?
  if [ $status = 0 ] && grep -q "^TEST $name PASS$" "$log"; then
    echo "TEST $name PASS"
  else
    line=$(grep -m 1 -E "FAIL|%Error|ERROR" "$log")
    echo "TEST $name FAIL (exit $status): ${line:-no PASS line} (log in $log)"
    failed=1
  fi
done
exit $failed
