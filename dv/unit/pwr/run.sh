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

# the read-only build (eleven units), then the read-write build (twelve, tests named rw_); an
# argument of ro or rw runs one of them
variants="ro rw"
case "${1:-}" in
  "") ;;
  ro | rw) variants=$1 ;;
  *) echo "FAIL no variant $1"; echo "0 passed, 1 failed"; exit 1 ;;
esac
passed=0
failed=0
for variant in $variants; do
  dir=$build/$variant
  options=()
  [ "$variant" = rw ] && options=(-GWRITE_PATH=1 -CFLAGS -DPWR_WRITE_PATH=1)
  mkdir -p "$dir"
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_pwr_top -Mdir "$dir" -o tb_pwr \
      "${options[@]}" -F "$here/pwr_tb.f" "$here/tb_pwr.cpp" >"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL build_$variant see $dir/build.log"
    failed=$((failed + 1))
    continue
  fi
  "$dir/tb_pwr" >"$dir/run.log" 2>&1
  grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "FAIL run_$variant: no summary line"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$summary" | awk '{print $1}')))
  failed=$((failed + $(echo "$summary" | awk '{print $3}')))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
