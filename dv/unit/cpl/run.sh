#!/usr/bin/env bash
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/cpl}
source "$root/dv/common/verilator_flags.sh"
mkdir -p "$build"

rtl=$root/rtl
files=(
  "$rtl/pkg/vgd_pkg.sv"
  "$rtl/if/vgd_stream_if.sv"
  "$rtl/if/vgd_tag_if.sv"
  "$rtl/if/vgd_cfg_if.sv"
  "$rtl/if/vgd_xlate_if.sv"
  "$rtl/if/vgd_axi_wr_if.sv"
  "$rtl/if/vgd_stats_if.sv"
  "$rtl/lib/vgd_reset_reg.sv"
  "$rtl/lib/vgd_fifo.sv"
  "$rtl/lib/vgd_skid.sv"
  "$rtl/lib/vgd_ram_1r1w.sv"
  "$rtl/lib/vgd_rr_arbiter.sv"
  "$rtl/cpl/vgd_cpl_cq.sv"
  "$rtl/cpl/vgd_cpl_tag.sv"
  "$rtl/cpl/vgd_cpl_req.sv"
  "$rtl/cpl/vgd_cpl_replay.sv"
  "$rtl/cpl/vgd_cpl_page.sv"
  "$rtl/cpl/vgd_cpl_record.sv"
  "$rtl/cpl/vgd_cpl.sv"
  "$rtl/cpl/vgd_cpl_checker.sv"
  "$rtl/cpl/vgd_cpl_bind.sv"
  "$here/tb_cpl_top.sv"
)

# shellcheck disable=SC2086
if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_cpl_top --Mdir "$build/obj" \
    -F "$root/dv/macros/macros.f" -o tb_cpl -CFLAGS -std=c++20 "${files[@]}" "$here/tb_cpl.cpp" \
    > "$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL build see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi
"$build/obj/tb_cpl"
