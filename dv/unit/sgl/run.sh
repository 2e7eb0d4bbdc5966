#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../../../build/unit/sgl}
source "$here/../../common/verilator_flags.sh"
mkdir -p "$build"
cd "$here"

# both builds hold the same walker, so one variant is built
if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_sgl_top \
    -Mdir "$build/obj" -F files.f tb_sgl.cpp -o tb_sgl >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL sgl_build verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
timeout 900 "$build/obj/tb_sgl" "$@" >"$build/run.log" 2>&1
status=$?
grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$build/run.log"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/run.log" | tail -n 1)
passed=0
failed=0
if [ -z "$summary" ] || { [ $status -ne 0 ] && [ $status -ne 1 ]; }; then
  echo "FAIL sgl_run exited with status $status"
  failed=1
fi
if [ -n "$summary" ]; then
  passed=$((passed + $(echo "$summary" | awk '{print $1}')))
  failed=$((failed + $(echo "$summary" | awk '{print $3}')))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
