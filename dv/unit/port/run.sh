#!/usr/bin/env bash
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/port}
source "$root/dv/common/verilator_flags.sh"
mkdir -p "$build"

rtl=$root/rtl
files=(
  "$rtl/pkg/vgd_pkg.sv"
  "$rtl/if/vgd_axi_wr_if.sv"
  "$rtl/if/vgd_axi_rd_if.sv"
  "$rtl/lib/vgd_fifo.sv"
  "$rtl/lib/vgd_skid.sv"
  "$rtl/lib/vgd_rr_arbiter.sv"
  "$rtl/port/vgd_port_write.sv"
  "$rtl/port/vgd_mem_port.sv"
  "$rtl/port/vgd_up_port.sv"
  "$rtl/port/vgd_port_checker.sv"
  "$rtl/port/vgd_port_bind.sv"
  "$here/tb_port_top.sv"
)

# shellcheck disable=SC2086
if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_port_top --Mdir "$build/obj" \
    -o tb_port -CFLAGS -std=c++20 "${files[@]}" "$here/tb_port.cpp" > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL build see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi
"$build/obj/tb_port"
