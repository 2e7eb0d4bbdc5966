#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/pwr}
source "$root/dv/common/verilator_flags.sh"
if [ -n "${JOBS:-}" ]; then
  VERILATOR_FLAGS=${VERILATOR_FLAGS/-j 4/-j $JOBS}
fi
mkdir -p "$build"

if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_pwr_top -Mdir "$build" -o tb_pwr \
    -F "$here/pwr_tb.f" "$here/tb_pwr.cpp" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/tb_pwr" "$@"
