#!/usr/bin/env bash
# Build the top-level testbench with Verilator and run tests from dv/tests/cases/top_tests.list
#
#   dv/run_test.sh [-b] [name[:seed] ...]    -b rebuilds first; no name runs the whole list
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${MNF_TB_BUILD:-$root/build/tb}
binary=$build/obj/Vtb_top
rebuild=0
if [ "${1:-}" = "-b" ]; then
  rebuild=1
  shift
fi

if [ $rebuild = 1 ] || [ ! -x "$binary" ]; then
  mkdir -p "$build"
  (cd "$root" && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique -O2 -CFLAGS -O1 -LDFLAGS -lz \
    --top-module tb_top -Mdir "$build/obj" -f dv/tb/tb.f) >"$build/build.log" 2>&1
  if [ $? != 0 ] || [ ! -x "$binary" ]; then
    grep -m 20 '%Error' "$build/build.log"
    echo "BUILD FAIL (log in $build/build.log)"
    exit 1
  fi
fi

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
    seed=$(sed -n "s/^$name:\([0-9]*\).*/\1/p" "$list")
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
