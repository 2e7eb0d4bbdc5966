#!/usr/bin/env bash
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/atc}
source "$root/dv/common/verilator_flags.sh"
mkdir -p "$build"

# the read-write build runs every test, the read-only build the tests of the read-only ports;
# an argument of wp1 or wp0 runs one of them
variants="1 0"
case "${1:-}" in
  "") ;;
  wp0 | wp1) variants=${1#wp} ;;
  *) echo "FAIL no variant $1"; echo "0 passed, 1 failed"; exit 1 ;;
esac
passed=0
failed=0
for write_path in $variants; do
  dir=$build/wp$write_path
  mkdir -p "$dir"
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_atc_top -GWRITE_PATH=$write_path \
      -Mdir "$dir" -o tb_atc -F "$here/atc_tb.f" "$here/tb_atc.cpp" >"$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL build_wp$write_path see $dir/build.log"
    failed=$((failed + 1))
    continue
  fi
  "$dir/tb_atc" >"$dir/run.log" 2>&1
  grep -v -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log"
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/run.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "FAIL run_wp$write_path: no summary line"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(echo "$summary" | awk '{print $1}')))
  failed=$((failed + $(echo "$summary" | awk '{print $3}')))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
