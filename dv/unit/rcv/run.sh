#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../../../build/unit/rcv}
source "$here/../../common/verilator_flags.sh"
mkdir -p "$build"
cd "$here"
if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_rcv_top -Mdir "$build/obj" \
    -F files.f tb_rcv.cpp -o tb_rcv >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL rcv_build verilator build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
timeout 600 "$build/obj/tb_rcv"
status=$?
if [ $status -ne 0 ] && [ $status -ne 1 ]; then
  echo "FAIL rcv_run exited with status $status"
  echo "0 passed, 1 failed"
fi
exit $status
