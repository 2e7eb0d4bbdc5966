#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../../../build/unit/sub}
source "$here/../../common/verilator_flags.sh"
mkdir -p "$build"
cd "$here"
if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_sub_top -Mdir "$build/obj" \
    -F files.f tb_sub.cpp -o tb_sub >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL sub_build verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
timeout 600 "$build/obj/tb_sub"
status=$?
if [ $status -ne 0 ] && [ $status -ne 1 ]; then
  echo "FAIL sub_run exited with status $status"
  echo "0 passed, 1 failed"
fi
exit $status
