#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/wrp_rob}
# ROB_RTL may name a copy of rtl/wrp, for example one with a planted bug
rtl=${ROB_RTL:-$root/rtl/wrp}
source "$root/dv/common/verilator_flags.sh"
if [ -n "${JOBS:-}" ]; then
  VERILATOR_FLAGS=${VERILATOR_FLAGS/-j 4/-j $JOBS}
fi
mkdir -p "$build"

# the unit, its submodules, then its checker and bind if present
if [ ! -f "$rtl/vgd_wrp_rob.sv" ]; then
  echo "FAIL build $rtl/vgd_wrp_rob.sv is missing"
  echo "0 passed, 1 failed"
  exit 1
fi
list=$build/files.f
{
  echo "$rtl/vgd_wrp_rob.sv"
  for file in "$rtl"/vgd_wrp_rob_*.sv; do
    case $file in
      *_checker.sv | *_bind.sv | *"*"*) ;;
      *) echo "$file" ;;
    esac
  done
  [ -f "$rtl/vgd_wrp_rob_checker.sv" ] && echo "$rtl/vgd_wrp_rob_checker.sv"
  [ -f "$rtl/vgd_wrp_rob_bind.sv" ] && echo "$rtl/vgd_wrp_rob_bind.sv"
  echo "$here/tb_wrp_rob_top.sv"
} >"$list"

if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_wrp_rob_top -Mdir "$build" -o tb_wrp_rob \
    -F "$here/rob_tb.f" -f "$list" "$here/tb_wrp_rob.cpp" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "FAIL build see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

"$build/tb_wrp_rob" "$@"
