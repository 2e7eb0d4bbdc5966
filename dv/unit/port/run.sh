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
  "$rtl/lib/vgd_reset_reg.sv"
  "$rtl/lib/vgd_fifo.sv"
  "$rtl/lib/vgd_skid.sv"
  "$rtl/lib/vgd_rr_arbiter.sv"
  "$rtl/port/vgd_port_write.sv"
  "$rtl/port/vgd_mem_port.sv"
  "$rtl/port/vgd_up_port.sv"
  "$rtl/port/vgd_port_checker.sv"
  "$rtl/port/vgd_port_reset_checker.sv"
  "$rtl/port/vgd_port_bind.sv"
)

passed=0
failed=0

# name top bench prefix extra verilator options
run_bench() {
  local name=$1 top=$2 bench=$3 prefix=$4
  shift 4
  local obj=$build/obj_$name log=$build/run_$name.log
  # shellcheck disable=SC2086
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module "$top" --Mdir "$obj" \
      -o "$top" -CFLAGS -std=c++20 "$@" "${files[@]}" "$here/$top.sv" "$here/$bench" > "$build/build_$name.log" 2>&1; then
    tail -20 "$build/build_$name.log"
    echo "FAIL ${prefix}build see $build/build_$name.log"
    failed=$((failed + 1))
    return
  fi
  "$obj/$top" > "$log" 2>&1
  local status=$?
  sed -E -n "s/^(PASS|FAIL) /\1 $prefix/p" "$log"
  passed=$((passed + $(grep -c '^PASS ' "$log")))
  failed=$((failed + $(grep -c '^FAIL ' "$log")))
  if [ $status -ne 0 ] && [ $status -ne 1 ]; then
    echo "FAIL ${prefix}run exited with status $status"
    failed=$((failed + 1))
  elif ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$log"; then
    echo "FAIL ${prefix}run ended without its summary"
    failed=$((failed + 1))
  fi
}

# write clients in the read-only build, then the read clients in both builds; an argument of
# write, read_ro or read_rw runs one bench
case "${1:-}" in
  "" | write | read_ro | read_rw) ;;
  *) echo "FAIL no bench $1"; echo "0 passed, 1 failed"; exit 1 ;;
esac
benches=${1:-write read_ro read_rw}
for bench in $benches; do
  case "$bench" in
    write) run_bench write tb_port_top tb_port.cpp "" ;;
    read_ro) run_bench read_ro tb_port_read_top tb_port_read.cpp "" ;;
    read_rw) run_bench read_rw tb_port_read_top tb_port_read.cpp rw_ -GWRITE_PATH=1 -CFLAGS -DPORT_WRITE_PATH=1 ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
